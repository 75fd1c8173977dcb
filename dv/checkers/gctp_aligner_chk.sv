// Checker for the input aligner.
module gctp_aligner_chk #(
    parameter int IN_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic [383:0] align_bits,
    input logic [16*IN_PORTS-1:0] st_tag_errors,
    input logic [16*IN_PORTS-1:0] st_parity_errors,
    input logic [16*IN_PORTS-1:0] st_missing_words,
    input logic [16*IN_PORTS-1:0] st_overruns,
    input logic [IN_PORTS-1:0] ev_port_error,
    input logic [5:0] wr_ptr,
    input logic [6:0] fill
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

  // PRESENTED INPUTS
  a_bits_held :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   phase_locked && phase != 4'd0 |-> $stable(
      align_bits
  ))
  else $error("aligned inputs changed inside a crossing");

  a_bits_known :
  assert property (!$isunknown(align_bits) && !$isunknown(ev_port_error))
  else $error("aligner output unknown");

  generate
    if (IN_PORTS < 12) begin : g_unused
      a_unused_zero :
      assert property (align_bits[383:32*IN_PORTS] == '0)
      else $error("inputs beyond the ports are not zero");
    end
  endgenerate

  // BUFFER POINTERS
  a_fill_range :
  assert property (fill <= 7'd64)
  else $error("fill count %0d above 64", fill);

  a_pointer_step :
  assert property (disable iff (!rst_n || reset_seen || after_reset) wr_ptr != $past(
      wr_ptr
  ) |-> wr_ptr == $past(
      wr_ptr
  ) + 6'd1 && $past(
      phase
  ) == 4'd0)
  else $error("write pointer moved outside phase 0");

  // COUNTERS
  // The counts of all ports sit in one signal outside the generate loop, because Verilator gives
  // $past of a signal declared inside the loop the value of the first iteration.
  logic [64*IN_PORTS-1:0] counts_all;

  genvar p;
  generate
    for (p = 0; p < IN_PORTS; p++) begin : g_port
      assign counts_all[64*p+:64] = {
        st_overruns[16*p+:16],
        st_missing_words[16*p+:16],
        st_parity_errors[16*p+:16],
        st_tag_errors[16*p+:16]
      };
      for (genvar k = 0; k < 4; k++) begin : g_count
        a_count_step :
        assert property (disable iff (!rst_n || reset_seen || after_reset)
                         counts_all[64*p+16*k+:16] == $past(
            counts_all[64*p+16*k+:16]
        ) || counts_all[64*p+16*k+:16] == $past(
            counts_all[64*p+16*k+:16]
        ) + 16'd1)
        else $error("port %0d counter %0d jumped", p, k);

        a_count_saturate :
        assert property (disable iff (!rst_n || reset_seen || after_reset) $past(
            counts_all[64*p+16*k+:16]
        ) == 16'hFFFF |-> counts_all[64*p+16*k+:16] == 16'hFFFF)
        else $error("port %0d counter %0d wrapped", p, k);

        a_count_flags :
        assert property (disable iff (!rst_n || reset_seen || after_reset)
                         counts_all[64*p+16*k+:16] != $past(
            counts_all[64*p+16*k+:16]
        ) |-> ev_port_error[p])
        else $error("port %0d counted an error without the error pulse", p);
      end
    end
  endgenerate

endmodule

bind gctp_aligner gctp_aligner_chk #(
    .IN_PORTS(IN_PORTS)
) u_gctp_aligner_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .align_bits(align_bits),
    .st_tag_errors(st_tag_errors),
    .st_parity_errors(st_parity_errors),
    .st_missing_words(st_missing_words),
    .st_overruns(st_overruns),
    .ev_port_error(ev_port_error),
    .wr_ptr(wr_ptr_reg),
    .fill(fill_reg)
);
