// Readout busy by occupancy, resets in traffic, calibration on a re-lock and monitoring reads
// across a boundary.
localparam int ReadyHoldLast = 3;
localparam int ReadyDriven = 4;
localparam int RandomInput = 384;
localparam int ReadoutBusyCounter = 3504 + 4;  // events with veto source 1, partition 0

// TIMING WORDS IN RESET
// The first edge of the run still sees the random start state.
always @(posedge clk) begin
  if (rst_n === 1'b0 && cycle > 0 && m_tw_valid === 1'b1)
    tb_error("m_tw_valid high while the core is in reset");
end

// Sets the record sink's TREADY for the cycle after the next edge, away from the edge.
task automatic drive_ready(bit value);
  @(negedge clk);
  u_records.ready_drive = value;
  u_records.ready_mode  = ReadyDriven;
endtask

task automatic expect_no_overflow();
  logic [31:0] value;
  host.read(RegStatus, value);
  if (value[7]) tb_error("STATUS.readout_overflow set although every partition has readout busy");
endtask

// Reads one counter of the open set; the model bounds it by the events so far.
task automatic read_open_counter(int index, output logic [47:0] value);
  host.read_burst(MonOpen + 24'(8 * index), 0, 4'($urandom()));
  value = u_monitor.last_data[0][47:0];
endtask

// READOUT BUSY BY OCCUPANCY
// Bit q of port 0 fires partition q, every partition reads out and has readout busy. One record
// waits 500 crossings with TREADY low and must raise no busy; then every partition fires on every
// crossing until the queue is full.
task automatic scenario_ro_occupancy();
  logic [31:0] value;
  logic [47:0] count;
  int most;
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeDirect;
  u_beam.direct[0] = 0;
  for (int q = 0; q < PARTS; q++) begin
    image_wire_term(q, q);
    image_item(q * 64, q, q, 1 << q);
    part_ctrl[q] = 1;
  end
  ports_round_robin();
  ro_ctrl_image = 1 | 32'hF0;
  drive_ready(0);
  bring_up_preloaded();
  load_readout(GrpAll);

  // one record held for 500 crossings
  // The beam plans a crossing's words at one edge, so ten cycles from a falling edge hold one.
  wait_crossing(100);
  @(negedge clk);
  u_beam.direct[0] = 1;
  repeat (10) @(negedge clk);
  u_beam.direct[0] = 0;
  for (int n = 1; n <= 5; n++) begin
    wait_crossing(100 + 100 * n);
    host.read(RegRoStatus, value);
    if (value[4:0] != 1 || value[14:8] != 3 || value[16])
      tb_error($sformatf("RO_STATUS 0x%05h with one record of window 1 queued", value));
  end
  for (int q = 0; q < PARTS; q++) begin
    read_open_counter(ReadoutBusyCounter + 16 * q, count);
    if (count != 0)
      tb_error($sformatf("partition %0d saw readout busy in %0d events with one record queued",
                         q, count));
  end

  // every partition on every crossing from an empty queue, TREADY low, then at random and in
  // long stretches
  drive_ready(1);
  wait_cycles(120);  // the 82 beats of the held record
  drive_ready(0);
  host.read(RegRoStatus, value);
  if (value[4:0] != 0) tb_error($sformatf("RO_STATUS 0x%05h after the held record left", value));
  u_beam.direct[0] = 32'hF;
  most = 0;
  for (int n = 0; n < 4; n++) begin
    wait_cycles(150);
    host.read(RegRoStatus, value);
    if (value[4:0] > most) most = value[4:0];
    if (value[4:0] > 16 - PARTS && !value[16])
      tb_error($sformatf("RO_STATUS 0x%05h: fewer than PARTS entries free and no busy", value));
  end
  $display("ro-occupancy: %0d records queued at most in the RO_STATUS reads", most);
  if (most != 16) tb_error("the record queue did not fill with TREADY low");
  expect_no_overflow();
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 25;
  for (int n = 0; n < 6; n++) begin
    wait_cycles($urandom_range(800, 200));
    read_ro_status();
  end
  u_records.low_min = 100;
  u_records.low_max = 600;
  u_records.ready_mode = ReadyLongLow;
  wait_cycles(3000);
  read_ro_status(2);
  u_beam.direct[0] = 0;
  drain_records(2000);
  expect_no_overflow();
