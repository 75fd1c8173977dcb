// Leaky bucket fill check against the partition's history of L1A stamps.
module gctp_veto_bucket #(
    parameter integer DEPTH = 32,
    parameter integer TICK_W = 17,
    parameter integer LIMIT_W = 6,
    parameter integer WINDOW_W = 16
) (
    input wire clk,
    input wire rst_n,

    // STAGE STROBES
    input wire select_stage,
    input wire compare_stage,

    // HISTORY, NEWEST STAMP FIRST
    input wire [TICK_W*DEPTH-1:0] stamps,
    input wire [LIMIT_W-1:0] count,
    input wire [TICK_W-1:0] tick,

    // SETTINGS
    input wire [ LIMIT_W-1:0] limit,
    input wire [WINDOW_W-1:0] window,

    output wire full
);

  localparam [LIMIT_W-1:0] LIMIT_TOP = DEPTH[LIMIT_W-1:0];

  // A limit above the history depth acts as the depth.
  wire limit_zero = (limit == {LIMIT_W{1'b0}});
  wire enabled = ~limit_zero & (window != {WINDOW_W{1'b0}});
  wire [LIMIT_W-1:0] limit_used = (limit > LIMIT_TOP) ? LIMIT_TOP : limit;
  wire [LIMIT_W-1:0] entry = limit_zero ? {LIMIT_W{1'b0}} : limit_used - 1'b1;

  reg [TICK_W-1:0] stamp_reg;
  reg have_reg;
  reg full_reg;
  reg [TICK_W-1:0] stamp_pick;
  integer i;

  always @(*) begin
    stamp_pick = {TICK_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      stamp_pick = stamp_pick | ({TICK_W{entry == i[LIMIT_W-1:0]}} & stamps[TICK_W*i+:TICK_W]);
    end
  end

  // N-TH NEWEST STAMP
  always @(posedge clk) begin
    if (!rst_n) begin
      have_reg  <= 1'b0;
      stamp_reg <= {TICK_W{1'b0}};
    end else if (select_stage) begin
      have_reg  <= enabled & (count >= limit_used);
      stamp_reg <= stamp_pick;
    end
  end

  // AGE AGAINST WINDOW
  wire [TICK_W-1:0] age = tick - stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= 1'b0;
    end else if (compare_stage) begin
      full_reg <= have_reg & (age < {{(TICK_W - WINDOW_W) {1'b0}}, window});
    end
  end

  assign full = full_reg;

endmodule
