// Hot-item unit fed by a decision flag register, for equivalence proofs.
module gctp_hot_items_context #(
    parameter integer ITEMS = 16,
    parameter integer ORBIT = 12
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid,
    input wire [31:0] orbit_number,
    input wire blk_first,
    input wire decided_next,
    input wire [6:0] blk_swap,
    input wire dec_orbit_busy,

    // HOT_CTRL SHADOW
    input wire cfg_hot_enable,
    input wire [3:0] cfg_hot_group,
    input wire [3:0] cfg_hot_window,

    // HOST TABLE ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // ITEM STREAM IN
    input wire item_valid,
    input wire [2:0] item_slot,
    input wire [ITEMS/8-1:0] item_bits,
    input wire item_blk_first,
    input wire [15:0] item_bg_bits,

    // MASKS AND EVENTS
    output wire [ITEMS-1:0] hot_mask_next,
    output wire [ITEMS-1:0] hot_mask_closed,
    output wire st_lb_closed_raised,
    output wire ev_hot_item
);

  // DECISION FLAG
  // The core drives blk_decided from a register of the block sequencer that the same reset clears.
  // Any next value is allowed here, which only adds behaviour.
  reg decided_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decided_reg <= 1'b0;
    end else begin
      decided_reg <= decided_next;
    end
  end

  gctp_hot_items #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) u_hot_items (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .orbit_number(orbit_number),
      .blk_first(blk_first),
      .blk_decided(decided_reg),
      .blk_swap(blk_swap),
      .dec_orbit_busy(dec_orbit_busy),
      .cfg_hot_enable(cfg_hot_enable),
      .cfg_hot_group(cfg_hot_group),
      .cfg_hot_window(cfg_hot_window),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .item_valid(item_valid),
      .item_slot(item_slot),
      .item_bits(item_bits),
      .item_blk_first(item_blk_first),
      .item_bg_bits(item_bg_bits),
      .hot_mask_next(hot_mask_next),
      .hot_mask_closed(hot_mask_closed),
      .st_lb_closed_raised(st_lb_closed_raised),
      .ev_hot_item(ev_hot_item)
  );

endmodule
