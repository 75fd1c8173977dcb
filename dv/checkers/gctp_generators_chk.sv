// Checker for the trigger generators.
module gctp_generators_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic [5:0] gen_bits,
    input logic [4*32-1:0] rng_state,
    input logic [1:0] pgen_started,
    input logic [2*16-1:0] pgen_count,
    input logic [2*16-1:0] pgen_period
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

  // RANDOM STATES
  genvar g;
  generate
    for (g = 0; g < 4; g++) begin : g_rng
      a_state_nonzero :
      assert property (rng_state[32*g+:32] != 32'd0)
      else $error("random generator %0d state is zero", g);

      always @(posedge clk) begin
        if (rst_n) begin
          assert (rng_state[32*g+:32] != 32'd0);
        end
      end
    end
  endgenerate

  // PERIODIC COUNTS
  genvar j;
  generate
    for (j = 0; j < 2; j++) begin : g_pgen
      a_count_range :
      assert property (pgen_started[j] |->
                       pgen_count[16*j+:16] >= 16'd1 && pgen_count[16*j+:16] <= pgen_period[16*j+:16])
      else
        $error(
            "periodic generator %0d count %0d outside 1..%0d",
            j,
            pgen_count[16*j+:16],
            pgen_period[16*j+:16]
        );
    end
  endgenerate

  // OUTPUTS HELD FOR A CROSSING
  a_bits_held :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   phase_locked && phase != 4'd0 |-> $stable(
      gen_bits
  ))
  else $error("generator bits changed inside a crossing");

  a_bits_known :
  assert property (!$isunknown(gen_bits))
  else $error("generator bits unknown");

endmodule

bind gctp_generators gctp_generators_chk u_gctp_generators_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .gen_bits(gen_bits),
    .rng_state({
      g_random[3].state_reg, g_random[2].state_reg, g_random[1].state_reg, g_random[0].state_reg
    }),
    .pgen_started({g_periodic[1].started, g_periodic[0].started}),
    .pgen_count({g_periodic[1].count_reg, g_periodic[0].count_reg}),
    .pgen_period({g_periodic[1].period_reg, g_periodic[0].period_reg})
);
