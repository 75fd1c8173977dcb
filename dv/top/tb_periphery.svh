// Readout, calibration and monitor scenarios.
localparam logic [19:0] RegRoCtrl = 20'h00880;
localparam logic [19:0] RegRoStatus = 20'h00884;
localparam logic [19:0] RegFreqGate = 20'h00900;
localparam logic [19:0] RegFreqCount = 20'h00904;
localparam logic [19:0] RegBusyMonCtrl = 20'h0090C;
localparam logic [19:0] RegBusyFraction = 20'h00980;
localparam int ReadyRandom = 0;
localparam int ReadyLongLow = 1;
localparam int ReadyHigh = 2;
localparam int PgenInput = 388;
localparam int CalInput = 390;

int unsigned ro_ctrl_image;

// SCHEDULE OF THE PHASE LOCK, GATES AND INTERVALS
// Tracked from the ports by the rules of the specification, so that the scenario can place its
// monitor writes well inside a gate or an interval.
longint lock_edge = -1;
longint crossing_lock_edge = -1;
longint gate_start = -1;
longint gate_end = -1;
longint interval_start = -1;
longint interval_end = -1;
int unsigned freq_gate_now = 4096;
int unsigned gate_last = 4096;  // length of the gate that ended last
int unsigned busy_k_now = 12;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    lock_edge = -1;
    crossing_lock_edge = -1;
    gate_start = -1;
    gate_end = -1;
    interval_start = -1;
    interval_end = -1;
    freq_gate_now = 4096;
    gate_last = 4096;
    busy_k_now = 12;
  end else begin
    if (lock_edge < 0 && bc_strobe === 1'b1) lock_edge = cycle;
    else if (lock_edge >= 0 && crossing_lock_edge < 0 && (cycle - lock_edge) % 10 == 0 &&
             orbit_pulse === 1'b1)
      crossing_lock_edge = cycle;
    if (lock_edge >= 0 && (gate_end < 0 || cycle == gate_end)) begin
      if (gate_end >= 0) gate_last = int'((gate_end - gate_start) / 10);
      gate_start = cycle;
      gate_end   = cycle + 10 * ((freq_gate_now == 0) ? 1 : freq_gate_now);
    end
    if (crossing_lock_edge >= 0 && (interval_end < 0 || cycle == interval_end)) begin
      interval_start = cycle;
      interval_end   = cycle + 10 * (longint'(1) << busy_k_now);
    end
  end
end

// READOUT TARGET COUNTING
// Words of partition 0 on port 0 whose event crossing number is a multiple of the period.
bit target_counting;
int target_period = 4;
int target_expected;
int target_seen;

always @(posedge clk) begin
  if (target_counting && rst_n === 1'b1 && m_tw_valid === 1'b1) begin
    int number;
    number = (u_beam.aligned() - 8 + ORBIT) % ORBIT;
    if (number % target_period == 0) begin
      target_expected++;
      if (m_tw_data[0] === 1'b1) target_seen++;
    end else if (m_tw_data[0] === 1'b1) begin
      tb_error($sformatf("L1A on port 0 for crossing %0d outside the generator pattern", number));
    end
  end
end

// HELPERS
// The clock edges from the second one after the change on are spaced evenly, so their time and
// spacing are logged for the model as MARK <cycle> clock <time ps> <half period ps>.
task automatic set_core_clock(realtime half);
  longint first, anchor, second;
  @(posedge clk);
  clk_half_period = half;
  @(posedge clk);
  @(posedge clk);
  anchor = cycle;
  first  = longint'($realtime * 1000.0);
  @(posedge clk);
  second = longint'($realtime * 1000.0);
  $fdisplay(stim_fd, "MARK %0d clock %0d %0d", anchor, first, (second - first) / 2);
endtask

// Issues a register write with no random delays so that it lands where the caller put it.
task automatic write_now(logic [19:0] addr, logic [31:0] data);
  bit keep;
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  host.write(addr, data);
  u_axil.random_delays = keep;
endtask

// Waits until the current frequency gate has run `elapsed` cycles and has `remaining` left.
task automatic wait_inside_gate(int elapsed = 100, int remaining = 150);
  do
    @(posedge clk);
  while (!(gate_start >= 0 && cycle - gate_start >= elapsed && gate_end - cycle >= remaining));
endtask

task automatic wait_inside_interval(int elapsed = 100, int remaining = 150);
  do
    @(posedge clk);
  while (!(interval_start >= 0 && cycle - interval_start >= elapsed &&
           interval_end - cycle >= remaining));
endtask

task automatic set_freq_gate(int unsigned value);
  wait_inside_gate();
  write_now(RegFreqGate, value);
  freq_gate_now = value & 24'hFFFFFF;
endtask

task automatic set_busy_k(int unsigned value);
  wait_inside_interval();
  write_now(RegBusyMonCtrl, value);
  busy_k_now = value & 31;
endtask

// Waits until `count` more gate ends have passed, by a margin the read needs.
task automatic wait_gate_ends(int count);
  repeat (count) begin
    longint ending;
    wait (gate_end >= 0);
    ending = gate_end;
    do @(posedge clk); while (cycle < ending + 40);
  end
endtask

task automatic wait_interval_ends(int count);
  repeat (count) begin
    longint ending;
    wait (interval_end >= 0);
    ending = interval_end;
    do @(posedge clk); while (cycle < ending + 50);
  end
endtask

// Reads the meter and checks the count against the clock periods of the testbench.
task automatic check_frequency(string what);
  logic [31:0] status, count;
  real edges, bunch_mhz;
  int gate, low, high;
  gate  = gate_last;
  edges = 2.0 * gate * clk_half_period / 1.0ns;
  low   = $rtoi($floor(edges)) - 1;
  high  = $rtoi($ceil(edges)) + 1;
  host.read(RegFreqStatus, status);
  host.read(RegFreqCount, count);
  bunch_mhz = 1000.0 / (20.0 * clk_half_period / 1.0ns);
  $display("frequency meter, %s: bunch clock %.4f MHz, gate %0d, expected %.2f counts, read %0d",
           what, bunch_mhz, gate, edges, count);
  if (count != 0) $display("  measured bunch clock %.4f MHz", 100.0 * gate / count);
  if (status[0] !== 1'b1) tb_error($sformatf("FREQ_STATUS.valid is 0 (%s)", what));
  if (count < low || count > high)
    tb_error($sformatf("FREQ_COUNT %0d, expected %0d to %0d (%s)", count, low, high, what));
endtask

task automatic read_ro_status(int times = 1);
  logic [31:0] value;
  repeat (times) begin
    host.read(RegRoStatus, value);
    if (value[4:0] > 16 || value[14:8] > 80)
      tb_error($sformatf("RO_STATUS 0x%05h out of range", value));
  end
endtask

// Writes the groups in `written` at full rate and swaps every group in `groups`. After a core
// reset the shadow banks still hold the tables of the last load, so only the registers, items
// and prescales need writing again.
task automatic quick_load(int groups, int written = GrpAll);
  if (tables_preloaded) begin
    load_preloaded(groups);
    return;
  end
  written &= groups;
  push_groups(written & ~GrpItem);
  if (written & GrpItem) push_used_items();
  issue(0, 1);
  swap(groups);
  writes_issued.delete();
endtask

task automatic load_readout(int groups, int written = GrpAll);
  push(RegRoCtrl, ro_ctrl_image);
  quick_load(groups | GrpRegs, written | GrpRegs);
endtask

// Stops every L1A with the on-demand busy and lets the queue run dry with TREADY high.
task automatic drain_records(int cycles = 4000);
  for (int q = 0; q < PARTS; q++) write_timed(RegPartOndemand + 20'h40 * q, 1);
  u_records.ready_mode = ReadyHigh;
  wait_cycles(cycles);
  read_ro_status();
endtask

// READOUT SCENARIOS
// One item per partition on a random input bit, about one crossing in 32 each.
task automatic readout_menu();
  for (int q = 0; q < PARTS; q++) begin
    image_wire_term(q, 32 * q + 3);
    image_item(q * 64, q, q, 1 << q);
    image_wire_term(8 + q, 32 * q + 17);
    image_item(q * 64 + 9, 8 + q, q, 8'h80, 512);
  end
  ports_round_robin();
endtask

task automatic scenario_readout_backpressure();
  logic [31:0] value;
  image_clear();
  all_links(5);
  readout_menu();
  for (int q = 0; q < 3; q++) part_ctrl[q] = 1;  // partition 3 has no readout busy
  ro_ctrl_image = 1 | 32'hF0;
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 75;
  bring_up_preloaded();
  load_readout(GrpAll);

  // random TREADY
  for (int n = 0; n < 8; n++) begin
    wait_cycles($urandom_range(3000, 500));
    read_ro_status();
    if (n % 4 == 3) host.read(RegStatus, value);
  end

  // long stretches of TREADY low
  u_records.ready_mode = ReadyLongLow;
  for (int n = 0; n < 12; n++) begin
    wait_cycles($urandom_range(4000, 300));
    read_ro_status(2);
    host.read(RegStatus, value);
    if (n % 4 == 3) begin
      host.write(RegStatus, 32'h80);
      host.read(RegStatus, value);
    end
  end

  // a wider window from the next block
  ro_ctrl_image = 2 | 32'hF0;
  load_readout(0);
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 40;
  for (int n = 0; n < 6; n++) begin
    wait_cycles($urandom_range(3000, 500));
    read_ro_status();
    host.read(RegStatus, value);
  end
  drain_records();
  host.read(RegStatus, value);
endtask
`GCTP_SCENARIO(readout_backpressure)

// Four partitions fire on one crossing, every third crossing, with overlapping windows.
task automatic scenario_readout_overlap();
  image_clear();
  all_links(3);
  for (int q = 0; q < PARTS; q++) begin
    image_wire_term(q, PgenInput);
    image_item(q * 64, q, q, 1 << q);
    image_wire_term(8 + q, 32 * q);
    image_item(q * 64 + 1, 8 + q, q, 8'h40, 256 * 3);
    part_ctrl[q] = 1;
  end
  pgen_period[0] = 3;
  pgen_start[0]  = 0;
  ports_round_robin();
  ro_ctrl_image = 2 | 32'hF0;
  u_records.ready_mode = ReadyHigh;
  bring_up_preloaded();
  load_readout(GrpAll);
  for (int n = 0; n < 10; n++) begin
    wait_cycles($urandom_range(3000, 200));
    read_ro_status();
  end

  // two partitions every seventh crossing, random TREADY
  pgen_period[0] = 7;
  ro_ctrl_image  = 2 | 32'h50;
  load_readout(0);
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 90;
  for (int n = 0; n < 10; n++) begin
    wait_cycles($urandom_range(3000, 200));
    read_ro_status();
  end
  drain_records();
endtask
`GCTP_SCENARIO(readout_overlap)

// L1As just before and just after each boundary, with the window changed at the boundary.
task automatic scenario_readout_window_change();
  int windows[4] = '{0, 1, 3, 2};
  image_clear();
  all_links(0);
  image_wire_term(0, PgenInput);
  image_wire_term(1, PgenInput + 1);
  image_item(0, 0, 0, 8'h01);
  image_item(64, 1, 1, 8'h02);
  image_item(128, 0, 2, 8'h04);
  for (int q = 0; q < 3; q++) part_ctrl[q] = 1;
  pgen_period[0] = 50;
  pgen_start[0]  = ORBIT - 2;
  pgen_period[1] = 50;
  pgen_start[1]  = 1;
  ports_round_robin();
  ro_ctrl_image = 2 | 32'h70;
  u_records.ready_mode = ReadyHigh;
  bring_up_preloaded();
  load_readout(GrpAll);
  for (int n = 0; n < 4; n++) begin
    wait_crossing(200);
    read_ro_status();
    ro_ctrl_image = windows[n] | ((n == 2) ? 32'h20 : 32'h70);
    if (n == 3) u_records.ready_mode = ReadyRandom;
    load_readout(0);
  end
  wait_crossing(200);
  drain_records();
endtask
`GCTP_SCENARIO(readout_window_change)

// A core reset lands in the middle of a record, and later on a full queue.
task automatic scenario_readout_core_reset();
  int waited;
  image_clear();
  all_links(5);
  readout_menu();
  for (int q = 0; q < PARTS; q++) part_ctrl[q] = 1;
  ro_ctrl_image = 1 | 32'hF0;
  u_records.ready_mode = ReadyRandom;
  bring_up_preloaded();
  load_readout(GrpAll);
  wait_cycles(8000);
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(u_records.beat_in_record inside {[5 : 60]}) && waited < 20000);
  core_reset($urandom_range(30, 2));
  read_ro_status();

  // After the reset the registers, items and prescales must be written again, and the first
  // record is a new L1A. Bank 0 of the RAM tables is active again and still holds the image.
  host.write(RegBcrCtrl, 32'h0001_0000);
  load_readout(GrpAll & ~GrpPreloaded, GrpItem | GrpPrescale);
  u_records.ready_mode = ReadyLongLow;
  wait_cycles(12000);
  read_ro_status(2);
  core_reset($urandom_range(30, 2));
  read_ro_status();
  host.write(RegBcrCtrl, 32'h0001_0000);
  u_records.ready_mode = ReadyRandom;
  load_readout(GrpAll & ~GrpPreloaded, GrpItem | GrpPrescale);
  wait_cycles(8000);
  drain_records();
endtask
`GCTP_SCENARIO(readout_core_reset)

// An L1A every 4 crossings with window 0, then every 16 with window 2, TREADY always high.
task automatic measure_target(int window, int period);
  target_period = period;
  target_expected = 0;
  target_seen = 0;
  wait_crossing(100);
  target_counting = 1;
  wait (target_expected >= 2000);
  target_counting = 0;
  $display(
      "readout-target: window %0d, an L1A every %0d crossings: %0d L1As due, %0d sent, %0d lost to readout busy",
      window, period, target_expected, target_seen, target_expected - target_seen);
  if (target_seen != target_expected)
    tb_error($sformatf("readout target missed with window %0d", window));
endtask

task automatic scenario_readout_target();
  image_clear();
  all_links(0);
  image_wire_term(0, PgenInput);
  image_item(0, 0, 0, 8'h01);
  part_ctrl[0]   = 1;
  pgen_period[0] = 4;
  pgen_start[0]  = 0;
  ports_round_robin();
  ro_ctrl_image = 0 | 32'h10;
  u_records.ready_mode = ReadyHigh;
  bring_up_preloaded();
  load_readout(GrpAll);
  measure_target(0, 4);
  pgen_period[0] = 16;
  ro_ctrl_image  = 2 | 32'h10;
  load_readout(0);
  measure_target(2, 16);
  write_timed(RegPartOndemand, 1);
  wait_cycles(500);
endtask
`GCTP_SCENARIO(readout_target)

// CALIBRATION SCENARIOS
// Each partition has one item on its calibration input.
task automatic calibration_menu();
  for (int q = 0; q < PARTS; q++) begin
    image_wire_term(q, CalInput + q);
    image_item(q * 64, q, q, 1 << q);
  end
  ports_round_robin();
  cal_enable = 32'hFFFF_FFFF;
  cal_turn   = 1;
endtask

task automatic scenario_cal_partitions();
  int requesters[4] = '{3, 20, 6, 3};
  logic [2:0] kinds[4] = '{3'd5, 3'd2, 3'd7, 3'd1};
  bit on[4];
  image_clear();
  all_links(0);
  calibration_menu();
  set_port_partition(3, 0);
  set_port_partition(20, 1);
  cal_ctrl = 2 | 1 << 8;
  for (int n = 0; n < ORBIT; n++) bg_map[n][2] = (n % 37) == 5;
  bring_up_preloaded();
  quick_load(GrpAll);

  // Requesters 3 and 20 raise and drop requests; requester 6 of partition 2 now and then.
  for (int n = 0; n < 160; n++) begin
    int pick;
    pick = $urandom_range(2, 0);
    if (pick == 2 && $urandom_range(3, 0) != 0) pick = $urandom_range(1, 0);
    on[pick] = !on[pick];
    if (on[pick] && pick == 0)
      u_sources.set_request_skewed(requesters[pick], kinds[$urandom_range(1, 0)*3]);
    else u_sources.set_request(requesters[pick], on[pick] ? kinds[pick] : 3'd0);
    wait_cycles($urandom_range(400, 20));
  end
  u_sources.set_cal('0);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(cal_partitions)

// One requester holds its request through many calibration crossings.
task automatic scenario_cal_held();
  image_clear();
  all_links(0);
  calibration_menu();
  cal_ctrl   = 1 | 1 << 8;
  cal_enable = 32'hFFFF_EFFF;  // requester 12 is not enabled
  for (int n = 0; n < ORBIT; n++) bg_map[n][1] = (n >= 1000 && n < 1030) || (n >= 2500 && n < 2530);
  bring_up_preloaded();
  quick_load(GrpAll);

  wait_crossing(900);
  u_sources.set_request_skewed(7, 3'd5);
  wait_cycles(20);
  u_sources.set_request(12, 3'd4);
  wait_crossing(2600);

  // A single zero sample does not release the requester.
  u_sources.set_request(7, 3'd0);
  wait_cycles(6);
  u_sources.set_request(7, 3'd5);
  wait_crossing(1100);

  // Two zero samples release it; a change of type without them does not.
  u_sources.set_request(7, 3'd0);
  wait_cycles(40);
  u_sources.set_request(7, 3'd3);
  wait_crossing(1100);
  u_sources.set_request(7, 3'd6);
  wait_crossing(2600);

  // Requester 12 kept its history and is granted once enabled.
  cal_enable = 32'hFFFF_FFFF;
  load(GrpRegs);
  wait_crossing(1100);
  wait_crossing(2600);
  u_sources.set_cal('0);
  wait_crossing(100);
endtask
`GCTP_SCENARIO(cal_held)

// All 32 requesters at once, then turns and enables.
task automatic request_all(int shift);
  logic [95:0] value;
  for (int r = 0; r < TW_PORTS; r++) value[3*r+:3] = 3'((r + shift) % 7 + 1);
  u_sources.set_cal(value);
endtask

task automatic scenario_cal_round_robin();
  image_clear();
  all_links(0);
  calibration_menu();
  cal_ctrl = 4 | 1 << 8;
  cal_turn = 2 | 1 << 16;
  for (int n = 0; n < ORBIT; n++) bg_map[n][4] = (n >= 100 && n < 200) || (n >= 1800 && n < 1900);
  bring_up_preloaded();
  quick_load(GrpAll);

  // modulus 2, turn 1: two full rounds in the orbit of the turn, no grant in the other
  for (int o = 0; o < 2; o++) begin
    wait_crossing(50);
    request_all(o);
    wait_crossing(1000);
    u_sources.set_cal('0);
    wait_cycles(50);
    request_all(o + 2);
    wait_crossing(2000);
    u_sources.set_cal('0);
  end

  // a turn at or above the modulus never matches
  cal_turn = 2 | 5 << 16;
  load(GrpRegs);
  wait_crossing(50);
  request_all(1);
  wait_crossing(2000);
  u_sources.set_cal('0);

  // the arbiter disabled
  cal_turn = 1;
  cal_ctrl = 4;
  load(GrpRegs);
  wait_crossing(50);
  request_all(2);
  wait_crossing(2000);
  u_sources.set_cal('0);

  // only the odd requesters enabled, with the pointer part way round
  cal_ctrl   = 4 | 1 << 8;
  cal_enable = 32'hAAAA_AAAA;
  load(GrpRegs);
  wait_crossing(50);
  u_sources.set_request(9, 3'd3);
  wait_crossing(150);
  request_all(4);
  wait_crossing(2000);
  u_sources.set_cal('0);
  wait_crossing(100);
endtask
`GCTP_SCENARIO(cal_round_robin)

// A re-lock at crossing 1850 of the calibration range, twice, so that the orbit before it is once
// a calibration turn and once not. Requester 9 is valid for the first time on the event of the
// re-lock crossing, which takes the flywheel's crossing number and orbit count.
task automatic scenario_cal_relock();
  image_clear();
  all_links(0);
  calibration_menu();
  cal_ctrl = 4 | 1 << 8;
  cal_turn = 2 | 1 << 16;
  for (int n = 0; n < ORBIT; n++) bg_map[n][4] = n >= 1800 && n < 1900;
  bring_up_preloaded();
  quick_load(GrpAll);
  host.write(RegTimCtrl, 1);
  for (int n = 0; n < 2; n++) begin
    wait_crossing(1847);
    u_sources.set_request(9, 3'(5 + n));
    u_beam.pulse_at = (u_beam.pulse_at + 1850) % ORBIT;
    wait_crossing(60);
    u_sources.set_cal('0);
  end
  wait_crossing(100);
endtask
`GCTP_SCENARIO(cal_relock)

// MONITOR SCENARIOS
task automatic scenario_mon_freq();
  logic [31:0] value, count_before;

  // The reference reset ends with the core reset, next to the start of the first gate, so the
  // first gate may count as overlapping it. The reset length of 4,096 crossings is measured in the
  // first gate after the later core reset.
  set_core_clock(1.248ns);
  bring_up();
  set_freq_gate(1000);
  wait_gate_ends(2);
  check_frequency("nominal");

  // off nominal, both ways
  set_core_clock(1.2ns);
  set_freq_gate(1001);
  wait_gate_ends(2);
  check_frequency("fast");
  set_freq_gate(1499);
  set_core_clock(1.31ns);
  wait_gate_ends(2);
  check_frequency("slow");

  // a reference reset alone in the middle of a gate
  wait_inside_gate(2000, 3000);
  host.read(RegFreqCount, count_before);
  ref_reset($urandom_range(12, 2));
  host.read(RegFreqStatus, value);
  if (value[0] !== 1'b0) tb_error("FREQ_STATUS.valid is 1 right after a reference reset");
  host.read(RegFreqCount, value);
  if (value !== count_before) tb_error("FREQ_COUNT changed at a reference reset");
  wait_gate_ends(1);
  host.read(RegFreqStatus, value);
  if (value[0] !== 1'b0) tb_error("FREQ_STATUS.valid is 1 after the gate that saw the reset");
  host.read(RegFreqCount, value);
  if (value !== count_before) tb_error("a gate that saw a reference reset changed FREQ_COUNT");
  wait_gate_ends(1);
  check_frequency("first gate after a reference reset");

  // a core reset alone in the middle of a gate
  set_core_clock(1.248ns);
  wait_inside_gate(3000, 3000);
  core_reset($urandom_range(30, 2));
  host.read(RegFreqCount, value);
  if (value !== 0) tb_error("FREQ_COUNT is not zero after a core reset");
  host.read(RegFreqStatus, value);
  if (value[0] !== 1'b0) tb_error("FREQ_STATUS.valid is 1 after a core reset");
  wait_inside_gate(100, 200);
  host.read(RegFreqStatus, value);
  if (value[0] !== 1'b0) tb_error("FREQ_STATUS.valid is 1 in the first gate after a core reset");
  set_freq_gate(800);
  wait_gate_ends(1);
  check_frequency("reset gate, after a core reset");
  wait_gate_ends(1);
  check_frequency("after a core reset");

  // a gate of 0 acts as 1; the core reset that follows would clear it anyway
  set_freq_gate(0);
  wait_gate_ends(3);
  for (int n = 0; n < 4; n++) begin
    check_frequency("gate of 0");
    wait_cycles($urandom_range(40, 3));
  end
endtask
`GCTP_SCENARIO(mon_freq)

// k < 0 leaves the values to the model; zero expects every port to read 0.
task automatic read_busy_fractions(int count, int k, bit zero = 0);
  for (int n = 0; n < count; n++) begin
    logic [31:0] value;
    int r;
    r = (n % 4 == 0) ? 24 + $urandom_range(7, 0) : $urandom_range(23, 0);
    host.read(RegBusyFraction + 4 * r, value);
    if (zero && value != 0)
      tb_error($sformatf("BUSY_FRACTION[%0d] is %0d before the first interval ended", r, value));
    if (!zero && k >= 0 && r >= 28 && value != (32'd1 << k))
      tb_error(
          $sformatf(
          "BUSY_FRACTION[%0d] is %0d with the input always busy, expected %0d", r, value, 32'd1 << k
          ));
    if (!zero && k >= 0 && r >= 24 && r < 28 && value != 0)
      tb_error($sformatf("BUSY_FRACTION[%0d] is %0d with the input never busy", r, value));
    wait_cycles($urandom_range(400, 5));
  end
endtask

task automatic scenario_mon_busy();
  bring_up();
  u_sources.set_busy(32'hF000_0000);
  wait_cycles(5);
  u_sources.busy_random_mask = 32'h00FF_FFFF;
  u_sources.busy_rate = 8000;

  // the first interval of 4,096 crossings, then 64
  read_busy_fractions(4, -1, 1);
  set_busy_k(6);
  wait_interval_ends(2);
  read_busy_fractions(20, 6);
  set_busy_k(10);
  wait_interval_ends(2);
  read_busy_fractions(10, 10);

  // a re-lock does not restart the intervals
  set_busy_k(8);
  wait_interval_ends(2);
  host.write(RegTimCtrl, 1);
  u_beam.pulse_at = 1000;
  read_busy_fractions(25, -1);
  wait_orbits(1);
  read_busy_fractions(10, 8);

  // a core reset in the middle of an interval; the values read zero until the next one ends
  set_busy_k(9);
  wait_interval_ends(1);
  wait_inside_interval(1000, 1000);
  core_reset($urandom_range(30, 2));
  read_busy_fractions(6, -1, 1);

  // intervals of one crossing, set inside the first interval after the reset
  set_busy_k(0);
  wait_interval_ends(3);
  read_busy_fractions(10, 0);
endtask
`GCTP_SCENARIO(mon_busy)