endtask
`GCTP_SCENARIO(ro_occupancy)

// A FULL QUEUE GIVES UP A RECORD AS ONE ARRIVES
// Partitions 0 to 2 stop at the readout busy, partition 3 (without it) fills the queue to 16.
// Each trial lets the head record go but its last beat, then takes that beat a few cycles before,
// at, or after the cycle in which a record of partition 3 is queued. The arrival before a trial
// refills the queue after a record was dropped.
int exchange_trials;

task automatic exchange_trial(int offset);
  int n;
  longint queued_at, target;
  n = (u_beam.aligned() + 19) / 7 * 7;
  if (n > ORBIT - 20) begin
    wait_crossing(0);
    n = 14;
  end
  wait_crossing(n - 6);
  @(negedge clk);
  u_records.hold_beats = 27;
  u_records.ready_mode = ReadyHoldLast;
  wait_crossing(n);
  queued_at = cycle + 10 * 3 + 2 + 3;
  target = queued_at + offset;
  drive_ready(0);
  if (u_records.beat_in_record != 27) begin
    $display("testbench: exchange trial at crossing %0d skipped, %0d beats of the head record out",
             n, u_records.beat_in_record);
    return;
  end
  do @(negedge clk); while (cycle < target - 1);
  u_records.ready_drive = 1;
  @(negedge clk);
  u_records.ready_drive = 0;
  exchange_trials++;
endtask

task automatic scenario_ro_full_exchange();
  image_clear();
  all_links(0);
  for (int q = 0; q < 3; q++) begin
    image_wire_term(q, RandomInput + q);
    image_item(q * 64, q, q, 1 << q);
    rgen_thresh[q] = 24'h400000;
    part_ctrl[q]   = 1;
  end
  image_wire_term(3, PgenInput);
  image_item(3 * 64, 3, 3, 8'h08);
  part_ctrl[3]   = 0;
  pgen_period[0] = 7;
  pgen_start[0]  = 0;
  ports_round_robin();
  ro_ctrl_image = 0 | 32'hF0;
  drive_ready(0);
  bring_up_preloaded();
  load_readout(GrpAll);
  wait_crossing(200);
  read_ro_status();
  exchange_trials = 0;
  for (int t = 0; t < 14; t++) exchange_trial(t % 7 - 3);
  $display("ro-full-exchange: %0d trials with the last beat at -3 to +3 cycles of a queueing",
           exchange_trials);
  if (exchange_trials < 10) tb_error("too few exchange trials reached their target cycle");
  read_ro_status();
  u_records.ready_mode = ReadyHigh;
  drain_records(2000);
  host.write(RegStatus, 32'h80);
endtask
`GCTP_SCENARIO(ro_full_exchange)

// RESETS IN TRAFFIC
// Waits for the edge after which some input port's word arrives in the next cycle.
task automatic wait_word_next_cycle();
  forever begin
    int next;
    @(negedge clk);
    next = (u_beam.phase_q + 1) % 10;
    if (next != 0) for (int p = 0; p < IN_PORTS; p++) if (u_beam.send_phase[p] == next) return;
  end
endtask

// Starts a long monitoring burst and a run of control reads, so that both are in flight at the
// reset.
task automatic start_accesses_in_flight();
  u_monitor.enabled = 0;
  wait (!u_monitor.read_locked && !u_monitor.write_locked);
  fork
    host.read_burst(MonOpen + 24'(8 * $urandom_range(1000, 0)), 255, 4'hA);
    for (int n = 0; n < 30; n++) begin
      logic [31:0] value;
      host.read((n % 2) ? RegRoStatus : RegScratch, value);
    end
  join_none
  wait_cycles($urandom_range(40, 12));
endtask

logic [19:0] reset_reads[] = '{
    RegStatus,
    RegTimStatus,
    RegOrbitNumber,
    RegEarlyOrbits,
    RegRelocks,
    RegLbStatus,
    RegLbNumber,
    RegLbClosedNumber,
    RegL1id,
    RegPartCtrl,
    RegPartOndemand,
    RegRoCtrl,
    RegCalCtrl,
    RegAlignErrors0,
    RegMonStatus,
    RegFreqStatus,
    RegFreqCount,
    RegBusyFraction,
    TabItemEnable,
    TabItemPrescale
};

