// Assertions bound to the histogrammer.
module gctp_histogram_chk #(
    parameter int ORBIT = 3564
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic hist_rd_valid,
    input logic [11:0] hist_rd_bin,
    input logic hist_rd_ack,
    input logic [48*32-1:0] hist_rd_data,
    input logic hist_closed_ready,
    input logic open_set,
    input logic event_set,
    input logic event_read,
    input logic event_write,
    input logic closed_reg,
    input logic ram0_event,
    input logic ram1_event,
    input logic ram0_read,
    input logic ram1_read,
    input logic [ORBIT-1:0] written0_reg,
    input logic [ORBIT-1:0] written1_reg
);

  // STREAM SCHEDULE
  // The stages take slot 7 of the TBP and TAP streams anywhere from cycle 17 to 26 after the
  // start of the event's crossing, and TAV in phases 1 to 8 three crossings on. These are the
  // latencies of the units upstream; a change needs the stage phases checked again.
  a_tbp_first_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbp_valid && tbp_slot == 3'd0 |-> phase == 4'd4);
  a_tap_first_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_slot == 3'd0 |-> phase == 4'd7);
  a_tav_first_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid && tav_slot == 3'd0 |-> phase == 4'd1);
  a_tbp_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbp_valid && tbp_slot != 3'd7 |=> tbp_valid && tbp_slot == $past(
      tbp_slot
  ) + 3'd1);
  a_tap_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_slot != 3'd7 |=> tap_valid && tap_slot == $past(
      tap_slot
  ) + 3'd1);
  a_tav_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid && tav_slot != 3'd7 |=> tav_valid && tav_slot == $past(
      tav_slot
  ) + 3'd1);

  // READ REQUESTS
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_rd_valid && !hist_rd_ack |=> hist_rd_valid && $stable(
      hist_rd_bin
  ));
  a_request_drops :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_ack |=> !hist_rd_valid);
  a_request_bin :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_valid |-> hist_rd_bin < ORBIT);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_ack |-> hist_rd_valid);
  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      hist_rd_valid
  ) |-> ##[1:3] hist_rd_ack);
  a_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_ack |-> !$isunknown(hist_rd_data));

  // RAM PORTS
  a_ram0_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram0_event && ram0_read));
  a_ram1_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram1_event && ram1_read));
  a_event_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_read || event_write) |-> phase_locked);

  // SETS
  a_open_clears_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_set |=> (event_set ? written1_reg : written0_reg) == '0);
  a_open_sets_closed :
  assert property (@(posedge clk) disable iff (!rst_n) open_set |=> closed_reg == !$past(
      event_set
  ));
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_set |=> !hist_closed_ready ##1 hist_closed_ready);
  a_events_write_open_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_write && hist_closed_ready |-> event_set != closed_reg);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hist_rd_ack, hist_closed_ready}
  ));

endmodule

bind gctp_histogram gctp_histogram_chk #(
    .ORBIT(ORBIT)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .tbp_valid(tbp_valid),
    .tbp_slot(tbp_slot),
    .tap_valid(tap_valid),
    .tap_slot(tap_slot),
    .tav_valid(tav_valid),
    .tav_slot(tav_slot),
    .hist_rd_valid(hist_rd_valid),
    .hist_rd_bin(hist_rd_bin),
    .hist_rd_ack(hist_rd_ack),
    .hist_rd_data(hist_rd_data),
    .hist_closed_ready(hist_closed_ready),
    .open_set(open_set),
    .event_set(event_set),
    .event_read(event_read),
    .event_write(event_write),
    .closed_reg(closed_reg),
    .ram0_event(ram0_event),
    .ram1_event(ram1_event),
    .ram0_read(ram0_read),
    .ram1_read(ram1_read),
    .written0_reg(written0_reg),
    .written1_reg(written1_reg)
);
