// Conservation proof harness of the counter engine at the formal build size.
module gctp_counters_formal #(
    parameter int ITEMS = 16,
    parameter int PARTS = 2,
    parameter int IN_PORTS = 1,
    parameter int TW_PORTS = 2,
    parameter int WATCH_KIND = -1,  // a fixed watched counter, or a free one when negative
    parameter int WATCH_INDEX = 0
) (
    input logic clk,

    // FREE SCHEDULE CHOICES
    input logic any_lock,
    input logic any_decide,
    input logic [3:0] any_tbp_delay,
    input logic [3:0] any_tap_delay,

    // FREE EVENT DATA
    input logic [399:0] any_in_bits,
    input logic [ITEMS/8-1:0] any_tbp_bits,
    input logic [ITEMS/8-1:0] any_tap_bits,
    input logic [ITEMS/8-1:0] any_tav_bits,
    input logic [TW_PORTS-1:0] any_busy_sample,
    input logic [PARTS-1:0] any_l1a,
    input logic [PARTS-1:0] any_tap_or,
    input logic [PARTS-1:0] any_veto,
    input logic [7*PARTS-1:0] any_veto_src,

    // FREE SOFTWARE READS
    input logic any_rd_go,
    input logic any_rd_open,
    input logic [9:0] any_rd_group
);

  localparam int LANES = ITEMS / 8;
  localparam int EXT_INPUTS = 32 * IN_PORTS;
  localparam int INT_BASE = 3 * ITEMS + EXT_INPUTS;
  localparam int BUSY_BASE = INT_BASE + 16;
  localparam int PART_BASE = BUSY_BASE + 4 * ((TW_PORTS + 3) / 4);
  localparam int USED = PART_BASE + 16 * PARTS;
  localparam int WINDOWS = (USED / 4 + 3) / 4;
  localparam int COUNTERS = 16 * WINDOWS;
  localparam int ADDR_W = $clog2(4 * WINDOWS);
  localparam int HIST = 4;  // crossings of event history

  // RESET IN THE FIRST CYCLE, PHASE LOCK FROM THE SECOND
  logic boot_reg = 1'b0;
  always_ff @(posedge clk) boot_reg <= 1'b1;
  wire rst_n = boot_reg;

  logic [3:0] phase;
  wire xend = rst_n && phase == 4'd9;

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= 4'd0;
    else phase <= xend ? 4'd0 : phase + 4'd1;
  end

  // CROSSING LOCK, BLOCKS AND PARITY
  // The crossing counter locks at a free crossing, whose xing_valid rises in phase 1. A boundary
  // is decided at phase 0 of a free crossing while the engine is not draining and no boundary is
  // pending, and its block starts three crossings later, as the sequencer does at crossing
  // ORBIT-3. Block lengths are otherwise free, which covers every release time.
  logic locked_reg;
  logic lock_crossing_reg;
  logic [1:0] pending_reg;  // crossings to the decided boundary, 0 when none
  logic pending_on_reg;
  logic first_reg;
  logic parity_reg;

  wire decide = rst_n && locked_reg && phase == 4'd0 && !pending_on_reg && any_decide &&
      !dut.cnt_draining;
  wire xing_valid = locked_reg && !(lock_crossing_reg && phase == 4'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      lock_crossing_reg <= 1'b0;
      pending_reg <= 2'd0;
      pending_on_reg <= 1'b0;
      first_reg <= 1'b0;
      parity_reg <= 1'b0;
    end else begin
      if (decide) begin
        pending_on_reg <= 1'b1;
        pending_reg <= 2'd3;
      end
      if (xend) begin
        lock_crossing_reg <= !locked_reg && any_lock;
        if (!locked_reg && any_lock) locked_reg <= 1'b1;
        first_reg <= 1'b0;
        if (pending_on_reg) begin
          pending_reg <= pending_reg - 2'd1;
          if (pending_reg == 2'd1) begin
            pending_on_reg <= 1'b0;
            first_reg <= 1'b1;
            parity_reg <= !parity_reg;
          end
        end
      end
    end
  end

  // History of crossings c-1 to c-HIST: event flag, first of block, parity
  logic [HIST:1] valid_hist;
  logic [HIST:1] first_hist;
  logic [HIST:1] parity_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_hist  <= '0;
      first_hist  <= '0;
      parity_hist <= '0;
    end else if (xend) begin
      valid_hist  <= {valid_hist[HIST-1:1], xing_valid};
      first_hist  <= {first_hist[HIST-1:1], first_reg};
      parity_hist <= {parity_hist[HIST-1:1], parity_reg};
    end
  end

  wire dec_valid = valid_hist[2];
  wire dec_blk_first = first_hist[2];

  // EVENT DATA HELD FOR A CROSSING
  logic [EXT_INPUTS-1:0] ext_reg;
  logic [15:0] int_reg;
  logic [TW_PORTS-1:0] busy_sample_reg;
  logic [10*PARTS-1:0] res_reg;

  always_ff @(posedge clk) begin
    if (xend) begin
      ext_reg <= any_in_bits[EXT_INPUTS-1:0];
      int_reg <= any_in_bits[399:384];
      res_reg <= {any_veto_src, any_veto, any_tap_or, any_l1a};
    end
    if (rst_n && phase == 4'd0) busy_sample_reg <= any_busy_sample;
  end

  // Inputs of absent ports are free in every cycle.
  wire [399:0] in_bits = xing_valid ?
      {int_reg, any_in_bits[383:EXT_INPUTS], ext_reg} : {16'd0, any_in_bits[383:EXT_INPUTS], {EXT_INPUTS{1'b0}}};
  wire res_valid = valid_hist[3];
  wire [PARTS-1:0] res_l1a = res_valid ? res_reg[0+:PARTS] : '0;
  wire [PARTS-1:0] res_tap_or = res_valid ? res_reg[PARTS+:PARTS] : '0;
  wire [PARTS-1:0] res_veto = res_valid ? res_reg[2*PARTS+:PARTS] : '0;
  wire [7*PARTS-1:0] res_veto_src = res_valid ? res_reg[3*PARTS+:7*PARTS] : '0;

  // STREAMS
  // Slot s of event n is on the TBP stream at cycle 10(n+1) + s + d and on the TAP stream at
  // 10(n+1) + s + e, for free constants d <= 6 and e <= 9 within the stream budget. The TAV stream
  // of event c-3 runs in phases 1 to 8 of local crossing c.
  logic [3:0] tbp_delay;
  logic [3:0] tap_delay;

  always_ff @(posedge clk) begin
    tbp_delay <= tbp_delay;
    tap_delay <= tap_delay;
  end

  always_comb begin
    assume (tbp_delay <= 4'd6);
    assume (tap_delay <= 4'd9);
  end

  // Beat position of a stream with delay d in this cycle: slot and age of its event
  function automatic logic [4:0] beat(input logic [3:0] delay, input logic [3:0] ph);
    // bit 4 valid, bit 3 event c-2 (else c-1), bits 2:0 slot
    // widened, so that delays of 8 and 9 do not wrap
    logic [4:0] now;
    logic [4:0] start;
    now   = 5'(ph);
    start = 5'(delay);
    if (now >= start && now < start + 5'd8) beat = {1'b1, 1'b0, 3'(now - start)};
    else if (now + 5'd10 >= start && now + 5'd10 < start + 5'd8)
      beat = {1'b1, 1'b1, 3'(now + 5'd10 - start)};
    else beat = 5'd0;
  endfunction

  wire [4:0] tbp_beat = beat(tbp_delay, phase);
  wire [4:0] tap_beat = beat(tap_delay, phase);
  wire tbp_valid = rst_n && tbp_beat[4];
  wire tap_valid = rst_n && tap_beat[4];
  wire [2:0] tbp_slot = tbp_beat[2:0];
  wire [2:0] tap_slot = tap_beat[2:0];
  wire tbp_event = tbp_beat[3] ? valid_hist[2] : valid_hist[1];
  wire tap_event = tap_beat[3] ? valid_hist[2] : valid_hist[1];
  wire tbp_parity = tbp_beat[3] ? parity_hist[2] : parity_hist[1];
  wire tap_parity = tap_beat[3] ? parity_hist[2] : parity_hist[1];
  wire tbp_blk_first = tbp_event && (tbp_beat[3] ? first_hist[2] : first_hist[1]);
  wire tap_blk_first = tap_event && (tap_beat[3] ? first_hist[2] : first_hist[1]);
  wire [LANES-1:0] tbp_bits = tbp_valid && tbp_event ? any_tbp_bits : '0;
  wire [LANES-1:0] tap_bits = tap_valid && tap_event ? any_tap_bits : '0;

  wire tav_valid = rst_n && phase >= 4'd1 && phase <= 4'd8;
  wire [2:0] tav_slot = 3'(phase - 4'd1);
  wire [LANES-1:0] tav_bits = tav_valid && valid_hist[3] ? any_tav_bits : '0;

  // SOFTWARE READS
  // A request is held until its ack and dropped in the cycle after it.
  logic rd_valid_reg;
  logic rd_open_reg;
  logic [9:0] rd_group_reg;
  wire cnt_rd_ack;
  wire [191:0] cnt_rd_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else if (rd_valid_reg) begin
      if (cnt_rd_ack) rd_valid_reg <= 1'b0;
    end else if (!cnt_rd_ack && any_rd_go) begin
      rd_valid_reg <= 1'b1;
      rd_open_reg  <= any_rd_open;
      rd_group_reg <= any_rd_group;
    end
  end

  // DUT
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
      .phase_locked(rst_n),
      .xing_valid(xing_valid),
      .blk_parity(parity_reg),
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
      .busy_sample(busy_sample_reg),
      .res_l1a(res_l1a),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .cnt_rd_valid(rd_valid_reg),
      .cnt_rd_open(rd_open_reg),
      .cnt_rd_group(rd_group_reg),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rd_data(cnt_rd_data),
      .cnt_closed_ready(cnt_closed_ready),
      .cnt_draining(cnt_draining),
      .ev_closed_ready(ev_closed_ready)
  );

  // WATCHED COUNTER
  // One free counter of the specification stands for every counter: kind 0 to 2 TBP, TAP and
  // TAV of an item, 3 an input, 4 a busy input, 5 a partition counter.
  logic [2:0] watch_kind;
  logic [8:0] watch_index;

  generate
    if (WATCH_KIND < 0) begin : g_free_watch
      always_ff @(posedge clk) begin
        watch_kind  <= watch_kind;
        watch_index <= watch_index;
      end
    end else begin : g_fixed_watch
      assign watch_kind  = 3'(WATCH_KIND);
      assign watch_index = 9'(WATCH_INDEX);
    end
  endgenerate

  logic [11:0] watch_spec;  // specification index
  logic [7:0] watch_phys;  // physical index
  logic watch_ok;

  always_comb begin
    watch_spec = 12'd0;
    watch_phys = 8'd0;
    watch_ok   = 1'b0;
    case (watch_kind)
      3'd0, 3'd1, 3'd2: begin
        watch_ok   = watch_index < 9'(ITEMS);
        watch_spec = 12'(1024 * watch_kind) + 12'(watch_index);
        watch_phys = 8'(ITEMS * watch_kind) + 8'(watch_index);
      end
      3'd3: begin
        watch_ok = watch_index < 9'(EXT_INPUTS) || (watch_index >= 9'd384 && watch_index < 9'd400);
        watch_spec = 12'd3072 + 12'(watch_index);
        watch_phys = (watch_index < 9'd384) ? 8'(3 * ITEMS) + 8'(watch_index) :
            8'(INT_BASE) + 8'(watch_index - 9'd384);
      end
      3'd4: begin
        watch_ok   = watch_index < 9'(TW_PORTS);
        watch_spec = 12'd3472 + 12'(watch_index);
        watch_phys = 8'(BUSY_BASE) + 8'(watch_index);
      end
      3'd5: begin
        watch_ok   = watch_index[8:4] < 5'(PARTS) && watch_index[3:0] < 4'd10;
        watch_spec = 12'd3504 + 12'(watch_index);
        watch_phys = 8'(PART_BASE) + 8'(watch_index);
      end
      default: ;
    endcase
  end

  wire [ADDR_W-1:0] watch_row = watch_phys[ADDR_W+1:2];
  wire [1:0] watch_bank = watch_phys[1:0];
  wire [9:0] watch_group = watch_spec[11:2];
  wire [1:0] watch_lane = watch_spec[1:0];

  always_comb begin
    assume (watch_ok);
    assume (dut.u_set0.g_bank[0].u_ram.watch_reg == watch_row);
    assume (dut.u_set0.g_bank[1].u_ram.watch_reg == watch_row);
    assume (dut.u_set0.g_bank[2].u_ram.watch_reg == watch_row);
    assume (dut.u_set0.g_bank[3].u_ram.watch_reg == watch_row);
    assume (dut.u_set1.g_bank[0].u_ram.watch_reg == watch_row);
    assume (dut.u_set1.g_bank[1].u_ram.watch_reg == watch_row);
    assume (dut.u_set1.g_bank[2].u_ram.watch_reg == watch_row);
    assume (dut.u_set1.g_bank[3].u_ram.watch_reg == watch_row);
  end

  // REFERENCE COUNTS
  // An event reaches the watched counter in the cycle the engine sees it: its stream beat, or
  // phase 2 of the crossing that holds its inputs, busy sample or results. The count is applied
  // at the next edge, where the front counter takes it.
  logic hit;
  logic hit_parity;
  logic [PARTS-1:0][9:0] part_kinds;  // L1A, tap, veto, then the seven sources

  always_comb begin
    for (int q = 0; q < PARTS; q++) begin
      part_kinds[q] = {res_veto_src[7*q+:7], res_veto[q], res_tap_or[q], res_l1a[q]};
    end
  end
  wire [3:0] item_slot = 4'(watch_index[3:0] / LANES);
  wire [3:0] item_lane = 4'(watch_index[3:0] % LANES);

  always_comb begin
    hit = 1'b0;
    hit_parity = 1'b0;
    case (watch_kind)
      3'd0: begin
        hit = tbp_valid && tbp_slot == item_slot[2:0] && tbp_bits[item_lane];
        hit_parity = tbp_parity;
      end
      3'd1: begin
        hit = tap_valid && tap_slot == item_slot[2:0] && tap_bits[item_lane];
        hit_parity = tap_parity;
      end
      3'd2: begin
        hit = tav_valid && tav_slot == item_slot[2:0] && tav_bits[item_lane];
        hit_parity = parity_hist[3];
      end
      3'd3: begin
        hit = phase == 4'd2 && xing_valid && in_bits[watch_index];
        hit_parity = parity_reg;
      end
      3'd4: begin
        hit = phase == 4'd2 && dec_valid && busy_sample_reg[watch_index[0]];
        hit_parity = parity_hist[2];
      end
      3'd5: begin
        hit = phase == 4'd2 && res_valid && part_kinds[watch_index[4]][watch_index[3:0]];
        hit_parity = parity_hist[3];
      end
      default: ;
    endcase
  end

  logic hit_reg;
  logic hit_parity_reg;
  logic [1:0][47:0] ref_count;  // count of the latest block of each parity
  logic [47:0] closed_count;  // count of the block in the closed set
  wire changeover_edge = rst_n && phase == 4'd0 && valid_hist[3] && first_hist[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_reg <= 1'b0;
      ref_count[0] <= '0;
      ref_count[1] <= '0;
      closed_count <= '0;
    end else begin
      hit_reg <= hit;
      hit_parity_reg <= hit_parity;
      if (hit_reg) ref_count[hit_parity_reg] <= ref_count[hit_parity_reg] + 48'd1;
      // a new block of parity p starts from zero at its first crossing
      if (xend && pending_on_reg && pending_reg == 2'd1) ref_count[!parity_reg] <= '0;
      // the closed set takes the block that just ended in local crossing n0+3
      if (changeover_edge) closed_count <= ref_count[!parity_hist[3]];
    end
  end

  // PROPERTIES
  // Every RAM write of the watched row leaves RAM word plus front counter equal to the count of
  // the block that owns the set, the first pass of a new block included.
  wire [47:0] word0 = dut.wdata0[48*watch_bank+:48];
  wire [47:0] word1 = dut.wdata1[48*watch_bank+:48];
  wire [7:0] front0 = dut.front0[8*watch_phys+:8];
  wire [7:0] front1 = dut.front1[8*watch_phys+:8];
  wire write0 = rst_n && dut.ram_en0 && dut.ram_we0 && dut.ram_addr0 == watch_row;
  wire write1 = rst_n && dut.ram_en1 && dut.ram_we1 && dut.ram_addr1 == watch_row;

  a_write_conserves :
  assert property (@(posedge clk)
      (!write0 || word0 == ref_count[0] - 48'(front0)) &&
      (!write1 || word1 == ref_count[1] - 48'(front1)));

  // A drain leaves nothing of the closed block in its front counter.
  wire closed_parity = !parity_hist[3];
  wire [7:0] front_closed = closed_parity ? front1 : front0;

  a_drain_front :
  assert property (@(posedge clk) !(rst_n && ev_closed_ready) || front_closed == 8'd0);

  // Software reads of the watched group. The ready flag is followed over the whole request, and
  // the open set must not change over during it.
  logic rd_ready_all;
  logic rd_ready_none;
  logic rd_open_parity;
  logic rd_open_same;
  logic rd_seen_reg;
  wire  rd_first = rd_valid_reg && !rd_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || cnt_rd_ack) begin
      rd_seen_reg <= 1'b0;
    end else if (rd_valid_reg) begin
      rd_seen_reg <= 1'b1;
    end
  end

  logic rd_ready_all_reg;
  logic rd_ready_none_reg;
  logic rd_open_parity_reg;
  logic rd_open_same_reg;
  wire  open_parity = parity_hist[3];

  always_comb begin
    rd_ready_all   = (rd_first || rd_ready_all_reg) && cnt_closed_ready;
    rd_ready_none  = (rd_first || rd_ready_none_reg) && !cnt_closed_ready;
    rd_open_parity = rd_first ? open_parity : rd_open_parity_reg;
    rd_open_same   = (rd_first || rd_open_same_reg) && open_parity == rd_open_parity;
  end

  always_ff @(posedge clk) begin
    rd_ready_all_reg   <= rd_ready_all;
    rd_ready_none_reg  <= rd_ready_none;
    rd_open_parity_reg <= rd_open_parity;
    rd_open_same_reg   <= rd_open_same;
  end

  wire [47:0] read_word = cnt_rd_data[48*watch_lane+:48];
  wire read_watch = rst_n && cnt_rd_ack && rd_group_reg == watch_group;
  wire [47:0] open_count = ref_count[rd_open_parity];

  // A complete closed set reads the whole count of the closed block, an incomplete one zero.
  a_counters_closed :
  assert property (@(posedge clk)
      !(read_watch && !rd_open_reg && rd_ready_all) || read_word == closed_count);

  a_counters_closed_zero :
  assert property (@(posedge clk)
      !(read_watch && !rd_open_reg && rd_ready_none) || read_word == 48'd0);

  // The open set never reads more than its block has counted so far.
  a_counters_open :
  assert property (@(posedge clk)
      !(read_watch && rd_open_reg && rd_open_same) || read_word <= open_count);

  // INVARIANTS
  // These tie the front counter, the bank pipeline and the RAM word of the watched counter to the
  // reference count of each set in every reachable state, so that the properties above hold by
  // induction and not only to a depth. A block is assumed to count fewer than 2^47 events of one
  // counter, which at one event per crossing is over forty days.
  localparam logic [47:0] COUNT_LIMIT = 48'h8000_0000_0000;
  localparam int WINDOW_COUNT = WINDOWS;

  always_comb begin
    assume (ref_count[0] < COUNT_LIMIT);
    assume (ref_count[1] < COUNT_LIMIT);
  end

  // Harness history from the second cycle after reset, when the bank schedule is registered
  logic settled_reg = 1'b0;
  logic [4:0] age_reg;  // crossings since the block started, saturating
  logic [1:0] valid_row_reg;  // the watched row of a set holds a count of its block

  wire block_start = xend && pending_on_reg && pending_reg == 2'd1;

  always_ff @(posedge clk) begin
    settled_reg <= rst_n;
    if (!rst_n) begin
      age_reg <= 5'd0;
      valid_row_reg <= 2'b00;
    end else begin
      if (block_start) age_reg <= 5'd0;
      else if (xend && age_reg != 5'd31) age_reg <= age_reg + 5'd1;
      if (write0) valid_row_reg[0] <= 1'b1;
      if (write1) valid_row_reg[1] <= 1'b1;
      if (block_start) valid_row_reg[!parity_reg] <= 1'b0;
    end
  end

  // Watched row in its window and the phases of its add and write
  wire [3:0] watch_window = watch_phys[7:4];
  wire [1:0] watch_row_in = watch_phys[3:2];
  wire [3:0] add_phase = (watch_row_in == 2'd3) ? 4'd8 : 4'd2 + 4'(watch_row_in);
  wire stage_snap = phase >= 4'd2 && phase <= add_phase;
  wire stage_sum = phase == add_phase + 4'd1;

  // Pass progress: offsets from the pass start of the watched and the current window
  wire [3:0] window_now = 4'(dut.window_reg);
  wire [3:0] pass_start = 4'(dut.pass_start_reg);
  wire [3:0] offset_watch = (watch_window >= pass_start) ? watch_window - pass_start :
      watch_window + 4'(WINDOW_COUNT) - pass_start;
  wire [3:0] offset_now = (window_now >= pass_start) ? window_now - pass_start :
      window_now + 4'(WINDOW_COUNT) - pass_start;
  wire pass_written = dut.running_reg &&
      (offset_watch < offset_now || (offset_watch == offset_now && phase >= add_phase + 4'd2));
  wire pass_flushed = dut.running_reg &&
      (offset_watch < offset_now || (offset_watch == offset_now && phase >= 4'd2));

  // Crossings since the watched window was last flushed in a set that is swept
  wire [3:0] since_flush_raw = (window_now >= watch_window) ? window_now - watch_window :
      window_now + 4'(WINDOW_COUNT) - watch_window;
  wire [3:0] since_flush = (since_flush_raw == 4'd0 && phase <= 4'd1) ? 4'(WINDOW_COUNT) :
      since_flush_raw;

  // Phase whose closing edge adds a hit to the front counter, one per crossing
  logic [4:0] inc_sum;
  logic [3:0] inc_phase;

  always_comb begin
    case (watch_kind)
      3'd0: inc_sum = 5'(tbp_delay) + 5'(item_slot[2:0]) + 5'd1;
      3'd1: inc_sum = 5'(tap_delay) + 5'(item_slot[2:0]) + 5'd1;
      3'd2: inc_sum = 5'(item_slot[2:0]) + 5'd2;
      default: inc_sum = 5'd3;
    endcase
    inc_phase = (inc_sum >= 5'd10) ? 4'(inc_sum - 5'd10) : 4'(inc_sum);
  end

  wire [7:0] inc_passed = (phase > inc_phase) ? 8'd1 : 8'd0;

  // Per-set views of the watched counter
  logic [1:0][7:0] front_w;
  logic [1:0][7:0] snap_w;
  logic [1:0][47:0] word_w;
  logic [1:0][47:0] read_w;
  logic [1:0][39:0] read_inc_w;
  logic [1:0][47:0] sum_w;
  logic [1:0][47:0] rdata_w;
  logic [3:0][47:0] word_bank0;
  logic [3:0][47:0] word_bank1;
  logic [3:0][47:0] read_bank0;
  logic [3:0][47:0] read_bank1;
  logic [3:0][39:0] read_inc_bank0;
  logic [3:0][39:0] read_inc_bank1;
  logic [3:0][47:0] sum_bank0;
  logic [3:0][47:0] sum_bank1;
  logic [3:0][47:0] rdata_bank0;
  logic [3:0][47:0] rdata_bank1;

  generate
    for (genvar b = 0; b < 4; b++) begin : g_bank_view
      assign word_bank0[b] = dut.u_set0.g_bank[b].u_ram.word_reg;
      assign word_bank1[b] = dut.u_set1.g_bank[b].u_ram.word_reg;
      assign read_bank0[b] = dut.u_set0.g_bank[b].read_reg;
      assign read_bank1[b] = dut.u_set1.g_bank[b].read_reg;
      assign read_inc_bank0[b] = dut.u_set0.g_bank[b].read_high_inc_reg;
      assign read_inc_bank1[b] = dut.u_set1.g_bank[b].read_high_inc_reg;
      assign sum_bank0[b] = dut.u_set0.g_bank[b].sum_reg;
      assign sum_bank1[b] = dut.u_set1.g_bank[b].sum_reg;
      assign rdata_bank0[b] = dut.u_set0.g_bank[b].u_ram.rdata_reg;
      assign rdata_bank1[b] = dut.u_set1.g_bank[b].u_ram.rdata_reg;
    end
  endgenerate

  always_comb begin
    front_w[0] = front0;
    front_w[1] = front1;
    snap_w[0] = dut.u_set0.snap_reg[8*watch_phys[3:0]+:8];
    snap_w[1] = dut.u_set1.snap_reg[8*watch_phys[3:0]+:8];
    word_w[0] = word_bank0[watch_bank];
    word_w[1] = word_bank1[watch_bank];
    read_w[0] = read_bank0[watch_bank];
    read_w[1] = read_bank1[watch_bank];
    read_inc_w[0] = read_inc_bank0[watch_bank];
    read_inc_w[1] = read_inc_bank1[watch_bank];
    sum_w[0] = sum_bank0[watch_bank];
    sum_w[1] = sum_bank1[watch_bank];
    rdata_w[0] = rdata_bank0[watch_bank];
    rdata_w[1] = rdata_bank1[watch_bank];
  end

  wire [1:0] sweep = {dut.sweep_set1, dut.sweep_set0};
  wire [1:0] first = {dut.first_set1, dut.first_set0};
  wire open_now = dut.res_parity_reg;
  wire closed_now = !dut.res_parity_reg;
  wire [1:0] here = sweep & {2{window_now == watch_window}};
  wire any_first_recent = first_reg || first_hist[1] || first_hist[2];

  // HARNESS HISTORY
  always_comb begin
    if (rst_n) begin
      assert (phase <= 4'd9);
      assert (parity_reg == (parity_hist[1] ^ first_reg));
      assert (parity_hist[1] == (parity_hist[2] ^ first_hist[1]));
      assert (parity_hist[2] == (parity_hist[3] ^ first_hist[2]));
      assert (parity_hist[3] == (parity_hist[4] ^ first_hist[3]));
      assert ((5'({first_reg, first_hist}) & (5'({first_reg, first_hist}) - 5'd1)) == 5'd0);
      assert (!first_reg || valid_hist[1]);
      assert (!first_hist[1] || valid_hist[2]);
      assert (!first_hist[2] || valid_hist[3]);
      assert (!first_hist[3] || valid_hist[4]);
      assert (valid_hist[1] == (locked_reg && !lock_crossing_reg));
      assert (!valid_hist[2] || valid_hist[1]);
      assert (!valid_hist[3] || valid_hist[2]);
      assert (!valid_hist[4] || valid_hist[3]);
      assert (!lock_crossing_reg || locked_reg);
      assert (!pending_on_reg || (pending_reg != 2'd0 && !any_first_recent && !first_hist[3]));
      assert (pending_on_reg || pending_reg == 2'd0);
      assert (!pending_on_reg || (locked_reg && (pending_reg == 2'd3 || valid_hist[1])));
      assert (!pending_on_reg || !first_hist[3] || !valid_hist[4]);
      assert (!first_reg || age_reg == 5'd0);
      assert (!first_hist[1] || age_reg == 5'd1);
      assert (!first_hist[2] || age_reg == 5'd2);
      assert (!first_hist[3] || age_reg == 5'd3);
    end
  end

  // ENGINE CONTROL
  always_comb begin
    if (rst_n) begin
      assert (dut.window_reg < WINDOWS);
      assert (dut.pass_start_reg < WINDOWS);
      assert (dut.window_hot_reg == WINDOWS'(1) << dut.window_reg);
      assert (dut.pass_on_reg ? (dut.pass_left_reg != 0 && dut.pass_left_reg <= WINDOWS) :
                                dut.pass_left_reg == 0);
      assert (!dut.drain_reg || (dut.pass_on_reg && !dut.closed_ready_reg));
      assert (dut.res_parity_reg == parity_hist[3]);
      assert (dut.res_valid_reg == valid_hist[3]);
      assert (dut.tbp_event_parity_reg == (phase > tbp_delay ? parity_hist[1] : parity_hist[2]));
      assert (dut.tap_event_parity_reg == (phase > tap_delay ? parity_hist[1] : parity_hist[2]));
      if (!dut.running_reg) begin
        assert (phase == 4'd0 || settled_reg);
        assert (dut.window_reg == 0 && dut.pass_start_reg == 0 && dut.pass_on_reg &&
                dut.pass_left_reg == WINDOWS);
        assert (!dut.drain_reg && !dut.closed_ready_reg && !locked_reg && age_reg == 5'd0);
        assert (parity_reg == 1'b0 && parity_hist == '0 && valid_hist == '0 && first_hist == '0);
        assert (!pending_on_reg && !first_reg);
      end
      if (dut.running_reg) begin
        assert (settled_reg);
        assert (!dut.pass_on_reg || offset_now == 4'(WINDOW_COUNT) - 4'(dut.pass_left_reg));
        assert (!dut.pass_on_reg || (8'(dut.pass_left_reg) + 8'(age_reg) <= 8'd12));
      end
      // a boundary waits for the end of the drain and of the first pass
      assert (!pending_on_reg || (!dut.drain_reg && !dut.pass_on_reg && parity_reg == open_now));
      assert ((parity_reg != open_now) == any_first_recent);
      assert (!any_first_recent || (!dut.drain_reg && !dut.pass_on_reg));
      assert (!(first_hist[3] && phase == 4'd0) || (dut.drain_reg && dut.pass_left_reg == WINDOWS));
      // no count of the closing block reaches the engine once it has changed over
      assert (!(dut.drain_reg && hit_reg) || hit_parity_reg == open_now);
    end
    if (settled_reg) begin
      assert (dut.sweep_read == (phase == 4'd0 || phase == 4'd1 || phase == 4'd2 || phase == 4'd6));
      assert (dut.sweep_write == (phase == 4'd3 || phase == 4'd4 || phase == 4'd5 || phase == 4'd9));
      assert (dut.rmw_capture == (phase == 4'd1 || phase == 4'd2 || phase == 4'd3 || phase == 4'd7));
      assert (dut.rmw_add == (phase == 4'd2 || phase == 4'd3 || phase == 4'd4 || phase == 4'd8));
      assert (dut.snap_phase == (phase == 4'd1));
      assert (dut.read_phase == (phase == 4'd7 || phase == 4'd8));
      assert (dut.sweep_row == ((phase == 4'd1 || phase == 4'd4) ? 2'd1 :
                                (phase == 4'd2 || phase == 4'd5) ? 2'd2 :
                                (phase == 4'd6 || phase == 4'd9) ? 2'd3 : 2'd0));
      assert (dut.add_row == (phase == 4'd3 ? 2'd1 : phase == 4'd4 ? 2'd2 : phase == 4'd8 ? 2'd3 :
                              2'd0));
      assert (dut.inc[watch_phys] == hit_reg);
      assert (!hit_reg || dut.inc_parity[watch_phys] == hit_parity_reg);
      assert (!hit_reg || phase == inc_phase);
    end
  end

  // WATCHED COUNTER IN EACH SET
  generate
    for (genvar s = 0; s < 2; s++) begin : g_set_inv
      wire is_open = open_now == 1'(s);
      wire valid = valid_row_reg[s];
      wire [47:0] base = valid ? word_w[s] : 48'd0;
      wire in_snap = here[s] && stage_snap;
      wire in_sum = here[s] && stage_sum;
      wire [47:0] held = in_sum ? sum_w[s] : base + (in_snap ? 48'(snap_w[s]) : 48'd0);
      wire [48:0] front_side = 49'(front_w[s]) + (in_snap ? 49'(snap_w[s]) : 49'd0);

      always_comb begin
        if (rst_n) begin
          assert (ref_count[s] == held + 48'(front_w[s]));
          assert (front_side <= 49'(ref_count[s]));
          if (in_sum) assert (sum_w[s] == base + 48'(snap_w[s]));
          if (here[s] && phase == add_phase) begin
            assert (first[s] == !valid);
            assert (!valid || read_w[s] == word_w[s]);
            assert (read_inc_w[s] == read_w[s][47:8] + 40'd1);
          end
          if (here[s] && phase == add_phase - 4'd1 && valid) assert (rdata_w[s] == word_w[s]);

          // which sets hold a valid row
          if (dut.running_reg && is_open) assert (valid == (!dut.pass_on_reg || pass_written));
          if (dut.running_reg && !is_open)
            assert (valid == ((dut.drain_reg || dut.closed_ready_reg) && parity_reg != 1'(s)));
          if (!dut.running_reg) assert (!valid);

          // front counter bounds
          if ((valid || pass_flushed) && sweep[s]) assert (front_w[s] <= 8'(since_flush) + inc_passed);
          if (valid && !sweep[s]) assert (front_w[s] == 8'd0);
          if (!valid && parity_reg == 1'(s)) assert (front_w[s] <= 8'(age_reg) + inc_passed);
          if (!valid && parity_reg != 1'(s))
            assert (front_w[s] == 8'd0 && ref_count[s] == 48'd0 && !sweep[s]);
          if (dut.drain_reg && !is_open && pass_flushed) assert (front_w[s] == 8'd0);

          // the closed set
          if (!is_open && (dut.drain_reg || dut.closed_ready_reg) && !changeover_edge &&
              parity_reg != 1'(s))
            assert (ref_count[s] == closed_count);
          if (!is_open && dut.closed_ready_reg) assert (word_w[s] == closed_count);
        end
      end
    end
  endgenerate

  // SOFTWARE READ IN FLIGHT
  wire read_watched = rd_seen_reg && rd_group_reg == watch_group;
  wire [47:0] resp_word = dut.resp_set_reg ? rdata_w[1] : rdata_w[0];

  always_comb begin
    if (rst_n) begin
      assert (rd_seen_reg == dut.rd_busy_reg);
      assert (!rd_seen_reg || (rd_valid_reg && dut.rd_open_reg == rd_open_reg));
      assert (dut.rd_busy_reg == (dut.rd_wait_reg || dut.resp_reg || dut.ack_reg));
      assert (!(dut.rd_wait_reg && dut.resp_reg) && !(dut.rd_wait_reg && dut.ack_reg) &&
              !(dut.resp_reg && dut.ack_reg));
      if (read_watched) assert (dut.rd_row_reg == watch_row && dut.rd_mask_reg[watch_lane]);
      if (read_watched && !rd_open_reg && rd_ready_all && dut.resp_reg) begin
        assert (!dut.resp_zero_reg && dut.resp_set_reg == closed_now);
        assert (dut.resp_mask_reg[watch_lane] && resp_word == closed_count);
      end
      if (read_watched && rd_open_reg && rd_open_same && dut.resp_reg && !dut.resp_zero_reg) begin
        assert (dut.resp_set_reg == open_now && valid_row_reg[open_now]);
        assert (resp_word <= ref_count[open_now]);
      end
    end
  end

  // REACHABILITY
  // A closed read of a non-zero count, then the next boundary and an L1A on its first crossing.
  logic closed_read_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) closed_read_seen <= 1'b0;
    else if (read_watch && !rd_open_reg && rd_ready_all && closed_count != 48'd0)
      closed_read_seen <= 1'b1;
  end

  c_closed_read :
  cover property (@(posedge clk)
      read_watch && !rd_open_reg && rd_ready_all && closed_count != 48'd0);

  c_next_boundary :
  cover property (@(posedge clk) closed_read_seen && xend && pending_on_reg && pending_reg == 2'd1);

  c_boundary_l1a :
  cover property (@(posedge clk)
      rst_n && closed_read_seen && phase == 4'd2 && res_valid && first_hist[3] && res_l1a != '0);

endmodule
