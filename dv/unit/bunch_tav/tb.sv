// Per-bunch TAV unit test against an independent count per block, item and crossing number.

// One build of the unit with its own schedule, stimulus, model and checks.
module bunch_tav_env #(
    parameter int ITEMS = 64,
    parameter int ORBIT = 256,
    parameter int ROUNDS = 1,  // passes over the block plans; 0 runs two blocks alone
    parameter bit WHOLE_SWEEP = 1,  // every bin of every closed set, else a sample of pairs and rows
    parameter longint CYCLE_LIMIT = 1_000_000,
    parameter string NAME = "layout"
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  localparam int LANES = ITEMS / 8;
  localparam int PAIRS = ITEMS / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int RING = 16;  // crossings of stimulus kept
  localparam int MODEL_BLOCKS = 4;  // blocks whose counts are kept, by block number
  localparam int PPM = 1_000_000;
  localparam int OUT_OF_RANGE = 2;  // bins at or above ORBIT read after each pair's crossings
  localparam int SAMPLE_PAIRS = 6;  // pairs read whole, and rows read for every pair, when the
  localparam int SAMPLE_ROWS = 6;  // sweep does not cover the whole set

  // Taken from the specification
  localparam int LATENCY = 3;

  // DUT
  logic rst_n = 1'b0;

  logic [3:0] phase;
  logic phase_locked;
  logic [11:0] xing_bcid;
  logic blk_parity;
  logic dec_valid;
  logic dec_blk_first;
  logic tav_valid;
  logic [2:0] tav_slot;
  logic [LANES-1:0] tav_bits;
  logic tav_rd_valid;
  logic [PAIR_W-1:0] tav_rd_pair;
  logic [11:0] tav_rd_bin;
  wire tav_rd_ack;
  wire [63:0] tav_rd_data;
  wire tav_closed_ready;

  gctp_bunch_tav #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_bcid(xing_bcid),
      .blk_parity(blk_parity),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .tav_rd_valid(tav_rd_valid),
      .tav_rd_pair(tav_rd_pair),
      .tav_rd_bin(tav_rd_bin),
      .tav_rd_ack(tav_rd_ack),
      .tav_rd_data(tav_rd_data),
      .tav_closed_ready(tav_closed_ready)
  );

  // TEST STATE
  longint cyc = 0;  // cycle being driven, counted at its falling edge
  bit verbose = $test$plusargs("verbose");

  function automatic void fail(string what);
    errors++;
    $error("[bunch_tav %s] %s (cycle %0d)", NAME, what, cyc);
  endfunction

  function automatic bit pct(int p);
    return $urandom_range(99) < p;
  endfunction

  // BLOCK PLANS
  typedef enum int {
    ALL,     // every item's TAV on every event
    DENSE,   // random density, per block or per item
    SPARSE,  // very sparse TAVs
    EDGES,   // TAVs on the first and last events of the block alone
    REPEAT,  // re-locks on crossing 1, so crossing 0 comes twice in a row
    SKIP,    // a re-lock in the first orbit skips the rest of that orbit's numbers
    SHORT,   // re-locks every few crossings, and the next block starts on one of them
    RESET    // a core reset in mid-traffic, not a block
  } plan_t;

  plan_t next_plan = DENSE;
  plan_t cur_plan = DENSE;
  int dens[ITEMS];  // TAV probability per item, in parts per million
  bit force_edges = 0;  // every TAV set on the first and last events of the block
  int min_crossings = 0;  // length of the current block before its end is requested

  // RESET AND SCHEDULE
  int reset_left = 0;  // cycles of rst_n low still to drive
  bit reset_prev = 1;  // rst_n was low in the cycle before
  bit seen_reset = 0;  // outputs are defined from the first reset on
  int unlocked_left = 0;  // cycles before the phase locks
  bit read_first = 0;  // a read in the first cycle after a reset
  int force_reads = 0;  // cycles that issue a read whatever else runs

  bit plocked = 0;
  int ph = 0;
  int xc = 0;  // phase-locked crossings, never reset, so indices stay unique across resets
  int epoch_xc = 0;  // first crossing after the last phase lock
  bit xlocked = 0;
  int lock_after = 0;  // crossings after the phase lock until the crossing lock
  bit decided = 0;
  bit want_boundary = 0;
  int relock_at = -1;  // flywheel number of the next re-lock
  int relock_period = 0;  // re-lock each time the flywheel reaches this number
  bit boundary_at_relock = 0;  // the next re-lock crossing starts a block

  // Stimulus per crossing, by crossing index modulo RING
  bit r_ev[RING];
  int r_bcid[RING];  // number from phase 1 on
  int r_bcid0[RING];  // number in phase 0, which differs on a lock or re-lock crossing
  bit r_par[RING];
  bit r_first[RING];
  int r_blk[RING];
  logic [LANES-1:0] r_tav[RING][8];

  // Blocks: ids are unique over the whole run, parities restart at each crossing lock
  int blk = -1;  // block of the current crossing
  bit parity = 0;
  int next_blk = 0;
  int prev_of[int];  // block closed by each block's change-over
  int blk_start[int];
  int blk_orbit_starts[int];  // crossings numbered 0 in the block
  int blk_relocks[int];
  plan_t blk_plan[int];
  bit compared[int];  // every bin read through the port and compared
  int unsigned counts[MODEL_BLOCKS][];

  // Change-over: the closed set changes at phase 0 of crossing n0 + 3 for first event n0
  int co_xc = -1;
  int co_blk = -1;
  int co_count = 0;
  int closed_blk = -1;  // -1: no block closed since the reset, every bin reads zero
  bit co_low = 0;  // the cycle after a change-over
  int window_xc = -1;  // reads every cycle from crossing n0 to n0 + 4

  // Reads in flight
  typedef struct {
    longint t;
    int c;
    int b;
    int blk;
    int co_count;
    bit ack_only;
    bit sweep;
  } read_t;
  read_t pending[$];

  // Sweep of the closed set
  int sweep_blk = -1;
  int sweep_pairs[$];
  int sweep_rows[$];
  int sweep_step = 0;  // position in the sweep, in reads
  int sweep_total = 0;  // reads of the sweep
  int sweep_checked = 0;  // in-range reads compared exactly
  int sweep_in_range = 0;
  bit sweep_broken = 0;
  int sweep_pct = 90;

  // Statistics and cover points
  longint n_events = 0;
  longint n_tavs = 0;
  int n_reads = 0;
  int n_exact = 0;
  int n_exact_nonzero = 0;
  int n_spanning = 0;  // issued before a change-over and answered after it
  int n_ack_only = 0;
  int n_zero_after_reset = 0;
  int n_out_of_range = 0;
  int n_pair_out_of_range = 0;
  int n_changeovers = 0;
  int n_window_reads = 0;
  int n_blocks_compared = 0;
  int n_bins_compared = 0;
  int n_repeats = 0;
  int n_skips = 0;
  int n_short_blocks = 0;
  int n_unvisited_zero = 0;  // exact reads of a row that no event of its block visited
  int n_edge_boundaries = 0;
  int n_nonevents = 0;
  int n_nonevent_wide = 0;  // non-events numbered at or above ORBIT
  int n_resets = 0;
  int n_reset_first_reads = 0;
  int n_cut_reads = 0;
  int n_all_blocks = 0;

  // MODEL
  function automatic int model_of(int b);
    return ((b % MODEL_BLOCKS) + MODEL_BLOCKS) % MODEL_BLOCKS;
  endfunction

  function automatic int unsigned bin(int k, int item, int b);
    if (k < 0 || b >= ORBIT || item >= ITEMS) return 0;
    return counts[model_of(k)][item*ORBIT+b];
  endfunction

  function automatic logic [63:0] pair_value(int k, int c, int b);
    return {bin(k, 2 * c + 1, b), bin(k, 2 * c, b)};
  endfunction

  function automatic void open_block(bit lock);
    int k = next_blk++;
    prev_of[k] = lock ? -1 : blk;
    blk_start[k] = xc;
    blk_orbit_starts[k] = 0;
    blk_relocks[k] = 0;
    compared[k] = 0;
    counts[model_of(k)] = new[ITEMS * ORBIT];
    if (prev_of.exists(k - MODEL_BLOCKS)) begin
      prev_of.delete(k - MODEL_BLOCKS);
      blk_start.delete(k - MODEL_BLOCKS);
      blk_orbit_starts.delete(k - MODEL_BLOCKS);
      blk_relocks.delete(k - MODEL_BLOCKS);
      blk_plan.delete(k - MODEL_BLOCKS);
    end
    if (!lock) begin
      co_xc  = xc + 3;
      co_blk = blk;
    end
    blk = k;
    cur_plan = next_plan;
    blk_plan[k] = cur_plan;
    apply_plan();
    if (verbose)
      $display(
          "[bunch_tav %s] block %0d (%s) opens at crossing %0d, numbered %0d",
          NAME,
          k,
          cur_plan.name(),
          xc,
          r_bcid[xc%RING]
      );
  endfunction

  function automatic void set_density(int ppm);
    for (int i = 0; i < ITEMS; i++) dens[i] = ppm;
  endfunction

  function automatic void apply_plan();
    int mix[5] = '{0, 1_000, 50_000, 500_000, PPM};
    int sparse[3] = '{100, 1_000, 10_000};
    int dense[3] = '{100_000, 500_000, 900_000};
    force_edges = pct(50);
    relock_at = -1;
    relock_period = 0;
    min_crossings = $urandom_range(1, 2 * ORBIT);
    case (cur_plan)
      ALL: set_density(PPM);
      SPARSE: set_density(sparse[$urandom_range(2)]);
      EDGES: begin
        set_density(0);
        force_edges = 1;
      end
      DENSE, REPEAT, SKIP, SHORT: begin
        if (pct(40)) for (int i = 0; i < ITEMS; i++) dens[i] = mix[$urandom_range(4)];
        else set_density(dense[$urandom_range(2)]);
      end
      default: ;
    endcase
    // Crossing 0 of the boundary, then 0 again from the re-lock on flywheel number 1
    if (cur_plan == REPEAT) relock_at = 1;
    if (cur_plan == SKIP) relock_at = $urandom_range(2, ORBIT - 4);
    if (cur_plan == SHORT) relock_period = $urandom_range(2, ORBIT / 2);
  endfunction

  // Independent count of one event
  function automatic void count_event(int x);
    int k = x % RING;
    if (!r_ev[k]) return;
    n_events++;
    for (int s = 0; s < 8; s++)
    for (int l = 0; l < LANES; l++) begin
      if (r_tav[k][s][l]) begin
        counts[model_of(r_blk[k])][(s*LANES+l)*ORBIT+r_bcid[k]]++;
        n_tavs++;
      end
    end
  endfunction

  function automatic logic [LANES-1:0] draw_lanes(int s);
    logic [LANES-1:0] bits = '0;
    for (int l = 0; l < LANES; l++) begin
      int p = dens[s*LANES+l];
      bits[l] = (p >= PPM) ? 1'b1 : (p <= 0) ? 1'b0 : ($urandom_range(PPM - 1) < p);
    end
    return bits;
  endfunction

  // A new phase-locked crossing, made at its phase 0 (phase 1 for the crossing of the phase lock)
  function automatic void new_crossing(bit may_lock);
    int k;
    int p;
    int fly;
    bit relock;
    xc++;
    k = xc % RING;
    p = (xc - 1) % RING;
    r_first[k] = 0;
    r_bcid0[k] = -1;
    if (xlocked) begin
      fly = (r_bcid[p] + 1) % ORBIT;
      r_ev[k] = 1;
      r_bcid[k] = fly;
      // A re-lock is not taken while a boundary is decided, nor in the decision cycle itself.
      relock = fly != 0 && !decided && !(fly == ORBIT - 3 && want_boundary) &&
          (fly == relock_at || fly == relock_period);
      if (relock) begin
        r_bcid0[k] = fly;
        r_bcid[k]  = 0;
        blk_relocks[blk]++;
        if (fly == 1) n_repeats++;
        else n_skips++;
        if (fly == relock_at) relock_at = -1;
        if (verbose)
          $display("[bunch_tav %s] re-lock on flywheel number %0d at crossing %0d", NAME, fly, xc);
      end
      if (fly == ORBIT - 3 && want_boundary) begin
        want_boundary = 0;
        decided = 1;
      end
      if ((fly == 0 && decided) || (relock && boundary_at_relock)) begin
        if (boundary_at_relock) n_short_blocks++;
        decided = 0;
        boundary_at_relock = 0;
        r_first[k] = 1;
        parity = !parity;
        window_xc = xc;
        open_block(0);
      end
    end else if (may_lock && lock_after == 0) begin
      xlocked = 1;
      r_ev[k] = 1;
      r_bcid0[k] = $urandom_range(4095);
      r_bcid[k] = 0;
      parity = 0;
      open_block(1);
    end else begin
      if (may_lock && lock_after > 0) lock_after--;
      r_ev[k]   = 0;
      r_bcid[k] = $urandom_range(pct(30) ? ORBIT : 0, 4095);
      n_nonevents++;
      if (r_bcid[k] >= ORBIT) n_nonevent_wide++;
    end
    if (r_ev[k] && r_bcid[k] == 0) blk_orbit_starts[blk]++;
    r_par[k] = r_ev[k] ? parity : 1'($urandom);
    r_blk[k] = r_ev[k] ? blk : -1;

    // TAVs of this event; the crossing before a block's first event is its last
    for (int s = 0; s < 8; s++) r_tav[k][s] = r_ev[k] ? draw_lanes(s) : '0;
    if (r_ev[k] && r_first[k] && force_edges) begin
      for (int s = 0; s < 8; s++) r_tav[k][s] = '1;
    end
    if (xc - 1 >= epoch_xc && r_ev[p]) begin
      if (r_first[k] && edges_of(r_blk[p])) begin
        for (int s = 0; s < 8; s++) r_tav[p][s] = '1;
        n_edge_boundaries++;
      end
      count_event(xc - 1);
    end
  endfunction

  bit edges_blk[int];
  function automatic bit edges_of(int k);
    return edges_blk.exists(k) && edges_blk[k];
  endfunction

  // PHASE, CROSSING AND CHANGE-OVER OF ONE CYCLE
  function automatic void reset_state();
    plocked = 0;
    xlocked = 0;
    decided = 0;
    want_boundary = 0;
    relock_at = -1;
    relock_period = 0;
    boundary_at_relock = 0;
    co_xc = -1;
    window_xc = -1;
    closed_blk = -1;
    co_low = 0;
    sweep_blk = -1;
    while (pending.size() > 0) begin
      void'(pending.pop_front());
      n_cut_reads++;
    end
  endfunction

  function automatic void advance();
    co_low = 0;
    if (reset_prev) begin
      reset_state();
      seen_reset = 1;
    end
    if (!rst_n) return;
    if (!plocked) begin
      if (unlocked_left > 0) begin
        unlocked_left--;
        return;
      end
      plocked = 1;
      ph = 1;
      epoch_xc = xc + 1;
      new_crossing(0);
    end else begin
      ph = (ph + 1) % 10;
      if (ph == 0) new_crossing(1);
    end
    if (ph == 1 && xc == co_xc) begin
      closed_blk = co_blk;
      co_low = 1;
      co_count++;
      n_changeovers++;
      co_xc = -1;
    end
  endfunction

  function automatic bit have(int x);
    return x >= epoch_xc && x <= xc;
  endfunction

  function automatic void drive();
    int k = xc % RING;
    tav_slot = 3'($urandom);
    for (int l = 0; l < LANES; l++) tav_bits[l] = 1'($urandom);
    tav_valid = 1'b0;
    dec_valid = 1'b0;
    dec_blk_first = 1'b0;
    if (!rst_n || !plocked) begin
      phase = 4'($urandom);
      phase_locked = 1'b0;
      xing_bcid = 12'($urandom);
      blk_parity = 1'($urandom);
      return;
    end
    phase = 4'(ph);
    phase_locked = 1'b1;
    xing_bcid = 12'((ph == 0 && r_bcid0[k] >= 0) ? r_bcid0[k] : r_bcid[k]);
    blk_parity = r_par[k];
    if (have(xc - 2)) begin
      dec_valid = r_ev[(xc-2)%RING];
      dec_blk_first = r_first[(xc-2)%RING];
    end
    if (ph >= 1 && ph <= 8) begin
      tav_valid = 1'b1;
      tav_slot  = 3'(ph - 1);
      tav_bits  = have(xc - 3) && r_ev[(xc-3)%RING] ? r_tav[(xc-3)%RING][ph-1] : '0;
    end
  endfunction

  // READS
  function automatic void sweep_start();
    sweep_blk = closed_blk;
    sweep_pairs.delete();
    sweep_rows.delete();
    if (WHOLE_SWEEP) begin
      for (int c = 0; c < PAIRS; c++) sweep_pairs.push_back(c);
    end else begin
      sweep_pairs.push_back(0);
      sweep_pairs.push_back(PAIRS - 1);
      for (int j = 0; j < SAMPLE_PAIRS; j++) sweep_pairs.push_back($urandom_range(1, PAIRS - 2));
      sweep_rows.push_back(0);
      sweep_rows.push_back(ORBIT - 1);
      for (int j = 0; j < SAMPLE_ROWS; j++) sweep_rows.push_back($urandom_range(1, ORBIT - 2));
    end
    sweep_step = 0;
    sweep_total = sweep_pairs.size() * (ORBIT + OUT_OF_RANGE) + sweep_rows.size() * PAIRS;
    sweep_in_range = sweep_pairs.size() * ORBIT + sweep_rows.size() * PAIRS;
    sweep_checked = 0;
    sweep_broken = 0;
    sweep_pct = pct(50) ? 100 : $urandom_range(50, 99);
  endfunction

  function automatic void sweep_address(output int c, output int b);
    int per = ORBIT + OUT_OF_RANGE;
    int n = sweep_step++;
    if (n < sweep_pairs.size() * per) begin
      c = sweep_pairs[n/per];
      b = n % per;
      if (b >= ORBIT) b = $urandom_range(ORBIT, 4095);
      if (b == ORBIT && pct(50)) b = 4095;
    end else begin
      n = n - sweep_pairs.size() * per;
      b = sweep_rows[n/PAIRS];
      c = n % PAIRS;
    end
  endfunction

  function automatic int random_bin();
    int r = $urandom_range(99);
    if (r < 10) return $urandom_range(ORBIT, 4095);
    if (r < 20) return 0;
    if (r < 30) return ORBIT - 1;
    return $urandom_range(ORBIT - 1);
  endfunction

  function automatic void issue_read();
    read_t rd;
    bit go = 0;
    bit sweep = 0;
    int c = 0;
    int b = 0;
    tav_rd_valid = 1'b0;
    tav_rd_pair  = PAIR_W'($urandom);
    tav_rd_bin   = 12'($urandom);
    if (!rst_n) return;
    if (read_first) begin
      read_first = 0;
      go = 1;
      n_reset_first_reads++;
    end
    if (force_reads > 0) begin
      force_reads--;
      go = 1;
    end
    if (window_xc >= 0 && xc > window_xc + 4) window_xc = -1;
    if (sweep_blk >= 0 && sweep_blk != closed_blk) sweep_blk = -1;
    if (window_xc < 0 && closed_blk >= 0 && !compared[closed_blk] && sweep_blk < 0 && !co_low)
      sweep_start();
    if (window_xc >= 0 && plocked) begin
      go = 1;
      n_window_reads++;
    end else if (sweep_blk >= 0 && sweep_step < sweep_total) begin
      if (pct(sweep_pct)) begin
        go = 1;
        sweep = 1;
      end
    end else if (pct(25)) begin
      go = 1;
    end
    if (!go) return;
    if (sweep) sweep_address(c, b);
    else begin
      c = $urandom_range(PAIRS - 1);
      if ((1 << PAIR_W) > PAIRS && pct(10)) c = $urandom_range(PAIRS, (1 << PAIR_W) - 1);
      b = random_bin();
    end
    rd.t = cyc;
    rd.c = c;
    rd.b = b;
    rd.blk = closed_blk;
    rd.co_count = co_count;
    rd.ack_only = co_low;
    rd.sweep = sweep;
    pending.push_back(rd);
    tav_rd_valid = 1'b1;
    tav_rd_pair  = PAIR_W'(c);
    tav_rd_bin   = 12'(b);
    n_reads++;
    if (b >= ORBIT) n_out_of_range++;
    if (c >= PAIRS) n_pair_out_of_range++;
  endfunction

  function automatic string where(read_t rd);
    return $sformatf(
        "read of pair %0d bin %0d issued in cycle %0d (crossing %0d, phase %0d at the answer), closed block %0d",
        rd.c,
        rd.b,
        rd.t,
        xc,
        ph,
        rd.blk
    );
  endfunction

  function automatic void check_read(read_t rd);
    logic [63:0] want;
    if (rd.ack_only) begin
      if (rd.sweep) sweep_broken = 1;
      n_ack_only++;
      return;
    end
    // A read issued while tav_closed_ready is high returns the block closed in its cycle, also
    // when the change-over comes before its answer.
    if (rd.co_count != co_count) n_spanning++;
    want = pair_value(rd.blk, rd.c, rd.b);
    if (tav_rd_data !== want)
      fail($sformatf("%s: data %h, expected %h", where(rd), tav_rd_data, want));
    n_exact++;
    if (want != 0) n_exact_nonzero++;
    if (rd.blk < 0) n_zero_after_reset++;
    if (rd.blk >= 0 && rd.b < ORBIT && rd.b >= visited_rows(rd.blk)) n_unvisited_zero++;
    if (rd.sweep && rd.blk == sweep_blk && rd.b < ORBIT) begin
      sweep_checked++;
      if (sweep_checked == sweep_in_range && !sweep_broken) begin
        compared[rd.blk] = 1;
        n_blocks_compared++;
        n_bins_compared += 2 * sweep_in_range;
        if (verbose) $display("[bunch_tav %s] block %0d compared", NAME, rd.blk);
      end
    end
  endfunction

  int short_period[int];  // rows 0 to period - 1 alone are visited in a short block
  function automatic int visited_rows(int k);
    return short_period.exists(k) ? short_period[k] : ORBIT;
  endfunction

  function automatic void check_outputs();
    read_t rd;
    bit want_ack;
    bit want_ready;
    if (!seen_reset) return;
    want_ack = pending.size() > 0 && pending[0].t + LATENCY == cyc;
    if (tav_rd_ack !== want_ack) begin
      if (want_ack) fail($sformatf("no tav_rd_ack for the %s", where(pending[0])));
      else fail($sformatf("tav_rd_ack %b without a read %0d cycles before", tav_rd_ack, LATENCY));
    end
    // A missing answer is compared too, so that a sweep still ends and the run reports.
    if (want_ack) begin
      rd = pending.pop_front();
      check_read(rd);
    end
    want_ready = closed_blk >= 0 && !co_low;
    if (tav_closed_ready !== want_ready)
      fail($sformatf(
           "tav_closed_ready %b, expected %b (crossing %0d phase %0d, closed block %0d)",
           tav_closed_ready,
           want_ready,
           xc,
           ph,
           closed_blk
           ));
  endfunction

  // BANK WRITES
  // Slot s of event n is written in phase s+4 of crossing n+3, so slots 6 and 7 in phases 0 and 1
  // of crossing n+4, in the banks of the event's set and slot parity, and only for an event
  // numbered below ORBIT. Bank (g, p) of set k is bit 2Gk + 2g + p of bank_write. A core reset
  // clears every stage, so no write follows it before the next event's beats.
  localparam int WORD_BINS = (LANES < 4) ? LANES : 4;
  localparam int GROUPS = LANES / WORD_BINS;
  int n_bank_writes = 0;

  function automatic void check_bank_writes();
    logic [4*GROUPS-1:0] written;
    logic [4*GROUPS-1:0] allowed = '0;
    int s;
    int e;
    if (!seen_reset || !rst_n) return;
    written = dut.bank_write;
    if (plocked) begin
      s = (ph >= 4) ? ph - 4 : ph + 6;
      e = (ph >= 4) ? xc - 3 : xc - 4;
      if (s < 8 && have(e) && r_ev[e%RING] && r_bcid[e%RING] < ORBIT) begin
        for (int g = 0; g < GROUPS; g++) allowed[2*GROUPS*r_par[e%RING]+2*g+s%2] = 1'b1;
      end
    end
    if (written == '0) return;
    n_bank_writes++;
    if ((written & ~allowed) != '0)
      fail($sformatf(
           "bank_write %b outside the write of a beat, allowed %b (crossing %0d phase %0d)",
           written,
           allowed,
           xc,
           ph
           ));
  endfunction

  // One cycle, at its falling edge
  task automatic tick();
    @(negedge clk);
    cyc++;
    if (cyc > CYCLE_LIMIT)
      $fatal(
          1, "[bunch_tav %s] watchdog: the test did not finish in %0d cycles", NAME, CYCLE_LIMIT
      );
    reset_prev = !rst_n;
    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    advance();
    check_outputs();
    check_bank_writes();
    drive();
    issue_read();
  endtask

  // SCENARIO STEPS
  // A core reset of n cycles, then a read in the first cycle after it, some cycles before the
  // phase locks, and some crossings before the crossing locks and the next block opens
  task automatic core_reset(int n);
    if (seen_reset) n_resets++;
    reset_left = n;
    unlocked_left = $urandom_range(0, 12);
    lock_after = $urandom_range(1, 4);
    while (reset_left > 0) tick();
    read_first = 1;
    tick();
    while (!xlocked) tick();
  endtask

  // Requests the end of the current block once it is long enough and the block it closed has
  // been compared, and waits for the next block's first crossing
  task automatic end_block(plan_t plan);
    int k = blk;
    while (!(xc - blk_start[k] >= min_crossings &&
             (prev_of[k] < 0 || compared[prev_of[k]]) && window_xc < 0))
      tick();
    next_plan = plan;
    edges_blk[k] = force_edges;
    if (cur_plan == SHORT) begin
      short_period[k] = relock_period;
      boundary_at_relock = 1;
    end else begin
      // a second repeat inside the block
      if (cur_plan == REPEAT) begin
        relock_at = 1;
        while (relock_at >= 0) tick();
      end
      want_boundary = 1;
    end
    while (blk == k) tick();
  endtask

  // The closed block of the plan just ended must be read whole before anything else
  task automatic wait_compared(int k);
    while (!compared[k]) tick();
  endtask

  // MODEL SELF-CHECK
  // A block of every TAV with no re-lock holds one count per orbit in every bin.
  function automatic void check_all_block(int k);
    int orbits = blk_orbit_starts[k];
    if (blk_plan[k] != ALL || blk_relocks[k] != 0) return;
    n_all_blocks++;
    for (int i = 0; i < ITEMS; i++)
    for (int b = 0; b < ORBIT; b++) begin
      if (bin(k, i, b) != orbits) begin
        fail($sformatf(
             "model: block %0d item %0d bin %0d holds %0d, not %0d orbits",
             k,
             i,
             b,
             bin(
                 k, i, b
             ),
             orbits
             ));
        return;
      end
    end
  endfunction

  plan_t plans[$];

  initial begin
    int last;
    int m;
    plan_t plan;
    plan_t middle[$];
    for (int s = 0; s < MODEL_BLOCKS; s++) counts[s] = new[ITEMS * ORBIT];
    tav_rd_valid = 1'b0;
    drive();
    $display("[bunch_tav %s] ITEMS %0d, ORBIT %0d", NAME, ITEMS, ORBIT);

    // Plans: a whole-orbit block of every TAV first, then the others in an order of the seed,
    // with a core reset among them
    plans.push_back(ALL);
    if (ROUNDS == 0) begin
      plans.push_back(DENSE);
    end else begin
      for (int r = 0; r < ROUNDS; r++) begin
        middle = '{SPARSE, EDGES, REPEAT, SKIP, SHORT, DENSE, RESET, ALL, DENSE};
        for (int j = middle.size() - 1; j > 0; j--) begin
          m = $urandom_range(j);
          plan = middle[j];
          middle[j] = middle[m];
          middle[m] = plan;
        end
        foreach (middle[j]) plans.push_back(middle[j]);
      end
    end
    plans.push_back(DENSE);

    next_plan = plans.pop_front();
    core_reset(2 + $urandom_range(4));
    while (plans.size() > 0) begin
      plan = plans.pop_front();
      if (plan == RESET) begin
        // mid-traffic: the closed block has been read, counting and random reads go on
        last = blk;
        while (!(prev_of[last] < 0 || compared[prev_of[last]])) tick();
        repeat ($urandom_range(10, 10 * ORBIT)) tick();
        next_plan   = plans.size() > 0 ? plans.pop_front() : DENSE;
        // reads in flight when the reset comes
        force_reads = LATENCY;
        repeat (LATENCY) tick();
        core_reset(1 + $urandom_range(5));
        continue;
      end
      last = blk;
      end_block(plan);
      check_all_block(last);
    end
    // The last planned block closes, and is read while the one after it runs
    last = blk;
    end_block(DENSE);
    check_all_block(last);
    wait_compared(last);
    while (pending.size() > 0) tick();

    $display(
        "[bunch_tav %s] %0d events, %0d TAVs, %0d non-events (%0d numbered at or above ORBIT), %0d change-overs, %0d resets",
        NAME, n_events, n_tavs, n_nonevents, n_nonevent_wide, n_changeovers, n_resets);
    $display(
        "[bunch_tav %s] %0d reads: %0d exact (%0d nonzero, %0d zero after a reset), %0d answered across a change-over, %0d in the cycle after one (answer cycle checked alone), %0d at or above ORBIT, %0d of pairs past ITEMS, %0d cut by a reset",
        NAME, n_reads, n_exact, n_exact_nonzero, n_zero_after_reset, n_spanning, n_ack_only,
        n_out_of_range, n_pair_out_of_range, n_cut_reads);
    $display(
        "[bunch_tav %s] %0d blocks compared (%0d bins), %0d all-TAV blocks, %0d repeats, %0d skips, %0d short blocks (%0d unvisited bins read), %0d boundaries with TAVs on both sides, %0d reads in the first cycle after a reset",
        NAME, n_blocks_compared, n_bins_compared, n_all_blocks, n_repeats, n_skips, n_short_blocks,
        n_unvisited_zero, n_edge_boundaries, n_reset_first_reads);
    $display("[bunch_tav %s] %0d cycles with a bank write checked against the beats", NAME,
             n_bank_writes);
    // A run that reached too little proves nothing
    if (n_blocks_compared < 2 || n_all_blocks == 0 || n_exact_nonzero == 0 ||
        n_out_of_range == 0 || n_spanning == 0 || n_ack_only == 0 || n_zero_after_reset == 0 ||
        n_edge_boundaries == 0 || n_nonevents == 0 || n_bank_writes == 0)
      fail("a required case was not reached");
    if ((1 << PAIR_W) > PAIRS && n_pair_out_of_range == 0)
      fail("no read of an item pair past ITEMS");
    if (ROUNDS > 0 && (n_repeats == 0 || n_skips == 0 || n_short_blocks == 0 ||
                       n_unvisited_zero == 0 || n_resets == 0 || n_nonevent_wide == 0))
      fail("a planned case was not reached");
    $display("[bunch_tav %s] %0d errors", NAME, errors);
    done = 1;
  end

endmodule

module tb;

  // Each build has a clock of its own that stops when its scenario is done.
`ifdef BUNCH_TAV_FULL
  localparam int BUILDS = 1;
`elsif BUNCH_TAV_ITEMS96
  localparam int BUILDS = 1;
`else
  localparam int BUILDS = 2;
`endif
  bit done[BUILDS];
  int errors[BUILDS];
  logic clk[BUILDS];

  for (genvar j = 0; j < BUILDS; j++) begin : g_clock
    initial begin
      clk[j] = 1'b0;
      while (!done[j]) #5 clk[j] = !clk[j];
    end
  end

`ifdef BUNCH_TAV_FULL
  // A whole orbit of every TAV and a random block; a whole set takes 1.8 million reads, so each
  // closed set is read along 8 item pairs and across 8 crossings.
  bunch_tav_env #(
      .ITEMS(1024),
      .ORBIT(3564),
      .ROUNDS(0),
      .WHOLE_SWEEP(0),
      .CYCLE_LIMIT(2_000_000),
      .NAME("central")
  ) u_central (
      .clk(clk[0]),
      .done(done[0]),
      .errors(errors[0])
  );
`elsif BUNCH_TAV_ITEMS96
  // Item pairs 48 to 63 can be addressed at 96 items, unlike at any power of two.
  bunch_tav_env #(
      .ITEMS(96),
      .ORBIT(20),
      .ROUNDS(2),
      .CYCLE_LIMIT(600_000),
      .NAME("items96")
  ) u_items96 (
      .clk(clk[0]),
      .done(done[0]),
      .errors(errors[0])
  );
`else
  bunch_tav_env #(
      .ITEMS(64),
      .ORBIT(256),
      .ROUNDS(2),
      .CYCLE_LIMIT(1_500_000),
      .NAME("layout")
  ) u_layout (
      .clk(clk[0]),
      .done(done[0]),
      .errors(errors[0])
  );

  // The formal size, where a word holds two bins
  bunch_tav_env #(
      .ITEMS(16),
      .ORBIT(12),
      .ROUNDS(12),
      .CYCLE_LIMIT(600_000),
      .NAME("formal")
  ) u_formal (
      .clk(clk[1]),
      .done(done[1]),
      .errors(errors[1])
  );
`endif

  initial begin
    int total;
    wait (done.and());
    total = errors.sum();
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", total);
    $finish;
  end

endmodule
