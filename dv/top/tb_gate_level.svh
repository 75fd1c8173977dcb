// GATE-LEVEL TEST AT THE LAYOUT SIZES
// The synthesized netlist runs in four states, far slower than the RTL, so this scenario takes
// every main path once in about 40,000 cycles: tables through the control port, L1As with
// dead-time and buckets, busy, records, three block boundaries read back through the monitoring
// port and, in the stand-alone build, the pattern generator and slave mode.
`ifdef GCTP_PNR_BUILD
task automatic gate_count_setup();
  releaser_on = 0;
  blocks_read = 0;
  last_lb_number = 0;
  u_monitor.background_records = 0;
  u_monitor.background_gap_min = 300;
  u_monitor.background_gap_max = 1500;
  u_monitor.rready_percent = 90;
  for (int c = 0; c < Channels; c++) hist_sel[c] = 0;
  for (int q = 0; q < PARTS; q++) lumi_item[q] = -1;
endtask

`ifdef GCTP_STANDALONE
int unsigned pattern_ctrl;  // pattern settings of the whole run
int unsigned pattern_range;
`endif

// A random menu on the inputs this build has, with dead-time on in every partition and one tight
// bucket.
task automatic gate_menu(int items);
  random_image(items, TERMS);
  for (int t = 0; t < TERMS; t++)
    for (int k = 0; k < 8; k++)
      if (term_sel[t][k] < 384) term_sel[t][k] = $urandom_range(32 * IN_PORTS - 1, 0);
  for (int i = 0; i < ITEMS; i++)
    if (item_en[i] != 0 && item_ps[i] > 4 * 256) item_ps[i] = 256 + $urandom_range(255, 0);
  for (int q = 0; q < PARTS; q++) begin
    part_busy[q] = 1 << $urandom_range(TW_PORTS - 1, 0);
    part_deadtime[q] = $urandom_range(4, 1);
    part_bucket[q][0] = $urandom_range(3, 1) | $urandom_range(40, 10) << 16;
  end
  part_ctrl[0] |= 1;  // readout busy on partition 0
`ifdef GCTP_STANDALONE
  sa_fix_image();
  sa_pattern_ctrl = pattern_ctrl;
  sa_pattern_range = pattern_range;
  ro_ctrl = 1 | 32'h10;
`endif
  cal_ctrl = 0;
  lumi_items();
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();
endtask

// Reads the closed set (the counters this build has and, when asked, every packed bin and eight
// crossings of the 32-bit bins) and the block record, logs the correction factors when the bins
// were read, and releases the block.
task automatic gate_read_block(bit with_bins);
  logic [63:0] data[$];
  logic [31:0] number, orbits, status;
  wait_closed_ready();
  for (int k = 0; k < 3; k++) begin
    host.read_range(MonClosed + 24'(8 * 1024 * k), ITEMS, data);
    foreach (data[n]) closed_counts[1024*k+n] = data[n][47:0];
  end
  host.read_range(MonClosed + 24'(8 * 3072), Counters - 3072, data);
  foreach (data[n]) closed_counts[3072+n] = data[n][47:0];
  if (with_bins) begin
    read_packed_histogram();
    host.read_range(MonHist + 24'(8 * 24 * $urandom_range(ORBIT - 8, 0)), 24 * 8, data);
  end
  host.read_burst(MonRecords, 1, 4'($urandom()));
  number = u_monitor.last_data[0][31:0];
  orbits = u_monitor.last_data[1][31:0];
  if (u_monitor.last_data[1][63]) tb_error("no block record after a boundary");
  else if (with_bins) log_factors(number, orbits);
  host.read(RegMonStatus, status);
  blocks_read++;
  host.write(RegLbCmd, 2);
endtask

// Software moves on-demand busy, ECRs and BCRs at random while the block runs. A block that ends
// with a REGS swap gives the links their new delays at the boundary.
task automatic gate_block(int changes, bit regs_swap = 0);
  fork
    begin
      wait_boundary(6);
      if (regs_swap) apply_link_settings();
    end
    for (int k = 0; k < changes; k++) begin
      wait_cycles($urandom_range(2500, 500));
      case ($urandom_range(2, 0))
        0:
        write_timed(RegPartOndemand + 20'h40 * $urandom_range(PARTS - 1, 0), $urandom_range(1, 0));
        1: write_timed(RegEcrCtrl + 20'h10 * $urandom_range(PARTS - 1, 0),
                       $urandom_range(ORBIT - 1, 0) | 1 << 17);
        default: write_timed(RegBcrCtrl, $urandom_range(ORBIT - 1, 0) | 1 << 16);
      endcase
    end
  join
  for (int q = 0; q < PARTS; q++) write_timed(RegPartOndemand + 20'h40 * q, 0);
  status_checks();
  align_error_checks();
  gate_read_block(1);
endtask

// A new menu and registers, written at full rate and armed for the next boundary. The bunch-group
// maps stay: the first load has swapped their RAM banks already.
task automatic gate_reconfigure();
  int groups;
  groups = GrpAll & ~GrpBunchGroup;
  gate_menu(ITEMS / 3);
  push_term_selects(1);
  push_groups(groups);
  push_hist_sel();
`ifdef GCTP_STANDALONE
  push_pattern();  // the pattern table swaps with the REGS group
