// AXI4 monitoring port for the counter sets, the closed histogram and TAV sets and the records.
module gctp_mon_axi #(
    parameter integer ITEMS  = 1024,
    parameter integer ORBIT  = 3564,
    parameter integer PAIR_W = $clog2(ITEMS / 2)
) (
    input wire clk,
    input wire rst_n,

    // WRITE CHANNELS, REFUSED
    input wire [3:0] s_axi_awid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [24:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] s_axi_wdata,
    input wire [7:0] s_axi_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [3:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,

    // READ CHANNELS
    input wire [3:0] s_axi_arid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [24:0] s_axi_araddr,  // bits 2:0 ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [3:0] s_axi_rid,
    output wire [63:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,

    // COUNTER ENGINE
    output wire cnt_rd_valid,
    output wire cnt_rd_open,
    output wire [9:0] cnt_rd_group,
    input wire cnt_rd_ack,
    input wire [191:0] cnt_rd_data,
    input wire cnt_closed_ready,

    // HISTOGRAMMER
    output wire hist_rd_valid,
    output wire [11:0] hist_rd_bin,
    input wire hist_rd_ack,
    input wire [48*32-1:0] hist_rd_data,
    input wire hist_closed_ready,

    // PER-BUNCH TAV UNIT
    output wire tav_rd_valid,
    output wire [PAIR_W-1:0] tav_rd_pair,
    output wire [11:0] tav_rd_bin,
    input wire tav_rd_ack,
    input wire [63:0] tav_rd_data,
    input wire tav_closed_ready,

    // BLOCK RECORDS AND STATUS
    input wire ev_block_closed,
    input wire [31:0] st_lb_closed_number,
    input wire [31:0] st_lb_closed_first_orbit,
    input wire [31:0] st_lb_closed_orbits,
    input wire st_lb_closed_raised,
    output wire [31:0] st_mon_status,

    // HOT-ITEM RULE
    input wire [ITEMS-1:0] hot_mask_closed
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [2:0] SIZE_8 = 3'd3;
  localparam [1:0] BURST_INCR = 2'b01;

  // ADDRESS MAP (word addresses, byte address bits 24:3)
  localparam integer WORD_W = 22;
  localparam [12:0] COUNTERS = 13'd3568;
  localparam [9:0] GROUP_LAST = 10'd891;
  localparam [WORD_W-1:0] RECORD_BEAT0 = 22'h004000;
  localparam [WORD_W-1:0] RECORD_BEAT1 = 22'h004001;
  localparam [WORD_W-5:0] MASK_BASE = 18'h00600;  // 16 beats from 0x030000
  localparam integer MASK_BEATS = (ITEMS + 63) / 64;
  localparam integer MASK_W = 64 * MASK_BEATS;
  localparam [WORD_W-1:0] HIST_BASE = 22'h020000;
  localparam [WORD_W-1:0] PACKED_BASE = 22'h040000;
  localparam [4:0] HIST_REGION = 5'd1;
  localparam [4:0] PACKED_REGION = 5'd2;
  localparam [4:0] HIST_COLUMN_LAST = 5'd23;  // 24 beats of two channels per bin
  localparam [4:0] PACKED_COLUMN_LAST = 5'd11;  // 12 beats of four channels per bin
  localparam integer BIN_W = 14;
  localparam [BIN_W-1:0] BINS = ORBIT[BIN_W-1:0];

  // A third of a start offset below 32,768 is (x * 21,846) >> 16, taken in two set-up cycles as
  // y = 85x and then (257y + x) >> 16.
  localparam integer THIRD_SHIFT = 16;

  // WRITE CHANNELS
  reg aw_busy_reg;
  reg w_done_reg;
  reg b_valid_reg;
  reg [3:0] b_id_reg;

  assign s_axi_awready = rst_n && !aw_busy_reg && !b_valid_reg;
  assign s_axi_wready  = rst_n && aw_busy_reg && !w_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_busy_reg <= 1'b0;
      w_done_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_id_reg    <= 4'd0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_busy_reg <= 1'b1;
        b_id_reg    <= s_axi_awid;
      end
      if (s_axi_wvalid && s_axi_wready && s_axi_wlast) begin
        w_done_reg <= 1'b1;
      end
      if (aw_busy_reg && w_done_reg) begin
        b_valid_reg <= 1'b1;
        aw_busy_reg <= 1'b0;
        w_done_reg  <= 1'b0;
      end else if (b_valid_reg && s_axi_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  assign s_axi_bid = b_id_reg;
  assign s_axi_bresp = RESP_SLVERR;
  assign s_axi_bvalid = rst_n && b_valid_reg;

  // STATUS
  // The record of a closing block is queued at the boundary, three crossings before the counter
  // engine changes over, so the closed set is held unready from the boundary on. Otherwise
  // software that sees the new record could read the set of the block before it.
  reg changeover_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      changeover_pending_reg <= 1'b0;
    end else if (ev_block_closed) begin
      changeover_pending_reg <= 1'b1;
    end else if (!cnt_closed_ready) begin
      changeover_pending_reg <= 1'b0;
    end
  end

  wire closed_ready = cnt_closed_ready && hist_closed_ready && tav_closed_ready &&
      !changeover_pending_reg && !ev_block_closed;
  wire record_valid;
  wire [31:0] record_number;
  wire [31:0] record_first_orbit;
  wire [31:0] record_orbits;
  wire record_raised;
  wire record_pop;
  wire [4:0] records_queued;
  wire record_lost;

  gctp_mon_axi_records u_records (
      .clk(clk),
      .rst_n(rst_n),
      .ev_block_closed(ev_block_closed),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .st_lb_closed_raised(st_lb_closed_raised),
      .head_valid(record_valid),
      .head_number(record_number),
      .head_first_orbit(record_first_orbit),
      .head_orbits(record_orbits),
      .head_raised(record_raised),
      .pop(record_pop),
      .queued(records_queued),
      .record_lost(record_lost)
  );

  assign st_mon_status = {25'd0, record_lost, records_queued, closed_ready};

  // OPEN-SET CHANGEOVER
  // Held open-set groups are dropped in the cycle the counter engine changes over, which shows
  // as the fall of cnt_closed_ready while a boundary is pending. No open-set group is prefetched
  // from the boundary to the changeover, so the demand after the drop never waits behind a
  // prefetch. Before the first drain after a reset that fall cannot be seen. From the boundary
  // to the end of that drain an open-set group then serves only the cycle of its answer, and no
  // open-set group is prefetched before it.
  reg  drained_reg;  // a drain has ended since reset
  reg  blind_reg;  // the changeover of the pending boundary cannot be seen

  wire open_turn = changeover_pending_reg && drained_reg && !cnt_closed_ready;
  wire open_drop = open_turn || blind_reg;
  wire open_prefetch = drained_reg && !changeover_pending_reg && !ev_block_closed;

  always @(posedge clk) begin
    if (!rst_n) begin
      drained_reg <= 1'b0;
      blind_reg   <= 1'b0;
    end else begin
      if (cnt_closed_ready) begin
        drained_reg <= 1'b1;
      end
      if (ev_block_closed && !drained_reg) begin
        blind_reg <= 1'b1;
      end else if (cnt_closed_ready) begin
        blind_reg <= 1'b0;
      end
    end
  end

  // READ BURST
  // A burst is held from its address handshake until its last beat is taken. The walker forms one
  // beat per cycle into the response queue from the cycle after the handshake. Three set-up cycles
  // find the bin and column of a start address in a histogram view, and histogram beats wait for
  // them.
  reg burst_reg;
  reg [3:0] id_reg;
  reg bad_reg;
  reg [WORD_W-1:0] word_reg;
  reg [7:0] left_reg;  // beats after the current one
  reg [1:0] setup_reg;
  reg walk_reg;
  reg [BIN_W-1:0] bin_reg;
  reg [4:0] column_reg;
  reg empty_seen_reg;  // the previous beat found the record queue empty

  wire ar_take = s_axi_arvalid && s_axi_arready;
  wire queue_space;
  wire beat_push;
  wire last_taken;

  // start offset in the histogram views
  wire [4:0] region = word_reg[21:17];
  wire packed_region = region == PACKED_REGION;
  wire [16:0] offset = word_reg[16:0];
  wire [14:0] third_of = packed_region ? offset[16:2] : {1'b0, offset[16:3]};
  reg [21:0] times85_reg;
  wire [21:0] times85 = {third_of, 6'd0} + {2'd0, third_of, 4'd0} + {4'd0, third_of, 2'd0} +
      {7'd0, third_of};
  wire [30:0] third_product = {1'b0, times85_reg, 8'd0} + {9'd0, times85_reg} + {16'd0, third_of};
  wire [14:0] third = third_product[30:THIRD_SHIFT];
  wire [16:0] bin_base = packed_region ? {1'b0, bin_reg, 2'b00} + {bin_reg, 3'b000} :
      {bin_reg, 3'b000} + {bin_reg[12:0], 4'b0000};
  wire [16:0] column_start = offset - bin_base;

  // step to the next beat
  wire [WORD_W-1:0] word_next = word_reg + 1'b1;
  wire [4:0] column_last = packed_region ? PACKED_COLUMN_LAST : HIST_COLUMN_LAST;
  wire region_base = (word_next == HIST_BASE) || (word_next == PACKED_BASE);

  // BEAT DECODE
  wire counter_region = word_reg[21:14] == 8'd0;
  wire counter_open = word_reg[13];
  wire [12:0] counter_index = word_reg[12:0];
  wire counter_mapped = counter_index < COUNTERS;
  wire [9:0] group = counter_index[11:2];
  wire [1:0] group_lane = counter_index[1:0];
  wire record_beat0 = word_reg == RECORD_BEAT0;
  wire record_beat1 = word_reg == RECORD_BEAT1;
  wire mask_region = word_reg[WORD_W-1:4] == MASK_BASE;
  wire mask_mapped = {28'd0, word_reg[3:0]} < MASK_BEATS;
  wire hist_view = (region == HIST_REGION) || packed_region;
  wire bin_mapped = bin_reg < BINS;

  wire need_counter = !bad_reg && counter_region && counter_mapped &&
      (counter_open || closed_ready);
  wire setup_done = setup_reg == 2'd0;
  wire need_bin = !bad_reg && hist_view && bin_mapped && closed_ready;
  wire need_record = !bad_reg && (record_beat0 || record_beat1);
  wire need_mask = !bad_reg && mask_region && mask_mapped && closed_ready;
  wire need_tav;
  wire tav_ready;
  wire tav_error;
  wire beat_error = need_tav ? tav_error : !need_counter && !need_bin && !need_record && !need_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_reg <= 1'b0;
      id_reg <= 4'd0;
      bad_reg <= 1'b0;
      word_reg <= {WORD_W{1'b0}};
      left_reg <= 8'd0;
      setup_reg <= 2'd0;
      times85_reg <= 22'd0;
      walk_reg <= 1'b0;
      bin_reg <= {BIN_W{1'b0}};
      column_reg <= 5'd0;
      empty_seen_reg <= 1'b0;
    end else begin
      if (ar_take) begin
        burst_reg <= 1'b1;
        id_reg <= s_axi_arid;
        bad_reg <= (s_axi_arsize != SIZE_8) || (s_axi_arburst != BURST_INCR);
        word_reg <= s_axi_araddr[24:3];
        left_reg <= s_axi_arlen;
        walk_reg <= 1'b1;
        empty_seen_reg <= 1'b0;
      end else if (last_taken) begin
        burst_reg <= 1'b0;
      end

      // A new address restarts the set-up, also where a short burst ended before its set-up did.
      if (ar_take) begin
        setup_reg <= 2'd1;
      end else if (setup_reg == 2'd1) begin
        times85_reg <= times85;
        setup_reg   <= 2'd2;
      end else if (setup_reg == 2'd2) begin
        bin_reg   <= third[BIN_W-1:0];
        setup_reg <= 2'd3;
      end else if (setup_reg == 2'd3) begin
        column_reg <= column_start[4:0];
        setup_reg  <= 2'd0;
      end

      if (beat_push) begin
        empty_seen_reg <= need_record && record_beat0 && !record_valid;
        word_reg <= word_next;
        left_reg <= left_reg - 8'd1;
        if (left_reg == 8'd0) begin
          walk_reg <= 1'b0;
        end
        // Entering a histogram view at its base needs no set-up, and cancels one for the
        // start address.
        if (region_base) begin
          bin_reg <= {BIN_W{1'b0}};
          column_reg <= 5'd0;
          setup_reg <= 2'd0;
        end else if (column_reg == column_last) begin
          bin_reg <= bin_reg + 1'b1;
          column_reg <= 5'd0;
        end else begin
          column_reg <= column_reg + 5'd1;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] third_unused = {third_product[THIRD_SHIFT-1:0]};
  wire [11:0] column_unused = column_start[16:5];
  wire third_top_unused = third[14];
  /* verilator lint_on UNUSEDSIGNAL */

  // COUNTER GROUPS
  reg [1:0] group_valid_reg;
  reg [1:0] group_open_reg;
  reg [19:0] group_index_reg;
  reg [383:0] group_data_reg;
  reg group_used_reg;  // slot of the last counter beat
  reg cnt_req_reg;
  reg cnt_req_open_reg;
  reg [9:0] cnt_req_group_reg;
  reg cnt_req_slot_reg;
  reg cnt_req_stale_reg;

  // A new burst waits for the request of the last one, which may still be out after its beats
  // turned to errors, so that the first open-set beat never waits behind it.
  assign s_axi_arready = rst_n && !burst_reg && !cnt_req_reg;

  wire [1:0] group_held;
  wire [1:0] group_hit;
  wire [1:0] group_next_hit;
  wire [9:0] group_next = group + 10'd1;
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_group_tag
      assign group_held[slot] = group_valid_reg[slot] && (group_open_reg[slot] == counter_open) &&
          !(group_open_reg[slot] && open_drop);
      assign group_hit[slot] = group_held[slot] && (group_index_reg[10*slot+:10] == group);
      assign group_next_hit[slot] = group_held[slot] &&
          (group_index_reg[10*slot+:10] == group_next);
    end
  endgenerate

  // The answer is used in its own cycle too, to keep an open-set read within one crossing.
  wire cnt_lost = !cnt_req_open_reg && !closed_ready;
  wire group_arrives = cnt_rd_ack && cnt_req_reg && !cnt_req_stale_reg && !cnt_lost &&
      (cnt_req_open_reg == counter_open) && (cnt_req_group_reg == group);
  wire group_found = (|group_hit) || group_arrives;
  wire group_slot = group_arrives ? cnt_req_slot_reg : group_hit[1];
  wire group_demand = walk_reg && need_counter && !group_found;
  // A prefetch is issued only when the burst reaches the next group, so that it never delays the
  // request of a later burst by an open-set read slot.
  wire [1:0] group_lanes_left = 2'd3 - group_lane;
  wire burst_reaches_next = left_reg > {6'd0, group_lanes_left};
  wire group_prefetch = walk_reg && need_counter && group_found && (group != GROUP_LAST) &&
      burst_reaches_next && !(|group_next_hit) && (open_prefetch || !counter_open);
  wire cnt_issue = !cnt_req_reg && (group_demand || group_prefetch);
  wire [191:0] group_data = group_arrives ? cnt_rd_data :
      group_slot ? group_data_reg[383:192] : group_data_reg[191:0];
  wire [47:0] counter_value = group_data[48*group_lane+:48];
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_req_reg <= 1'b0;
      cnt_req_open_reg <= 1'b0;
      cnt_req_group_reg <= 10'd0;
      cnt_req_slot_reg <= 1'b0;
      cnt_req_stale_reg <= 1'b0;
      group_valid_reg <= 2'b00;
      group_open_reg <= 2'b00;
      group_index_reg <= 20'd0;
      group_used_reg <= 1'b0;
    end else begin
      if (cnt_rd_ack) begin
        cnt_req_reg <= 1'b0;
      end else if (cnt_issue) begin
        cnt_req_reg <= 1'b1;
        cnt_req_open_reg <= counter_open;
        cnt_req_group_reg <= group_demand ? group : group_next;
        cnt_req_slot_reg <= group_demand ? !group_used_reg : !group_slot;
        cnt_req_stale_reg <= 1'b0;
      end else if (cnt_lost) begin
        cnt_req_stale_reg <= 1'b1;
      end

      for (index = 0; index < 2; index = index + 1) begin
        if (cnt_rd_ack && cnt_req_reg && (cnt_req_slot_reg == index[0])) begin
          group_valid_reg[index] <= !cnt_req_stale_reg && !cnt_lost &&
              !(cnt_req_open_reg && blind_reg);
          group_open_reg[index] <= cnt_req_open_reg;
          group_index_reg[10*index+:10] <= cnt_req_group_reg;
        end else if (group_open_reg[index] ? open_drop : !closed_ready) begin
          group_valid_reg[index] <= 1'b0;
        end
      end

      if (beat_push && need_counter) begin
        group_used_reg <= group_slot;
      end
    end
  end

  always @(posedge clk) begin
    if (cnt_rd_ack && cnt_req_reg) begin
      if (cnt_req_slot_reg) begin
        group_data_reg[383:192] <= cnt_rd_data;
      end else begin
        group_data_reg[191:0] <= cnt_rd_data;
      end
    end
  end

  assign cnt_rd_valid = cnt_req_reg;
  assign cnt_rd_open  = cnt_req_open_reg;
  assign cnt_rd_group = cnt_req_group_reg;

  // HISTOGRAM BINS
  wire bin_found;
  wire [63:0] bin_beat;

  gctp_mon_axi_bins #(
      .ORBIT(ORBIT)
  ) u_bins (
      .clk(clk),
      .rst_n(rst_n),
      .closed_ready(closed_ready),
      .wanted(walk_reg && setup_done && need_bin),
      .bin_index(bin_reg),
      .column(column_reg),
      .packed_view(packed_region),
      .beat_push(beat_push && need_bin),
      .bin_found(bin_found),
      .bin_beat(bin_beat),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_bin(hist_rd_bin),
      .hist_rd_ack(hist_rd_ack),
      .hist_rd_data(hist_rd_data)
  );

  // PER-BUNCH TAV BEATS
  wire [63:0] tav_beat;

  gctp_mon_axi_tav #(
      .ITEMS (ITEMS),
      .ORBIT (ORBIT),
      .PAIR_W(PAIR_W)
  ) u_tav (
      .clk(clk),
      .rst_n(rst_n),
      .start(ar_take),
      .start_word(s_axi_araddr[24:3]),
      .start_left(s_axi_arlen),
      .burst_bad(bad_reg),
      .closed_ready(closed_ready),
      .beat_word(word_reg),
      .beat_tav(need_tav),
      .beat_ready(tav_ready),
      .beat_error(tav_error),
      .beat_data(tav_beat),
      .beat_take(beat_push && need_tav),
      .tav_rd_valid(tav_rd_valid),
      .tav_rd_pair(tav_rd_pair),
      .tav_rd_bin(tav_rd_bin),
      .tav_rd_ack(tav_rd_ack),
      .tav_rd_data(tav_rd_data)
  );

  // RAISED MASK BEATS
  wire [MASK_W-1:0] mask_padded;

  generate
    if (MASK_W > ITEMS) begin : g_mask_pad
      assign mask_padded = {{(MASK_W - ITEMS) {1'b0}}, hot_mask_closed};
    end else begin : g_mask_full
      assign mask_padded = hot_mask_closed;
    end
  endgenerate

  reg [63:0] mask_beat;
  integer mask_index;

  always @(*) begin
    mask_beat = 64'd0;
    for (mask_index = 0; mask_index < MASK_BEATS; mask_index = mask_index + 1) begin
      if (word_reg[3:0] == mask_index[3:0]) begin
        mask_beat = mask_padded[64*mask_index+:64];
      end
    end
  end

  // BEAT FORMATION
  reg [63:0] beat_data;
  wire record_pop_ok = record_valid && !empty_seen_reg;

  always @(*) begin
    beat_data = 64'd0;
    if (need_counter) begin
      beat_data = {16'd0, counter_value};
    end else if (need_bin) begin
      beat_data = bin_beat;
    end else if (need_record && record_beat0) begin
      beat_data = record_valid ? {record_first_orbit, record_number} : 64'd0;
    end else if (need_record) begin
      beat_data = record_pop_ok ? {31'd0, record_raised, record_orbits} : {1'b1, 63'd0};
    end else if (need_mask) begin
      beat_data = mask_beat;
    end else if (need_tav) begin
      beat_data = tav_beat;
    end
  end

  wire beat_ready = need_tav ? tav_ready : (hist_view && !setup_done) ? 1'b0 :
      beat_error || need_record || need_mask || (need_counter && group_found) ||
      (need_bin && bin_found);
  assign beat_push  = walk_reg && beat_ready && queue_space;
  assign record_pop = beat_push && need_record && record_beat1 && record_pop_ok;

  // RESPONSE QUEUE
  reg [63:0] queue_data_reg[0:1];
  reg [1:0] queue_error_reg;
  reg [1:0] queue_last_reg;
  reg [1:0] queue_count_reg;
  reg queue_head_reg;
  reg queue_tail_reg;
  wire r_valid = queue_count_reg != 2'd0;
  wire r_take = r_valid && s_axi_rready;

  assign queue_space = queue_count_reg != 2'd2;
  assign last_taken  = r_take && queue_last_reg[queue_head_reg];

  always @(posedge clk) begin
    if (beat_push) begin
      queue_data_reg[queue_tail_reg] <= beat_error ? 64'd0 : beat_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_error_reg <= 2'b00;
      queue_last_reg  <= 2'b00;
      queue_count_reg <= 2'd0;
      queue_head_reg  <= 1'b0;
      queue_tail_reg  <= 1'b0;
    end else begin
      if (beat_push) begin
        queue_error_reg[queue_tail_reg] <= beat_error;
        queue_last_reg[queue_tail_reg] <= left_reg == 8'd0;
        queue_tail_reg <= !queue_tail_reg;
      end
      if (r_take) begin
        queue_head_reg <= !queue_head_reg;
      end
      if (beat_push && !r_take) begin
        queue_count_reg <= queue_count_reg + 2'd1;
      end else if (r_take && !beat_push) begin
        queue_count_reg <= queue_count_reg - 2'd1;
      end
    end
  end

  assign s_axi_rvalid = rst_n && r_valid;
  assign s_axi_rid = id_reg;
  assign s_axi_rdata = queue_data_reg[queue_head_reg];
  assign s_axi_rresp = queue_error_reg[queue_head_reg] ? RESP_SLVERR : RESP_OKAY;
  assign s_axi_rlast = queue_last_reg[queue_head_reg];

endmodule
