// Checker for the pattern generator.
module gctp_pattern_gen_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic host_valid,
    input logic host_ack,
    input logic trigger_read,
    input logic host_ram_access,
    input logic [7:0] out_ports,
    input logic [255:0] out_bits,
    input logic show,
    input logic [7:0] entry,
    input logic [7:0] last_entry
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
  else $error("pattern host ack longer than one cycle");

  a_ack_valid :
  assert property (host_ack |-> host_valid)
  else $error("pattern host ack without a request");

  // RAM PORT
  a_one_access :
  assert property (!(trigger_read && host_ram_access))
  else $error("pattern RAM read by the trigger path and the host in one cycle");

  a_trigger_phase :
  assert property (trigger_read |-> phase_locked && phase == 4'd2)
  else $error("pattern RAM trigger read outside phase 2");

  a_host_phase :
  assert property (phase_locked && host_ram_access |-> phase == 4'd5 || phase == 4'd6 ||
                   phase == 4'd1)
  else $error("pattern RAM host access outside its host phases");

  // ENTRY RANGE
  a_entry_range :
  assert property (show |-> entry <= last_entry)
  else $error("pattern entry %0d beyond the last entry %0d", entry, last_entry);

  // OUTPUTS HELD FOR A CROSSING
  a_out_held :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   phase_locked && phase != 4'd0 |-> $stable(
      out_ports
  ) && $stable(
      out_bits
  ))
  else $error("pattern output changed inside a crossing");

endmodule

bind gctp_pattern_gen gctp_pattern_gen_chk u_gctp_pattern_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .host_valid(host_valid),
    .host_ack(host_ack),
    .trigger_read(trigger_read),
    .host_ram_access(host_table_go || host_row_write),
    .out_ports(out_ports_reg),
    .out_bits(out_bits_reg),
    .show(show_reg),
    .entry(entry_reg),
    .last_entry(last_entry_reg)
);
