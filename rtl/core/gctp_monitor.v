// Monitors: bunch-clock frequency meter and busy fraction per input.
module gctp_monitor #(
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire ref_clk,
    input wire ref_rst_n,
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [TW_PORTS-1:0] busy_sample,
    input wire [23:0] cfg_freq_gate,
    input wire [4:0] cfg_busy_mon_k,
    output wire [31:0] st_freq_count,
    output wire st_freq_valid,
    output wire ev_freq_done,
    output wire [32*TW_PORTS-1:0] st_busy_fraction
);

  // FREQUENCY METER
  gctp_monitor_freq u_freq (
      .clk(clk),
      .rst_n(rst_n),
      .ref_clk(ref_clk),
      .ref_rst_n(ref_rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .cfg_freq_gate(cfg_freq_gate),
      .st_freq_count(st_freq_count),
      .st_freq_valid(st_freq_valid),
      .ev_freq_done(ev_freq_done)
  );

  // BUSY MONITOR
  gctp_monitor_busy #(
      .TW_PORTS(TW_PORTS)
  ) u_busy (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .busy_sample(busy_sample),
      .cfg_busy_mon_k(cfg_busy_mon_k),
      .st_busy_fraction(st_busy_fraction)
  );

endmodule
