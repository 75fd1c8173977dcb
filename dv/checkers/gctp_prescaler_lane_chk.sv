// Lane invariants: the xorshift state is never zero and an accumulator stays below its prescale.
module gctp_prescaler_lane_chk #(
    parameter integer LANE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] state_reg,
    input wire decide_valid,
    input wire tbp_rd_reg,
    input wire mode_rd_reg,
    input wire small_rd_reg,
    input wire [32:0] sum_rd_reg,
    input wire [31:0] prescale_rd_reg,
    input wire tap
);

  reg reset_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  a_state_reset :
  assert property (@(posedge clk) rst_n && $past(
      !rst_n
  ) |-> state_reg == 32'h9E3779B9 * (LANE + 1));

  a_state_nonzero :
  assert property (@(posedge clk) rst_n && reset_seen_reg |-> state_reg != 32'd0);

  // The sum is the accumulator plus 256, so A < Q reads sum < Q + 256.
  a_acc_below_prescale :
  assert property (@(posedge clk) rst_n && decide_valid && tbp_rd_reg && mode_rd_reg &&
      !small_rd_reg |-> {1'b0, sum_rd_reg} < {2'b00, prescale_rd_reg} + 34'd256);

  a_tap_needs_tbp :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_reg && tap |-> $past(
      decide_valid && tbp_rd_reg
  ));

endmodule

bind gctp_prescaler_lane gctp_prescaler_lane_chk #(
    .LANE(LANE)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_reg(state_reg),
    .decide_valid(decide_valid),
    .tbp_rd_reg(tbp_rd_reg),
    .mode_rd_reg(mode_rd_reg),
    .small_rd_reg(small_rd_reg),
    .sum_rd_reg(sum_rd_reg),
    .prescale_rd_reg(prescale_rd_reg),
    .tap(tap)
);
