// Counter engine test against an independent count of every event, block by block.
module tb;

`ifdef COUNTERS_SMALL
  localparam int ITEMS = 16;
  localparam int PARTS = 2;
  localparam int IN_PORTS = 1;
  localparam int TW_PORTS = 2;
  localparam int BLOCKS = 60;  // blocks compared between resets
`else
  localparam int ITEMS = 1024;
  localparam int PARTS = 4;
  localparam int IN_PORTS = 12;
  localparam int TW_PORTS = 32;
  localparam int BLOCKS = 6;
`endif
  localparam int LANES = ITEMS / 8;
  localparam int INPUTS = 400;
  localparam int SRCS = 7;
  localparam int GROUPS = 1024;
  localparam int INDICES = 4 * GROUPS;
  localparam int MAPPED = 3568;
  localparam int BASE_TAP = 1024;
  localparam int BASE_TAV = 2048;
  localparam int BASE_IN = 3072;
  localparam int BASE_BUSY = 3472;
  localparam int BASE_PART = 3504;
  localparam int RING = 16;
  localparam int SLOTS = 4;  // block count slots, by block number modulo 4
  localparam int SNAP_EVERY = 8;
  localparam int SNAPS = 48;
  localparam int LONG_BLOCK = 70_000;

  // Limits taken from the specification and the requirements
  localparam int DRAIN_LIMIT = 240;  // crossings from the change-over to the drain end
  localparam int FLUSH_LIMIT = 256;  // crossings between two flushes of one counter
  localparam int LOWER_LAG = FLUSH_LIMIT + 8;  // an event this old shows in the open set
  localparam int READ_PIPE = 4;  // fixed read pipeline allowed on top of one crossing
  localparam int READ_LIMIT = 10 + READ_PIPE;
  localparam int PRINT_LIMIT = 200;  // protocol and timing errors
  localparam int VALUE_PRINT_LIMIT = 3000;  // counter values

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b0;

  // DUT PORTS
  logic [3:0] phase;
  logic phase_locked;
  logic xing_valid;
  logic blk_parity;
  logic dec_valid;
  logic dec_blk_first;
  logic [INPUTS-1:0] in_bits;
  logic tbp_valid;
  logic [2:0] tbp_slot;
  logic [LANES-1:0] tbp_bits;
  logic tbp_blk_first;
  logic tap_valid;
  logic [2:0] tap_slot;
  logic [LANES-1:0] tap_bits;
  logic tap_blk_first;
  logic tav_valid;
  logic [2:0] tav_slot;
  logic [LANES-1:0] tav_bits;
  logic [TW_PORTS-1:0] busy_sample;
  logic [PARTS-1:0] res_l1a;
  logic [PARTS-1:0] res_tap_or;
  logic [PARTS-1:0] res_veto;
  logic [SRCS*PARTS-1:0] res_veto_src;
  logic cnt_rd_valid;
  logic cnt_rd_open;
  logic [9:0] cnt_rd_group;
  wire cnt_rd_ack;
  wire [191:0] cnt_rd_data;
  wire cnt_closed_ready;
  wire cnt_draining;
  wire ev_closed_ready;

  gctp_counters #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .blk_parity(blk_parity),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .in_bits(in_bits),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .busy_sample(busy_sample),
      .res_l1a(res_l1a),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .cnt_rd_valid(cnt_rd_valid),
      .cnt_rd_open(cnt_rd_open),
      .cnt_rd_group(cnt_rd_group),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rd_data(cnt_rd_data),
      .cnt_closed_ready(cnt_closed_ready),
      .cnt_draining(cnt_draining),
      .ev_closed_ready(ev_closed_ready)
  );

  // COUNTER MAP
  function automatic bit has_counter(int k);
    int j;
    if (k < BASE_TAP) return k < ITEMS;
    if (k < BASE_TAV) return k - BASE_TAP < ITEMS;
    if (k < BASE_IN) return k - BASE_TAV < ITEMS;
    if (k < BASE_BUSY) begin
      j = k - BASE_IN;
      return j < 32 * IN_PORTS || j >= 384;
    end
    if (k < BASE_PART) return k - BASE_BUSY < TW_PORTS;
    if (k < MAPPED) return (k - BASE_PART) / 16 < PARTS && (k - BASE_PART) % 16 < 10;
    return 0;
  endfunction

  // Input bits the build never drives: reserved internal bits and calibration bits of absent
  // partitions. Bits of absent ports are driven with noise and must not count.
  function automatic bit input_quiet(int j);
    if (j >= 394) return 1;
    if (j >= 390) return j - 390 >= PARTS;
    return 0;
  endfunction

  bit group_present[GROUPS];
  int present_groups[$];

  // Inputs forced low and inputs with a counter, from the two functions above
  logic [INPUTS-1:0] quiet_inputs;
  logic [INPUTS-1:0] counted_inputs;

  // TEST STATE
  longint cyc = 0;
  int errors = 0;
  int printed = 0;
  int printed_values = 0;
  int block_mismatches = 0;
  int epoch = 0;
  always @(posedge clk) cyc <= cyc + 1;

  function automatic void fail(string what);
    errors++;
    if (printed < PRINT_LIMIT) $error("%s (cycle %0d)", what, cyc);
    else if (printed == PRINT_LIMIT) $display("[counters] further errors are counted, not printed");
    printed++;
  endfunction

  function automatic void fail_value(string what, bit closed);
    errors++;
    block_mismatches += closed;
    if (printed_values < VALUE_PRINT_LIMIT) $error("%s (cycle %0d)", what, cyc);
    else if (printed_values == VALUE_PRINT_LIMIT)
      $display("[counters] further value mismatches are counted, not printed");
    printed_values++;
  endfunction

  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  function automatic int ring(int n);
    return ((n % RING) + RING) % RING;
  endfunction

  // EPOCH AND SCHEDULE STATE
  // Crossing 0 of an epoch is the crossing of the phase lock; its phase 0 is the strobe cycle,
  // which the unit still sees unlocked.
  bit verbose = $test$plusargs("verbose");
  int reset_left = 0;
  int reset_request = 0;
  bit running = 0;
  longint lock_cyc = 0;
  int xlock = 3;  // crossing lock, the first event
  int tbp_first = 16;  // cycle of TBP slot 0 from phase 0 of the event's crossing
  int tap_first = 19;
  bit rst_at_edge = 1;  // rst_n as the last rising edge took it

  // Blocks: numbers are global so that block count slots never mix epochs
  int next_block = 0;
  int blk_cur;  // block of the newest generated crossing
  bit parity_cur;
  int blk_start[int];  // first crossing of each block, in its epoch
  longint count[SLOTS][INDICES];
  int slot_block[SLOTS];

  // Boundary decisions
  int bnd_xc = -1;  // crossing of the decided boundary
  int co_xc = -1;  // change-over crossing, bnd_xc + 3
  bit co_active = 0;
  bit drain_active = 0;
  bit released = 1;
  int target_xc = 0;
  int open_blk = -1;
  int open_prev = -1;
  int closed_model = -1;  // block that closed at the last change-over
  int blocks_closed = 0;
  int blocks_compared = 0;
  int blocks_partial = 0;
  bit next_tight = 0;
  bit next_long = 0;
  int long_blk = -1;
  longint progress_cyc = 0;

  // Per-crossing stimulus rings
  bit ev_ring[RING];
  bit first_ring[RING];
  bit parity_ring[RING];
  logic [LANES-1:0] tbp_ring[RING][8];
  logic [LANES-1:0] tap_ring[RING][8];
  logic [LANES-1:0] tav_ring[RING][8];
  logic [INPUTS-1:0] in_ring[RING];
  logic [TW_PORTS-1:0] busy_ring[RING];
  logic [PARTS-1:0] l1a_ring[RING];
  logic [PARTS-1:0] tapor_ring[RING];
  logic [PARTS-1:0] veto_ring[RING];
  logic [SRCS*PARTS-1:0] src_ring[RING];

  // Snapshots of the open block's counts for the lower bound of open-set reads
  longint snap[SNAPS][INDICES];
  int snap_xc[SNAPS];
  int snap_blk[SNAPS];

  // Profiles: level 0 every event, 1 half, 2 one in eight, 3 one in 64, other bits never
  logic [LANES-1:0] item_mask[3][8][4];
  logic [INPUTS-1:0] in_mask[4];
  logic [TW_PORTS-1:0] busy_mask[4];
  int part_tap_pct[PARTS];
  int part_src_pct[PARTS][SRCS];
  int quiet_until = -1;

  // Statistics
  longint n_events = 0;
  int reads_open = 0;
  int reads_closed = 0;
  int checked_closed = 0;
  int checked_open = 0;
  int lower_checks = 0;
  int lat_min = 1000;
  int lat_max = 0;
  int reset_read_lat = -1;
  int drain_min = 1 << 30;
  int drain_max = 0;
  int block_min = 1 << 30;
  int block_max = 0;
  int mismatches_closed = 0;

  // PROFILES
  function automatic int pick_level();
    int r = $urandom_range(99);
    if (r < 12) return 0;
    if (r < 27) return 1;
    if (r < 45) return 2;
    if (r < 60) return 3;
    return 4;
  endfunction

  function automatic void new_profile(bit everything);
    int lv;
    for (int kind = 0; kind < 3; kind++) begin
      for (int s = 0; s < 8; s++) begin
        for (int v = 0; v < 4; v++) item_mask[kind][s][v] = '0;
        for (int l = 0; l < LANES; l++) begin
          // TAP and TAV pass most of what precedes them, so that all three counters run high
          lv = everything ? 0 : (kind > 0 && pct(50)) ? 0 : pick_level();
          if (lv < 4) item_mask[kind][s][lv][l] = 1'b1;
        end
      end
    end
    for (int v = 0; v < 4; v++) in_mask[v] = '0;
    for (int j = 0; j < INPUTS; j++) begin
      lv = everything ? 0 : pick_level();
      if (lv < 4) in_mask[lv][j] = 1'b1;
    end
    for (int v = 0; v < 4; v++) busy_mask[v] = '0;
    for (int r = 0; r < TW_PORTS; r++) begin
      lv = everything ? 0 : pick_level();
      if (lv < 4) busy_mask[lv][r] = 1'b1;
    end
    for (int q = 0; q < PARTS; q++) begin
      int choice[4] = '{0, 3, 50, 100};
      part_tap_pct[q] = everything ? 100 : choice[$urandom_range(3)];
      for (int s = 0; s < SRCS; s++) begin
        int src_choice[4] = '{0, 2, 30, 100};
        part_src_pct[q][s] = everything ? 100 : src_choice[$urandom_range(3)];
      end
    end
  endfunction

  function automatic logic [LANES-1:0] rand_lanes();
    logic [32*((LANES+31)/32)-1:0] v;
    for (int b = 0; b < LANES; b += 32) v[b+:32] = $urandom;
    return v[LANES-1:0];
  endfunction

  function automatic logic [LANES-1:0] draw_lanes(logic [LANES-1:0] m[4]);
    logic [LANES-1:0] r1 = rand_lanes();
    logic [LANES-1:0] r2 = rand_lanes() & r1 & rand_lanes();
    logic [LANES-1:0] r3 = r2 & rand_lanes() & rand_lanes() & rand_lanes();
    return m[0] | (m[1] & r1) | (m[2] & r2) | (m[3] & r3);
  endfunction

  function automatic logic [INPUTS-1:0] rand_inputs();
    logic [INPUTS-1:0] v;
    for (int b = 0; b < INPUTS; b += 16) v[b+:16] = 16'($urandom);
    return v;
  endfunction

  function automatic logic [INPUTS-1:0] draw_inputs();
    logic [INPUTS-1:0] r1 = rand_inputs();
    logic [INPUTS-1:0] r2 = rand_inputs() & r1 & rand_inputs();
    logic [INPUTS-1:0] r3 = r2 & rand_inputs() & rand_inputs() & rand_inputs();
    return in_mask[0] | (in_mask[1] & r1) | (in_mask[2] & r2) | (in_mask[3] & r3);
  endfunction

  function automatic logic [TW_PORTS-1:0] draw_busy();
    logic [TW_PORTS-1:0] r1 = TW_PORTS'($urandom);
    logic [TW_PORTS-1:0] r2 = TW_PORTS'($urandom) & r1 & TW_PORTS'($urandom);
    logic [TW_PORTS-1:0] r3 = r2 & TW_PORTS'($urandom) & TW_PORTS'($urandom) & TW_PORTS'($urandom);
    return busy_mask[0] | (busy_mask[1] & r1) | (busy_mask[2] & r2) | (busy_mask[3] & r3);
  endfunction

  // BLOCK LENGTHS
  // Most blocks end as soon as the drain and the readout allow, which also makes late boundaries.
  function automatic int next_length();
    int r = $urandom_range(99);
    if (r < 35) return 0;
    if (r < 75) return $urandom_range(400);
    if (r < 93) return 400 + $urandom_range(1100);
    return 1500 + $urandom_range(2500);
  endfunction

  function automatic void open_block(int x);
    int slot;
    blk_cur = next_block++;
    slot = blk_cur % SLOTS;
    slot_block[slot] = blk_cur;
    for (int k = 0; k < INDICES; k++) count[slot][k] = 0;
    blk_start[blk_cur] = x;
    target_xc = next_tight ? x : x + next_length();
    next_tight = 0;
    if (pct(70)) new_profile(pct(10));

    // a block of more than 2^16 events with every counter on every event, for the upper bits
    if (next_long) begin
      next_long = 0;
      long_blk  = blk_cur;
      target_xc = x + LONG_BLOCK;
      new_profile(1);
      $display("[counters] block %0d runs for %0d crossings", blk_cur, LONG_BLOCK);
    end
  endfunction

  // STIMULUS AND COUNT OF ONE CROSSING, MADE AT ITS PHASE 0
  function automatic void make_crossing(int x);
    int k = ring(x);
    bit ev = (x >= xlock);
    bit first = ev && (x == bnd_xc);
    bit quiet;
    int slot;
    logic [SRCS-1:0] src;
    if (first) begin
      block_min  = (x - blk_start[blk_cur] < block_min) ? x - blk_start[blk_cur] : block_min;
      block_max  = (x - blk_start[blk_cur] > block_max) ? x - blk_start[blk_cur] : block_max;
      parity_cur = ~parity_cur;
      open_block(x);
    end
    if (ev && quiet_until < x && blk_cur != long_blk && $urandom_range(2999) == 0)
      quiet_until = x + 100 + $urandom_range(1400);
    quiet = ev && x <= quiet_until;
    ev_ring[k] = ev;
    first_ring[k] = first;
    parity_ring[k] = parity_cur;

    // The bunch-group bits of the first two events are zero, so they carry no TBP.
    for (int s = 0; s < 8; s++) begin
      if (ev && !quiet && x >= xlock + 2) begin
        tbp_ring[k][s] = draw_lanes(item_mask[0][s]);
        tap_ring[k][s] = tbp_ring[k][s] & draw_lanes(item_mask[1][s]);
        tav_ring[k][s] = tap_ring[k][s] & draw_lanes(item_mask[2][s]);
      end else begin
        tbp_ring[k][s] = '0;
        tap_ring[k][s] = '0;
        tav_ring[k][s] = '0;
      end
    end
    if (!ev) in_ring[k] = rand_inputs();
    else if (quiet) in_ring[k] = '0;
    else in_ring[k] = draw_inputs();
    for (int j = 32 * IN_PORTS; j < 384; j++) in_ring[k][j] = 1'($urandom);
    in_ring[k] &= ~quiet_inputs;
    busy_ring[k]  = !ev ? TW_PORTS'($urandom) : quiet ? '0 : draw_busy();
    l1a_ring[k]   = '0;
    tapor_ring[k] = '0;
    veto_ring[k]  = '0;
    src_ring[k]   = '0;
    if (ev && !quiet) begin
      for (int q = 0; q < PARTS; q++) begin
        for (int s = 0; s < SRCS; s++) src[s] = pct(part_src_pct[q][s]);
        src_ring[k][SRCS*q+:SRCS] = src;
        veto_ring[k][q] = |src;
        tapor_ring[k][q] = pct(part_tap_pct[q]);
        l1a_ring[k][q] = tapor_ring[k][q] & ~veto_ring[k][q];
      end
    end
    if (!ev) return;

    // independent count of the event
    n_events++;
    slot = blk_cur % SLOTS;
    for (int s = 0; s < 8; s++) begin
      if (tbp_ring[k][s] == 0) continue;
      for (int l = 0; l < LANES; l++) begin
        if (tbp_ring[k][s][l]) count[slot][s*LANES+l]++;
        if (tap_ring[k][s][l]) count[slot][BASE_TAP+s*LANES+l]++;
        if (tav_ring[k][s][l]) count[slot][BASE_TAV+s*LANES+l]++;
      end
    end
    for (int j = 0; j < INPUTS; j++) begin
      if (in_ring[k][j] && counted_inputs[j]) count[slot][BASE_IN+j]++;
    end
    for (int r = 0; r < TW_PORTS; r++) if (busy_ring[k][r]) count[slot][BASE_BUSY+r]++;
    for (int q = 0; q < PARTS; q++) begin
      int base = BASE_PART + 16 * q;
      count[slot][base] += l1a_ring[k][q];
      count[slot][base+1] += tapor_ring[k][q];
      count[slot][base+2] += veto_ring[k][q];
      for (int s = 0; s < SRCS; s++) count[slot][base+3+s] += src_ring[k][SRCS*q+s];
    end
  endfunction

  function automatic void take_snapshot(int x);
    int n = (x / SNAP_EVERY) % SNAPS;
    int slot = blk_cur % SLOTS;
    for (int k = 0; k < INDICES; k++) snap[n][k] = count[slot][k];
    snap_xc[n]  = x;
    snap_blk[n] = blk_cur;
  endfunction

  // EPOCH START AND RESET
  function automatic void start_epoch();
    epoch++;
    running = 1;
    lock_cyc = cyc + 2 + $urandom_range(25);
    xlock = pct(70) ? 1 + $urandom_range(5) : 20 + $urandom_range(60);
    tbp_first = 10 + $urandom_range(6);
    tap_first = tbp_first + 1 + $urandom_range(18 - tbp_first);
    parity_cur = 0;
    bnd_xc = -1;
    co_xc = -1;
    co_active = 0;
    drain_active = 0;
    released = 1;
    quiet_until = -1;
    for (int n = 0; n < SNAPS; n++) snap_xc[n] = -1;
    new_profile(0);
    next_tight = 0;
    open_block(xlock);
    open_prev = -1;
    open_blk = blk_cur;
    closed_model = -1;
    $display(
        "[counters] epoch %0d: phase lock at cycle %0d, crossing lock at crossing %0d, TBP slot 0 at cycle %0d, TAP at %0d",
        epoch, lock_cyc, xlock, tbp_first, tap_first);
  endfunction

  // READER STATE
  localparam int R_IDLE = 0;
  localparam int R_WAIT = 1;
  localparam int R_DROP = 2;
  int rd_state = R_IDLE;
  int rd_gap = 0;
  longint rd_start;
  bit rd_is_open;
  int rd_grp;
  bit rd_from_list;
  bit rd_after_reset = 0;
  int rd_ready_epoch;
  bit rd_ready_at_req;
  int rd_open_a;
  int rd_open_b;
  int ready_epoch = 0;
  int ready_blk = -1;
  int readout[$];
  longint last_open[INDICES];
  int last_open_blk[INDICES];

  // OUTPUT CHECKER STATE
  bit reset_drain = 0;
  longint reset_exit_cyc = 0;
  int reset_drain_len = 0;
  int reset_drain_max = 0;
  int reset_draining = 0;
  bit prev_draining = 0;
  bit prev_ready = 0;
  bit prev_ev = 0;
  bit drain_rose = 0;
  bit drain_fell = 0;
  bit ev_seen = 0;
  bit ready_rose = 0;
  longint drain_start_cyc;
  longint fall_cyc;
  longint ev_cyc;
  longint rise_cyc;
  int fall_offset = 0;
  int rise_offset = 0;

  function automatic longint rel();
    return cyc - lock_cyc;
  endfunction

  function automatic int crossing_now();
    return (rel() >= 0) ? int'(rel() / 10) : -1;
  endfunction

  // Blocks whose set the open set may hold at this moment: both around a change-over
  function automatic void open_candidates(output int a, output int b);
    a = open_blk;
    b = (co_xc >= 0 && crossing_now() == co_xc && open_prev >= 0) ? open_prev : open_blk;
  endfunction

  // CHECKS OF ONE ANSWER
  function automatic bit open_ok(int blk, int k, longint seen, output string why);
    longint upper;
    longint lower;
    int t;
    int xs;
    int n;
    if (blk < 0 || slot_block[blk%SLOTS] != blk) begin
      why = "no open block";
      return 0;
    end
    upper = count[blk%SLOTS][k];
    if (seen > upper) begin
      why = $sformatf("above the %0d events of block %0d so far", upper, blk);
      return 0;
    end
    t  = crossing_now() - LOWER_LAG;
    xs = (t / SNAP_EVERY) * SNAP_EVERY;
    n  = (xs / SNAP_EVERY) % SNAPS;
    if (t >= 0 && xs >= blk_start[blk] && snap_xc[n] == xs && snap_blk[n] == blk) begin
      lower = snap[n][k];
      lower_checks++;
      if (seen < lower) begin
        why = $sformatf("below the %0d events of block %0d up to crossing %0d", lower, blk, xs);
        return 0;
      end
    end
    if (last_open_blk[k] == blk && seen < last_open[k]) begin
      why = $sformatf("below the %0d read earlier in block %0d", last_open[k], blk);
      return 0;
    end
    why = "";
    return 1;
  endfunction

  function automatic void check_answer();
    int lat;
    longint from;
    int ack_a;
    int ack_b;
    bit closed_valid;
    // Before the phase lock the engine has no read phases, so the wait counts from the lock.
    from = (rd_start > lock_cyc + 1 || cyc <= lock_cyc + 1) ? rd_start : lock_cyc + 1;
    lat  = int'(cyc - from);
    if (rd_after_reset) begin
      reset_read_lat = int'(cyc - rd_start);
      rd_after_reset = 0;
    end else if (rd_start > lock_cyc + 1) begin
      lat_min = (lat < lat_min) ? lat : lat_min;
      lat_max = (lat > lat_max) ? lat : lat_max;
    end
    if (lat > READ_LIMIT) begin
      fail($sformatf(
           "read of group %0d (%s set) answered after %0d cycles, limit %0d",
           rd_grp,
           rd_is_open ? "open" : "closed",
           lat,
           READ_LIMIT
           ));
    end
    if ($isunknown(cnt_rd_data)) begin
      if (rd_is_open || (cnt_closed_ready && rd_ready_at_req)) begin
        fail($sformatf(
             "read of group %0d (%s set): unknown bits in %h",
             rd_grp,
             rd_is_open ? "open" : "closed",
             cnt_rd_data
             ));
      end
    end
    if (!rd_is_open) begin
      reads_closed++;
      closed_valid = rd_ready_at_req && cnt_closed_ready && rd_ready_epoch == ready_epoch;
      if (!closed_valid) begin
        if (rd_from_list && rd_ready_epoch == ready_epoch) readout.push_back(rd_grp);
        return;
      end
      for (int j = 0; j < 4; j++) begin
        int k = 4 * rd_grp + j;
        logic [47:0] seen = cnt_rd_data[48*j+:48];
        longint want = count[ready_blk%SLOTS][k];
        checked_closed++;
        if (seen !== 48'(want)) begin
          mismatches_closed++;
          fail_value(
              $sformatf(
              "closed set: counter %0d block %0d expected %0d seen %0d", k, ready_blk, want, seen),
              1);
        end
      end
      if (rd_from_list && readout.size() == 0) begin
        blocks_compared++;
        released = 1;
        progress_cyc = cyc;
        $display("[counters] block %0d compared at crossing %0d, %0d blocks so far", ready_blk,
                 crossing_now(), blocks_compared);
        if (block_mismatches > 0) begin
          $display("[counters] block %0d: %0d closed-set counters differ", ready_blk,
                   block_mismatches);
        end
      end
      return;
    end
    reads_open++;
    open_candidates(ack_a, ack_b);
    for (int j = 0; j < 4; j++) begin
      int k = 4 * rd_grp + j;
      longint seen = longint'(cnt_rd_data[48*j+:48]);
      string why_a;
      string why_b;
      string why_c;
      string why_d;
      bit ok;
      checked_open++;
      ok = open_ok(ack_a, k, seen, why_a);
      if (!ok && ack_b != ack_a) ok = open_ok(ack_b, k, seen, why_b);
      if (!ok && rd_open_a != ack_a) ok = open_ok(rd_open_a, k, seen, why_c);
      if (!ok && rd_open_b != ack_a) ok = open_ok(rd_open_b, k, seen, why_d);
      if (!ok) begin
        fail_value($sformatf("open set: counter %0d block %0d seen %0d, %s", k, ack_a, seen, why_a),
                   0);
      end else if (ack_a == ack_b && rd_open_a == ack_a && rd_open_b == ack_a) begin
        last_open[k] = seen;
        last_open_blk[k] = ack_a;
      end
    end
  endfunction

  // Picks and starts the next read, or counts down the gap before it.
  function automatic void reader_next();
    int r;
    if (rd_gap > 0) begin
      rd_gap--;
      return;
    end
    rd_from_list = 0;
    if (readout.size() > 0 && cnt_closed_ready && pct(85)) begin
      rd_is_open = 0;
      rd_grp = readout.pop_front();
      rd_from_list = 1;
    end else begin
      rd_is_open = pct(60);
      r = $urandom_range(99);
      if (r < 75) rd_grp = present_groups[$urandom_range(present_groups.size()-1)];
      else rd_grp = $urandom_range(GROUPS - 1);
    end
    start_read();
  endfunction

  function automatic void start_read();
    cnt_rd_valid = 1'b1;
    cnt_rd_open = rd_is_open;
    cnt_rd_group = 10'(rd_grp);
    rd_start = cyc;
    rd_ready_at_req = cnt_closed_ready;
    rd_ready_epoch = ready_epoch;
    open_candidates(rd_open_a, rd_open_b);
    rd_state = R_WAIT;
  endfunction

  function automatic void reader_step();
    if (rd_state == R_WAIT) begin
      if (cnt_rd_ack === 1'b1) begin
        check_answer();
        rd_state = R_DROP;
      end else if (cnt_rd_ack !== 1'b0) begin
        fail($sformatf("cnt_rd_ack is %b", cnt_rd_ack));
      end else if (cyc - rd_start > 400 && cyc > lock_cyc + 400) begin
        $fatal(1, "read of group %0d (%s set) not answered in 400 cycles", rd_grp,
               rd_is_open ? "open" : "closed");
      end
    end else if (rd_state == R_DROP) begin
      if (cnt_rd_ack !== 1'b0) fail("cnt_rd_ack high for more than one cycle");
      cnt_rd_valid = 1'b0;
      cnt_rd_open  = 1'($urandom);
      cnt_rd_group = 10'($urandom);
      if (readout.size() > 0) rd_gap = pct(90) ? 0 : 1 + $urandom_range(4);
      else begin
        int pick = $urandom_range(19);
        case (pick)
          0, 1, 2, 3: rd_gap = 1 + $urandom_range(15);
          4: rd_gap = 40 + $urandom_range(200);
          default: rd_gap = 0;
        endcase
      end
      rd_state = R_IDLE;
    end else begin
      if (cnt_rd_ack !== 1'b0) fail("cnt_rd_ack without a request");
      reader_next();
    end
  endfunction

  // OUTPUT TIMING CHECKS
  function automatic void checker_step();
    int c = crossing_now();
    if ($isunknown({cnt_draining, cnt_closed_ready, ev_closed_ready})) begin
      fail($sformatf(
           "unknown status: draining %b closed_ready %b ev_closed_ready %b",
           cnt_draining,
           cnt_closed_ready,
           ev_closed_ready
           ));
    end

    // The engine may hold cnt_draining from reset on, for a pass of its own; the sequencer then
    // only waits. The specification is silent on it, so it is measured, not judged.
    if (reset_drain) begin
      if (cnt_draining === 1'b1) begin
        reset_drain_len = int'(cyc - reset_exit_cyc) + 1;
        reset_drain_max = (reset_drain_len > reset_drain_max) ? reset_drain_len : reset_drain_max;
        prev_draining   = 1'b1;
      end else begin
        reset_drain   = 0;
        prev_draining = 1'b0;
      end
    end

    // cnt_draining holds the sequencer from the first event n0 of the block to the end of the
    // drain, which starts with the change-over in crossing n0 + 3
    if (cnt_draining && !prev_draining) begin
      if (!(co_active && c >= bnd_xc && c <= co_xc) || drain_rose) begin
        fail($sformatf(
             "cnt_draining rose in crossing %0d, block begins in crossing %0d",
             c,
             co_active ? bnd_xc : -1
             ));
      end
      drain_rose = 1;
    end
    if (!cnt_closed_ready && prev_ready) begin
      if (readout.size() > 0) begin
        blocks_partial++;
        readout.delete();
      end
      if (!(co_active && c == co_xc)) begin
        fail($sformatf(
             "cnt_closed_ready fell in crossing %0d, change-over due in crossing %0d",
             c,
             co_active ? co_xc : -1
             ));
      end
    end
    if (co_active && c == co_xc && rel() % 10 == 9) begin
      if (!drain_rose) begin
        fail($sformatf("no drain started in crossing %0d (block begins at crossing %0d)", c, bnd_xc
             ));
      end
      if (cnt_closed_ready)
        fail($sformatf("cnt_closed_ready still high at the end of crossing %0d", c));
      co_active = 0;
      drain_active = 1;
      drain_start_cyc = lock_cyc + 10 * co_xc;
    end

    // drain end
    if (!cnt_draining && prev_draining && !reset_drain) begin
      if (!drain_rose || drain_fell) fail("cnt_draining fell with no drain running");
      drain_fell = 1;
      fall_cyc   = cyc;
    end
    if (ev_closed_ready) begin
      if (prev_ev) fail("ev_closed_ready high for more than one cycle");
      else if (!drain_rose || ev_seen) fail("ev_closed_ready with no drain ending");
      ev_seen = 1;
      ev_cyc  = cyc;
    end
    if (cnt_closed_ready && !prev_ready) begin
      if (!drain_rose || ready_rose) begin
        fail("cnt_closed_ready rose with no drain ending");
      end else begin
        ready_rose = 1;
        rise_cyc   = cyc;
        ready_epoch++;
        ready_blk = closed_model;
        block_mismatches = 0;
        readout.delete();
        foreach (present_groups[n]) readout.push_back(present_groups[n]);
        readout.shuffle();
        for (int n = 0; n < 8; n++) readout.push_back(GROUPS - 1 - $urandom_range(GROUPS - 893));
      end
    end
    if (drain_active && drain_fell && ev_seen && ready_rose) begin
      int len = int'(ev_cyc - drain_start_cyc);
      if (fall_cyc > ev_cyc + 1 || ev_cyc > fall_cyc + 1 || rise_cyc > ev_cyc + 1 ||
          ev_cyc > rise_cyc + 1) begin
        fail($sformatf(
             "drain end: draining fell at %0d, ev_closed_ready at %0d, closed_ready rose at %0d",
             fall_cyc,
             ev_cyc,
             rise_cyc
             ));
      end
      if (len > 10 * DRAIN_LIMIT) begin
        fail($sformatf(
             "drain of block %0d took %0d cycles, limit %0d crossings",
             closed_model,
             len,
             DRAIN_LIMIT
             ));
      end
      fall_offset = int'(fall_cyc - ev_cyc);
      rise_offset = int'(rise_cyc - ev_cyc);
      drain_min = (len < drain_min) ? len : drain_min;
      drain_max = (len > drain_max) ? len : drain_max;
      drain_active = 0;
    end else if (drain_active && cyc - drain_start_cyc > 10 * DRAIN_LIMIT + 40) begin
      $fatal(1, "drain of block %0d not ended after %0d crossings (draining %b, ev %b, ready %b)",
             closed_model, DRAIN_LIMIT, cnt_draining, ev_seen, cnt_closed_ready);
    end
    prev_draining = cnt_draining;
    prev_ready = cnt_closed_ready;
    prev_ev = ev_closed_ready;
  endfunction

  // INPUT DRIVERS
  function automatic void drive_idle();
    phase_locked = 1'b0;
    phase = 4'($urandom);
    xing_valid = 1'b0;
    blk_parity = 1'b0;
    dec_valid = 1'b0;
    dec_blk_first = 1'b0;
    in_bits = rand_inputs();
    tbp_valid = 1'b0;
    tbp_slot = 3'($urandom);
    tbp_bits = rand_lanes();
    tbp_blk_first = 1'($urandom);
    tap_valid = 1'b0;
    tap_slot = 3'($urandom);
    tap_bits = rand_lanes();
    tap_blk_first = 1'($urandom);
    tav_valid = 1'b0;
    tav_slot = 3'($urandom);
    tav_bits = rand_lanes();
    busy_sample = TW_PORTS'($urandom);
    res_l1a = '0;
    res_tap_or = '0;
    res_veto = '0;
    res_veto_src = '0;
  endfunction

  function automatic void drive_stream(int first, output logic valid, output logic [2:0] slot,
                                       output logic [LANES-1:0] bits, output logic blk_first,
                                       input int kind);
    longint d = rel() - first;
    int n;
    int s;
    valid = 1'b0;
    slot = 3'($urandom);
    bits = rand_lanes();
    blk_first = 1'($urandom);
    if (d < 0 || d % 10 >= 8) return;
    n = int'(d / 10);
    s = int'(d % 10);
    valid = 1'b1;
    slot = 3'(s);
    blk_first = ev_ring[ring(n)] && first_ring[ring(n)];
    if (!ev_ring[ring(n)]) bits = '0;
    else if (kind == 0) bits = tbp_ring[ring(n)][s];
    else bits = tap_ring[ring(n)][s];
  endfunction

  // Model of a new crossing: stimulus, count, boundary decision and change-over
  function automatic void advance_model();
    int c = crossing_now();
    if (rel() % 10 == 0) begin
      make_crossing(c);
      if (c % SNAP_EVERY == 0) take_snapshot(c);

      // boundary decision at phase 0 of crossing b - 3
      if (c > xlock && !co_active && !drain_active && released && cnt_draining === 1'b0 &&
          c + 3 >= target_xc && bnd_xc < c) begin
        bnd_xc = c + 3;
        co_xc  = c + 6;
        if (verbose) $display("[counters] boundary decided for crossing %0d", bnd_xc);
        co_active = 1;

        // In a tight block software releases before reading, so the next boundary follows the
        // drain at once and the closed set is compared only as far as it is read until then.
        next_tight = pct(15) && blk_cur != long_blk;
        released = next_tight;
        drain_rose = 0;
        drain_fell = 0;
        ev_seen = 0;
        ready_rose = 0;
      end

      // the engine changes sets in crossing n0 + 3
      if (c == co_xc) begin
        open_prev = open_blk;
        open_blk = open_blk + 1;
        closed_model = open_prev;
        blocks_closed++;
      end
    end
  endfunction

  function automatic void drive_locked();
    int c = crossing_now();
    int ph = int'(rel() % 10);
    int k;
    phase_locked = (rel() >= 1);
    phase = phase_locked ? 4'(ph) : 4'($urandom);
    if (rel() < 1) begin
      drive_idle();
      return;
    end
    k = ring(c);
    xing_valid = ev_ring[k] && !(c == xlock && ph == 0);
    blk_parity = parity_ring[k];
    in_bits = in_ring[k];
    dec_valid = (c - 2 >= xlock);
    dec_blk_first = dec_valid && first_ring[ring(c-2)];
    if (ph == 0) busy_sample = (c >= 3) ? busy_ring[ring(c-3)] : TW_PORTS'($urandom);
    else busy_sample = (c >= 2) ? busy_ring[ring(c-2)] : TW_PORTS'($urandom);
    if (c >= 3) begin
      res_l1a = l1a_ring[ring(c-3)];
      res_tap_or = tapor_ring[ring(c-3)];
      res_veto = veto_ring[ring(c-3)];
      res_veto_src = src_ring[ring(c-3)];
    end else begin
      res_l1a = '0;
      res_tap_or = '0;
      res_veto = '0;
      res_veto_src = '0;
    end
    drive_stream(tbp_first, tbp_valid, tbp_slot, tbp_bits, tbp_blk_first, 0);
    drive_stream(tap_first, tap_valid, tap_slot, tap_bits, tap_blk_first, 1);
    if (ph >= 1 && ph <= 8) begin
      tav_valid = 1'b1;
      tav_slot  = 3'(ph - 1);
      tav_bits  = (c >= 3 && ev_ring[ring(c-3)]) ? tav_ring[ring(c-3)][ph-1] : '0;
    end else begin
      tav_valid = 1'b0;
      tav_slot  = 3'($urandom);
      tav_bits  = rand_lanes();
    end
  endfunction

  // ONE CYCLE, AT THE FALLING EDGE
  always @(negedge clk) begin
    if (reset_request > 0 && reset_left == 0) begin
      reset_left = reset_request;
      reset_request = 0;
      rst_n = 1'b0;
      running = 0;
      rd_state = R_IDLE;
      rd_after_reset = 0;
      cnt_rd_valid = 1'b0;
      readout.delete();
      drive_idle();
      $display("[counters] core reset for %0d cycles at cycle %0d", reset_left, cyc);
    end else if (reset_left > 0) begin
      // outputs are zero once a reset edge has passed
      if (!rst_at_edge && (cnt_rd_ack !== 1'b0 || cnt_closed_ready !== 1'b0 ||
                           ev_closed_ready !== 1'b0)) begin
        fail($sformatf(
             "outputs in reset: ack %b closed_ready %b ev_closed_ready %b",
             cnt_rd_ack,
             cnt_closed_ready,
             ev_closed_ready
             ));
      end
      if (!rst_at_edge && cnt_draining !== 1'b0) reset_draining++;
      drive_idle();
      cnt_rd_open  = 1'($urandom);
      cnt_rd_group = 10'($urandom);
      reset_left--;
      if (reset_left == 0) begin
        // a read in the first cycle after the reset, before the phase lock
        rst_n = 1'b1;
        start_epoch();
        progress_cyc = cyc;
        prev_draining = 0;
        prev_ready = 0;
        prev_ev = 0;
        reset_drain = 1;
        reset_exit_cyc = cyc;
        ready_blk = -1;
        for (int k = 0; k < INDICES; k++) last_open_blk[k] = -1;
        rd_is_open = pct(75);
        rd_grp = pct(80) ? present_groups[$urandom_range(present_groups.size()-1)] :
            $urandom_range(GROUPS - 1);
        rd_from_list = 0;
        rd_after_reset = 1;
        rd_gap = 0;
        start_read();
      end
    end else if (running) begin
      if (rel() >= 0) advance_model();
      checker_step();
      reader_step();
      if (rel() >= 0) drive_locked();
      else drive_idle();
      if (cyc - progress_cyc > 10 * (LONG_BLOCK + 10_000))
        $fatal(1, "no block compared in %0d crossings", LONG_BLOCK + 10_000);
    end
  end

  always @(posedge clk) rst_at_edge <= rst_n;

  // MAIN
  task automatic wait_blocks(int n);
    int goal = blocks_compared + n;
    while (blocks_compared < goal) @(posedge clk);
  endtask

  task automatic core_reset(int cycles);
    reset_request = cycles;
    while (reset_request != 0 || reset_left != 0) @(posedge clk);
  endtask

  initial begin
    for (int j = 0; j < INPUTS; j++) begin
      quiet_inputs[j]   = input_quiet(j);
      counted_inputs[j] = has_counter(BASE_IN + j);
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_present[g] = 0;
      for (int j = 0; j < 4; j++) if (has_counter(4 * g + j)) group_present[g] = 1;
      if (group_present[g]) present_groups.push_back(g);
    end
    for (int n = 0; n < SLOTS; n++) slot_block[n] = -1;
    drive_idle();
    cnt_rd_valid = 1'b0;
    cnt_rd_open  = 1'b0;
    cnt_rd_group = '0;
    $display(
        "[counters] ITEMS %0d PARTS %0d IN_PORTS %0d TW_PORTS %0d, %0d read groups hold counters",
        ITEMS, PARTS, IN_PORTS, TW_PORTS, present_groups.size());
    core_reset(4);
    wait_blocks(BLOCKS);
`ifdef COUNTERS_SMALL
    next_long = 1;
    while (long_blk < 0 || ready_blk != long_blk) @(posedge clk);
    wait_blocks(1);