`endif
  issue($urandom_range(1, 0), 1);
  table_checks(6);
  writes_issued.delete();
  host.write(RegLbArm, groups);
endtask

task automatic gate_start_traffic();
  random_links(0);
  link_errors(40);
  u_sources.busy_random_mask = '1;
  u_sources.busy_rate = 1500;
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 70;
endtask

`ifndef GCTP_STANDALONE
task automatic scenario_gate_level();
  gate_count_setup();
  gate_start_traffic();
  bring_up();
  gate_menu(ITEMS / 3);
  ports_round_robin();
  push_hist_sel();
  push(RegRoCtrl, 2 | 32'hF0);
  load(GrpAll, 0, 1);
  last_lb_number = 1;
  gate_read_block(0);

  host.write(RegLbOrbits, 2);
  host.write(RegLbCtrl, 1);
  for (int q = 0; q < PARTS; q++) begin
    host.write(RegEcrGuard + 20'h10 * q, $urandom_range(16'h0F0F, 0));
    host.write(RegEcrPeriod + 20'h10 * q, $urandom_range(1, 0));
    write_timed(RegEcrCtrl + 20'h10 * q, $urandom_range(ORBIT - 40, 0) | 1 << 16);
  end
  gate_reconfigure();
  gate_block(3, 1);
  gate_block(3);

  // the queue runs dry with every partition held busy
  host.write(RegLbCtrl, 0);
  for (int q = 0; q < PARTS; q++) write_timed(RegPartOndemand + 20'h40 * q, 1);
  u_records.ready_mode = ReadyHigh;
  wait_cycles(2200);
  register_checks();
endtask
`GCTP_SCENARIO_CLASS(gate_level)
`else
// Local mode with the pattern generator on two ports in blocks 0 and 1, then slave mode behind the
// upstream processor in block 2. The upstream numbering is that of the beam, so the change to
// slave mode keeps the crossing numbers.
task automatic scenario_gate_level();
  gate_count_setup();
  gate_start_traffic();
  sa_bring_up();
  pattern_ctrl = 32'h0603;  // enabled, loop, ports 1 and 2
  pattern_range = $urandom_range(ORBIT - 1, 0) | $urandom_range(40, 8) << 16;
  gate_menu(ITEMS / 3);
  random_pattern(1);
  sa_start_beam();
  push_hist_sel();
  sa_first_load(6);
  last_lb_number = 1;
  gate_read_block(0);

  host.write(RegLbOrbits, 2);
  host.write(RegLbCtrl, 1);
  host.write(RegEcrGuard, $urandom_range(16'h0F0F, 0));
  host.write(RegEcrPeriod, 1);
  write_timed(RegEcrCtrl, $urandom_range(ORBIT - 40, 0) | 1 << 16);
  u_upstream.link_tw = $urandom_range(15, 0);
  u_upstream.link_busy = $urandom_range(15, 0);
  u_upstream.bcr_crossing = $urandom_range(ORBIT - 1, 0);
  u_upstream.l1a_rate = 9000;
  u_upstream.deadtime = 2;
  upstream_start($urandom_range(9, 0));
  host.write(RegSaUpstream, u_upstream.bcr_crossing);
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 5));
  sa_ctrl = 1;
  gate_reconfigure();
  gate_block(3, 1);

  // the upstream L1As do not follow the local veto, so the factors are not logged
  lumi_item[0] = -1;
  wait_upstream_lock(2);
  sa_status_checks();
  u_upstream.ecr_crossing = $urandom_range(ORBIT - 1, 0);
  u_upstream.ecr_request = 1;
  gate_block(2);

  host.write(RegLbCtrl, 0);
  u_upstream.l1a_rate = 0;
  write_timed(RegPartOndemand, 1);
  u_records.ready_mode = ReadyHigh;
  wait_cycles(2200);
  upstream_report();
  sa_register_checks();
endtask
`GCTP_SCENARIO_CLASS(gate_level)
`endif
`endif
