// Bunch-group unit driven by the phase and crossing counters of the timing unit, for equivalence
// proofs.
module gctp_bunch_group_context #(
    parameter integer ITEMS = 16,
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

    // TBP STREAM OUT
    output wire tbp_valid,
    output wire [2:0] tbp_slot,
    output wire [ITEMS/8-1:0] tbp_bits,
    output wire tbp_blk_first,

    // GROUP BITS
    output wire [15:0] bg_bits_next
);

  wire [3:0] phase;
  wire phase_locked;
  wire xing_valid;
  wire [11:0] xing_bcid_next2;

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
      .xing_bcid_next(),
      .xing_bcid_next2(xing_bcid_next2),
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

  gctp_bunch_group #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) u_bunch_group (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next2(xing_bcid_next2),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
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
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .bg_bits_next(bg_bits_next)
  );

endmodule