`endif

    // reset in the middle of a block
    repeat ($urandom_range(3000)) @(posedge clk);
    core_reset(2 + $urandom_range(20));
    wait_blocks(BLOCKS);

    // reset in the middle of a drain
    while (!drain_active) @(posedge clk);
    repeat ($urandom_range(600)) @(posedge clk);
    core_reset(1 + $urandom_range(5));
    wait_blocks(BLOCKS);

    // reset while the closed set is being read
    while (readout.size() == 0) @(posedge clk);
    repeat ($urandom_range(200)) @(posedge clk);
    core_reset(1 + $urandom_range(5));
    wait_blocks(BLOCKS);

    // two resets close together, the second one soon after the lock
    core_reset(1 + $urandom_range(5));
    while (rel() < 0) @(posedge clk);
    repeat ($urandom_range(300)) @(posedge clk);
    core_reset(1 + $urandom_range(5));
    wait_blocks(BLOCKS);

    $display(
        "[counters] %0d events, %0d blocks closed, %0d compared, %0d in part, block lengths %0d to %0d crossings",
        n_events, blocks_closed, blocks_compared, blocks_partial, block_min, block_max);
    $display(
        "[counters] drains of %0d to %0d cycles (limit %0d); at the end draining falls %0d and closed_ready rises %0d cycles after ev_closed_ready",
        drain_min, drain_max, 10 * DRAIN_LIMIT, fall_offset, rise_offset);
    $display("[counters] cnt_draining high in %0d reset cycles and up to %0d cycles after a reset",
             reset_draining, reset_drain_max);
    $display(
        "[counters] reads: %0d open, %0d closed; latency %0d to %0d cycles (limit %0d), first read after reset %0d cycles",
        reads_open, reads_closed, lat_min, lat_max, READ_LIMIT, reset_read_lat);
    $display(
        "[counters] %0d closed-set values compared, %0d open-set values checked (%0d against a lower bound)",
        checked_closed, checked_open, lower_checks);
    // a run that checked nothing proves nothing
    if (checked_closed == 0 || checked_open == 0 || lower_checks == 0 || drain_max == 0)
      fail("the run compared no closed set, checked no open set or saw no drain end");
    $display("[counters] %0d closed-set mismatches, %0d errors", mismatches_closed, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
