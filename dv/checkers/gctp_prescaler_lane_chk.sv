// Invariants of one prescaler lane.
module gctp_prescaler_lane_chk #(
    parameter integer LANE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] state_reg,
    input wire decide_valid,
    input wire tbp_read_reg,
    input wire mode_read_reg,
    input wire small_read_reg,
    input wire [32:0] sum_read_reg,
    input wire [31:0] prescale_read_reg,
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
  assert property (@(posedge clk) rst_n && decide_valid && tbp_read_reg && mode_read_reg &&
      !small_read_reg |-> {1'b0, sum_read_reg} < {2'b00, prescale_read_reg} + 34'd256);

  a_tap_needs_tbp :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_reg && tap |-> $past(
      decide_valid && tbp_read_reg
  ));

endmodule

bind gctp_prescaler_lane gctp_prescaler_lane_chk #(
    .LANE(LANE)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_reg(state_reg),
    .decide_valid(decide_valid),
    .tbp_read_reg(tbp_read_reg),
    .mode_read_reg(mode_read_reg),
    .small_read_reg(small_read_reg),
    .sum_read_reg(sum_read_reg),
    .prescale_read_reg(prescale_read_reg),
    .tap(tap)
);
