// Stream, host and bank rules of the prescaler.
module gctp_prescaler_chk #(
    parameter integer ITEMS = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire [6:0] blk_swap,
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire host_ack,
    input wire host_err,
    input wire [31:0] host_rdata,
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tbp_blk_first,
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tap_blk_first,
    input wire bank_reg,
    input wire [3:0] shift_reg
);

  localparam integer LANES = ITEMS / 8;
  localparam integer LATENCY = 3;  // TBP beat to TAP beat, in cycles
  localparam integer ACK_LIMIT = 20;  // two crossings from host_valid to the ack
  localparam integer GRP_PRESCALE = 4;
  localparam [7:0] REGION_CUT = 8'h36;

  // Cycles since the end of reset, saturating, so $past never reaches back into reset.
  reg [3:0] age_reg;
  reg reset_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= 4'd0;
      reset_seen_reg <= 1'b1;
    end else if (age_reg != 4'hF) begin
      age_reg <= age_reg + 4'd1;
    end
  end

  wire settled = rst_n && reset_seen_reg && age_reg >= LATENCY;

  // KNOWN OUTPUTS
  a_outputs_known :
  assert property (@(posedge clk) rst_n && reset_seen_reg && age_reg != 4'd0 |-> !$isunknown(
      {tap_valid, tap_slot, tap_bits, tap_blk_first, host_ack, host_err, host_rdata}
  ));

  // STREAM: FIXED LATENCY, ORDER KEPT, TAP WITHIN TBP
  a_tap_valid :
  assert property (@(posedge clk) settled |-> tap_valid == $past(tbp_valid, LATENCY));

  a_tap_slot :
  assert property (@(posedge clk) settled && tap_valid |-> tap_slot == $past(
      tbp_slot, LATENCY
  ) && tap_blk_first == $past(
      tbp_blk_first, LATENCY
  ));

  a_tap_within_tbp :
  assert property (@(posedge clk) settled && tap_valid |-> (tap_bits & ~$past(
      tbp_bits, LATENCY
  )) == {LANES{1'b0}});

  a_tap_quiet :
  assert property (@(posedge clk) rst_n && !tap_valid |-> tap_bits == {LANES{1'b0}});

  // HOST
  a_ack_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_valid);

  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |=> !host_ack);

  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid && !$past(
      host_valid
  ) |-> ##[0:ACK_LIMIT] host_ack);

  a_err_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack && (host_err || host_write) |->
      host_rdata == 32'd0);

  a_cut_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ack && host_write && host_addr[17:10] == REGION_CUT |-> host_err);

  // BANK
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_reg && age_reg != 4'd0 &&
      bank_reg != $past(
      bank_reg
  ) |-> $past(
      tbp_valid && tbp_slot == 3'd0 && tbp_blk_first && blk_swap[GRP_PRESCALE]
  ));

  // The raise shift takes the new value only with the bank flip of a PRESCALE swap.
  a_shift_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_reg && age_reg != 4'd0 &&
      shift_reg != $past(
      shift_reg
  ) |-> $past(
      tbp_valid && tbp_slot == 3'd0 && tbp_blk_first && blk_swap[GRP_PRESCALE]
  ));

endmodule

bind gctp_prescaler gctp_prescaler_chk #(
    .ITEMS(ITEMS)
) u_prescaler_chk (
    .clk(clk),
    .rst_n(rst_n),
    .blk_swap(blk_swap),
    .host_valid(host_valid),
    .host_write(host_write),
    .host_addr(host_addr),
    .host_ack(host_ack),
    .host_err(host_err),
    .host_rdata(host_rdata),
    .tbp_valid(tbp_valid),
    .tbp_slot(tbp_slot),
    .tbp_bits(tbp_bits),
    .tbp_blk_first(tbp_blk_first),
    .tap_valid(tap_valid),
    .tap_slot(tap_slot),
    .tap_bits(tap_bits),
    .tap_blk_first(tap_blk_first),
    .bank_reg(bank_reg),
    .shift_reg(shift_reg)
);
