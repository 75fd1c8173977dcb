// Prescaler unit test with random streams, host traffic and hot-item raises.

// One build of the prescaler with its own stimulus, model and scoreboard.
module prescaler_env #(
    parameter int ITEMS = 64,
    parameter longint unsigned SEED = 1,
    parameter int CROSSINGS = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int LANES = ITEMS / 8;
  localparam int LATENCY = 3;
  localparam int GRP_PRESCALE = 4;
  localparam bit [31:0] SEED_ZERO_FIX = 32'h6B8B4567;
  localparam bit [31:0] SEED_STEP = 32'h9E3779B9;
  localparam bit [17:0] WORD_PRESCALE = 18'h0D000;
  localparam bit [17:0] WORD_MODE = 18'h0D400;
  localparam bit [17:0] WORD_CUT = 18'h0D800;
  localparam bit [17:0] WORD_SEED = 18'h00180;

  // DUT
  logic rst_n;
  logic [6:0] blk_swap;
  logic host_valid;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  logic tbp_valid;
  logic [2:0] tbp_slot;
  logic [LANES-1:0] tbp_bits;
  logic tbp_blk_first;
  logic [ITEMS-1:0] hot_mask_next;
  logic [3:0] cfg_hot_shift;
  wire tap_valid;
  wire [2:0] tap_slot;
  wire [LANES-1:0] tap_bits;
  wire tap_blk_first;

  gctp_prescaler #(
      .ITEMS(ITEMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(4'd0),
      .phase_locked(1'b1),
      .blk_swap(blk_swap),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .hot_mask_next(hot_mask_next),
      .cfg_hot_shift(cfg_hot_shift),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first)
  );

  // RANDOM SOURCE (splitmix64, independent of the simulator)
  longint unsigned rng_state = SEED;

  function automatic longint unsigned rnd64();
    longint unsigned z;
    rng_state = rng_state + 64'h9E3779B97F4A7C15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    return int'(rnd64() % n);
  endfunction

  // COVERAGE OF THE DECISION CASES
  int cover_off = 0;
  int cover_below_one = 0;
  int cover_det[2] = '{0, 0};
  int cover_random[2] = '{0, 0};
  int cover_zero_seed = 0;
  int cover_edge[2] = '{0, 0};  // random number just below, or equal to, the cut
  int cover_raised_off = 0;
  int cover_raised_below_one = 0;
  int cover_raised_det[2] = '{0, 0};
  int cover_raised_random[2] = '{0, 0};
  int cover_saturated[2] = '{0, 0};  // rejected, accepted
  int cover_raised_edge[2] = '{0, 0};
  int cover_restart = 0;  // accumulator restarted by a mask change alone
  int cover_saturated_15 = 0;  // TBPs of items saturated at the shift of 15
  int cover_shift[16];

  // MODEL
  bit [31:0] m_prescale[2][ITEMS];
  bit m_mode[2][ITEMS];
  bit [31:0] m_seed[LANES];
  bit m_bank;
  bit [31:0] m_state[LANES];
  bit [32:0] m_acc[ITEMS];
  bit m_raised[ITEMS];
  bit [3:0] m_shift;

  bit [ITEMS-1:0] plan_mask = '0;  // raised mask and shift of the next block
  bit [3:0] plan_shift = 0;

  function automatic bit [31:0] xorshift(bit [31:0] y);
    y = y ^ (y << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  function automatic bit [31:0] undo_shl(bit [31:0] y, int k);
    bit [31:0] x = y;
    for (int n = 0; n < 32 / k + 1; n++) x = y ^ (x << k);
    return x;
  endfunction

  function automatic bit [31:0] undo_shr(bit [31:0] y, int k);
    bit [31:0] x = y;
    for (int n = 0; n < 32 / k + 1; n++) x = y ^ (x >> k);
    return x;
  endfunction

  // The state whose step gives y.
  function automatic bit [31:0] xorshift_back(bit [31:0] y);
    return undo_shl(undo_shr(undo_shl(y, 5), 17), 13);
  endfunction

  function automatic bit [24:0] cut_of(bit [31:0] q);
    longint unsigned full;
    if (q == 0) return 25'd0;
    if (q < 256) return 25'h1000000;
    full = 64'h1_0000_0000 / longint'(q);
    return full[24:0];
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < ITEMS; i++) begin
        m_prescale[b][i] = 0;
        m_mode[b][i] = 0;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      m_seed[l]  = 0;
      m_state[l] = SEED_STEP * (l + 1);
    end
    for (int i = 0; i < ITEMS; i++) begin
      m_acc[i] = 0;
      m_raised[i] = 0;
    end
    m_bank  = 0;
    m_shift = 0;
  endfunction

  // Raised prescale and cut of the hot-item rule
  function automatic void raise(input bit [31:0] q, input bit [3:0] shift,
                                output bit [31:0] q_raised, output bit [24:0] cut_raised,
                                output bit saturated);
    int k = (shift == 0) ? 1 : int'(shift);
    longint unsigned qe = (q < 256) ? 256 : longint'(q);
    longint unsigned product = qe << k;
    saturated = product > 64'hFFFF_FFFF;
    if (saturated) begin
      q_raised   = 32'hFFFF_FFFF;
      cut_raised = 25'd1;
    end else begin
      q_raised   = product[31:0];
      cut_raised = cut_of(qe[31:0]) >> k;
    end
  endfunction

  // Expected TAP bits of one TBP beat, with the mask and shift that the inputs present in the
  // beat's cycle; updates the model state.
  function automatic bit [LANES-1:0] model_beat(int slot, bit first, bit swap, bit [LANES-1:0] tbp,
                                                bit [ITEMS-1:0] mask_next, bit [3:0] shift_next);
    bit [LANES-1:0] tap = '0;
    if (slot == 0 && first && swap) begin
      m_bank = !m_bank;
      for (int l = 0; l < LANES; l++) begin
        m_state[l] = (m_seed[l] == 0) ? SEED_ZERO_FIX : m_seed[l];
        if (m_seed[l] == 0) cover_zero_seed++;
      end
      for (int i = 0; i < ITEMS; i++) m_acc[i] = 0;
      m_shift = shift_next;
      cover_shift[m_shift]++;
    end
    for (int l = 0; l < LANES; l++) begin
      int i;
      bit [31:0] q;
      bit [31:0] q_raised;
      bit [24:0] cut;
      bit saturated;
      bit [23:0] r;
      m_state[l] = xorshift(m_state[l]);
      i = slot * LANES + l;
      if (first && mask_next[i] != m_raised[i]) begin
        if (!swap && m_acc[i] != 0) cover_restart++;
        m_acc[i] = 0;
        m_raised[i] = mask_next[i];
      end
      q = m_prescale[m_bank][i];
      cut = cut_of(q);
      saturated = 0;
      if (m_raised[i] && q != 0) begin
        raise(q, m_shift, q_raised, cut, saturated);
        q = q_raised;
      end
      r = m_state[l][31:8];
      if (tbp[l]) begin
        if (q == 0) begin
          tap[l] = 0;
          if (m_raised[i]) cover_raised_off++;
          else cover_off++;
        end else if (q < 256) begin
          tap[l] = 1;
          cover_below_one++;
        end else if (m_mode[m_bank][i]) begin
          m_acc[i] = m_acc[i] + 256;
          if (m_acc[i] >= q) begin
            m_acc[i] = m_acc[i] - q;
            tap[l]   = 1;
          end
          if (m_raised[i]) cover_raised_det[tap[l]]++;
          else cover_det[tap[l]]++;
        end else begin
          tap[l] = {1'b0, r} < cut;
          if (m_raised[i]) begin
            cover_raised_random[tap[l]]++;
            if (saturated) cover_saturated[tap[l]]++;
            if (saturated && m_shift == 15) cover_saturated_15++;
            if ({1'b0, r} + 1 == cut) cover_raised_edge[0]++;
            if ({1'b0, r} == cut) cover_raised_edge[1]++;
          end else begin
            cover_random[tap[l]]++;
            if ({1'b0, r} + 1 == cut) cover_edge[0]++;
            if ({1'b0, r} == cut) cover_edge[1]++;
          end
        end
        if (m_raised[i] && m_prescale[m_bank][i] != 0 && m_prescale[m_bank][i] < 256)
          cover_raised_below_one++;
      end
    end
    return tap;
  endfunction

  // SCOREBOARD
  typedef struct {
    int stamp;
    int slot;
    bit first;
    bit [LANES-1:0] bits;
  } beat_t;
  beat_t expected[$];
  int cycle = 0;

  int beats_checked = 0;
  int taps_seen = 0;
  int tbps_seen = 0;
  int host_ops = 0;
  int host_reads_checked = 0;
  int host_errors_seen = 0;
  int det_taps = 0;
  int swaps_seen = 0;
  int resets_done = 0;

  // HOST OPERATION IN FLIGHT
  typedef enum int {
    OP_PRESCALE,
    OP_MODE,
    OP_CUT,
    OP_SEED
  } op_kind_t;
  bit op_busy = 0;
  int op_start;
  int latency_max[2] = '{0, 0};  // reads, writes
  bit op_write;
  op_kind_t op_kind;
  int op_index;
  bit op_bad;
  bit [31:0] op_data;
  int op_gap = 0;
  localparam int HOT = 40;
  int hot_items[HOT];

  function automatic bit [31:0] random_prescale();
    case (rnd(
        14
    ))
      0: return 0;
      1: return 1 + rnd(255);
      2: return 256;
      3: return 256 + rnd(768);
      4: return 256 + rnd(65536);
      5: return rnd64();
      6: return 32'hFFFF_FFFF;
      7: return 384;
      8: return 1856;
      9: return 512 + rnd(4);
      10: return 255;
      11: return 32'hFFFF_FFFF >> (1 + rnd(15));  // largest prescale that a shift keeps
      12: return (32'hFFFF_FFFF >> (1 + rnd(15))) + 1;
      default: return 256 + rnd(4096);
    endcase
  endfunction

  function automatic void start_op();
    int k = rnd(21);
    // more seeds steered at the cut of raised items
    if (k < 6 && rnd(3) == 0) k = 11;
    op_busy  = 1;
    op_write = 0;
    op_bad   = 0;
    op_data  = rnd64();
    if (k < 6) begin
      op_kind  = OP_PRESCALE;
      op_write = 1;
      op_data  = random_prescale();
    end else if (k < 9) begin
      op_kind  = OP_MODE;
      op_write = 1;
    end else if (k < 11) begin
      op_kind  = OP_SEED;
      op_write = 1;
      if (rnd(3) == 0) op_data = 0;
    end else if (k == 11) begin
      // A seed whose first step puts the random number of item l (slot 0) at its cut or just
      // below it, for the first event after the next swap.
      bit [24:0] cut;
      bit [31:0] target;
      op_kind  = OP_SEED;
      op_write = 1;
      op_index = rnd(LANES);
      for (int n = 0; n < 4 && !plan_mask[op_index]; n++) op_index = rnd(LANES);
      cut = cut_of(m_prescale[!m_bank][op_index]);
      // The raised cut when the item is raised after the next swap
      if (plan_mask[op_index] && m_prescale[!m_bank][op_index] != 0) begin
        bit [31:0] q_raised;
        bit saturated;
        raise(m_prescale[!m_bank][op_index], plan_shift, q_raised, cut, saturated);
      end
      if (cut == 0 || cut[24]) cut = 25'h0FFFFFF;
      target = {cut[23:0] - 24'(rnd(2)), 8'(1 + rnd(255))};
      if (target == 0) target = 32'h0000_0100;
      op_data = xorshift_back(target);
      if (xorshift(op_data) != target) begin
        $error("env %0d: xorshift_back is wrong", ITEMS);
        errors++;
      end
    end else if (k < 18) begin
      op_kind = op_kind_t'(rnd(4));
    end else if (k < 20) begin
      op_kind  = OP_CUT;
      op_write = 1;
      op_bad   = 1;
    end else begin
      // slot-0 items, whose random numbers the crafted seeds steer
      op_kind  = OP_PRESCALE;
      op_write = 1;
      case (rnd(
          3
      ))
        0: op_data = 257 + rnd(4000);
        1: op_data = random_prescale();
        default: op_data = 32'hFFFF_FFFF;  // saturates at every shift
      endcase
    end
    if (k == 20) begin
      op_index = rnd(LANES);
    end else if (op_kind == OP_SEED && k != 11) begin
      op_index = rnd(LANES);
      if (LANES < 128 && rnd(8) == 0) begin
        op_index = LANES + rnd(128 - LANES);
        op_bad   = 1;
      end
    end else if (op_kind != OP_SEED) begin
      // Half the accesses go to a few items, so both banks of them get configured.
      op_index = (rnd(2) == 0) ? hot_items[rnd(HOT)] : rnd(ITEMS);
      if (ITEMS < 1024 && rnd(8) == 0) begin
        op_index = ITEMS + rnd(1024 - ITEMS);
        op_bad   = 1;
      end
    end
    op_start = cycle;
    host_valid <= 1;
    host_write <= op_write;
    host_wdata <= op_data;
    case (op_kind)
      OP_PRESCALE: host_addr <= WORD_PRESCALE + op_index;
      OP_MODE: host_addr <= WORD_MODE + op_index;
      OP_CUT: host_addr <= WORD_CUT + op_index;
      default: host_addr <= WORD_SEED + op_index;
    endcase
  endfunction

  // Compares an answered operation with the model and applies a write to the shadow bank.
  function automatic void finish_op(bit err, bit [31:0] rdata);
    bit [31:0] want;
    bit shadow = !m_bank;
    host_ops++;
    if (err != op_bad) begin
      $error("env %0d: host %s kind %0d index %0d: err %0d, expected %0d", ITEMS,
             op_write ? "write" : "read", op_kind, op_index, err, op_bad);
      errors++;
    end
    if (op_bad) begin
      host_errors_seen++;
      if (rdata != 0) begin
        $error("env %0d: refused access returned data %h", ITEMS, rdata);
        errors++;
      end
      return;
    end
    if (op_write) begin
      case (op_kind)
        OP_PRESCALE: m_prescale[shadow][op_index] = op_data;
        OP_MODE: m_mode[shadow][op_index] = op_data[0];
        OP_SEED: m_seed[op_index] = op_data;
        default: ;
      endcase
      return;
    end
    case (op_kind)
      OP_PRESCALE: want = m_prescale[shadow][op_index];
      OP_MODE: want = {31'd0, m_mode[shadow][op_index]};
      OP_CUT: want = {7'd0, cut_of(m_prescale[shadow][op_index])};
      default: want = m_seed[op_index];
    endcase
    host_reads_checked++;
    if (rdata !== want) begin
      $error("env %0d: read kind %0d index %0d returned %h, expected %h", ITEMS, op_kind, op_index,
             rdata, want);
      errors++;
    end
  endfunction

  // STREAM SCHEDULE
  int phase = 0;
  int crossing = 0;
  int next_block = 20;
  bit block_swap = 1;
  bit [6:0] block_other = 0;
  int beat_of_phase[10];
  int density = 50;
  int reset_at[2];
  int reset_left = 0;
  bit tap_was_valid = 0;

  function automatic bit [ITEMS-1:0] random_mask();
    bit [ITEMS-1:0] mask;
    case (rnd(
        5
    ))
      0: return '0;
      1: return '1;
      2: begin
        mask = plan_mask;
        for (int n = 0; n < 3; n++) mask[rnd(ITEMS)] ^= 1;
        return mask;
      end
      default: begin
        for (int i = 0; i < ITEMS; i++) mask[i] = rnd(2);
        return mask;
      end
    endcase
  endfunction

  function automatic bit [3:0] random_shift();
    case (rnd(
        4
    ))
      0: return 0;
      1: return 15;
      default: return rnd(16);
    endcase
  endfunction

  function automatic void plan_crossing();
    // Like the real stream, at most eight beats in a row: one idle cycle ends every crossing.
    int gap_a = rnd(9);
    int gap_b = 9;
    int slot = 0;
    for (int p = 0; p < 10; p++) begin
      if (p == gap_a || p == gap_b) beat_of_phase[p] = -1;
      else begin
        beat_of_phase[p] = slot;
        slot++;
      end
    end
  endfunction

  function automatic bit [LANES-1:0] random_bits();
    bit [LANES-1:0] bits;
    for (int l = 0; l < LANES; l++) bits[l] = rnd(100) < density;
    return bits;
  endfunction

  // Output checks for the cycle just ended.
  function automatic void observe();
    if (!rst_n) return;
    if (tap_valid) begin
      if (expected.size() == 0) begin
        $error("env %0d: TAP beat with none expected", ITEMS);
        errors++;
      end else begin
        beat_t e = expected.pop_front();
        if (cycle - 1 - e.stamp != LATENCY || tap_slot != e.slot || tap_blk_first != e.first ||
            tap_bits !== e.bits) begin
          $error(
              "env %0d: TAP beat slot %0d first %0d bits %h after %0d cycles, expected slot %0d first %0d bits %h",
              ITEMS, tap_slot, tap_blk_first, tap_bits, cycle - 1 - e.stamp, e.slot, e.first,
              e.bits);
          errors++;
        end
        beats_checked++;
        taps_seen += $countones(tap_bits);
      end
    end else if (expected.size() != 0 && cycle - 1 - expected[0].stamp >= LATENCY) begin
      $error("env %0d: TAP beat missing", ITEMS);
      errors++;
      void'(expected.pop_front());
    end
    if (host_ack) begin
      if (!op_busy || !host_valid) begin
        $error("env %0d: host ack without an access", ITEMS);
        errors++;
      end else begin
        if (cycle - 1 - op_start > latency_max[op_write])
          latency_max[op_write] = cycle - 1 - op_start;
        finish_op(host_err, host_rdata);
        op_busy = 0;
        op_gap  = rnd(4);
      end
    end
  endfunction

  // Inputs for the coming cycle.
  task automatic drive();
    bit in_reset;
    bit hold;
    bit first;
    bit [LANES-1:0] bits;

    // RESET
    in_reset = 0;
    if (reset_left > 0) begin
      reset_left--;
      in_reset = 1;
    end else if (resets_done < 2 && crossing == reset_at[resets_done] && phase == reset_at[resets_done] % 7) begin
      reset_left = 2 + rnd(4);
      resets_done++;
      in_reset = 1;
    end
    if (in_reset) begin
      rst_n <= 0;
      tbp_valid <= 0;
      host_valid <= 0;
      blk_swap <= 0;
      hot_mask_next <= random_mask();
      cfg_hot_shift <= random_shift();
      expected.delete();
      op_busy = 0;
      model_reset();
      // The first cycle after reset carries a slot-0 beat and a host access.
      phase = 0;
      plan_crossing();
      beat_of_phase[0] = 0;
      for (int p = 1; p < 10; p++) beat_of_phase[p] = (p <= 7) ? p : -1;
      op_gap = 0;
      if (next_block < crossing + 12) next_block = crossing + 12;
      return;
    end
    rst_n <= 1;

    // STREAM
    first = crossing == next_block;
    if (crossing >= next_block - 3 && crossing <= next_block + 8) begin
      blk_swap <= block_other | (block_swap << GRP_PRESCALE);
    end else begin
      blk_swap <= 0;
    end

    // The mask of the next block from its decision until its first event has passed, the shadow
    // shift through the hold window, and other values in between that must not act.
    if (crossing >= next_block - 3 && crossing <= next_block + 1) hot_mask_next <= plan_mask;
    else if (rnd(50) == 0) hot_mask_next <= random_mask();
    if (crossing >= next_block - 6 && crossing <= next_block + 3) cfg_hot_shift <= plan_shift;
    else if (rnd(50) == 0) cfg_hot_shift <= random_shift();
    if (beat_of_phase[phase] >= 0) begin
      int slot = beat_of_phase[phase];
      bits = random_bits();
      tbp_valid <= 1;
      tbp_slot <= slot[2:0];
      tbp_bits <= bits;
      tbp_blk_first <= first;
      if (slot == 0 && first && block_swap) swaps_seen++;
      tbps_seen += $countones(bits);
      expected.push_back('{cycle, slot, first,
                         model_beat(slot, first, block_swap, bits, plan_mask, plan_shift)});
    end else begin
      tbp_valid <= 0;
      tbp_slot <= rnd(8);
      tbp_bits <= random_bits();
      tbp_blk_first <= rnd(2);
    end

    // HOST, held around a block start
    hold = crossing >= next_block - 6 && crossing <= next_block + 3;
    if (!op_busy) begin
      host_valid <= 0;
      if (op_gap > 0) op_gap--;
      else if (!hold && !host_ack) start_op();
    end

    // NEXT PHASE
    phase++;
    if (phase == 10) begin
      phase = 0;
      if (crossing == next_block + 8) begin
        next_block = crossing + 10 + rnd(40);
        block_swap = rnd(4) != 0;
        block_other = rnd(128);
        block_other[GRP_PRESCALE] = 0;
        density = (rnd(4) == 0) ? 100 : rnd(101);
        plan_mask = random_mask();
        plan_shift = random_shift();
      end
      crossing++;
      plan_crossing();
    end
  endtask

  initial begin
    done = 0;
    errors = 0;
    rst_n = 0;
    host_valid = 0;
    host_write = 0;
    host_addr = 0;
    host_wdata = 0;
    tbp_valid = 0;
    tbp_slot = 0;
    tbp_bits = 0;
    tbp_blk_first = 0;
    blk_swap = 0;
    hot_mask_next = '0;
    cfg_hot_shift = 0;
    reset_at[0] = CROSSINGS / 3 + rnd(CROSSINGS / 10);
    reset_at[1] = 2 * CROSSINGS / 3 + rnd(CROSSINGS / 10);
    reset_left = 4;
    for (int h = 0; h < HOT; h++) hot_items[h] = rnd(ITEMS);
    while (crossing < CROSSINGS || op_busy) begin
      observe();
      drive();
      @(posedge clk);
      cycle++;
    end
    repeat (LATENCY + 2) begin
      observe();
      tbp_valid <= 0;
      @(posedge clk);
      cycle++;
    end
    if (expected.size() != 0) begin
      $error("env %0d: %0d TAP beats never came", ITEMS, expected.size());
      errors++;
    end
    $display(
        "env ITEMS=%0d: %0d beats, %0d TBPs, %0d TAPs, %0d host accesses (%0d reads checked, %0d refused), %0d swaps, %0d resets, %0d errors",
        ITEMS, beats_checked, tbps_seen, taps_seen, host_ops, host_reads_checked, host_errors_seen,
        swaps_seen, resets_done, errors);
    $display(
        "env ITEMS=%0d: TBPs at prescale 0: %0d, below 1: %0d, deterministic %0d/%0d, random %0d/%0d (rejected/accepted), zero seeds loaded %0d, random number at cut-1 %0d, at cut %0d, longest read %0d cycles, longest write %0d cycles",
        ITEMS, cover_off, cover_below_one, cover_det[0], cover_det[1], cover_random[0],
        cover_random[1], cover_zero_seed, cover_edge[0], cover_edge[1], latency_max[0],
        latency_max[1]);
    $display(
        "env ITEMS=%0d: raised TBPs at prescale 0: %0d, below 1: %0d, deterministic %0d/%0d, random %0d/%0d, saturated %0d/%0d, random number at cut-1 %0d, at cut %0d, accumulators restarted by a mask change alone %0d, saturated at a shift of 15 %0d",
        ITEMS, cover_raised_off, cover_raised_below_one, cover_raised_det[0], cover_raised_det[1],
        cover_raised_random[0], cover_raised_random[1], cover_saturated[0], cover_saturated[1],
        cover_raised_edge[0], cover_raised_edge[1], cover_restart, cover_saturated_15);
    if (beats_checked < CROSSINGS * 7 || swaps_seen < 10 || host_reads_checked < 50 ||
        resets_done != 2 || cover_off == 0 || cover_below_one == 0 || cover_det[0] == 0 ||
        cover_det[1] == 0 || cover_random[0] == 0 || cover_random[1] == 0 ||
        cover_zero_seed == 0 || cover_edge[0] == 0 || cover_edge[1] == 0 ||
        cover_raised_off == 0 || cover_raised_below_one == 0 || cover_raised_det[0] == 0 ||
        cover_raised_det[1] == 0 || cover_raised_random[0] == 0 || cover_raised_random[1] == 0 ||
        cover_saturated[0] == 0 || cover_saturated[1] == 0 || cover_raised_edge[0] == 0 ||
        cover_raised_edge[1] == 0 ||
        cover_restart == 0 || cover_shift[0] == 0 || cover_shift[15] == 0 ||
        cover_saturated_15 == 0) begin
      $error("env %0d: too little traffic was checked", ITEMS);
      errors++;
    end
    done = 1;
  end

endmodule

module tb;

  logic clk = 0;
  always #1 clk = !clk;

  logic done_central, done_standalone, done_formal, done_odd;
  int errors_central, errors_standalone, errors_formal, errors_odd;

  prescaler_env #(
      .ITEMS(1024),
      .SEED(64'h1),
      .CROSSINGS(3000)
  ) u_central (
      .clk(clk),
      .done(done_central),
      .errors(errors_central)
  );

  prescaler_env #(
      .ITEMS(256),
      .SEED(64'h2),
      .CROSSINGS(3000)
  ) u_standalone (
      .clk(clk),
      .done(done_standalone),
      .errors(errors_standalone)
  );

  prescaler_env #(
      .ITEMS(16),
      .SEED(64'h3),
      .CROSSINGS(3000)
  ) u_formal (
      .clk(clk),
      .done(done_formal),
      .errors(errors_formal)
  );

  // Three lanes: the slot and lane of an item are not a bit split.
  prescaler_env #(
      .ITEMS(24),
      .SEED(64'h4),
      .CROSSINGS(3000)
  ) u_odd (
      .clk(clk),
      .done(done_odd),
      .errors(errors_odd)
  );

  initial begin
    fork
      begin
        wait (done_central && done_standalone && done_formal && done_odd);
      end
      begin
        #2_000_000;
        $fatal(1, "watchdog: the test did not finish");
      end
    join_any
    if (errors_central + errors_standalone + errors_formal + errors_odd == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
