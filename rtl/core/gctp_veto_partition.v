// One partition's veto sources, dead-time and bucket state, and its L1A decision.
module gctp_veto_partition #(
    parameter integer BUSY_INPUTS = 32
) (
    input wire clk,
    input wire rst_n,

    // STAGE STROBES
    input wire select_stage,
    input wire compare_stage,
    input wire source_stage,
    input wire decide,

    // EVENT UNDER DECISION
    input wire dec_valid,
    input wire dec_ecr_guard,
    input wire dec_orbit_busy,
    input wire [16:0] tick,
    input wire tap_or,
    input wire [7:0] tap_ttype,

    // BUSY SAMPLES
    input wire [BUSY_INPUTS-1:0] busy_sample,
    input wire ondemand_sample,
    input wire readout_busy,

    // ACTIVE CONFIGURATION
    input wire readout_busy_en,
    input wire orbit_busy_en,
    input wire ecr_guard_en,
    input wire [3:0] bucket_mask,
    input wire [BUSY_INPUTS-1:0] busy_mask,
    input wire [15:0] deadtime,
    input wire [23:0] bucket_limit,
    input wire [63:0] bucket_window,

    // RESULTS
    output wire res_l1a,
    output wire [7:0] res_ttype,
    output wire res_tap_or,
    output wire res_veto,
    output wire [6:0] res_veto_src,

    // SLAVE MODE, THE UPSTREAM L1A REPLACES THE DECISION
    input wire slave_active,
    input wire slave_l1a,
    input wire [7:0] slave_ttype
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = GCTP_BUCKET_MAX;
  localparam integer COUNT_W = GCTP_BUCKET_LIMIT_W;
  localparam integer SINCE_W = GCTP_DEADTIME_W + 1;
  localparam [SINCE_W-1:0] SINCE_NEVER = {1'b1, {GCTP_DEADTIME_W{1'b0}}};
  localparam [SINCE_W-1:0] SINCE_ONE = {{(SINCE_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // STATE
  reg [SINCE_W-1:0] since_reg;  // events since the last L1A, saturating
  reg [SINCE_W-1:0] since_plus_reg;  // since_reg + 1 from the cycle after each change
  reg [GCTP_TICK_W*DEPTH-1:0] stamps_reg;  // L1A ticks, newest first
  reg [COUNT_W-1:0] count_reg;  // live stamps
  reg [GCTP_TICK_W-1:0] oldest_reg;
  reg expire_reg;
  reg [GCTP_VETO_SRCS-1:0] early_source_reg;

  reg l1a_reg;
  reg [GCTP_TTYPE_W-1:0] ttype_reg;
  reg tap_or_reg;
  reg veto_reg;
  reg [GCTP_VETO_SRCS-1:0] source_reg;

  // LEAKY BUCKETS
  // Every L1A adds a token to each of the four buckets, so one history of the last 32 L1A stamps
  // serves them all. A bucket of limit N is full while its N-th newest stamp is inside the window.
  wire [GCTP_BUCKETS-1:0] bucket_full;

  genvar b;
  generate
    for (b = 0; b < GCTP_BUCKETS; b = b + 1) begin : g_bucket
      gctp_veto_bucket #(
          .DEPTH(DEPTH),
          .TICK_W(GCTP_TICK_W),
          .LIMIT_W(GCTP_BUCKET_LIMIT_W),
          .WINDOW_W(GCTP_BUCKET_WIN_W)
      ) u_bucket (
          .clk(clk),
          .rst_n(rst_n),
          .select_stage(select_stage),
          .compare_stage(compare_stage),
          .stamps(stamps_reg),
          .count(count_reg),
          .tick(tick),
          .limit(bucket_limit[GCTP_BUCKET_LIMIT_W*b+:GCTP_BUCKET_LIMIT_W]),
          .window(bucket_window[GCTP_BUCKET_WIN_W*b+:GCTP_BUCKET_WIN_W]),
          .full(bucket_full[b])
      );
    end
  endgenerate

  // STAMP EXPIRY
  // Stamps are dropped once they are 2^16 ticks old, longer than any window, so that the 17-bit
  // tick never wraps onto a live stamp. Stamps are distinct, so at most one expires per event.
  wire [COUNT_W-1:0] oldest_entry = count_reg - COUNT_ONE;
  wire [GCTP_TICK_W-1:0] oldest_age = tick - oldest_reg;
  reg [GCTP_TICK_W-1:0] oldest_pick;
  integer i;

  always @(*) begin
    oldest_pick = tick;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (oldest_entry == i[COUNT_W-1:0]) oldest_pick = stamps_reg[GCTP_TICK_W*i+:GCTP_TICK_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_reg <= {GCTP_TICK_W{1'b0}};
      expire_reg <= 1'b0;
    end else begin
      if (select_stage) begin
        oldest_reg <= oldest_pick;
      end
      if (compare_stage) expire_reg <= oldest_age[GCTP_TICK_W-1];
    end
  end

  // SOURCES KNOWN BEFORE THE DECISION
  wire [GCTP_VETO_SRCS-1:0] early_source;

  assign early_source[GCTP_VETO_BUSY] = |(busy_sample & busy_mask);
  assign early_source[GCTP_VETO_READOUT] = 1'b0;
  assign early_source[GCTP_VETO_DEADTIME] = (since_reg <= {1'b0, deadtime});
  assign early_source[GCTP_VETO_BUCKET] = |(bucket_full & bucket_mask);
  assign early_source[GCTP_VETO_ECR_GUARD] = dec_ecr_guard & ecr_guard_en;
  assign early_source[GCTP_VETO_ONDEMAND] = ondemand_sample;
  assign early_source[GCTP_VETO_ORBIT] = dec_orbit_busy & orbit_busy_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      early_source_reg <= {GCTP_VETO_SRCS{1'b0}};
    end else if (source_stage) begin
      early_source_reg <= early_source;
    end
  end

  // DECISION
  wire [GCTP_VETO_SRCS-1:0] source = early_source_reg |
      ({{(GCTP_VETO_SRCS - 1) {1'b0}}, readout_busy & readout_busy_en} << GCTP_VETO_READOUT);
  wire veto = |source;
  wire l1a = dec_valid & (slave_active ? slave_l1a : tap_or & ~veto);
  wire [GCTP_TTYPE_W-1:0] ttype = slave_active ? slave_ttype : tap_ttype;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1a_reg <= 1'b0;
      ttype_reg <= {GCTP_TTYPE_W{1'b0}};
      tap_or_reg <= 1'b0;
      veto_reg <= 1'b0;
      source_reg <= {GCTP_VETO_SRCS{1'b0}};
    end else if (decide) begin
      l1a_reg <= l1a;
      ttype_reg <= l1a ? ttype : {GCTP_TTYPE_W{1'b0}};
      tap_or_reg <= dec_valid & tap_or;
      veto_reg <= dec_valid & veto;
      source_reg <= dec_valid ? source : {GCTP_VETO_SRCS{1'b0}};
    end
  end

  // DEAD-TIME AND BUCKET STATE FOR THE NEXT EVENT
  wire [COUNT_W-1:0] count_kept = count_reg - {{(COUNT_W - 1) {1'b0}}, expire_reg};

  // The events-since count changes at most once a crossing, at the decision, so its increment is
  // registered a cycle ahead and the decision only selects it.
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg <= SINCE_NEVER;
      since_plus_reg <= SINCE_NEVER + SINCE_ONE;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      since_plus_reg <= since_reg + SINCE_ONE;
      if (decide && dec_valid) begin
        if (l1a) begin
          since_reg <= SINCE_ONE;
        end else if (since_reg != SINCE_NEVER) begin
          since_reg <= since_plus_reg;
        end
        if (l1a && count_kept != COUNT_FULL) begin
          count_reg <= count_kept + COUNT_ONE;
        end else if (!l1a) begin
          count_reg <= count_kept;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (decide && dec_valid && l1a) begin
      stamps_reg <= {stamps_reg[GCTP_TICK_W*(DEPTH-1)-1:0], tick};
    end
  end

  assign res_l1a = l1a_reg;
  assign res_ttype = ttype_reg;
  assign res_tap_or = tap_or_reg;
  assign res_veto = veto_reg;
  assign res_veto_src = source_reg;

endmodule
