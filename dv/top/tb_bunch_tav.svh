// PER-BUNCH TAV COUNTS
// Registered after the main block, like the hot-item scenarios, so that the random stream of every
// earlier scenario stays as it was. Each scenario is registered in the full-size builds and in the
// layout-size build of the hot-item scenarios, where a whole set is 8,192 beats.
`ifndef GCTP_NETLIST

task automatic tav_setup();
  releaser_on = 0;
  blocks_read = 0;
  last_lb_number = 0;
  tav_reads = 0;
  u_monitor.background_records = 0;
  u_monitor.background_tav = 1;
  u_monitor.background_gap_min = 300;
  u_monitor.background_gap_max = 1500;
endtask

// The build's bring-up. The image is built after it and goes in with tav_load().
task automatic tav_bring_up();
`ifdef GCTP_STANDALONE
  sa_bring_up();
`else
  bring_up();
`endif
endtask

// Loads the whole image with a boundary, which closes block 0.
task automatic tav_load();
`ifdef GCTP_STANDALONE
  sa_start_beam();
  sa_first_load();
`else
  load(GrpAll);
`endif
  last_lb_number = 1;
endtask

// Port 0 is all ones, so term 0 is set on every crossing, term 1 follows random generator 0 (a
// quarter of the crossings) and term 2 periodic generator 0 (every fifth crossing). No partition
// has dead-time, a bucket or a busy input, so a TAP is a TAV. With `every_item` every item fires
// on every crossing, otherwise each slot has an item on every crossing, one at random and one
// prescaled, and the first and last item pairs count.
task automatic tav_image(bit every_item);
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  image_wire_term(1, 384);
  image_wire_term(2, 388);
  rgen_thresh[0] = 24'h400000;
  pgen_period[0] = 5;
  pgen_start[0]  = 0;
  ports_round_robin();
  if (every_item) begin
    for (int i = 0; i < ITEMS; i++) image_item(i, 0, i % PARTS, 8'h01);
    return;
  end
  for (int s = 0; s < 8; s++) begin
    image_item(s * LANES + $urandom_range(LANES - 1, 0), 0, s % PARTS, 8'h01);
    image_item(s * LANES + $urandom_range(LANES - 1, 0), 1, (s + 1) % PARTS, 8'h02);
    image_item(s * LANES + $urandom_range(LANES - 1, 0), 2, (s + 2) % PARTS, 8'h04, 384, 1);
  end
  image_item(0, 0, 0, 8'h01);
  image_item(1, 1, 0, 8'h02);
  image_item(ITEMS - 2, 2, PARTS - 1, 8'h04);
  image_item(ITEMS - 1, 0, PARTS - 1, 8'h08, 640, 1);
endtask

// Asks for a boundary at the end of this orbit, or of the next when the decision is too close.
task automatic tav_request_close();
  int x;
  x = u_beam.aligned();
  if (x < 40 || x > ORBIT - 60) wait_crossing(40);
  host.write(RegLbCmd, 1);
endtask

// Stops the background bursts and reads at full speed, or goes back to random traffic.
int tav_keep_ready;
int tav_keep_delay;

task automatic tav_full_speed();
  u_monitor.enabled = 0;
  wait (!u_monitor.read_locked && !u_monitor.write_locked);
  tav_keep_ready = u_monitor.rready_percent;
  tav_keep_delay = u_monitor.arvalid_delay_max;
  u_monitor.rready_percent = 100;
  u_monitor.arvalid_delay_max = 0;
endtask

task automatic tav_random_speed();
  u_monitor.rready_percent = tav_keep_ready;
  u_monitor.arvalid_delay_max = tav_keep_delay;
  u_monitor.enabled = 1;
endtask

// Closed-set beats while MON_STATUS.closed_ready is 0: SLVERR with data zero.
task automatic tav_reads_unready();
  host.read_burst(tav_address(0, 0), 7, 4'h1);
  host.read_burst(tav_address($urandom_range(TavPairs - 1, 0), $urandom_range(ORBIT - 4, 0)), 3,
                  4'h2);
  host.read_burst(tav_address(TavPairs - 1, ORBIT - 2), 3, 4'h3);
endtask

// The whole closed set through the port, pair by pair along the crossings, each beat against the
// bank writes. Prints the beat rate.
task automatic tav_read_set();
  longint start, beats;
  tav_full_speed();
  start = cycle;
  beats = 0;
  for (int c = 0; c < TavPairs; c++)
    for (int b = 0; b < ORBIT; b += 256) begin
      int len;
      len = (ORBIT - b < 256) ? ORBIT - b : 256;
      host.read_burst(tav_address(c, b), len - 1, 4'(c));
      tav_check_last_burst(tav_address(c, b));
      beats += len;
    end
  $display("testbench: whole TAV set read, %0d beats in %0d cycles (%.3f cycles per beat)", beats,
           cycle - start, real'(cycle - start) / real'(beats));
  tav_random_speed();
endtask

// BURSTS AT THE REGION'S ENDS
task automatic tav_edges();
  int pair;
  tav_full_speed();
  pair = $urandom_range(TavPairs - 2, 0);

  // last crossings of a pair into the unmapped crossings at and above ORBIT
  host.read_burst(tav_address(0, ORBIT - 8), 15, 4'h4);
  tav_check_last_burst(tav_address(0, ORBIT - 8));
  host.read_burst(tav_address(TavPairs - 1, ORBIT - 128), 255, 4'h5);
  tav_check_last_burst(tav_address(TavPairs - 1, ORBIT - 128));

  // crossing 4095 into the next pair
  host.read_burst(tav_address(pair, 4088), 15, 4'h6);
  tav_check_last_burst(tav_address(pair, 4088));
  host.read_burst(tav_address(pair, 4096 - 100), 255, 4'h7);
  tav_check_last_burst(tav_address(pair, 4096 - 100));

  // the last pair into the pairs beyond the build, which in the central build are the start of
  // the map again, the address being formed modulo 2^25
  host.read_burst(tav_address(TavPairs - 1, 4088), 15, 4'h8);
  tav_check_last_burst(tav_address(TavPairs - 1, 4088));
  if (TavPairs < 512) begin
    host.read_burst(tav_address(TavPairs, 0), 15, 4'h9);
    tav_check_last_burst(tav_address(TavPairs, 0));
    host.read_burst(tav_address($urandom_range(511, TavPairs), $urandom_range(ORBIT - 1, 0)), 3,
                    4'hA);
  end

  // from the unmapped space below the region into its first crossings
  host.read_burst(25'h0FFFFF8, 7, 4'hB);
  tav_check_last_burst(25'h0FFFFF8);
  host.read_burst(25'h0FFFF00, 255, 4'hC);
  tav_check_last_burst(25'h0FFFF00);

  // other sizes and burst types, and a refused write
  u_monitor.read_burst(tav_address(pair, 16), 3, 4'hD, 3'd2);
  u_monitor.read_burst(tav_address(pair, 16), 3, 4'hE, 3'd3, 2'b00);
  u_monitor.read_burst(tav_address(pair, 16), 3, 4'hF, 3'd3, 2'b10);
  u_monitor.write_burst(tav_address(pair, 16), 3, 4'h1);
  tav_random_speed();
endtask

// The same low 24 address bits with bit 24 clear and set: counters, open set, histogram views
// and unmapped space against TAV bins.
task automatic tav_widest_bit();
  logic [24:0] low[6];
  low[0] = 25'(8 * $urandom_range(Counters - 4, 0));
  low[1] = MonOpen + 25'(8 * $urandom_range(Counters - 4, 0));
  low[2] = MonHist + 25'(8 * $urandom_range(24 * ORBIT - 4, 0));
  low[3] = MonPacked + 25'(8 * $urandom_range(12 * ORBIT - 4, 0));
  low[4] = 25'h0300000 + 25'(8 * $urandom_range(1000, 0));
  low[5] = 25'(8 * 4096 * $urandom_range(TavPairs - 1, 0) + 8 * $urandom_range(ORBIT - 4, 0));
  foreach (low[n]) begin
    host.read_burst(low[n], 3, 4'(n));
    host.read_burst(low[n] | 25'h1000000, 3, 4'(n));
    tav_check_last_burst(low[n] | 25'h1000000);
  end
endtask

// SEQUENTIAL BEAT RATE
// Bursts of 256 beats back to back with RREADY high, along one pair and across the end of a
// pair's crossings into the next. The rate counts from each address handshake to the last beat.
task automatic tav_beat_rate();
  longint start, cycles, worst;
  int pair, bursts;
  tav_full_speed();
  pair = $urandom_range(TavPairs - 2, 0);
  start = cycle;
  cycles = 0;
  worst = 0;
  bursts = 0;
  for (int b = 0; b + 256 <= ORBIT; b += 256) begin
    host.read_burst(tav_address(pair, b), 255, 4'h2);
    tav_check_last_burst(tav_address(pair, b));
    cycles += u_monitor.last_done - u_monitor.last_accepted;
    if (u_monitor.last_done - u_monitor.last_accepted > worst)
      worst = u_monitor.last_done - u_monitor.last_accepted;
    bursts++;
  end
  $display("testbench: TAV beat rate along a pair: %0d beats in %0d cycles from the address handshakes (%.3f cycles per beat, slowest burst %0d cycles), %0d cycles with the gaps between bursts",
           256 * bursts, cycles, real'(cycles) / real'(256 * bursts), worst, cycle - start);
  if (real'(cycles) > 1.1 * real'(256 * bursts))
    tb_error($sformatf("TAV bursts take %.3f cycles per beat with RREADY high",
                       real'(cycles) / real'(256 * bursts)));

  host.read_burst(tav_address(pair, 4096 - 128), 255, 4'h3);
  tav_check_last_burst(tav_address(pair, 4096 - 128));
  cycles = u_monitor.last_done - u_monitor.last_accepted;
  $display("testbench: TAV beat rate across the end of pair %0d: 256 beats in %0d cycles", pair,
           cycles);
  if (real'(cycles) > 1.1 * 256.0)
    tb_error($sformatf("a burst across the end of a pair takes %0d cycles for 256 beats", cycles));
  tav_random_speed();
endtask

// READS MEETING THE CHANGE-OVER
// A burst of 256 beats starts `lead` crossings before the boundary, so the record is queued in
// its middle; the beats before it return the block that closed at the boundary before, those
// after it SLVERR. More bursts follow while the drain runs.
logic [31:0] tav_status;

task automatic tav_changeover_read(int lead, int ready_percent);
  int pair;
  pair = $urandom_range(TavPairs - 1, 0);
  host.write(RegLbCmd, 2);
  tav_request_close();
  tav_full_speed();
  u_monitor.rready_percent = ready_percent;
  wait_crossing(ORBIT - 1 - lead, $urandom_range(9, 0));
  host.read_burst(tav_address(pair, $urandom_range(ORBIT - 256, 0)), 255, 4'h5);
  host.read_burst(tav_address(pair, 0), 63, 4'h6);
  host.read(RegMonStatus, tav_status);
  tav_reads_unready();
  tav_random_speed();
  wait_boundary(2);
  wait_closed_ready();
endtask

// PORT TESTS
task automatic scenario_tav_port();
  tav_setup();
  tav_bring_up();
  tav_image(0);
  tav_reads_unready();
  tav_load();

  // right after the boundary the drain of block 0 runs
  tav_reads_unready();
  wait_closed_ready();
  host.write(RegLbCmd, 2);

  // block 1 with counts, two orbits long
  wait_orbits(1);
  tav_request_close();
  wait_boundary(3);
  wait_closed_ready();
  read_closed_counters();
  if (tav_same_set()) tav_check_sums();
  tav_read_range(tav_address(0, 0), ORBIT, 1);
  tav_edges();
  tav_widest_bit();
  tav_beat_rate();
  tav_read_range(tav_address(TavPairs - 1, 0), ORBIT, 1);

  // bursts that meet the change-over, at full speed and with RREADY at 60 %
  tav_changeover_read($urandom_range(25, 1), 100);
  tav_changeover_read($urandom_range(12, 0), 100);
  tav_changeover_read($urandom_range(30, 10), 60);
  read_closed_counters();
  if (tav_same_set()) tav_check_sums();
  tav_read_range(tav_address($urandom_range(TavPairs - 1, 0), 0), ORBIT, 1);
  host.write(RegLbCmd, 2);
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(tav_port)

// EVERY ITEM ON EVERY CROSSING
// Every item fires on every crossing in partitions without dead-time, over automatic blocks of two
// orbits held by the release handshake. The dump of each closed set holds every bin, each equal
// to the block's orbit count, and the model compares them all. The layout size reads each set
// whole through the port as well; the full sizes read two whole pairs and a row.
task automatic scenario_tav_every_item();
  logic [31:0] orbits;
  int blocks;
  blocks = (ITEMS * ORBIT > 100_000) ? 1 : 3;
  tav_setup();
  u_monitor.background_tav = 0;
  tav_bring_up();
  tav_image(1);
  tav_load();
  wait_closed_ready();
  host.write(RegLbOrbits, 2);
  host.write(RegLbCtrl, 1);
  host.write(RegLbCmd, 2);
  for (int n = 0; n < blocks; n++) begin
    wait_boundary(4);
    wait_closed_ready();
    host.read(RegLbClosedOrbits, orbits);
    if (!tav_same_set()) begin
      tb_error("no dump of the closed TAV set");
    end else begin
      if (tav_lines != ITEMS * ORBIT)
        tb_error($sformatf("%0d of %0d TAV bins counted", tav_lines, ITEMS * ORBIT));
      for (int i = 0; i < ITEMS; i++)
        if (tav_sums[i] != longint'(ORBIT) * orbits)
          tb_error($sformatf("item %0d: TAV bins add up to %0d over %0d orbits", i, tav_sums[i],
                             orbits));
      $display("testbench: block of %0d orbits, %0d TAV bins dumped", orbits, tav_lines);
      read_closed_counters();
      tav_check_sums();
    end
    if (TavPairs * ORBIT <= 16384) begin
      tav_read_set();
    end else begin
      tav_read_range(tav_address(0, 0), ORBIT, 1);
      tav_read_range(tav_address(TavPairs - 1, 0), ORBIT, 1);
      tav_read_row();
    end
    blocks_read++;
    host.write(RegLbCmd, 2);
  end
  host.write(RegLbCtrl, 0);
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(tav_every_item)

// WHOLE SETS THROUGH THE PORT
// Automatic blocks of two orbits; software reads each closed set whole, one beat per cycle as far
// as the port allows, and only then releases it, so the next boundary waits for the release
// (51 orbits for a central set).
task automatic scenario_tav_whole_sets();
  logic [31:0] status;
  int sets;
  sets = (ITEMS * ORBIT > 100_000) ? 2 : 3;
  tav_setup();
  tav_bring_up();
  tav_image(0);
  tav_load();
  wait_closed_ready();
  host.write(RegLbOrbits, 2);
  host.write(RegLbCtrl, 1);
  host.write(RegLbCmd, 2);
  for (int n = 0; n < sets; n++) begin
    wait_boundary(4);
    wait_closed_ready();
    read_closed_counters();
    if (tav_same_set()) tav_check_sums();
    else tb_error("no dump of the closed TAV set");
    tav_read_set();
    host.read(RegLbStatus, status);
    if (status[1:0] != 2'b11)
      tb_error($sformatf("LB_STATUS %0h after the whole set: the boundary should wait for the release",
                         status));
    if (!tav_same_set()) tb_error("the closed TAV set changed before its release");
    blocks_read++;
    host.write(RegLbCmd, 2);
  end
  host.write(RegLbCtrl, 0);
  wait_orbits(1);
endtask
`GCTP_HOT_SCENARIO(tav_whole_sets)

final
  if (tav_dumps != 0 || tav_beats_checked != 0)
    $display("testbench: %0d TAV sets dumped, %0d TAV beats checked against the bank writes",
             tav_dumps, tav_beats_checked);

`endif
