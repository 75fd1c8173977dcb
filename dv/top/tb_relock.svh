// RE-LOCK AT THE DECISION POINT
// Registered after the main block, like the hot-item scenarios. The scenario runs in the builds
// of the hot-item scenarios and, without the back door, in the stand-alone layout-size build.
`ifndef GCTP_NETLIST
`ifdef GCTP_PNR_STANDALONE
`ifdef GCTP_SCENARIO_SET
`define GCTP_RELOCK_SCENARIO(NAME) `ifdef GCTP_SCENARIO_``NAME `GCTP_SCENARIO_CLASS(NAME) `endif
`else
`define GCTP_RELOCK_SCENARIO(NAME) `GCTP_SCENARIO_CLASS(NAME)
`endif
`else
`define GCTP_RELOCK_SCENARIO(NAME) `GCTP_HOT_SCENARIO(NAME)
`endif

bit relock_host_on;
bit relock_close_each_orbit;

// Releases a closed block as soon as LB_STATUS.unreleased reads 1, and requests a close early in
// every orbit when asked.
task automatic relock_host();
  logic [31:0] value;
  fork
    while (relock_host_on) begin
      host.read(RegLbStatus, value);
      if (value[1]) host.write(RegLbCmd, 2);
      wait_cycles(100);
    end
    while (relock_host_on) begin
      wait_crossing(40);
      if (relock_close_each_orbit) host.write(RegLbCmd, 1);
    end
  join
endtask

// LB_STATUS after this orbit's decision point, then the timing registers early in the next orbit.
task automatic relock_orbit_reads();
  logic [31:0] value;
  wait_crossing(ORBIT - 1, 5);
  host.read(RegLbStatus, value);
  wait_crossing(20);
  status_checks();
  host.read(RegLbClosedNumber, value);
  host.read(RegLbClosedFirstOrbit, value);
  host.read(RegLbClosedOrbits, value);
endtask

// The pulse moves to local crossing ORBIT - back and stays there. Under one-orbit blocks a count
// of 1 re-locks on the second pulse, since a boundary is decided in the orbit of the first.
task automatic relock_pulse_moves(int count, int back);
  logic [31:0] start, value;
  int orbits, limit;
  host.write(RegTimCtrl, count);
  wait_crossing(100);
  host.read(RegRelocks, start);
  u_beam.pulse_at = (u_beam.pulse_at + ORBIT - back) % ORBIT;
  limit = ((count > 2) ? count : 2) + 1;
  orbits = 0;
  do begin
    relock_orbit_reads();
    host.read(RegRelocks, value);
    orbits++;
  end while (value == start && orbits < limit);
  if (value != start + 1) begin
    tb_error($sformatf("RELOCKS %0d, %0d orbits after the pulse moved to ORBIT-%0d (count %0d)",
                       value, orbits, back, count));

    // The pulse goes back to the unchanged numbering, so that the next case starts locked.
    wait_crossing(100);
    u_beam.pulse_at = (u_beam.pulse_at + back) % ORBIT;
  end

  // blocks of the new numbering
  repeat (2) relock_orbit_reads();
  host.read_burst(MonRecords, 1, 4'($urandom()));
  for (int q = 0; q < PARTS; q++) host.read_burst(MonClosed + 25'(8 * (1024 + q)), 0, 4'(q));
endtask

task automatic scenario_relock_decision();
  releaser_on = 0;
`ifdef GCTP_STANDALONE
  sa_bring_up();
`else
  bring_up();
`endif

  // one item per partition on an all-ones port, each at its own deterministic prescale
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  for (int q = 0; q < PARTS; q++) image_item(q, 0, q, 1 << q, 256 * (q + 2), 1);
  ports_round_robin();
`ifdef GCTP_STANDALONE
  sa_start_beam();
  sa_first_load();
`else
  load(GrpAll);
`endif

  relock_host_on = 1;
  relock_close_each_orbit = 0;
  fork
    relock_host();
    begin
      host.write(RegLbOrbits, 1);
      host.write(RegLbCtrl, 1);
      wait_orbits(1);
      relock_pulse_moves(1, 2);
      relock_pulse_moves(3, 2);
      relock_pulse_moves(1, 1);
      relock_pulse_moves(2, 3);

      // a close requested in every orbit instead of automatic blocks
      host.write(RegLbCtrl, 0);
      relock_close_each_orbit = 1;
      wait_orbits(1);
      relock_pulse_moves(1, 3);
      relock_close_each_orbit = 0;
      relock_host_on = 0;
    end
  join
  host.write(RegLbCmd, 2);
  wait_orbits(1);

  // A block that waits for its release is not deferred. LB_STATUS.waiting stays set while the
  // pulse re-locks at once, and the first decision point that finds the block not due clears it.
  host.write(RegLbCtrl, 1);
  wait_orbits(2);
  relock_pulse_moves(1, 2);
  host.write(RegLbCtrl, 0);
  repeat (2) relock_orbit_reads();
  host.write(RegLbCmd, 2);
  wait_orbits(1);
endtask
`GCTP_RELOCK_SCENARIO(relock_decision)
`endif
