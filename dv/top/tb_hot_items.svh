// HOT-ITEM RULE
// The hot build runs the central core at the layout size and registers these scenarios alone.
// The full-size central build registers them with the others, and the layout-size builds not.
`ifdef GCTP_HOT_BUILD
`ifdef GCTP_SCENARIO_SET
`define GCTP_HOT_SCENARIO(NAME) `ifdef GCTP_SCENARIO_``NAME `GCTP_SCENARIO_CLASS(NAME) `endif
`else
`define GCTP_HOT_SCENARIO(NAME) `GCTP_SCENARIO_CLASS(NAME)
`endif
`else
`define GCTP_HOT_SCENARIO(NAME) `GCTP_SCENARIO(NAME)
`endif

localparam logic [19:0] RegHotCtrl = 20'h00D00;
localparam logic [19:0] RegHotFlag = 20'h00D80;
localparam logic [19:0] RegHotMask = 20'h00E00;
localparam logic [19:0] TabHotThresh = 20'h37000;
localparam logic [23:0] MonHotMask = 24'h030000;
localparam int HotFlagWords = (ITEMS + 31) / 32;
localparam int HotMaskBeats = (ITEMS + 63) / 64;
localparam int HotStatus = 1 << 10;

`ifndef GCTP_STANDALONE
localparam int HotLanes = ITEMS / 8;

// Empty crossings of the main scenarios: 40 crossings in group 1 alone, the others in group 0
localparam int HotEmptyFirst = ORBIT / 2;
localparam int HotEmptyLast = ORBIT / 2 + 39;

// Item roles
localparam int HotNoisy = 5;
localparam int HotQuiet = 6;
localparam int HotBelow = 7;
localparam int HotSmall = 8;
localparam int HotOff = 9;
localparam int HotHuge = 10;
localparam int HotRandom = 11;

function automatic int unsigned hot_ctrl(bit enable, int group, int shift, int window);
  return enable | group << 4 | shift << 8 | window << 12;
endfunction

// Inputs 0 to 31 are set on every crossing and periodic generator 0 fires every seventh
// crossing. Term 0 reads input 0 and term 1 the generator. The scenarios give their items
// partitions of their own where they can, so that the raised TAPs show as L1As.
task automatic hot_image(int empty_first, int empty_last);
  image_clear();
  for (int n = 0; n < ORBIT; n++)
    bg_map[n] = (n >= empty_first && n <= empty_last) ? 16'h0002 : 16'h0001;
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  image_wire_term(1, 388);
  pgen_period[0] = 7;
  pgen_start[0]  = 0;
  ports_round_robin();
  u_monitor.background_records = 0;
endtask

task automatic hot_thresholds(int items[], int values[]);
  foreach (items[n]) host.write(TabHotThresh + 4 * items[n], values[n]);
endtask

task automatic hot_flag_reads();
  logic [31:0] value;
  for (int w = 0; w < HotFlagWords; w++) host.read(RegHotFlag + 4 * w, value);
endtask

task automatic hot_reads();
  logic [31:0] value;
  hot_flag_reads();
  for (int w = 0; w < HotFlagWords; w++) host.read(RegHotMask + 4 * w, value);
  host.read(RegStatus, value);
endtask

task automatic hot_clear_flags(logic [31:0] bits);
  for (int w = 0; w < HotFlagWords; w++) host.write(RegHotFlag + 4 * w, bits);
endtask

// Requests a boundary, waits for its first crossing and reads HOT_MASK and HOT_FLAG back to back
// while the mask switches and a new menu clears the flags (phase 0 of crossing 2).
task automatic hot_close();
  logic [31:0] value;
  bit keep;
  host.write(RegLbCmd, 1);
  wait_crossing(ORBIT - 3);
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  wait_crossing(0);
  repeat (5) begin
    host.read(RegHotMask, value);
    host.read(RegHotFlag, value);
  end
  u_axil.random_delays = keep;
endtask

// The raised mask of the closed set, its block record and the closed counters.
task automatic hot_read_closed();
  wait_closed_ready();
  host.read_burst(MonHotMask, HotMaskBeats - 1, 4'h3);
  host.read_burst(MonRecords, 1, 4'h4);
  read_closed_counters();
endtask

// Reads HOT_FLAG back to back around phase 0 of crossing 2, where a window's commit lands.
task automatic hot_reads_around_commit();
  bit keep;
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  wait_crossing(1, 0);
  repeat (6) hot_flag_reads();
  u_axil.random_delays = keep;
endtask

// A noisy item trips and is raised from the block after its commit, a quiet one and one whose
// threshold is one above its count are not, items with Q = 0, Q < 256, Q past the largest raised
// prescale and a random-mode item are raised too, and a W1C clear drops the raise at the next
// boundary.
task automatic scenario_hot_trip();
  logic [31:0] value;
  bring_up();
  hot_image(HotEmptyFirst, HotEmptyLast);
  image_item(HotNoisy, 0, 1, 8'h01, 256, 1);
  image_item(HotQuiet, 1, 2, 8'h02, 256, 1);
  image_item(HotBelow, 0, 3, 8'h04, 100, 1);
  image_item(HotSmall, 0, 0, 8'h08, 100, 1);
  image_item(HotOff, 0, 0, 8'h10, 0, 1);
  image_item(HotHuge, 0, 0, 8'h20, 32'h2000_0000, 1);
  image_item(HotRandom, 0, 0, 8'h40, 512, 0);
  host.write(RegIrqMask, HotStatus);
  host.write(RegHotCtrl, hot_ctrl(1, 1, 3, 0));
  hot_thresholds('{HotNoisy, HotQuiet, HotBelow, HotSmall, HotOff, HotHuge, HotRandom},
                 '{40, 40, 41, 1, 1, 1, 1});
  host.read(RegHotCtrl, value);
  host.read(TabHotThresh + 4 * HotBelow, value);
  load(GrpAll);

  // window W, the orbit after it, and the commit in crossing 2 of the orbit after that
  wait_crossing(HotEmptyFirst + 20);
  hot_reads();
  wait_crossing(0);
  hot_reads();
  wait_crossing(ORBIT - 20);
  hot_reads_around_commit();
  hot_reads();
  host.write(RegStatus, HotStatus);
  host.read(RegStatus, value);

  // block 2 is raised
  hot_close();
  hot_reads();
  wait_crossing(20);
  hot_reads();

  // the noisy items stop tripping, their flags are cleared after the last commit, and block 3
  // drops their raise
  hot_thresholds('{HotNoisy, HotSmall}, '{0, 0});
  wait_crossing(0);
  wait_crossing(10);
  hot_clear_flags(1 << HotNoisy | 1 << HotSmall);
  hot_reads();
  hot_close();
  hot_reads();
  hot_read_closed();
  host.read_burst(MonRecords, 1, 4'h5);
  wait_crossing(ORBIT / 2);
  hot_close();
  hot_reads();
  hot_read_closed();
  host.read_burst(MonRecords, 1, 4'h6);
  host.read_burst(MonRecords, 1, 4'h7);
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(hot_trip)

// A threshold of 65,535 over windows of 2^8 orbits of the layout size, each crossing in the
// empty group: the count of a noisy item stops at 65,535 and trips. The window that holds the
// first swap is not judged, so the first judged window starts at orbit 256.
task automatic scenario_hot_threshold_max();
  logic [31:0] value;
  bring_up();
  hot_image(0, ORBIT - 1);
  for (int n = 0; n < ORBIT; n++) bg_map[n] = 16'h0003;
  image_item(HotNoisy, 0, 1, 8'h01, 256, 1);
  image_item(HotQuiet, 1, 2, 8'h02, 256, 1);
  pgen_period[0] = 2;
  host.write(RegHotCtrl, hot_ctrl(1, 1, 1, 8));
  hot_thresholds('{HotNoisy, HotQuiet}, '{65535, 65535});
  load(GrpAll);
  do begin
    wait_orbits(16);
    host.read(RegOrbitNumber, value);
  end while (value < 256 + 256 - 16);
  do begin
    wait_crossing(ORBIT - 20);
    host.read(RegOrbitNumber, value);
  end while (value < 256 + 256);
  hot_reads_around_commit();
  hot_reads();
  hot_close();
  hot_reads();
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(hot_threshold_max)

// An early pulse, a missing pulse and a re-lock, each inside a window and inside the orbit after
// the window before it. Windows are one orbit long and the noisy item trips in every one, so the
// flag, cleared after each commit, shows which windows were dropped.
task automatic hot_flag_orbit(bit clear);
  wait_crossing(100);
  hot_flag_reads();
  if (clear) hot_clear_flags(32'hFFFF_FFFF);
endtask

task automatic scenario_hot_orbit_errors();
  bring_up();
  hot_image(HotEmptyFirst, HotEmptyLast);
  image_item(HotNoisy, 0, 1, 8'h01, 256, 1);
  host.write(RegHotCtrl, hot_ctrl(1, 1, 2, 0));
  hot_thresholds('{HotNoisy}, '{40});
  load(GrpAll);

  // an early pulse at crossing 150 of orbit W + 2 drops the windows W + 1 and W + 2
  wait_crossing(0);
  hot_flag_orbit(1);
  u_beam.early_at = 150;
  for (int n = 0; n < 3; n++) hot_flag_orbit(n == 2);

  // a missing pulse at the start of the next orbit drops two windows again
  u_beam.miss_next = 1;
  for (int n = 0; n < 4; n++) hot_flag_orbit(n == 0 || n == 3);

  // the pulse moves to crossing 200, after the empty crossings, and the counter re-locks at once
  host.write(RegTimCtrl, 1);
  wait_crossing(60);
  u_beam.pulse_at = (u_beam.pulse_at + 200) % ORBIT;
  for (int n = 0; n < 4; n++) hot_flag_orbit(n == 0 || n == 3);
  hot_reads();
  wait_orbits(1);

  // The pulse moves by one crossing just after the orbit that follows window W has begun, so
  // that orbit holds one event and W commits in the cycle of its transfer. The flag is cleared in
  // W and the window before W has no candidate, so only W's commit sets it again, and the next
  // block is raised by it.
  wait_crossing(100);
  hot_thresholds('{HotNoisy}, '{0});
  wait_crossing(100);
  hot_thresholds('{HotNoisy}, '{40});
  hot_clear_flags(32'hFFFF_FFFF);
  wait_crossing(0, 5);
  u_beam.pulse_at = (u_beam.pulse_at + 1) % ORBIT;
  wait_crossing(100);
  hot_flag_reads();
  hot_close();
  wait_crossing(20);
  hot_reads();
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(hot_orbit_errors)

// Items in every slot trip on the last event of their window, and a W1C clear of the flags lands
// in the cycle of the commit (BVALID first high in phase 0 of crossing 2): once with the flags 0
// before the commit, once with them set and one of them no longer a candidate.
int hot_write_latency;

// Cycles from the start of a HOT_FLAG write, just after a clock edge, to the cycle in which
// BVALID is first high, measured at the given phase.
task automatic hot_measure_latency(int phase);
  longint start, seen;
  bit keep;
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  wait_crossing(40, phase);
  start = cycle;
  fork
    host.write(RegHotFlag, 0);
    begin
      do @(posedge clk); while (s_axil_bvalid !== 1'b1);
      seen = cycle;
    end
  join
  u_axil.random_delays = keep;
  hot_write_latency = int'(seen - start);
endtask

// Clears `bits` with BVALID first high in phase 0 of crossing 2 of the next orbit.
task automatic hot_clear_at_commit(logic [31:0] bits);
  int at;
  longint start, seen;
  bit keep;
  hot_measure_latency(0);
  hot_measure_latency((20 - hot_write_latency % 10) % 10);
  at = (20 - hot_write_latency + 10 * ORBIT) % (10 * ORBIT);
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  wait_crossing(ORBIT / 2);
  wait_crossing(at / 10, at % 10);
  start = cycle;
  fork
    host.write(RegHotFlag, bits);
    begin
      do @(posedge clk); while (s_axil_bvalid !== 1'b1);
      seen = cycle;
    end
  join
  u_axil.random_delays = keep;
  $display("testbench: HOT_FLAG write answered %0d cycles after it started at cycle %0d",
           seen - start, start);
endtask

task automatic scenario_hot_commit_clear();
  int slot_items[] = new[8];
  int values[] = new[8];
  bring_up();
  hot_image(ORBIT - 8, ORBIT - 1);
  for (int s = 0; s < 8; s++) begin
    slot_items[s] = HotLanes * s + s;
    values[s] = 8;
    image_item(slot_items[s], 0, s % PARTS, 8'(1 << s), 256, 1);
  end
  host.write(RegHotCtrl, hot_ctrl(1, 1, 1, 0));
  hot_thresholds(slot_items, values);
  load(GrpAll);

  // window W commits into clear flags
  hot_clear_at_commit(32'hFFFF_FFFF);
  hot_reads();
  host.write(RegStatus, HotStatus);

  // W + 1 commits into set flags, with the item of slot 7 no longer a candidate
  hot_thresholds('{slot_items[7]}, '{0});
  hot_clear_at_commit(32'hFFFF_FFFF);
  hot_reads();
  hot_close();
  hot_reads();
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(hot_commit_clear)

// A menu swap while flags are set and the old item still trips: the swap empties the mask,
// clears the flags and drops the windows before it. The new menu puts a quiet item at the old
// index and noisy deterministic ones at others, and changes the shift from 2 to 15 with the
// PRESCALE swap. Raised by 2^15, P = 1.5 accepts none of the TBPs of a block, and Q = 2^17 + 1
// saturates where a product cut to 32 bits would give P = 128.
task automatic scenario_hot_menu();
  bring_up();
  hot_image(HotEmptyFirst, HotEmptyLast);
  image_item(HotNoisy, 0, 1, 8'h01, 256, 1);
  image_item(HotQuiet, 1, 2, 8'h02, 256, 1);
  host.write(RegHotCtrl, hot_ctrl(1, 1, 2, 0));
  hot_thresholds('{HotNoisy, HotQuiet}, '{10, 10});
  load(GrpAll);
  wait_crossing(0);
  wait_crossing(0);
  wait_crossing(10);
  hot_reads();
  hot_close();
  hot_reads();

  image_item(HotNoisy, 1, 1, 8'h01, 256, 1);
  image_item(HotQuiet, 0, 2, 8'h02, 384, 1);
  image_item(HotHuge, 0, 3, 8'h04, 32'h0002_0001, 1);
  host.write(RegHotCtrl, hot_ctrl(1, 1, 15, 0));
  hot_thresholds('{HotHuge}, '{10});
  load(GrpItem | GrpPrescale);
  hot_reads();
  wait_crossing(10);
  hot_reads();
  wait_crossing(0);
  wait_crossing(0);
  wait_crossing(10);
  hot_reads();
  hot_close();
  hot_reads();
  wait_orbits(2);
  hot_reads();
endtask
`GCTP_HOT_SCENARIO(hot_menu)

