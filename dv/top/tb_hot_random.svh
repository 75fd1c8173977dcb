// HOT-ITEM RULE IN THE COUNTING REGRESSIONS
// The counting regressions run with random HOT_CTRL settings, taken at their next PRESCALE swap,
// and with thresholds low enough that items trip, so every count, bin and record also covers
// raised items. The luminosity items keep a threshold of 0, because their raise would thin the
// TAP bins that the per-bunch correction factor weighs.
function automatic int unsigned hot_random_threshold();
  case ($urandom_range(
      6, 0
  ))
    0: return 0;
    1: return $urandom_range(4, 1);
    2: return $urandom_range(64, 5);
    3: return $urandom_range(2000, 65);
    4: return 65535;
    default: return $urandom_range(300, 1);
  endcase
endfunction

function automatic bit hot_lumi_item(int i);
  for (int q = 0; q < PARTS; q++) if (lumi_item[q] == i) return 1;
  return 0;
endfunction

// Shadow HOT_CTRL (enable, empty group, shift, window of 1, 2 or 4 orbits) and the thresholds of
// the menu's items and of a few others. The first two settings of a run enable the rule, and the
// first has windows of one orbit, so that the first blocks can already be raised.
int hot_settings_made;

task automatic hot_random_settings(bit first = 0);
  int unsigned ctrl;
  int window;
  if (first) hot_settings_made = 0;
  window = (first || $urandom_range(1, 0) == 0) ? 0 : $urandom_range(2, 1);
  ctrl   = (hot_settings_made < 2 || $urandom_range(7, 0) != 0) | $urandom_range(15, 0) << 4;
  ctrl |= $urandom_range(15, 0) << 8 | window << 12;
  host.write(RegHotCtrl, ctrl);
  hot_settings_made++;
  for (int i = 0; i < ITEMS; i++) begin
    if (hot_lumi_item(i)) host.write(TabHotThresh + 4 * i, 0);
    else if (item_en[i] != 0 || $urandom_range(31, 0) == 0)
      host.write(TabHotThresh + 4 * i, hot_random_threshold());
  end
endtask

