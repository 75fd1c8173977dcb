// Stand-alone cases that the other scenarios leave out: upstream L1As inside the local dead-time,
// and busy_out edges that a threshold write or a mode change moves alone.
localparam int ReadyDriven = 4;
localparam int PgenInput = 388;

// UPSTREAM L1AS INSIDE THE LOCAL DEAD-TIME
// The upstream processor sends an L1A on about one crossing in three with no dead-time of its own,
// and the local simple dead-time is 8 crossings, so many upstream L1As fall inside it. They must
// still be taken, and the dead-time must restart from each of them.
task automatic scenario_sa_slave_deadtime();
  int bcr;
  bcr = $urandom_range(ORBIT - 1, 0);
  image_clear();
  all_links(2);
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 80;
  random_image(32, 16);
  sa_fix_image();
  ro_ctrl = 1 | 32'h10;
  part_ctrl[0] = 1;
  part_deadtime[0] = 8;
  sa_bring_up_preloaded();
  sa_start_beam();
  slave_setup(bcr, $urandom_range(12, 1), $urandom_range(12, 1), $urandom_range(9, 0), 20000, 0);
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 6));
  wait_upstream_lock();
  sa_first_load();
  sa_clear_flags();
  wait_cycles(15000);
  sa_status_checks();
  upstream_report();
  u_upstream.l1a_rate  = 0;
  u_records.ready_mode = ReadyHigh;
  wait_cycles(4000);
endtask
`GCTP_SCENARIO(sa_slave_deadtime)

// BUSY_OUT EDGES OF ONE CAUSE
// No veto source is enabled and nothing sets one, so only the threshold and the slave lock move
// busy_out. A record stays queued with TREADY low while SA_BUSY_THRESH is written back and forth,
// then the mode changes to slave with no upstream processor, so the lock is never held, and back.
task automatic threshold_toggles(int count);
  for (int n = 0; n < count; n++) begin
    wait_cycles($urandom_range(400, 60));
    host.write(RegSaBusyThresh, (n % 2 == 0) ? 32'd16 : 32'd80 << 8);
    wait_cycles($urandom_range(400, 60));
    host.write(RegSaBusyThresh, 0);
  end
endtask

task automatic scenario_sa_busy_out_edges();
  logic [31:0] value;
  image_clear();
  all_links(0);
  image_wire_term(0, PgenInput);
  image_item(0, 0, 0, 8'h01);
  pgen_period[0] = ORBIT;
  pgen_start[0] = 500;
  ro_ctrl = 0 | 32'h10;
  part_ctrl[0] = 0;
  sa_bring_up_preloaded();
  sa_start_beam();
  host.write(RegSaBusyThresh, 0);
  u_records.ready_drive = 0;
  u_records.ready_mode  = ReadyDriven;
  sa_first_load();

  // one record queued, the thresholds written around it
  wait_crossing(520);
  host.read(RegRoStatus, value);
  if (value[4:0] != 1) tb_error($sformatf("RO_STATUS 0x%05h, expected one record queued", value));
  threshold_toggles(6);
  u_records.ready_drive = 1;

  // to slave mode and back, each at a boundary
  wait_crossing(1000);
  sa_ctrl = 1;
  load(GrpRegs);
  wait_crossing(1000);
  host.read(RegSaStatus, value);
  sa_ctrl = 0;
  load(GrpRegs);
  wait_crossing(1000);
  sa_status_checks();
endtask
`GCTP_SCENARIO(sa_busy_out_edges)

