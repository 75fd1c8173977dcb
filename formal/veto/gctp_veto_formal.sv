// Bounded proof harness of the veto unit at the formal build size.
module gctp_veto_formal (
    input logic clk,

    // FREE INPUTS
    input logic [6:0] blk_swap,
    input logic any_dec_valid,
    input logic any_dec_blk_first,
    input logic [1:0] any_dec_ecr_guard,
    input logic any_dec_orbit_busy,
    input logic host_valid,
    input logic host_write,
    input logic [17:0] host_addr,
    input logic [31:0] host_wdata,
    input logic [3:0] any_tap_first,
    input logic [1:0] tap_bits,
    input logic any_tap_blk_first,
    input logic [1:0] busy_sync,
    input logic readout_busy,
    input logic [1:0] cfg_readout_busy_en,
    input logic [1:0] cfg_orbit_busy_en,
    input logic [1:0] cfg_ecr_guard_en,
    input logic [7:0] cfg_bucket_mask,
    input logic [3:0] cfg_busy_mask,
    input logic [31:0] cfg_deadtime,
    input logic [47:0] cfg_bucket_limit,
    input logic [127:0] cfg_bucket_window,
    input logic [1:0] cfg_ondemand
);

  localparam int ITEMS = 16;
  localparam int PARTS = 2;
  localparam int BUSY = 2;
  localparam int LANES = ITEMS / 8;
  localparam int SRCS = 7;
  localparam int MAX_DEADTIME = 5;
  localparam int MAX_WINDOW = 7;
  localparam int SINCE_NEVER = 7;

  // RESET IN THE FIRST CYCLE, PHASE LOCK FROM THE SECOND
  logic [7:0] cycle = 8'd0;
  wire rst_n = (cycle != 8'd0);

  always_ff @(posedge clk) if (cycle != 8'hFF) cycle <= cycle + 8'd1;

  logic [3:0] phase;
  logic [7:0] crossing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 4'd0;
      crossing <= 8'd0;
    end else if (phase == 4'd9) begin
      phase <= 4'd0;
      if (crossing != 8'hFF) crossing <= crossing + 8'd1;
    end else begin
      phase <= phase + 4'd1;
    end
  end

  // TAP STREAM
  // Slot 0 of event n comes 10 to 19 cycles after phase 0 of crossing n, a constant the solver
  // picks, so every latency the stream budget allows is covered.
  logic [4:0] tap_wait;
  logic [3:0] tap_phase;
  logic tap_blk_first_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_wait  <= 5'd10 + ((any_tap_first < 4'd10) ? {1'b0, any_tap_first} : 5'd9);
      tap_phase <= 4'd0;
    end else if (tap_wait != 5'd0) begin
      tap_wait <= tap_wait - 5'd1;
    end else begin
      tap_phase <= (tap_phase == 4'd9) ? 4'd0 : tap_phase + 4'd1;
    end
  end

  wire tap_valid = rst_n && tap_wait == 5'd0 && tap_phase < 4'd8;
  wire [2:0] tap_slot = tap_phase[2:0];
  wire tap_blk_first = (tap_slot == 3'd0) ? any_tap_blk_first : tap_blk_first_reg;

  always_ff @(posedge clk)
    if (tap_valid && tap_slot == 3'd0)
      tap_blk_first_reg <= any_tap_blk_first;

  // DECISION STAGE SIGNALS, HELD FOR A CROSSING
  logic dec_valid;
  logic dec_blk_first;
  logic [1:0] dec_ecr_guard;
  logic dec_orbit_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec_blk_first <= 1'b0;
      dec_ecr_guard <= 2'd0;
      dec_orbit_busy <= 1'b0;
    end else if (phase == 4'd9) begin
      dec_valid <= any_dec_valid;
      dec_blk_first <= any_dec_blk_first;
      dec_ecr_guard <= any_dec_ecr_guard;
      dec_orbit_busy <= any_dec_orbit_busy;
    end
  end

  // DUT
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  wire [1:0] res_l1a;
  wire [15:0] res_ttype;
  wire [1:0] res_tap_or;
  wire [1:0] res_veto;
  wire [13:0] res_veto_src;
  wire tav_valid;
  wire [2:0] tav_slot;
  wire [1:0] tav_bits;

  gctp_veto #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .BUSY_INPUTS(BUSY)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(rst_n),
      .blk_swap(blk_swap),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .dec_ecr_guard(dec_ecr_guard),
      .dec_orbit_busy(dec_orbit_busy),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .busy_sync(busy_sync),
      .readout_busy(readout_busy),
      .cfg_readout_busy_en(cfg_readout_busy_en),
      .cfg_orbit_busy_en(cfg_orbit_busy_en),
      .cfg_ecr_guard_en(cfg_ecr_guard_en),
      .cfg_bucket_mask(cfg_bucket_mask),
      .cfg_busy_mask(cfg_busy_mask),
      .cfg_deadtime(cfg_deadtime),
      .cfg_bucket_limit(cfg_bucket_limit),
      .cfg_bucket_window(cfg_bucket_window),
      .cfg_ondemand(cfg_ondemand),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits)
  );

  // ENVIRONMENT ASSUMPTIONS
  logic host_valid_prev;
  logic host_ack_prev;

  always_ff @(posedge clk) begin
    host_valid_prev <= rst_n && host_valid;
    host_ack_prev   <= rst_n && host_ack;
  end

  always_comb begin
    // host request held until its acknowledge, and dropped in the cycle after it
    if (rst_n && host_valid_prev && !host_ack_prev) assume (host_valid);
    if (rst_n && host_ack_prev) assume (!host_valid);
    // small settings so that the model's windows stay short
    for (int q = 0; q < PARTS; q++) begin
      assume (cfg_deadtime[16*q+:16] <= MAX_DEADTIME);
      for (int b = 0; b < 4; b++) assume (cfg_bucket_window[64*q+16*b+:16] <= MAX_WINDOW);
    end
  end

  // MODEL: ACTIVE SETTINGS, LOADED FOR THE FIRST EVENT OF A BLOCK
  wire load = rst_n && phase == 4'd0 && dec_valid && dec_blk_first && blk_swap[0];
  logic [15:0] act_deadtime[PARTS];
  logic [5:0] act_limit[PARTS][4];
  logic [15:0] act_window[PARTS][4];
  logic [3:0] act_bucket_mask[PARTS];
  logic [BUSY-1:0] act_busy_mask[PARTS];

  always_ff @(posedge clk) begin
    for (int q = 0; q < PARTS; q++) begin
      if (!rst_n) begin
        act_deadtime[q] <= '0;
        act_bucket_mask[q] <= '0;
        act_busy_mask[q] <= '0;
        for (int b = 0; b < 4; b++) begin
          act_limit[q][b]  <= '0;
          act_window[q][b] <= '0;
        end
      end else if (load) begin
        act_deadtime[q] <= cfg_deadtime[16*q+:16];
        act_bucket_mask[q] <= cfg_bucket_mask[4*q+:4];
        act_busy_mask[q] <= cfg_busy_mask[BUSY*q+:BUSY];
        for (int b = 0; b < 4; b++) begin
          act_limit[q][b]  <= cfg_bucket_limit[24*q+6*b+:6];
          act_window[q][b] <= cfg_bucket_window[64*q+16*b+:16];
        end
      end
    end
  end

  // MODEL: BUSY SAMPLE, EVENT HISTORY
  // Results of event n are held in local crossing n+3; the busy sample of crossing n+2 and the
  // settings of event n are still in place in its phase 0.
  logic [BUSY-1:0] busy_sample;
  logic res_event;
  logic [2:0] since[PARTS];
  logic [7:0] history[PARTS];
  wire result = rst_n && phase == 4'd0 && res_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_sample <= '0;
      res_event   <= 1'b0;
      for (int q = 0; q < PARTS; q++) begin
        since[q]   <= 3'(SINCE_NEVER);
        history[q] <= '0;
      end
    end else begin
      if (phase == 4'd0) busy_sample <= busy_sync;
      if (phase == 4'd9) res_event <= dec_valid;
      if (result) begin
        for (int q = 0; q < PARTS; q++) begin
          history[q] <= {history[q][6:0], res_l1a[q]};
          if (res_l1a[q]) since[q] <= 3'd1;
          else if (since[q] != 3'(SINCE_NEVER)) since[q] <= since[q] + 3'd1;
        end
      end
    end
  end

  // Live tokens per bucket: history bit k is event n-1-k, whose token is live while k+1 < W.
  logic [3:0] full[PARTS];

  always_comb begin
    for (int q = 0; q < PARTS; q++) begin
      for (int b = 0; b < 4; b++) begin
        logic [5:0] live;
        live = 6'd0;
        for (int k = 0; k < MAX_WINDOW; k++) begin
          if (k + 1 < act_window[q][b] && history[q][k]) live = live + 6'd1;
        end
        // limits above 32 act as 32, and at most seven tokens are live here
        full[q][b] = act_limit[q][b] != 6'd0 && act_window[q][b] != 16'd0 && live >= act_limit[q][b];
      end
    end
  end

  // MODEL: TAP BITS OF THE LAST FOUR EVENTS
  logic [1:0] stream;
  logic [LANES-1:0] tap_seen[4][8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream <= 2'd0;
    end else if (tap_valid) begin
      tap_seen[stream][tap_slot] <= tap_bits;
      if (tap_slot == 3'd7) stream <= stream + 2'd1;
    end
  end

  wire [1:0] tav_event = 2'(crossing - 8'd3);

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // TAV implies TAP
      if (tav_valid && crossing >= 8'd3)
        a_p1_tav_implies_tap : assert ((tav_bits & ~tap_seen[tav_event][tav_slot]) == '0);
      if (tav_valid && crossing < 8'd3) a_p1_tav_first : assert (tav_bits == '0);
    end
  end

  generate
    for (genvar q = 0; q < PARTS; q++) begin : g_part
      always_ff @(posedge clk) begin
        if (rst_n) begin
          // L1A only with a TAP and without a veto
          if (res_l1a[q]) a_p2_l1a_rule : assert (res_tap_or[q] && !res_veto[q]);
          a_p2_veto_is_or : assert (res_veto[q] == |res_veto_src[SRCS*q+:SRCS]);

          if (result) begin
            // no L1A inside the simple dead-time
            if (res_l1a[q]) a_p2_deadtime : assert (since[q] > act_deadtime[q]);
            // no L1A beyond a selected bucket's limit, and the bucket source exact
            if (res_l1a[q]) a_p2_bucket : assert ((full[q] & act_bucket_mask[q]) == 4'd0);
            a_p2_bucket_source :
            assert (res_veto_src[SRCS*q+3] == |(full[q] & act_bucket_mask[q]));
            // a busy masked out never vetoes
            a_p3_busy_masked :
            assert (res_veto_src[SRCS*q+0] == |(busy_sample & act_busy_mask[q]));
          end
        end
      end
    end
  endgenerate

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (result && res_l1a[0] && res_l1a[1]);
      cover (result && res_l1a[0] && since[0] == 3'd2 && act_deadtime[0] == 16'd1);
      cover (result && res_tap_or[0] && res_veto_src[2] && since[0] == act_deadtime[0]);
      cover (result && res_tap_or[1] && res_veto_src[SRCS+3] && history[1][1:0] == 2'b11);
      cover (result && res_tap_or[0] && !res_veto_src[0] && busy_sample != '0);
      cover (tav_valid && tav_bits != '0);
    end
  end

endmodule
