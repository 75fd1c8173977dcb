// STRAY UPSTREAM BCR
// Registered after the main block, so that the random stream of every earlier scenario stays as it
// was, and only in the stand-alone build at the layout size, where an orbit is 256 crossings.
`ifdef GCTP_PNR_STANDALONE
`ifndef GCTP_NETLIST

localparam int StrayOffset = 64;  // crossings from the good BCR to the stray one
logic [31:0] stray_base[3];  // EARLY_ORBITS, MISSING_ORBITS and RELOCKS at the last check

// Reads the orbit-error counters, checks them against the counts expected since the last check,
// and clears the orbit flags of STATUS. A stray BCR must never give a missing orbit or a re-lock.
task automatic stray_counts_check(string phase, int early);
  logic [31:0] now[3];
  logic [31:0] value;
  host.read(RegEarlyOrbits, now[0]);
  host.read(RegMissingOrbits, now[1]);
  host.read(RegRelocks, now[2]);
  host.read(RegTimStatus, value);
  host.read(RegSaStatus, value);
  host.read(RegStatus, value);
  $display("testbench: %s, %0d early orbits, %0d missing, %0d re-locks, STATUS 0x%03h", phase,
           now[0] - stray_base[0], now[1] - stray_base[1], now[2] - stray_base[2], value);
  if (now[0] - stray_base[0] != early)
    tb_error($sformatf("%s: %0d early orbits, expected %0d", phase, now[0] - stray_base[0], early));
  if (now[1] != stray_base[1])
    tb_error($sformatf("%s: MISSING_ORBITS rose by %0d", phase, now[1] - stray_base[1]));
  if (now[2] != stray_base[2])
    tb_error($sformatf("%s: RELOCKS rose by %0d", phase, now[2] - stray_base[2]));
  if (value[2] || value[3] || value[1] != (early != 0))
    tb_error($sformatf("%s: STATUS 0x%03h, orbit flags not as expected", phase, value));
  host.write(RegStatus, 32'hE);
  host.read(RegStatus, value);
  stray_base = now;
endtask

// Sends `count` stray BCRs on the event numbered `crossing`, one per orbit, and waits until the
// pulse of the last one is past.
task automatic stray_bcrs(int crossing, int count);
  u_upstream.stray_bcr_crossing = crossing;
  u_upstream.stray_bcrs = count;
  wait_orbits(count + 1);
  wait_crossing(StrayOffset + 40);
  if (u_upstream.stray_bcrs != 0) tb_error("the upstream processor did not send every stray BCR");
  sa_status_checks();
endtask

// The upstream processor sends its BCR on crossing B, with the counter locked to it. A stray BCR
// on crossing B + 64 comes while the good pulse is still due, one on B - 64 is still due when the
// good BCR comes, and each must give its own pulse. The good pulse keeps clearing the re-lock
// candidate, so a stray BCR every orbit gives one early orbit per orbit and no re-lock. Only the
// orbit-error busy is enabled, and busy_out holds back the upstream L1As with it.
task automatic scenario_sa_stray_bcr();
  int bcr;
  bcr = $urandom_range(ORBIT - StrayOffset - 8, StrayOffset + 6);
  gate_count_setup();
  random_links(0);
  u_records.ready_mode = ReadyRandom;
  u_records.ready_percent = 80;
  sa_bring_up();
  random_image(ITEMS / 4, TERMS);
  for (int t = 0; t < TERMS; t++)
    for (int k = 0; k < 8; k++)
      if (term_sel[t][k] < 384) term_sel[t][k] = $urandom_range(32 * IN_PORTS - 1, 0);
  sa_fix_image();
  part_ctrl[0] = 32'h2;
  part_busy[0] = 0;
  part_deadtime[0] = 0;
  ro_ctrl = 1 | 32'h10;
  cal_ctrl = 0;
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  sa_start_beam();
  push_hist_sel();
  slave_setup(bcr, $urandom_range(15, 0), $urandom_range(15, 0), $urandom_range(9, 0), 16000, 0);
  host.write(RegSaBusyThresh, busy_thresh(round_trip() + 1, round_trip() + 3));
  wait_upstream_lock();
  sa_first_load();
  last_lb_number = 1;
  gate_read_block(0);
  host.write(RegTimCtrl, 2);
  sa_clear_flags();
  wait_orbits(1);
  status_checks();
  host.read(RegEarlyOrbits, stray_base[0]);
  host.read(RegMissingOrbits, stray_base[1]);
  host.read(RegRelocks, stray_base[2]);

  // one stray BCR after the good one
  stray_bcrs(bcr + StrayOffset, 1);
  stray_counts_check("stray BCR after the good one", 1);

  // one stray BCR before the good one
  wait_upstream_lock();
  stray_bcrs(bcr - StrayOffset, 1);
  stray_counts_check("stray BCR before the good one", 1);

  // a stray BCR every orbit, with TIM_CTRL.relock_count at 2
  wait_upstream_lock();
  stray_bcrs(bcr + StrayOffset, 6);
  stray_counts_check("stray BCR every orbit", 6);

  // the block of all three read back
  wait_upstream_lock();
  wait_orbits(1);
  status_checks();
  host.write(RegLbCmd, 1);
  gate_read_block(1);
  u_upstream.l1a_rate  = 0;
  u_records.ready_mode = ReadyHigh;
  wait_cycles(2200);
  upstream_report();
endtask

`ifdef GCTP_SCENARIO_SET
`ifdef GCTP_SCENARIO_sa_stray_bcr
`GCTP_SCENARIO_CLASS(sa_stray_bcr)
`endif
`else
`GCTP_SCENARIO_CLASS(sa_stray_bcr)
`endif

`endif
`endif
