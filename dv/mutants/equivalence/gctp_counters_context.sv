// Counter engine driven by the timing unit's phase sequence, for equivalence proofs.
module gctp_counters_context #(
    parameter integer ITEMS = 16,
    parameter integer PARTS = 2,
    parameter integer IN_PORTS = 1,
    parameter integer TW_PORTS = 2
) (
    input wire clk,
    input wire rst_n,

    // CLOCK RECOVERY
    input wire bc_strobe,

    // SCHEDULE
    input wire xing_valid,
    input wire blk_parity,
    input wire dec_valid,
    input wire dec_blk_first,

    // EVENTS
    input wire [399:0] in_bits,
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tbp_blk_first,
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tap_blk_first,
    input wire tav_valid,
    input wire [2:0] tav_slot,
    input wire [ITEMS/8-1:0] tav_bits,
    input wire [TW_PORTS-1:0] busy_sample,
    input wire [PARTS-1:0] res_l1a,
    input wire [PARTS-1:0] res_tap_or,
    input wire [PARTS-1:0] res_veto,
    input wire [7*PARTS-1:0] res_veto_src,

    // READS AND STATUS
    input wire cnt_rd_valid,
    input wire cnt_rd_open,
    input wire [9:0] cnt_rd_group,
    output wire cnt_rd_ack,
    output wire [191:0] cnt_rd_data,
    output wire cnt_closed_ready,
    output wire cnt_draining,
    output wire ev_closed_ready
);

  // PHASE SOURCE
  // The timing unit's phase sequence: zero until the first strobe, then 1 to 9 and 0 in turn until
  // reset. The phase output is forced to zero while unlocked, so no state that reset cannot reach
  // holds the phase still, and induction needs no reachability.
  reg phase_locked_reg;
  reg [3:0] phase_reg;
  wire [3:0] phase = phase_locked_reg ? phase_reg : 4'd0;
  wire phase_locked = phase_locked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_locked_reg <= 1'b0;
      phase_reg <= 4'd0;
    end else if (!phase_locked_reg) begin
      if (bc_strobe) begin
        phase_locked_reg <= 1'b1;
        phase_reg <= 4'd1;
      end
    end else begin
      phase_reg <= (phase_reg == 4'd9) ? 4'd0 : phase_reg + 4'd1;
    end
  end

  gctp_counters #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .blk_parity(blk_parity),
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
      .busy_sample(busy_sample),
      .res_l1a(res_l1a),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .cnt_rd_valid(cnt_rd_valid),
      .cnt_rd_open(cnt_rd_open),
      .cnt_rd_group(cnt_rd_group),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rd_data(cnt_rd_data),
      .cnt_closed_ready(cnt_closed_ready),
      .cnt_draining(cnt_draining),
      .ev_closed_ready(ev_closed_ready)
  );

endmodule
