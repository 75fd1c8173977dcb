// Invariants of one prescaler lane.
module gctp_prescaler_lane_chk #(
    parameter integer LANE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] state_reg,
    input wire input_valid,
    input wire input_first,
    input wire [7:0] mask_reg,
    input wire raise_beat_reg,
    input wire [3:0] raise_shift,
    input wire read_valid,
    input wire read_tbp,
    input wire [31:0] prescale_read,
    input wire [24:0] cut_read,
    input wire [24:0] cut_read_reg,
    input wire decide_valid,
    input wire tbp_read_reg,
    input wire mode_read_reg,
    input wire small_read_reg,
    input wire [32:0] sum_read_reg,
    input wire [31:0] prescale_read_reg,
    input wire tap
);

  localparam [63:0] PRESCALE_MAX = 64'hFFFF_FFFF;

  // Raised prescale and cut by the specification's product, for a shift of 1 to 15.
  function automatic [31:0] raised_prescale(input [31:0] prescale, input [3:0] shift);
    reg [63:0] product;
    product = ((prescale < 32'd256) ? 64'd256 : {32'd0, prescale}) * (64'd1 << shift);
    raised_prescale = (product > PRESCALE_MAX) ? 32'hFFFF_FFFF : product[31:0];
  endfunction

  function automatic [24:0] raised_cut(input [31:0] prescale, input [24:0] cut, input [3:0] shift);
    reg [63:0] product;
    product = ((prescale < 32'd256) ? 64'd256 : {32'd0, prescale}) * (64'd1 << shift);
    raised_cut = (product > PRESCALE_MAX) ? 25'd1 : cut >> shift;
  endfunction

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

  // RAISE
  a_shift_range :
  assert property (@(posedge clk) rst_n && reset_seen_reg |-> raise_shift >= 4'd1);

  a_mask_on_first :
  assert property (@(posedge clk) rst_n && reset_seen_reg && $past(
      rst_n
  ) && mask_reg != $past(
      mask_reg
  ) |-> $past(
      input_valid && input_first
  ));

  a_raise_value :
  assert property (@(posedge clk) rst_n && reset_seen_reg && $past(
      rst_n && raise_beat_reg
  ) |-> prescale_read_reg == raised_prescale(
      $past(prescale_read), $past(raise_shift)
  ) && cut_read_reg == raised_cut(
      $past(prescale_read), $past(cut_read), $past(raise_shift)
  ) && !small_read_reg);

  a_raised_tap_needs_tbp :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_reg && tap && $past(
      raise_beat_reg, 2
  ) |-> $past(
      read_valid && read_tbp, 2
  ));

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
    .input_valid(input_valid),
    .input_first(input_first),
    .mask_reg(mask_reg),
    .raise_beat_reg(raise_beat_reg),
    .raise_shift(raise_shift),
    .read_valid(read_valid),
    .read_tbp(read_tbp),
    .prescale_read(prescale_read),
    .cut_read(cut_read),
    .cut_read_reg(cut_read_reg),
    .decide_valid(decide_valid),
    .tbp_read_reg(tbp_read_reg),
    .mode_read_reg(mode_read_reg),
    .small_read_reg(small_read_reg),
    .sum_read_reg(sum_read_reg),
    .prescale_read_reg(prescale_read_reg),
    .tap(tap)
);
