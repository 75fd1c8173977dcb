// Checker for the bunch-group unit.
module gctp_bunch_group_chk #(
    parameter int ITEMS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic host_valid,
    input logic host_ack,
    input logic host_err,
    input logic [31:0] host_rdata,
    input logic item_valid,
    input logic [2:0] item_slot,
    input logic [ITEMS/8-1:0] item_bits,
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic [ITEMS/8-1:0] tbp_bits,
    input logic tbp_blk_first,
    input logic [15:0] bg_bits_next,
    input logic trigger_read,
    input logic host_map_go
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Properties that look one cycle back skip the two cycles after a reset, because the disable
  // condition is read after the clock edge has updated these flags.
  logic reset_seen = 1'b1;
  logic after_reset = 1'b1;
  always_ff @(posedge clk) begin
    reset_seen  <= !rst_n;
    after_reset <= reset_seen;
  end

  // HOST BUS
  a_ack_valid :
  assert property (host_ack |-> host_valid)
  else $error("table ack without a request");

  a_ack_single :
  assert property (host_ack |=> !host_ack)
  else $error("table ack longer than one cycle");

  a_ack_known :
  assert property (!$isunknown(host_ack))
  else $error("table ack unknown");

  // Read data may be unknown: a table entry never written since power-up has no value.
  a_response_known :
  assert property (host_ack |-> !$isunknown(host_err) && (!host_err || host_rdata == '0))
  else $error("table response unknown");

  // MAP RAM PORT
  // A host access never meets a trigger read, and keeps to its host phase once the phase is locked.
  a_ram_one_user :
  assert property (!(trigger_read && host_map_go))
  else $error("host access and trigger read in one cycle");

  a_ram_host_phase :
  assert property (host_map_go && phase_locked |-> phase == 4'd5)
  else $error("host map access outside its host phase");

  a_trigger_phase :
  assert property (trigger_read |-> phase_locked && phase == 4'd1)
  else $error("trigger read outside phase 1");

  // TBP STREAM
  a_tbp_follows :
  assert property (disable iff (!rst_n || reset_seen || after_reset) tbp_valid == $past(item_valid))
  else $error("TBP beat does not follow an item beat");

  a_tbp_slot :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   tbp_valid |-> tbp_slot == $past(
      item_slot
  ))
  else $error("TBP slot out of order");

  a_tbp_subset :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   tbp_valid |-> (tbp_bits & ~$past(
      item_bits
  )) == '0)
  else $error("TBP set without its item");

  a_tbp_known :
  assert property (!$isunknown({tbp_valid, tbp_slot, tbp_blk_first}))
  else $error("TBP stream control unknown");

  // Slots of the item stream come in order, each crossing from slot 0.
  logic [2:0] next_slot;
  always_ff @(posedge clk) begin
    if (!rst_n) next_slot <= 3'd0;
    else if (item_valid) next_slot <= item_slot + 3'd1;
  end

  a_item_order :
  assert property (item_valid |-> item_slot == next_slot)
  else $error("item stream slot %0d, expected %0d", item_slot, next_slot);

  // GROUP WORD
  a_groups_held :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   phase_locked && phase != 4'd0 |-> $stable(
      bg_bits_next
  ))
  else $error("group bits changed inside a crossing");

endmodule

bind gctp_bunch_group gctp_bunch_group_chk #(
    .ITEMS(ITEMS)
) u_gctp_bunch_group_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .host_valid(host_valid),
    .host_ack(host_ack),
    .host_err(host_err),
    .host_rdata(host_rdata),
    .item_valid(item_valid),
    .item_slot(item_slot),
    .item_bits(item_bits),
    .tbp_valid(tbp_valid),
    .tbp_slot(tbp_slot),
    .tbp_bits(tbp_bits),
    .tbp_blk_first(tbp_blk_first),
    .bg_bits_next(bg_bits_next),
    .trigger_read(trigger_read),
    .host_map_go(host_map_go)
);
