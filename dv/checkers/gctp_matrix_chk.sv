// Stream, host and bank rules of the term and item matrix.
module gctp_matrix_chk #(
    parameter integer ITEMS = 1024,
    parameter integer TERMS = 256
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] phase,
    input wire phase_locked,
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    input wire host_ack,
    input wire host_err,
    input wire [31:0] host_rdata,
    input wire item_valid,
    input wire [2:0] item_slot,
    input wire [ITEMS/8-1:0] item_bits,
    input wire item_blk_first,

    // INTERNAL
    input wire active,
    input wire started_reg,
    input wire select_read,
    input wire select_flip,
    input wire select_bank,
    input wire select_write,
    input wire cross_valid_reg,
    input wire [2:0] cross_slot_reg,
    input wire lookup_valid_reg,
    input wire [2:0] lookup_slot_reg,
    input wire table_flip,
    input wire table_bank,
    input wire host_table_en,
    input wire req_write_reg,
    input wire event_done_reg,
    input wire config_busy_reg,
    input wire config_read,
    input wire [2:0] config_slot,
    input wire item_flip,
    input wire item_bank,
    input wire refs_write,
    input wire enables_write
);

  localparam integer ACK_LIMIT = 24;  // cycles from the request to the ack
  localparam [3:0] ITEM_PHASE = 4'd3;  // phase of the slot-0 beat, one crossing after the event
  localparam integer FIRST_BEAT = 12;  // cycles from the first started cycle to the first beat

  // Cycles since the end of reset, saturating, so $past never reaches back into reset.
  reg [3:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= 4'd0;
    end else if (age_reg != 4'hF) begin
      age_reg <= age_reg + 4'd1;
    end
  end

  wire settled = rst_n && age_reg != 4'd0;

  // KNOWN OUTPUTS
  a_outputs_known :
  assert property (@(posedge clk) settled |-> !$isunknown({item_valid, host_ack, host_err}));

  a_stream_known :
  assert property (@(posedge clk) settled && item_valid |-> !$isunknown(
      {item_slot, item_blk_first}
  ));

  // Holds while every enabled item refers to written terms; the enables reset to zero.
  a_items_known :
  assert property (@(posedge clk) settled && item_valid |-> !$isunknown(item_bits));

  // ITEM STREAM
  a_item_locked :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> phase_locked);

  a_item_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid |-> phase == (item_slot == 3'd7 ? 4'd0 : ITEM_PHASE + item_slot));

  a_item_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n) settled && item_valid && !$past(
      item_valid
  ) |-> item_slot == 3'd0);

  a_item_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_slot != 3'd7 |=> item_valid && item_slot == $past(
      item_slot
  ) + 3'd1);

  a_item_last_slot :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid && item_slot == 3'd7 |=> !item_valid);

  a_item_event_first_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_slot != 3'd0 |-> item_blk_first == $past(
      item_blk_first
  ));

  a_item_every_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_slot == 3'd0 |-> ##10 item_valid && item_slot == 3'd0);

  a_item_stream_starts :
  assert property (@(posedge clk) disable iff (!rst_n) settled && started_reg && !$past(
      started_reg
  ) |-> ##FIRST_BEAT item_valid && item_slot == 3'd0);

  // PIPELINE
  a_started_phase :
  assert property (@(posedge clk) disable iff (!rst_n) active && !started_reg |-> phase == 4'd0);

  a_config_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(event_done_reg && config_busy_reg));

  a_event_done_phase :
  assert property (@(posedge clk) disable iff (!rst_n) event_done_reg |-> phase == 4'd1);

  a_cross_slot_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cross_valid_reg |-> phase == {1'b0, cross_slot_reg} + 4'd1);

  a_lookup_slot_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_reg |-> phase == {1'b0, lookup_slot_reg} + 4'd2);

  // BANKS
  // Every slot of one event reads the bank chosen at its slot 0.
  a_select_bank_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_read && phase != 4'd0 |-> select_bank == $past(
      select_bank
  ));

  a_table_bank_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_reg && lookup_slot_reg != 3'd0 |-> table_bank == $past(
      table_bank
  ));

  a_item_bank_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_read && config_slot != 3'd0 |-> item_bank == $past(
      item_bank
  ));

  a_flip_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (select_flip |-> phase == 4'd0) and
      (table_flip |-> lookup_slot_reg == 3'd0) and
      (item_flip |-> config_slot == 3'd0));

  // The host hold window keeps table writes away from the crossings where the banks flip.
  a_no_write_at_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      (select_flip |-> !select_write) and
      (table_flip |-> !(host_table_en && req_write_reg)) and
      (item_flip |-> !(refs_write || enables_write)));

  // TERM RAM HOST PHASES
  a_table_host_phase :
  assert property (@(posedge clk) disable iff (!rst_n) host_table_en |-> !active || phase <= 4'd1);

  a_table_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_table_en && lookup_valid_reg));

  // HOST BUS
  a_ack_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_valid);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) host_err |-> host_ack);

  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !host_ack |-> host_rdata == 32'd0);

  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |=> !host_ack);

  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid && !$past(
      host_valid
  ) |-> ##[0:ACK_LIMIT] host_ack);

  // host_wdata is checked under writes alone, because the control port's write buffer takes a
  // queued write's data while a read waits.
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && host_valid && !host_ack |=> host_valid && $stable(
      {host_write, host_addr}
  ) && (!host_write || $stable(
      host_wdata
  )));

  a_valid_drops :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |=> !host_valid);

endmodule

bind gctp_matrix gctp_matrix_chk #(
    .ITEMS(ITEMS),
    .TERMS(TERMS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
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
    .active(active),
    .started_reg(started_reg),
    .select_read(select_read),
    .select_flip(select_flip),
    .select_bank(select_bank),
    .select_write(select_write),
    .cross_valid_reg(cross_valid_reg),
    .cross_slot_reg(cross_slot_reg),
    .lookup_valid_reg(lookup_valid_reg),
    .lookup_slot_reg(lookup_slot_reg),
    .table_flip(table_flip),
    .table_bank(table_bank),
    .host_table_en(host_table_en),
    .req_write_reg(req_write_reg),
    .event_done_reg(event_done_reg),
    .config_busy_reg(config_busy_reg),
    .config_read(config_read),
    .config_slot(config_slot),
    .item_flip(item_flip),
    .item_bank(item_bank),
    .refs_write(refs_write),
    .enables_write(enables_write)
);