// Accesses on every port in the first cycle after a reset: a control write and a monitoring read
// driven at the releasing edge, TREADY high and an input word arriving.
task automatic first_cycle_accesses(logic [19:0] addr, logic [31:0] data);
  logic [1:0] resp;
  bit ok;
  fork
    u_axil.write_held(addr, data, 4'hF, resp, ok);
    u_monitor.read_burst(MonClosed + 24'(8 * $urandom_range(3000, 0)), 2, 4'h6);
  join
endtask

// Every port quiet for the accesses after the reset, so that they start at the releasing edge.
task automatic quiet_ports();
  u_axil.reserved = 1;
  u_axil.acquire_reserved();
  wait (!u_monitor.read_locked);
  u_axil.random_delays = 0;
  u_monitor.arvalid_delay_max = 0;
  u_records.ready_mode = ReadyHigh;
endtask

task automatic resume_ports();
  u_axil.random_delays = 1;
  u_monitor.arvalid_delay_max = 3;
  u_axil.reserved = 0;
  u_axil.release_bus();
  u_monitor.enabled = 1;
endtask

task automatic release_core_reset(int length);
  logic [31:0] value;
  logic [1:0] resp;
  bit ok;
  start_accesses_in_flight();
  u_axil.reserved = 1;
  @(posedge clk);
  rst_n <= 0;
  $fdisplay(stim_fd, "RST %0d 0", cycle + 1);
  repeat (length) @(posedge clk);
  quiet_ports();
  wait_word_next_cycle();
  @(posedge clk);
  rst_n <= 1;
  $fdisplay(stim_fd, "RST %0d 1", cycle + 1);
  first_cycle_accesses(RegBcrCtrl, 32'h0001_0000);

  // reset state
  u_axil.read_held(RegRoStatus, value, resp, ok);
  if (value != 0) tb_error($sformatf("RO_STATUS 0x%05h after a core reset", value));
  foreach (reset_reads[n]) u_axil.read_held(reset_reads[n], value, resp, ok);
  resume_ports();
endtask

task automatic release_ref_reset(int length);
  logic [31:0] value;
  logic [1:0] resp;
  bit ok;
  start_accesses_in_flight();
  @(posedge ref_clk);
  ref_rst_n <= 0;
  @(posedge clk);
  $fdisplay(stim_fd, "REFRST %0d 0", cycle);
  repeat (length) @(posedge ref_clk);
  quiet_ports();
  @(posedge ref_clk);
  wait_word_next_cycle();
  ref_rst_n <= 1;
  @(posedge clk);
  $fdisplay(stim_fd, "REFRST %0d 1", cycle);
  first_cycle_accesses(RegScratch, 32'h5A5A_0007);
  u_axil.read_held(RegFreqStatus, value, resp, ok);
  if (value[0] !== 1'b0) tb_error("FREQ_STATUS.valid is 1 right after a reference reset");
  u_axil.read_held(RegRoStatus, value, resp, ok);
  u_axil.read_held(RegLbNumber, value, resp, ok);
  resume_ports();
endtask

task automatic release_traffic();
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 40;
  u_sources.busy_random_mask = 32'hFFFF_FFFF;
  u_sources.busy_rate = 3000;
  u_sources.cal_random_mask = 32'hFFFF_FFFF;
  u_sources.cal_rate = 3000;
endtask

// Records of four partitions with TREADY at random, calibration requests, busy inputs, background
// monitoring bursts and control accesses, all running through a reference reset and then a core
// reset. A short frequency gate ends inside the traffic, so that FREQ_STATUS.valid is 1 before
// the reference reset.
task automatic scenario_release_resets();
  logic [31:0] value;
  image_clear();
  all_links(3);
  readout_menu();
  for (int q = 0; q < PARTS; q++) begin
    part_ctrl[q] = 1;
    part_busy[q] = 32'h1 << (8 * q);
  end
  cal_ctrl   = 1 | 1 << 8;
  cal_turn   = 1;
  cal_enable = 32'hFFFF_FFFF;
  for (int n = 0; n < ORBIT; n++) bg_map[n][1] = (n % 11) == 3;
  ro_ctrl_image = 1 | 32'hF0;
  release_traffic();
  bring_up_preloaded();
  set_freq_gate(200);
  load_readout(GrpAll);
  wait_cycles(6000);
  host.read(RegFreqStatus, value);

  // the reference domain alone, with records queued and one in flight
  do @(posedge clk); while (!(u_records.beat_in_record inside {[5 : 40]}));
  release_ref_reset($urandom_range(12, 2));
  release_traffic();
  wait_cycles(5000);
  read_ro_status();
  host.read(RegFreqStatus, value);

  // the core domain alone, in the middle of a record
  do @(posedge clk); while (!(u_records.beat_in_record inside {[5 : 40]}));
  release_core_reset($urandom_range(30, 2));
  release_traffic();
  wait_cycles(3000);
  read_ro_status();
  host.read(RegTimStatus, value);
  u_sources.busy_random_mask = '0;
  u_sources.cal_random_mask  = '0;
  u_sources.set_cal('0);
endtask
`GCTP_SCENARIO(release_resets)

// CALIBRATION GRANT ON A RE-LOCK CROSSING
// Every requester asks inside the calibration range, so there is a grant on every crossing of
// it, and the orbit pulse moves to flywheel crossing 300 of that range, which re-locks at once.
// With a modulus of 2 the re-lock event is granted only when the flywheel's orbit count is the
// turn, and the events after it use the new count, so successive re-locks alternate.
localparam int RelockAt = 300;

task automatic relock_in_calibration(int times);
  for (int n = 0; n < times; n++) begin
    wait_crossing(RelockAt - 20);
    request_all(n);
    u_beam.pulse_at = (u_beam.pulse_at + RelockAt) % ORBIT;
    wait_crossing(25);
    u_sources.set_cal('0);
  end
endtask

task automatic scenario_cal_relock_grant();
  image_clear();
  all_links(0);
  calibration_menu();
  cal_ctrl = 4 | 1 << 8;
  cal_turn = 2 | 1 << 16;
  for (int n = 0; n < ORBIT; n++)
    bg_map[n][4] = (n >= RelockAt - 20 && n < RelockAt + 20) || (n >= 2 && n < 20);
  bring_up_preloaded();
  quick_load(GrpAll);
  host.write(RegTimCtrl, 1);
  relock_in_calibration(4);
  wait_crossing(40);
endtask
`GCTP_SCENARIO(cal_relock_grant)

// MONITORING READS ACROSS A BOUNDARY
// Around the second boundary, the first after a drain: single open-set beats back to back, a
// closed-set beat presented before the boundary queues its record and taken after it, and the
// open-set polls again through the change-over of the sets. A lone beat at the first record
// address finds the queue empty before the boundary, and a lone beat at the second takes the
// record that the boundary queued.
task automatic hold_beat(logic [23:0] addr, int crossing, int phase);
  u_monitor.rready_percent = 0;
  fork
    host.read_burst(addr, 0, 4'($urandom()));
    begin
      wait_crossing(crossing, phase);
      u_monitor.rready_percent = 100;
    end
  join
endtask

task automatic scenario_mon_boundary();
  logic [31:0] value;
  count_setup(400, 2500);
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  for (int n = 0; n < 8; n++) begin
    image_item(n, 0, n % 4, 8'h01);
    image_item(ITEMS - 1 - n, 0, 3 - n % 4, 8'h02, 256 + 128 * n);
  end
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  wait_closed_ready();
  host.read_burst(MonRecords, 1, 4'h1);
  host.read_burst(MonRecords, 0, 4'h2);
  host.write(RegLbCmd, 2);
  host.write(RegLbCmd, 1);

  wait_crossing(ORBIT - 60);
  u_monitor.enabled = 0;
  wait (!u_monitor.read_locked);
  wait_crossing(ORBIT - 30, $urandom_range(9, 0));
  poll_open_set(250, 0, 7);
  u_monitor.arvalid_delay_max = 0;
  hold_beat(MonClosed + 24'(8 * $urandom_range(7, 0)), 1, 5);
  poll_open_set(300, 0, 7);
  poll_open_set(300, ITEMS - 8, ITEMS - 1);
  u_monitor.arvalid_delay_max = 3;
  u_monitor.enabled = 1;
  wait_crossing(100);
  host.read_burst(MonRecords + 8, 0, 4'h3);
  host.read(RegMonStatus, value);
  wait_closed_ready();
  host.read_burst(MonClosed + 24'(8 * (Counters - 40)), 39, 4'h4);
endtask
`GCTP_SCENARIO(mon_boundary)

// WINDOW CHANGES AT A BOUNDARY WITH RECORDS WAITING
// Partition 0 fires on the last crossing of every orbit and on the first, so that each boundary
// has a record of the old window and one of the new. The window goes 2, 0, 2, 0 over 22 boundaries
// (fewer with +boundaries=N) with TREADY low. The records wait 200 crossings, longer than the store
// takes to come round to a crossing again, so a slot freed while a record still holds it is
// overwritten before the record leaves. RO_STATUS is read between the two queueings, after both
// and after each record leaves.
localparam int RecordsWait = 200;

task automatic read_ro_now(output int records, output int slots);
  logic [31:0] value;
  bit keep;
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  host.read(RegRoStatus, value);
  u_axil.random_delays = keep;
  records = value[4:0];
  slots   = value[14:8];
endtask

task automatic expect_ro(int records, int slots, string when);
  int seen_records, seen_slots;
  read_ro_now(seen_records, seen_slots);
  if (seen_records != records || seen_slots != slots)
    tb_error($sformatf("RO_STATUS %0d records, %0d slots %s, expected %0d and %0d", seen_records,
                       seen_slots, when, records, slots));
endtask

// Lets exactly one record leave; at most the first beat of the next goes with it.
task automatic send_record();
  int seen;
  seen = u_records.records_seen;
  drive_ready(1);
  for (int n = 0; n < 2000 && u_records.records_seen == seen; n++) @(posedge clk);
  drive_ready(0);
  if (u_records.records_seen == seen) tb_error("a queued record was not sent with TREADY high");
endtask

// Distinct crossings of the windows around event n - 1 and event n.
function automatic int pair_slots(int old_window, int new_window);
  int overlap;
  overlap = ((-1 + old_window < new_window) ? -1 + old_window : new_window) -
      ((-1 - old_window > -new_window) ? -1 - old_window : -new_window) + 1;
  return 2 * old_window + 1 + 2 * new_window + 1 - ((overlap > 0) ? overlap : 0);
endfunction

task automatic scenario_ro_window_boundary();
  int old_window, new_window, records, slots, between, boundaries;
  if (!$value$plusargs("boundaries=%d", boundaries)) boundaries = 22;
  image_clear();
  all_links(1);
  image_wire_term(0, PgenInput);
  image_wire_term(1, PgenInput + 1);
  image_item(0, 0, 0, 8'h01);
  image_item(1, 1, 0, 8'h02);
  part_ctrl[0]   = 1;
  pgen_period[0] = ORBIT;
  pgen_start[0]  = ORBIT - 1;
  pgen_period[1] = ORBIT;
  pgen_start[1]  = 0;
  ports_round_robin();
  ro_ctrl_image = 2 | 32'h10;
  drive_ready(0);
  bring_up_preloaded();
  load_readout(GrpAll);
  wait_crossing(RecordsWait);
  expect_ro(1, 5, "with the first record of window 2 queued");
  send_record();
  expect_ro(0, 0, "with the queue empty");

  between = 0;
  new_window = 2;
  for (int b = 0; b < boundaries; b++) begin
    old_window = new_window;
    new_window = (old_window == 2) ? 0 : 2;
    ro_ctrl_image = new_window | 32'h10;
    host.write(RegRoCtrl, ro_ctrl_image);
    swap(GrpRegs);

    // the record of crossing ORBIT - 1 is queued in crossing 2, that of crossing 0 in crossing 3
    wait_crossing(2, 4);
    read_ro_now(records, slots);
    if (records == 1) begin
      between++;
      if (slots != 2 * old_window + 1)
        tb_error($sformatf("RO_STATUS %0d slots with the window-%0d record queued", slots,
                           old_window));
    end
    wait_crossing(8);
    expect_ro(2, pair_slots(old_window, new_window),
              $sformatf("with records of windows %0d and %0d queued", old_window, new_window));
    wait_crossing(RecordsWait);
    send_record();
    expect_ro(1, 2 * new_window + 1, $sformatf("after the window-%0d record left", old_window));
    send_record();
    expect_ro(0, 0, "with the queue empty");
  end
  $display("ro-window-boundary: %0d boundaries, %0d reads between the two queueings", boundaries,
           between);
endtask
`GCTP_SCENARIO(ro_window_boundary)