// A FULL BLOCK-RECORD QUEUE GIVES UP A RECORD AS ONE ARRIVES
// Blocks of one orbit, released every orbit and never read, fill the queue with 16 records. At
// each of ten later boundaries one record is read in a burst of two beats whose second beat is
// presented from 5 cycles before the boundary to 4 after it, one cycle later in each trial, so
// that in one trial the removal and the new record meet. The queue is read empty at the end.
task automatic scenario_sa_mon_record_queue();
  logic [31:0] value;
  image_clear();
  all_links(0);
  u_monitor.background_records = 0;
  sa_bring_up_preloaded();
  sa_start_beam();
  host.write(RegLbCtrl, 1);
  for (int b = 0; b < 17; b++) wait_crossing(100);
  host.read(RegMonStatus, value);
  if (value[5:1] != 16) tb_error($sformatf("MON_STATUS 0x%02h, expected 16 block records", value));
  u_monitor.arvalid_delay_max = 0;
  for (int t = 0; t < 10; t++) begin
    int start;
    start = 31 + t;  // the address edge from the boundary, plus 40
    wait_crossing(ORBIT - 100);
    u_monitor.enabled = 0;
    wait (!u_monitor.read_locked);
    wait_crossing((ORBIT + start / 10 - 4) % ORBIT, start % 10);
    host.read_burst(MonRecords, 1, 4'(t));
    u_monitor.enabled = 1;
    host.read(RegMonStatus, value);
    wait_crossing(100);
  end
  u_monitor.arvalid_delay_max = 3;
  host.write(RegLbCtrl, 0);
  for (int n = 0; n < 17; n++) host.read_burst(MonRecords, 1, 4'hF);
  host.read(RegMonStatus, value);
endtask
`GCTP_SCENARIO(sa_mon_record_queue)

// RECORDS LOST IN SLAVE MODE ALTHOUGH READOUT BUSY IS ENABLED
// The local readout busy does not stop an upstream L1A. With an L1A on every crossing, links of no
// delay and SA_BUSY_THRESH.records at 1, busy_out rises only when the queue is full, and the L1As
// that the upstream processor has already decided find no entry, although partition 0 sets
// readout_busy_en. Three fills with TREADY low, each followed by TREADY high for 800 cycles.
task automatic scenario_sa_slave_busy_drops();
  logic [31:0] value;
  int first, breaks, repeats, flags;
  image_clear();
  all_links(1);
  ro_ctrl = 0 | 32'h10;
  part_ctrl[0] = 1;
  u_records.ready_drive = 0;
  u_records.ready_mode  = ReadyDriven;
  sa_bring_up_preloaded();
  sa_start_beam();
  slave_setup(ORBIT - 30, 0, 0, $urandom_range(9, 0), 65536, 0);
  host.write(RegSaBusyThresh, busy_thresh(1, 0));
  wait_upstream_lock();
  sa_first_load();
  sa_clear_flags();
  first = headers.size();
  flags = 0;
  for (int n = 0; n < 3; n++) begin
    wait_cycles(1500);
    host.read(RegRoStatus, value);
    if (value[4:0] != 16)
      tb_error($sformatf("RO_STATUS 0x%05h after 150 crossings with TREADY low", value));
    host.read(RegSaStatus, value);
    host.read(RegStatus, value);
    if (value[7]) flags++;
    host.write(RegStatus, 32'h80);
    u_records.ready_drive = 1;
    wait_cycles(800);
    u_records.ready_drive = 0;
  end

  // the upstream stops and the queue runs dry
  u_upstream.l1a_rate  = 0;
  u_records.ready_mode = ReadyHigh;
  wait_cycles(3000);
  host.read(RegStatus, value);
  breaks = l1id_breaks(first, repeats);
  upstream_report();
  $display("testbench: %0d records, %0d L1ID breaks, %0d repeats, overflow flag in %0d of 3 fills",
           headers.size() - first, breaks, repeats, flags);
  if (repeats != 0) tb_error("a record was repeated");
  if (breaks < 3) tb_error("fewer than one record lost per fill of the queue");
  if (flags != 3) tb_error("STATUS.readout_overflow not set after every fill");
endtask
`GCTP_SCENARIO(sa_slave_busy_drops)

// AN UPSTREAM L1A ON THE CROSSING-LOCK EVENT
// With SA_UPSTREAM at 0 the BCR word of the crossing-lock event both locks the slave interface and
// is applied, so the upstream L1As on events 0 and 1 of each orbit are used from the lock on.
// RO_CTRL is a REGS register reset to 0, so block 0, which starts at the crossing lock, makes no
// record even with window 2 in the shadow copy. The first records are those of events 0 and 1 of
// block 1, with window 2 over crossings ORBIT - 2 to 3.
int lock_word_l1a = -1;  // L1A bit of the first timing word with BCR

always @(posedge clk) begin
  if (rst_n !== 1'b1) lock_word_l1a = -1;
  else if (lock_word_l1a < 0 && m_tw_valid === 1'b1 && m_tw_data[11] === 1'b1)
    lock_word_l1a = int'(m_tw_data[0]);
end

// Gives the upstream processor an L1A on its events numbered 0 and 1 of every orbit.
task automatic upstream_l1a_on_first_two();
  forever begin
    longint m, decision;
    m = (ORBIT - u_upstream.first_number % ORBIT) % ORBIT;
    decision = u_upstream.origin + 19 - u_upstream.link_busy + 10 * m;
    while (decision - 4 <= cycle) decision += 10 * ORBIT;
    do @(posedge clk); while (cycle < decision - 4);
    u_upstream.l1a_rate = 65536;
    do @(posedge clk); while (cycle < decision + 14);
    u_upstream.l1a_rate = 0;
  end
endtask

task automatic scenario_sa_slave_lock_l1a();
  logic [31:0] value;
  image_clear();
  all_links(1);
  ro_ctrl = 2 | 32'h10;
  part_ctrl[0] = 0;
  u_records.ready_drive = 0;
  u_records.ready_mode  = ReadyDriven;
  sa_bring_up_preloaded();
  sa_start_beam();
  u_upstream.obey_busy = 0;
  slave_setup(0, 7, 5, $urandom_range(9, 0), 0, 0);
  host.write(RegRoCtrl, ro_ctrl);
  fork
    upstream_l1a_on_first_two();
  join_none
  wait_upstream_lock();
  host.read(RegRoStatus, value);
  if (value[14:0] != 0) tb_error($sformatf("RO_STATUS 0x%05h in block 0", value));
  host.read(RegSaUpDropped, value);
  if (lock_word_l1a != 1)
    tb_error($sformatf("the first timing word with BCR has L1A %0d, expected 1", lock_word_l1a));

  // window 2 from block 1 on
  sa_first_load();
  wait_crossing(10);
  host.read(RegRoStatus, value);
  if (value[4:0] != 2 || value[14:8] != 6)
    tb_error($sformatf("RO_STATUS 0x%05h, expected 2 records over 6 slots", value));
  u_records.ready_mode = ReadyHigh;
  wait_cycles(1000);
  if (headers.size() != 2) begin
    tb_error($sformatf("%0d records sent, expected those of events 0 and 1 of block 1",
                       headers.size()));
  end else begin
    for (int n = 0; n < 2; n++)
      if (headers[n][43:32] != n || headers[n][51:50] != 2 || headers[n][95:64] != 1)
        tb_error($sformatf("header %032h, expected crossing %0d, window 2, block 1", headers[n],
                           n));
  end
endtask
`GCTP_SCENARIO(sa_slave_lock_l1a)
