// Stand-alone build: pattern generator, slave mode behind an upstream processor, busy_out.
localparam int ReadyRandom = 0;
localparam int ReadyLongLow = 1;
localparam int ReadyHigh = 2;

// The default runs keep blocks short; +long gives blocks of up to ten orbits and more of them.
bit long_run = $test$plusargs("long");

function automatic int block_orbits();
  return $urandom_range(long_run ? 10 : 3, 2);
endfunction

// RECORD HEADERS
// Header beats are kept for the L1ID sequence checks of the slave readout scenarios.
logic [127:0] headers[$];
int header_beat;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    header_beat = 0;
  end else if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
    if (header_beat == 0) headers.push_back(m_axis_tdata);
    header_beat = (m_axis_tlast === 1'b1) ? 0 : header_beat + 1;
  end
end

// Counts the breaks in the L1ID sequence of the headers from `first` on: a record missing
// between two others, or one repeated.
function automatic int l1id_breaks(int first, output int repeats);
  int breaks;
  breaks  = 0;
  repeats = 0;
  for (int n = first + 1; n < headers.size(); n++) begin
    logic [7:0] ecr_before, ecr_now;
    logic [23:0] count_before, count_now;
    ecr_before = headers[n-1][31:24];
    count_before = headers[n-1][23:0];
    ecr_now = headers[n][31:24];
    count_now = headers[n][23:0];
    if (headers[n][31:0] == headers[n-1][31:0]) repeats++;
    else if (ecr_now == ecr_before && count_now != count_before + 1) breaks++;
    else if (ecr_now != ecr_before && (ecr_now != ecr_before + 8'd1 || count_now != 0)) breaks++;
  end
  return breaks;
endfunction

// IMAGE HELPERS
// The random menu at the stand-alone sizes: most items and ports in partition 0, a few in
// partitions the build does not have.
task automatic sa_fix_image();
  for (int i = 0; i < ITEMS; i++)
    if (item_en[i] != 0 && $urandom_range(9, 0) != 0) item_out[i] &= ~32'h3;
  port_part[0] = 0;
  if ($urandom_range(1, 0) == 0) set_port_partition($urandom_range(TW_PORTS - 1, 0), 1);
endtask

task automatic random_pattern(int density = 1);
  for (int k = 0; k < 256; k++)
    for (int p = 0; p < IN_PORTS; p++) begin
      case (density)
        0: pattern[k][p] = $urandom() & $urandom() & $urandom();
        1: pattern[k][p] = $urandom();
        default: pattern[k][p] = $urandom() | $urandom();
      endcase
    end
endtask

// Writes the entries the active settings will play, on the replaced ports only.
task automatic push_pattern();
  int length;
  length = (sa_pattern_range >> 16) & 511;
  if (length == 0) length = 1;
  if (length > 256) length = 256;
  for (int k = 0; k < length; k++)
    for (int p = 0; p < IN_PORTS; p++)
      if (sa_pattern_ctrl[8+p]) push(TabPattern + 4 * (8 * k + p), pattern[k][p]);
endtask

task automatic random_pattern_settings();
  int start, length;
  start = ($urandom_range(7, 0) == 0) ? ORBIT - $urandom_range(60, 1) :
      $urandom_range(ORBIT - 1, 0);
  length = ($urandom_range(5, 0) == 0) ? $urandom_range(300, 200) : $urandom_range(64, 0);
  sa_pattern_ctrl = $urandom_range(3, 0) != 0 | $urandom_range(1, 0) << 1 |
      $urandom_range(255, 1) << 8;
  sa_pattern_range = start | length << 16;
endtask

// Registers, items and prescales again after a core reset; the other tables survive it.
task automatic reload_after_reset(int groups);
  push_regs();
  push_used_items();
  push_prescales();
  issue(0, 1);
  swap(groups);
  writes_issued.delete();
endtask

task automatic sa_register_checks();
  logic [31:0] value;
  host.read(RegBuild, value);
  host.read(RegSaCtrl, value);
  host.read(RegSaUpstream, value);
  host.read(RegSaBusyThresh, value);
  host.read(RegSaStatus, value);
  host.read(RegSaUpErrors, value);
  host.read(RegSaUpDropped, value);
  host.read(RegSaPatternCtrl, value);
  host.read(RegSaPatternRange, value);
  host.read(20'h00C18, value);  // unmapped inside the stand-alone range
  host.read(20'h00CFC, value);
  host.write(20'h00C28, $urandom());
  host.read(RegPortPartition + 4, value);  // ports 16 and up are absent
  host.read(RegPartCtrl + 20'h40, value);  // partition 1 is absent
  host.read(TabItemEnable + 4 * ITEMS, value);
  host.read(20'h52000, value);
  host.write(RegSaPatternRange, $urandom(), 4'($urandom_range(15, 1)));
  host.read(RegSaPatternRange, value);
  host.write(RegSaPatternRange, sa_pattern_range);
  host.read(RegRoStatus, value);
endtask

task automatic sa_status_checks();
  logic [31:0] value;
  host.read(RegSaStatus, value);
  host.read(RegSaUpErrors, value);
  host.read(RegSaUpDropped, value);
  host.read(RegTimStatus, value);
  host.read(RegRoStatus, value);
endtask

task automatic sa_clear_flags();
  logic [31:0] value;
  host.write(RegSaStatus, 32'hF);
  host.read(RegSaStatus, value);
  host.write(RegStatus, 32'h3FF);
endtask

// BRING-UP
// The resets are released with the beam stopped. Before the phase lock the host is served at once,
// so the bunch-group maps and the pattern are written then, and the beam starts after them.
task automatic sa_bring_up();
  image_clear();
  sa_release_resets();
endtask

// The image is built first, and its RAM tables go in through the back door.
task automatic sa_bring_up_preloaded();
  preload_tables();
  @(posedge clk);
  check_preload();
  sa_release_resets();
endtask

task automatic sa_release_resets();
  u_sources.set_busy('0);
  u_sources.set_cal('0);
  repeat (20) @(posedge clk);
  rst_n <= 1;
  ref_rst_n <= 1;
  $fdisplay(stim_fd, "RST %0d 1", cycle + 1);
  $fdisplay(stim_fd, "REFRST %0d 1", cycle + 1);
  repeat (10) @(posedge clk);
endtask

task automatic sa_start_beam();
  if (!tables_preloaded) push_bunch_groups();
  push_pattern();
  issue(0, 1);
  writes_issued.delete();
  u_beam.start(ORBIT - 120);
  u_monitor.enabled = 1;
  repeat (40) @(posedge clk);
  host.write(RegBcrCtrl, 32'h0001_0000);
endtask

// The first swap takes every group, the maps and the pattern written before the beam included.
task automatic sa_first_load(int checks = 0);
  if (tables_preloaded && checks == 0) begin
    load_preloaded(GrpAll);
    return;
  end
  push_groups(GrpAll & ~GrpBunchGroup);
  issue(0, 1);
  table_checks(checks);
  swap(GrpAll);
  writes_issued.delete();
endtask

// The image is built next, then sa_bring_up_preloaded().
task automatic sa_count_setup();
  image_clear();
  releaser_on = 0;
  blocks_read = 0;
  last_lb_number = 0;
  u_monitor.background_records = 0;
  u_monitor.background_gap_min = 200;
  u_monitor.background_gap_max = 1500;
  u_monitor.background_tav = 1;
  tav_reads = 1;
  for (int c = 0; c < Channels; c++) hist_sel[c] = 0;
  for (int q = 0; q < PARTS; q++) lumi_item[q] = -1;
endtask

task automatic sa_count_first_load();
  push_hist_sel();
  sa_first_load();
  last_lb_number = 1;
  close_and_read(0);
endtask

// UPSTREAM PROCESSOR
// Starts the upstream clock at `phase` within the local crossing, numbered so that its words give
// the numbering the beam's orbit pulse gives: the word of an event numbered x arrives in the
// local crossing numbered x + 1.
task automatic upstream_start(int phase, int shift = 0);
  longint now, origin, arrival;
  int first, phase_now;
  @(posedge clk);
  now = cycle;
  phase_now = u_beam.phase_q;
  first = u_beam.aligned();
  origin = now + 10 + (phase - phase_now + 20) % 10;
  arrival = origin + 80 + u_upstream.link_tw;
  first = (first + int'((phase_now + arrival - now) / 10) - 1 + shift + ORBIT) % ORBIT;
  u_upstream.start(origin, first);
endtask

function automatic int round_trip();
  return 12 + (u_upstream.link_tw + u_upstream.link_busy + 9) / 10;
endfunction

// Waits for the upstream lock, polling SA_STATUS.
task automatic wait_upstream_lock(int max_orbits = 3);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    wait_cycles(2000);
    host.read(RegSaStatus, value);
  end while (!value[9] && cycle - start < longint'(max_orbits) * ORBIT * 10);
  if (!value[9]) tb_error("the slave interface did not lock to the upstream processor");
endtask

// Puts the core in slave mode behind a running upstream processor, before the crossing lock.
task automatic slave_setup(int bcr, int link_tw, int link_busy, int phase, int rate, int deadtime);
  u_upstream.link_tw = link_tw;
  u_upstream.link_busy = link_busy;
  u_upstream.bcr_crossing = bcr;
  u_upstream.l1a_rate = rate;
  u_upstream.deadtime = deadtime;
  upstream_start(phase);
  host.write(RegSaUpstream, bcr);
  sa_ctrl = 1;
  host.write(RegSaCtrl, 1);
  $display("testbench: upstream B %0d, Lt %0d, Lb %0d, phase %0d, round trip %0d crossings", bcr,
           link_tw, link_busy, phase, round_trip());
endtask

function automatic int unsigned busy_thresh(int records, int slots);
  return records | slots << 8;
endfunction

task automatic upstream_report();
  $display(
      "upstream: %0d L1As, %0d stopped by busy_out, %0d by dead-time, %0d BCRs, %0d ECRs, %0d words dropped, %0d malformed",
      u_upstream.l1as, u_upstream.busy_vetoes, u_upstream.deadtime_vetoes, u_upstream.bcrs,
      u_upstream.ecrs, u_upstream.dropped, u_upstream.malformed);
endtask

// PATTERN GENERATOR IN LOCAL MODE
task automatic scenario_sa_pattern();
  logic [31:0] value;
  image_clear();
  random_links(0);
  random_image(40, 24);
  sa_fix_image();

  // items 200 to 215 read single bits of ports 0 to 3
  for (int t = 0; t < 16; t++) image_wire_term(240 + t, 32 * (t % 4) + $urandom_range(31, 0));
  for (int n = 0; n < 16; n++)
    image_item(200 + n, 240 + n, 0, 1 << (n % 8), (n < 8) ? 256 : $urandom_range(1024, 256));
  for (int t = 0; t < 2; t++) image_wire_term(238 + t, 32 * 2 + t);
  image_item(216, 238 | 239 << 8, 0, 8'h80);
  item_en[216] = 3;
  part_ctrl[0] |= 1;
  ro_ctrl = $urandom_range(2, 0) | 32'h10;
  random_pattern(1);
  sa_pattern_ctrl = 32'h0303;  // enabled, loop, ports 0 and 1
  sa_pattern_range = 100 | 37 << 16;
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 70;
  sa_bring_up_preloaded();
  sa_start_beam();
  sa_first_load();
  sa_register_checks();
  wait_orbits(1);

  // A new pattern played once per orbit from near the end of the orbit on ports 0, 2 and 3. It
  // sits in the shadow bank for an orbit and takes effect at the boundary. The block lasts two
  // orbits, so the first play runs over the orbit's end to its last entry.
  random_pattern(2);
  sa_pattern_ctrl  = 32'h0D01;
  sa_pattern_range = (ORBIT - 40) | 120 << 16;
  push_pattern();
  push_regs();
  issue(1, 0);
  table_checks(10);
  wait_crossing(2500);
  swap(GrpRegs);
  writes_issued.delete();
  host.read(RegSaPatternCtrl, value);
  wait_orbits(2);

  // disabled: the ports carry the aligner output again
  sa_pattern_ctrl = 32'hFF02;
  load(GrpRegs);
  wait_orbits(1);

  // enabled again with a length of 0, which acts as 1, from crossing 5
  random_pattern(0);
  sa_pattern_ctrl  = 32'h0F03;
  sa_pattern_range = 5;
  push_pattern();
  load(GrpRegs);
  wait_orbits(1);

  // a length above 256 acts as 256, looping from crossing 3000 over the end of the orbit
  random_pattern(1);
  sa_pattern_ctrl  = 32'h0303;
  sa_pattern_range = 3000 | 300 << 16;
  push_pattern();
  load(GrpRegs);
  wait_orbits(1);

  // a start at or above the orbit never matches, the other groups swap too
  random_image(40, 24);
  sa_fix_image();
  for (int n = 0; n < 16; n++) image_item(200 + n, 240 + n, 0, 1 << (n % 8));
  part_ctrl[0] |= 1;
  ro_ctrl = $urandom_range(2, 0) | 32'h10;
  sa_pattern_ctrl = 32'h0F01;
  sa_pattern_range = (ORBIT + 7) | 10 << 16;
  load(GrpAll & ~GrpBunchGroup);
  wait_orbits(1);
  u_records.ready_mode = ReadyHigh;
  write_timed(RegPartOndemand, 1);
  wait_cycles(3000);
endtask
`GCTP_SCENARIO(sa_pattern)

// LOCAL-MODE RANDOM REGRESSION
task automatic sa_random_menu();
  random_image(48, 32);
  sa_fix_image();
  random_pattern($urandom_range(2, 0));
  random_pattern_settings();
  ro_ctrl = $urandom_range(3, 0) | ($urandom_range(3, 0) != 0) << 4;
  if ($urandom_range(3, 0) != 0) part_ctrl[0] |= 1;
endtask

task automatic scenario_sa_random();
  sa_bring_up();
  random_links(1);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 3000;
  u_sources.cal_random_mask = $urandom();
  u_sources.cal_rate = 2000;
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 60;
  sa_random_menu();
  sa_start_beam();
  sa_first_load(10);

  // The shadow pattern bank was never written; the register checks read its first word.
  host.write(TabPattern, $urandom());
  register_checks();
  sa_register_checks();
  last_lb_number = 1;
  host.write(RegLbOrbits, block_orbits());
  host.write(RegLbCtrl, 1);
  host.write(RegEcrGuard, $urandom_range(16'hFFFF, 0));
  host.write(RegEcrPeriod, $urandom_range(3, 0));
  write_timed(RegEcrCtrl, $urandom_range(ORBIT - 300, 0) | 1 << 16);
  for (int n = 0; n < (long_run ? 5 : 2); n++) begin
    int groups;
    groups = $urandom_range(GrpAll, 1) & ~GrpBunchGroup;
    sa_random_menu();
    push_term_selects(1);
    if (groups & (GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable))
      groups |= GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable;
    push_groups(groups & ~GrpBunchGroup);
    if (groups & GrpRegs) push_pattern();
    issue($urandom_range(1, 0), $urandom_range(1, 0));
    table_checks(10);
    writes_issued.delete();
    host.write(RegLbArm, groups);
    host.write(RegLbOrbits, block_orbits());
    fork
      begin
        wait_boundary(11);
        if (groups & GrpRegs) apply_link_settings();
      end
      begin
        for (int k = 0; k < 6; k++) begin
          wait_cycles($urandom_range(3000, 100));
          case ($urandom_range(
              3, 0
          ))
            0: write_timed(RegPartOndemand, $urandom_range(1, 0));
            1: write_timed(RegEcrCtrl, $urandom_range(ORBIT, 0) | 1 << 17);
            2: u_records.ready_percent = $urandom_range(100, 20);
            default: write_timed(RegBcrCtrl, $urandom_range(ORBIT - 1, 0) | 1 << 16);
          endcase
        end
      end
    join
    status_checks();
    sa_status_checks();
    align_error_checks();
  end
  host.write(RegLbCtrl, 0);
  write_timed(RegPartOndemand, 1);
  u_records.ready_mode = ReadyHigh;
  wait_cycles(3000);
endtask
`GCTP_SCENARIO(sa_random)

// COUNTING AT THE STAND-ALONE SIZES
task automatic sa_count_reconfig();
  int groups;
  groups = $urandom_range(GrpAll, 1) & ~GrpBunchGroup;
  sa_random_menu();
  cal_ctrl = 0;
  lumi_items($urandom_range(24'h600000, 24'h080000));
  if (groups & (GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable))
    groups |= GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable;
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();
  push_term_selects(1);
  push_groups(groups & ~GrpBunchGroup);
  if (groups & GrpRegs) push_pattern();
  if (groups & GrpHistogram) push_hist_sel();
  issue($urandom_range(1, 0), $urandom_range(1, 0));
  hot_random_settings();
  host.write(RegLbArm, groups);
endtask

task automatic scenario_sa_count_random();
  sa_count_setup();
  random_links(1);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 3000;
  u_records.ready_mode = ReadyRandom;
  sa_random_menu();
  cal_ctrl = 0;
  lumi_items();
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();
  sa_bring_up_preloaded();
  sa_start_beam();
  hot_random_settings(1);
  sa_count_first_load();
  host.write(RegLbOrbits, block_orbits());
  host.write(RegLbCtrl, 1);
  host.write(RegEcrGuard, $urandom_range(16'h0F0F, 0));
  host.write(RegEcrPeriod, $urandom_range(3, 0));
  write_timed(RegEcrCtrl, $urandom_range(ORBIT - 300, 0) | 1 << 16);
  while (blocks_read < (long_run ? 7 : 3)) begin
    logic [31:0] armed;
    u_monitor.rready_percent = $urandom_range(100, 50);
    host.read(RegLbArm, armed);
    if (armed == 0 && $urandom_range(1, 0) == 0) sa_count_reconfig();
    host.write(RegLbOrbits, block_orbits());
    if ($urandom_range(2, 0) == 0) host.write(RegLbCmd, 1);
    fork
      wait_boundary(14);
      begin
        for (int k = 0; k < 4; k++) begin
          wait_cycles($urandom_range(20000, 2000));
          case ($urandom_range(
              3, 0
          ))
            0: write_timed(RegPartOndemand, $urandom_range(1, 0));
            1:
            write_timed(RegEcrCtrl, $urandom_range(ORBIT, 0) | $urandom_range(1, 0
                        ) << 16 | 1 << 17);
            2: if ($urandom_range(2, 0) == 0) host.write(RegLbCmd, 1);
            default: poll_open_set(300, 0, Counters + 8);
          endcase
          hot_random_access();
        end
      end
    join_any
    wait fork;
    close_and_read(blocks_read == 2);
  end
  host.write(RegLbCtrl, 0);
  wait_cycles(1000);
endtask
`GCTP_SCENARIO(sa_count_random)

// SLAVE MODE
task automatic scenario_sa_slave();
  int bcr;
  bcr = ($urandom_range(3, 0) == 0) ? ORBIT - 1 : $urandom_range(ORBIT - 1, 0);
  sa_count_setup();
  random_links(0);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 2000;
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 50;
  sa_random_menu();
  sa_pattern_ctrl = 0;
  cal_ctrl = 0;
  lumi_items();
  part_ctrl[0] = 32'h7 | $urandom_range(15, 0) << 4;
  part_deadtime[0] = $urandom_range(3, 0);
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();

  // In slave mode the local veto does not stop the upstream L1A, so TAV/TAP and the per-bunch live
  // fraction measure different things. The channels stay, the factors are not logged.
  lumi_item[0] = -1;
  sa_bring_up_preloaded();
  sa_start_beam();
  slave_setup(bcr, $urandom_range(15, 0), $urandom_range(15, 0), $urandom_range(9, 0), 9000,
              $urandom_range(3, 0));
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 5));
  wait_upstream_lock();
  sa_count_first_load();
  sa_register_checks();
  sa_clear_flags();
  host.write(RegLbOrbits, $urandom_range(3, 2));
  host.write(RegLbCtrl, 1);
  host.write(RegEcrPeriod, 1);
  write_timed(RegEcrCtrl, 50 | 1 << 16);  // local ECRs are not used in slave mode
  while (blocks_read < (long_run ? 5 : 3)) begin
    fork
      wait_boundary(5);
      begin
        wait_cycles($urandom_range(20000, 5000));
        u_upstream.ecr_crossing = $urandom_range(ORBIT - 1, 0);
        u_upstream.ecr_request  = 1;
        wait_cycles($urandom_range(20000, 5000));
        write_timed(RegPartOndemand, $urandom_range(1, 0));
        sa_status_checks();
        u_records.ready_percent = $urandom_range(100, 10);
      end
    join
    close_and_read(0);
  end
  host.write(RegLbCtrl, 0);
  upstream_report();
  if (u_upstream.ecrs == 0 || u_upstream.bcrs == 0) tb_error("no upstream ECR or BCR was sent");
  write_timed(RegPartOndemand, 0);
  u_upstream.l1a_rate  = 0;
  u_records.ready_mode = ReadyHigh;
  wait_cycles(4000);
endtask
`GCTP_SCENARIO(sa_slave)

// An upstream L1A on every crossing with TREADY held low for long stretches. With thresholds that
// cover the round trip no record may be lost or repeated. With thresholds below it records are
// lost, and STATUS.readout_overflow says so.
task automatic sa_slave_readout_run(bit enough);
  logic [31:0] value;
  int first, breaks, repeats, r, window, link_tw, link_busy;
  if (!$value$plusargs("link_tw=%d", link_tw)) link_tw = 7;
  if (!$value$plusargs("link_busy=%d", link_busy)) link_busy = 5;
  image_clear();
  window = 1;
  all_links(2);
  random_image(16, 8);
  sa_fix_image();
  ro_ctrl = window | 32'h10;
  part_ctrl[0] = 0;
  sa_bring_up_preloaded();
  sa_start_beam();
  slave_setup(ORBIT - 30, link_tw, link_busy, 4, 65536, 0);
  r = round_trip();
  if (enough) host.write(RegSaBusyThresh, busy_thresh(r + 1, r + 2 * window + 1));
  else host.write(RegSaBusyThresh, busy_thresh(3, 2 * window + 4));
  u_records.ready_mode = ReadyHigh;
  wait_upstream_lock();
  sa_first_load();
  sa_clear_flags();
  u_upstream.ecr_crossing = 200;
  u_upstream.ecr_request  = 1;
  wait_crossing(300);
  first = headers.size();

  // TREADY low in long stretches
  u_records.ready_mode = ReadyLongLow;
  u_records.low_min = 300;
  u_records.low_max = 3000;
  u_records.high_min = 300;
  u_records.high_max = 2000;
  for (int n = 0; n < 12; n++) begin
    wait_cycles($urandom_range(8000, 4000));
    host.read(RegSaStatus, value);
    host.read(RegRoStatus, value);
  end

  // the upstream stops and the queue runs dry
  u_upstream.l1a_rate  = 0;
  u_records.ready_mode = ReadyHigh;
  wait_cycles(4000);
  host.read(RegStatus, value);
  breaks = l1id_breaks(first, repeats);
  upstream_report();
  $display(
      "testbench: %0d records after the ECR, %0d L1ID breaks, %0d repeats, readout_overflow %0d",
      headers.size() - first, breaks, repeats, value[7]);
  if (headers.size() - first < 150) tb_error("too few records");
  if (u_upstream.busy_vetoes < 1000) tb_error("busy_out hardly stopped the upstream processor");
  if (repeats != 0) tb_error("a record was repeated");
  if (enough && (breaks != 0 || value[7]))
    tb_error("records lost with SA_BUSY_THRESH set for the round trip");
  if (!enough && (breaks == 0 || !value[7]))
    tb_error("no record lost, or no overflow flag, with SA_BUSY_THRESH below the round trip");
endtask

task automatic scenario_sa_slave_readout();
  sa_slave_readout_run(1);
endtask
`GCTP_SCENARIO(sa_slave_readout)

task automatic scenario_sa_slave_readout_small();
  sa_slave_readout_run(0);
endtask
`GCTP_SCENARIO(sa_slave_readout_small)

// A change to slave mode and back with numberings that disagree, word losses, malformed words and
// an upstream that stops for a while.
task automatic scenario_sa_slave_changes();
  logic [31:0] value;
  int shift;
  image_clear();
  all_links(2);
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 80;
  random_image(32, 16);
  sa_fix_image();
  ro_ctrl = 1 | 32'h10;
  part_ctrl[0] = 1;
  sa_bring_up_preloaded();
  sa_start_beam();
  u_upstream.link_tw = 11;
  u_upstream.link_busy = 3;
  u_upstream.bcr_crossing = 10;
  u_upstream.l1a_rate = 6000;
  u_upstream.deadtime = 2;
  shift = 1000;
  upstream_start(7, shift);
  host.write(RegSaUpstream, 10);
  host.write(RegTimCtrl, 1);
  sa_first_load();
  wait_orbits(1);
  sa_status_checks();

  // To slave mode: the upstream pulses are early orbits and the counter re-locks to them. The
  // beam's pulse moves with it, which slave mode ignores, so the helpers follow the new numbering.
  sa_ctrl = 1;
  load(GrpRegs);
  u_beam.pulse_at = (u_beam.pulse_at + ORBIT - shift) % ORBIT;
  wait_cycles(2 * ORBIT * 10);
  sa_status_checks();
  sa_clear_flags();
  wait_upstream_lock();
  u_upstream.ecr_crossing = 30;
  u_upstream.ecr_request  = 1;
  wait_orbits(1);

  // Twenty words lost on the link. The upstream ignores busy_out until the lock is back, so its
  // L1As while the interface is not locked count as dropped.
  sa_clear_flags();
  u_upstream.obey_busy  = 0;
  u_upstream.drop_words = 20;
  wait_crossing(2000);
  sa_status_checks();
  wait_upstream_lock();
  u_upstream.obey_busy = 1;
  sa_status_checks();

  // malformed crossings: trigger types without L1A, and second words
  sa_clear_flags();
  u_upstream.bad_type_words = 4;
  wait_cycles(300);
  u_upstream.double_words = 6;
  wait_crossing(1000);
  sa_status_checks();

  // the upstream stops for 300 crossings and comes back
  sa_clear_flags();
  u_upstream.stopped = 1;
  wait_cycles(3000);
  sa_status_checks();
  u_upstream.stopped = 0;
  wait_orbits(1);
  sa_status_checks();

  // Back to local mode, with the beam's pulse 500 crossings away from the upstream numbering.
  sa_ctrl = 0;
  push_regs();
  issue();
  u_beam.pulse_at = (u_beam.pulse_at + 500) % ORBIT;
  host.write(RegLbArm, GrpRegs);
  host.write(RegLbCmd, 1);
  wait_cycles(3 * ORBIT * 10);
  sa_status_checks();
  status_checks();
  u_upstream.l1a_rate = 0;
  write_timed(RegPartOndemand, 1);
  u_records.ready_mode = ReadyHigh;
  wait_cycles(3000);
  upstream_report();
endtask
`GCTP_SCENARIO(sa_slave_changes)

// RESETS IN SLAVE MODE
// Waits for an edge `lead` cycles ahead of an upstream word's arrival.
task automatic wait_before_arrival(int lead);
  do
    @(posedge clk);
  while (((cycle + lead - u_upstream.origin - u_upstream.link_tw) % 10 + 10) % 10 != 0);
endtask

// Core reset alone; its last low edge is chosen so that an upstream word arrives in the first
// cycle after it, together with accesses on the control, monitoring and record ports.
task automatic sa_core_reset(int length);
  logic [31:0] value;
  logic [1:0] resp;
  bit ok;
  u_monitor.enabled = 0;
  wait (!u_monitor.read_locked && !u_monitor.write_locked);
  u_axil.reserved = 1;
  u_axil.acquire_reserved();
  @(posedge clk);
  rst_n <= 0;
  $fdisplay(stim_fd, "RST %0d 0", cycle + 1);
  repeat (length) @(posedge clk);
  wait_before_arrival(1);
  u_axil.random_delays = 0;
  u_monitor.arvalid_delay_max = 0;
  u_records.ready_mode = ReadyHigh;
  rst_n <= 1;
  $fdisplay(stim_fd, "RST %0d 1", cycle + 1);
  fork
    u_axil.write_held(RegSaCtrl, 1, 4'hF, resp, ok);
    host.read_burst(24'h020000, 1, 4'h3);
  join
  u_axil.read_held(RegSaCtrl, value, resp, ok);
  u_axil.random_delays = 1;
  u_monitor.arvalid_delay_max = 3;
  u_axil.reserved = 0;
  u_axil.release_bus();
  u_monitor.enabled = 1;
endtask

// Reference reset alone, with the same accesses in the first core cycle after it ends.
task automatic sa_ref_reset(int length);
  logic [31:0] value;
  logic [1:0] resp;
  bit ok;
  u_monitor.enabled = 0;
  wait (!u_monitor.read_locked && !u_monitor.write_locked);
  u_axil.reserved = 1;
  u_axil.acquire_reserved();
  @(posedge ref_clk);
  ref_rst_n <= 0;
  @(posedge clk);
  $fdisplay(stim_fd, "REFRST %0d 0", cycle);
  repeat (length) @(posedge ref_clk);
  ref_rst_n <= 1;
  @(posedge clk);
  $fdisplay(stim_fd, "REFRST %0d 1", cycle);
  u_axil.random_delays = 0;
  u_monitor.arvalid_delay_max = 0;
  fork
    u_axil.read_held(RegFreqStatus, value, resp, ok);
    host.read_burst(24'h010000 + 24'(8 * 3504), 3, 4'h5);
  join
  u_axil.write_held(RegScratch, 32'h5A5A_0003, 4'hF, resp, ok);
  u_axil.random_delays = 1;
  u_monitor.arvalid_delay_max = 3;
  u_axil.reserved = 0;
  u_axil.release_bus();
  u_monitor.enabled = 1;
endtask

task automatic scenario_sa_resets();
  logic [31:0] value;
  int bcr;
  bcr = $urandom_range(ORBIT - 1, 0);
  image_clear();
  all_links(3);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 2000;
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 70;
  random_image(32, 16);
  sa_fix_image();
  ro_ctrl = 2 | 32'h10;
  part_ctrl[0] = 1;
  sa_bring_up_preloaded();
  sa_start_beam();
  slave_setup(bcr, $urandom_range(12, 1), $urandom_range(12, 1), $urandom_range(9, 0), 12000, 1);
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 6));
  wait_upstream_lock();
  sa_first_load();
  sa_clear_flags();
  wait_cycles($urandom_range(20000, 8000));

  // the reference domain alone
  sa_ref_reset($urandom_range(12, 2));
  host.read(RegFreqStatus, value);
  sa_status_checks();
  wait_cycles($urandom_range(20000, 8000));

  // the core domain alone, in the middle of a record
  do @(posedge clk); while (!(header_beat inside {[3 : 40]}));
  sa_core_reset($urandom_range(30, 2));
  host.write(RegSaUpstream, bcr);
  u_records.ready_mode = ReadyRandom;
  host.write(RegBcrCtrl, 32'h0001_0000);
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 6));
  wait_upstream_lock();
  reload_after_reset(GrpAll & ~GrpPreloaded);
  sa_status_checks();
  wait_cycles($urandom_range(20000, 8000));

  // a second core reset with TREADY low and the queue full
  u_records.ready_mode = ReadyLongLow;
  wait_cycles(6000);
  sa_core_reset($urandom_range(30, 2));
  u_records.ready_mode = ReadyRandom;
  host.write(RegSaUpstream, bcr);
  wait_upstream_lock();
  reload_after_reset(GrpAll & ~GrpPreloaded);
  wait_cycles(10000);
  sa_status_checks();
  u_upstream.l1a_rate  = 0;
  u_records.ready_mode = ReadyHigh;
  wait_cycles(4000);
  upstream_report();
endtask
`GCTP_SCENARIO(sa_resets)
