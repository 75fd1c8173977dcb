// Aligner driven by the phase and crossing counters of the timing unit, for equivalence proofs.
module gctp_aligner_context #(
    parameter integer IN_PORTS = 1,
    parameter integer ORBIT = 12
) (
    input wire clk,
    input wire rst_n,

    // CLOCK RECOVERY
    input wire bc_strobe,
    input wire orbit_pulse,
    input wire [3:0] cfg_relock_count,
    input wire relock_allow,

    // BLOCK BOUNDARIES
    input wire blk_decided,
    input wire [6:0] blk_swap,

    // INPUT PORTS
    input wire [IN_PORTS-1:0] s_in_valid,
    input wire [32*IN_PORTS-1:0] s_in_data,
    input wire [12*IN_PORTS-1:0] s_in_tag,
    input wire [IN_PORTS-1:0] s_in_parity,

    // SHADOW CONFIGURATION
    input wire [6*IN_PORTS-1:0] cfg_delay,
    input wire [12*IN_PORTS-1:0] cfg_tag_offset,
    input wire [IN_PORTS-1:0] cfg_error_mask,
    input wire [32*IN_PORTS-1:0] cfg_bit_mask,

    // RESULTS
    output wire [383:0] align_bits,
    output wire [16*IN_PORTS-1:0] st_tag_errors,
    output wire [16*IN_PORTS-1:0] st_parity_errors,
    output wire [16*IN_PORTS-1:0] st_missing_words,
    output wire [16*IN_PORTS-1:0] st_overruns,
    output wire [IN_PORTS-1:0] ev_port_error
);

  wire [3:0] phase;
  wire phase_locked;
  wire xing_valid;
  wire [11:0] xing_bcid_next;

  // Only the schedule outputs are used.
  /* verilator lint_off PINCONNECTEMPTY */
  gctp_timing_orbit #(
      .ORBIT(ORBIT)
  ) u_orbit (
      .clk(clk),
      .rst_n(rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .cfg_relock_count(cfg_relock_count),
      .relock_allow(relock_allow),
      .phase(phase),
      .phase_locked(phase_locked),
      .tick(),
      .step(),
      .last(),
      .xing_valid(xing_valid),
      .xing_bcid(),
      .xing_bcid_next(xing_bcid_next),
      .xing_bcid_next2(),
      .orbit_number(),
      .at_decision(),
      .wrap_next(),
      .zero_now(),
      .relock_now(),
      .orbit_busy(),
      .host_hold(),
      .st_phase_errors(),
      .st_early_orbits(),
      .st_missing_orbits(),
      .st_relocks(),
      .ev_phase_error(),
      .ev_early_orbit(),
      .ev_missing_orbit(),
      .ev_relock()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  gctp_aligner #(
      .IN_PORTS(IN_PORTS),
      .ORBIT(ORBIT)
  ) u_aligner (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next(xing_bcid_next),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .s_in_valid(s_in_valid),
      .s_in_data(s_in_data),
      .s_in_tag(s_in_tag),
      .s_in_parity(s_in_parity),
      .cfg_delay(cfg_delay),
      .cfg_tag_offset(cfg_tag_offset),
      .cfg_error_mask(cfg_error_mask),
      .cfg_bit_mask(cfg_bit_mask),
      .align_bits(align_bits),
      .st_tag_errors(st_tag_errors),
      .st_parity_errors(st_parity_errors),
      .st_missing_words(st_missing_words),
      .st_overruns(st_overruns),
      .ev_port_error(ev_port_error)
  );

endmodule