// Software traffic of the rule while a block runs: flag and mask reads, clears of random flags,
// threshold changes and reads of the closed set's raised mask.
task automatic hot_random_access();
  logic [31:0] value;
  int w, i;
  w = $urandom_range(HotFlagWords - 1, 0);
  i = $urandom_range(ITEMS - 1, 0);
  case ($urandom_range(
      5, 0
  ))
    0: host.read(RegHotFlag + 4 * w, value);
    1: host.read(RegHotMask + 4 * w, value);
    2: host.write(RegHotFlag + 4 * w, $urandom() & $urandom());
    3: if (!hot_lumi_item(i)) host.write(TabHotThresh + 4 * i, hot_random_threshold());
    4: host.read_burst(MonHotMask, HotMaskBeats - 1, 4'($urandom()));
    default: begin
      for (int k = 0; k < HotFlagWords; k++) host.read(RegHotFlag + 4 * k, value);
    end
  endcase
endtask

`ifdef GCTP_STANDALONE
// A RAISED ITEM IN SLAVE MODE
// In slave mode the L1A comes from the upstream processor, so TAV is the item's TAP AND the
// upstream L1A. Input 0 is set on every crossing and the empty group 1 covers 40 crossings, so
// item 5 (deterministic P = 1) and item 100 (random P = 1.5) reach their threshold of 40 in every
// one-orbit window and are raised by 2^3 from the second block after the first load. Item 255
// fires on every seventh crossing and stays below its threshold of 20, and item 40, with a
// threshold of 65,535, never trips. Item 5's flag is then cleared with its threshold at 0, so the
// block after the next one is no longer raised. Each closed block's counts, raised mask and
// record are checked here as well as by the model. Item 100 stays raised, so every block record
// from block 2 on says raised.
localparam int HotSaRaised = 5;
localparam int HotSaRandom = 100;
localparam int HotSaQuiet = 255;
localparam int HotSaNever = 40;
localparam int HotSaShift = 3;
longint unsigned hot_sa_carry;  // TBPs of item 5 in its accumulator


// The accumulator of item 5 carries over a boundary that keeps its raise and restarts at one that
// changes it.
task automatic hot_sa_check_block(int block, bit raised, bit any_raised);
  longint unsigned tbp, tap, tav, want;
  string counts;
  tbp = closed_counts[HotSaRaised];
  tap = closed_counts[1024+HotSaRaised];
  tav = closed_counts[2048+HotSaRaised];
  counts =
      $sformatf("block %0d item %0d: TBP %0d TAP %0d TAV %0d", block, HotSaRaised, tbp, tap, tav);
  $display("testbench: %s, raised %0d", counts, raised);
  want = raised ? (hot_sa_carry + tbp) >> HotSaShift : tbp;
  hot_sa_carry = raised ? (hot_sa_carry + tbp) % (1 << HotSaShift) : 0;
  if (tbp == 0 || tap != want || tav > tap || tav == 0)
    tb_error($sformatf("%s, expected TAP %0d", counts, want));
  if (u_monitor.last_data.size() != 2 || u_monitor.last_data[1][32] != any_raised)
    tb_error($sformatf("block %0d: the block record does not say raised %0d", block, any_raised));
  host.read_burst(MonHotMask, HotMaskBeats - 1, 4'h9);
  if (u_monitor.last_data[HotSaRaised/64][HotSaRaised%64] != raised ||
      u_monitor.last_data[HotSaQuiet/64][HotSaQuiet%64] ||
      u_monitor.last_data[HotSaNever/64][HotSaNever%64])
    tb_error($sformatf("block %0d: wrong closed raised mask", block));
endtask

task automatic hot_sa_close(int block, bit raised, bit any_raised);
  host.write(RegLbCmd, 1);
  wait_boundary(3);
  close_and_read(0);
  hot_sa_check_block(block, raised, any_raised);
  hot_reads_sa();
endtask

task automatic hot_reads_sa();
  logic [31:0] value;
  for (int w = 0; w < HotFlagWords; w++) host.read(RegHotFlag + 4 * w, value);
  for (int w = 0; w < HotFlagWords; w++) host.read(RegHotMask + 4 * w, value);
  host.read(RegStatus, value);
endtask

task automatic scenario_sa_hot_slave();
  sa_count_setup();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  u_records.ready_mode = ReadyHigh;
  for (int n = 0; n < ORBIT; n++)
    bg_map[n] = (n >= ORBIT / 2 && n < ORBIT / 2 + 40) ? 16'h0002 : 16'h0001;
  image_wire_term(0, 0);
  image_wire_term(1, PgenInput);
  pgen_period[0] = 7;
  pgen_start[0]  = 0;
  image_item(HotSaRaised, 0, 0, 8'h01, 256, 1, 16'h0003);
  image_item(HotSaRandom, 0, 0, 8'h02, 384, 0, 16'h0003);
  image_item(HotSaQuiet, 1, 0, 8'h04, 256, 1, 16'h0003);
  image_item(HotSaNever, 0, 0, 8'h08, 512, 1, 16'h0003);
  ro_ctrl = 32'h10;
  hist_sel[0] = hist_select(HistTap, HotSaRaised);
  hist_sel[1] = hist_select(HistTav, HotSaRaised);
  hist_sel[2] = hist_select(HistTbp, HotSaRandom);
  hist_sel[3] = hist_select(HistTap, HotSaRandom);
  sa_bring_up_preloaded();
  sa_start_beam();
  // no background bursts, which would replace the record that the checks below read
  u_monitor.enabled = 0;
  slave_setup($urandom_range(ORBIT - 1, 0), $urandom_range(15, 0), $urandom_range(15, 0),
              $urandom_range(9, 0), 20000, 0);
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 5));
  wait_upstream_lock();
  host.write(RegIrqMask, HotStatus);
  host.write(RegHotCtrl, 1 | 1 << 4 | HotSaShift << 8);
  foreach (item_en[i]) if (item_en[i] != 0) host.write(TabHotThresh + 4 * i, 40);
  host.write(TabHotThresh + 4 * HotSaQuiet, 20);
  host.write(TabHotThresh + 4 * HotSaNever, 65535);

  hot_sa_carry = 0;

  // block 1 counts two windows, whose commits come before the decision of block 2
  sa_count_first_load();
  wait_orbits(2);
  hot_reads_sa();
  hot_sa_close(1, 0, 0);
  wait_crossing(100);
  hot_sa_close(2, 1, 1);

  // the raise ends at the block after the flag is cleared with no further commit
  host.write(TabHotThresh + 4 * HotSaRaised, 0);
  wait_crossing(0);
  wait_crossing(100);
  host.write(RegHotFlag, 1 << HotSaRaised);
  host.write(RegStatus, HotStatus);
  hot_reads_sa();
  hot_sa_close(3, 1, 1);
  wait_crossing(100);
  hot_sa_close(4, 0, 1);
  upstream_report();
  u_upstream.l1a_rate = 0;
  wait_cycles(4000);
endtask
`GCTP_SCENARIO(sa_hot_slave)
`endif