// Windows of four orbits with the rule disabled: the flags are set and the mask stays empty.
// Then a core reset in the middle of a window, with an access on every port in the first cycle
// after it, clears the rule, and the rule works again from the next crossing lock.
task automatic scenario_hot_windows();
  logic [31:0] value;
  bring_up();
  hot_image(HotEmptyFirst, HotEmptyLast);
  image_item(HotNoisy, 0, 1, 8'h01, 256, 1);
  image_item(HotBelow, 0, 2, 8'h02, 256, 1);
  host.write(RegHotCtrl, hot_ctrl(0, 1, 1, 2));
  hot_thresholds('{HotNoisy, HotBelow}, '{150, 161});
  load(GrpAll);
  for (int n = 0; n < 10; n++) begin
    wait_crossing(0);
    wait_crossing(10);
    hot_reads();
  end
  hot_close();
  hot_reads();

  wait_orbits(1);
  wait_crossing(ORBIT / 3);
  release_core_reset($urandom_range(20, 2));
  hot_reads();
  host.read(RegHotCtrl, value);
  wait_orbits(1);
  host.read(TabHotThresh + 4 * HotNoisy, value);

  host.write(RegBcrCtrl, 32'h0001_0000);
  host.write(RegHotCtrl, hot_ctrl(1, 1, 1, 0));
  hot_thresholds('{HotNoisy}, '{40});
  load(GrpAll);
  wait_crossing(0);
  wait_crossing(0);
  wait_crossing(10);
  hot_reads();
  hot_close();
  hot_reads();
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(hot_windows)
`endif
