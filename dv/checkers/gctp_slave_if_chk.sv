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
    input logic bcr_word,
    input logic [11:0] distance,
    input logic upstream_pulse,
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

  // PULSE OF EACH BCR WORD
  // Each word is followed with the crossings left until its pulse is due. A word that finds every
  // slot taken is not followed, and no pulse is taken as unexpected until it would be due.
  localparam int TRACKED = 4;

  wire tick = phase_locked && phase == 4'd0;
  wire step = phase_locked && phase == 4'd1;
  wire crossing_end = phase_locked && phase == 4'd9;

  logic [TRACKED-1:0] tracked_valid;
  logic [11:0] tracked_left[TRACKED];
  logic [12:0] unsure_left;
  logic pulse_expected;
  int tracked_count;
  int due_count;
  int free_slot;

  always_comb begin
    pulse_expected = 1'b0;
    tracked_count = 0;
    due_count = 0;
    free_slot = -1;
    for (int s = 0; s < TRACKED; s++) begin
      if (tracked_valid[s]) begin
        tracked_count++;
        if (tracked_left[s] == 12'd0) begin
          pulse_expected = 1'b1;
          due_count++;
        end
      end else if (free_slot < 0) begin
        free_slot = s;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_valid <= '0;
      tracked_left  <= '{default: '0};
      unsure_left   <= '0;
    end else if (tick) begin
      for (int s = 0; s < TRACKED; s++) begin
        if (tracked_left[s] == 12'd0) tracked_valid[s] <= 1'b0;
      end
    end else if (crossing_end) begin
      for (int s = 0; s < TRACKED; s++) tracked_left[s] <= tracked_left[s] - 12'd1;
      if (unsure_left != 13'd0) unsure_left <= unsure_left - 13'd1;
    end else if (step && bcr_word) begin
      if (free_slot >= 0) begin
        tracked_valid[free_slot] <= 1'b1;
        tracked_left[free_slot]  <= distance;
      end else if ({1'b0, distance} >= unsure_left) begin
        unsure_left <= {1'b0, distance} + 13'd1;
      end
    end
  end

  a_distance_range :
  assert property (step && bcr_word |-> distance != 12'd0)
  else $error("upstream BCR word with a distance of 0");

  a_pulse_of_word :
  assert property (tick && pulse_expected |-> upstream_pulse)
  else $error("no orbit pulse for an upstream BCR word");

  a_pulse_without_word :
  assert property (tick && !pulse_expected && unsure_left == 13'd0 |-> !upstream_pulse)
  else $error("orbit pulse that no upstream BCR word asked for");

  c_word_while_pending :
  cover property (step && bcr_word && tracked_count != 0);

  c_pulse_while_pending :
  cover property (tick && pulse_expected && tracked_count > due_count);

  c_pulses_merged :
  cover property (tick && due_count > 1);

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
    .bcr_word(bcr_word),
    .distance(distance_reg),
    .upstream_pulse(upstream_pulse),
    .locked(locked_reg),
    .busy_out(busy_out)
);
