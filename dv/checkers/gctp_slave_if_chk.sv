// Checker for the slave interface.
module gctp_slave_if_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic host_valid,
    input logic host_ack,
    input logic slave_dec_active,
    input logic slave_dec_l1a,
    input logic [7:0] slave_dec_ttype,
    input logic slave_res_bcr,
    input logic slave_res_ecr,
    input logic slave_res_active,
    input logic slave_now,
    input logic orbit_pulse,
    input logic orbit_pulse_sel,
    input logic locked,
    input logic busy_out
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic reset_seen = 1'b1;
  logic after_reset = 1'b1;
  always_ff @(posedge clk) begin
    reset_seen  <= !rst_n;
    after_reset <= reset_seen;
  end

  // HOST HANDSHAKE
  a_ack_single :
  assert property (host_ack |=> !host_ack)
  else $error("slave host ack longer than one cycle");

  a_ack_valid :
  assert property (host_ack |-> host_valid)
  else $error("slave host ack without a request");

  // DECISION FIELDS
  a_l1a_in_slave_mode :
  assert property (slave_dec_l1a |-> slave_dec_active)
  else $error("upstream L1A for an event in local mode");

  a_ttype_with_l1a :
  assert property (slave_dec_ttype != 8'd0 |-> slave_dec_l1a)
  else $error("upstream trigger type without an L1A");

  a_fields_in_slave_mode :
  assert property (slave_res_bcr || slave_res_ecr |-> slave_res_active)
  else $error("upstream BCR or ECR for an event in local mode");

  a_decision_held :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   phase_locked && phase != 4'd2 |-> $stable(
      {slave_dec_active, slave_dec_l1a, slave_dec_ttype}
  ))
  else $error("slave decision changed outside phase 1");

  // ORBIT PULSE
  a_pulse_phase :
  assert property (slave_now && orbit_pulse_sel |-> phase_locked && phase == 4'd0)
  else $error("upstream orbit pulse outside phase 0");

  a_local_pulse :
  assert property (!slave_now |-> orbit_pulse_sel == orbit_pulse)
  else $error("local orbit pulse not passed through in local mode");

  // BUSY
  a_busy_unlocked :
  assert property (disable iff (!rst_n || reset_seen) $past(slave_now && !locked) |-> busy_out)
  else $error("busy_out low in slave mode without the upstream lock");

  // A flop rather than $past, whose first sample would reach back before the first clock edge.
  logic reset_cycle = 1'b0;
  always_ff @(posedge clk) reset_cycle <= !rst_n;

  a_busy_reset :
  assert property (@(posedge clk) disable iff (1'b0) reset_cycle |-> busy_out)
  else $error("busy_out low after a reset cycle");

endmodule

bind gctp_slave_if gctp_slave_if_chk u_gctp_slave_if_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .host_valid(host_valid),
    .host_ack(host_ack),
    .slave_dec_active(slave_dec_active),
    .slave_dec_l1a(slave_dec_l1a),
    .slave_dec_ttype(slave_dec_ttype),
    .slave_res_bcr(slave_res_bcr),
    .slave_res_ecr(slave_res_ecr),
    .slave_res_active(slave_res_active),
    .slave_now(slave_now),
    .orbit_pulse(orbit_pulse),
    .orbit_pulse_sel(orbit_pulse_sel),
    .locked(locked_reg),
    .busy_out(busy_out)
);
