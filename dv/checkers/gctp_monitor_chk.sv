// Assertions bound to the frequency meter and the busy monitor.
module gctp_monitor_chk #(
    parameter int TW_PORTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ref_clk,
    input logic ref_rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic xing_valid,
    input logic [TW_PORTS-1:0] busy_sample,
    input logic [4:0] cfg_busy_mon_k,
    input logic [31:0] st_freq_count,
    input logic st_freq_valid,
    input logic ev_freq_done,
    input logic [32*TW_PORTS-1:0] st_busy_fraction,
    input logic [31:0] ref_count_reg,
    input logic [31:0] ref_gray_reg,
    input logic gate_start,
    input logic gate_good,
    input logic [23:0] gate_left_reg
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

  // REFERENCE COUNTER
  logic ref_started = 1'b0;
  always_ff @(posedge ref_clk) ref_started <= 1'b1;

  a_gray_code :
  assert property (@(posedge ref_clk) disable iff (!ref_rst_n)
                   ref_gray_reg == (ref_count_reg ^ (ref_count_reg >> 1)))
  else $error("reference Gray count does not match its binary count");

  a_gray_step :
  assert property (@(posedge ref_clk) disable iff (!ref_rst_n) ref_started && $past(
      ref_rst_n
  ) |-> $countones(
      ref_gray_reg ^ $past(ref_gray_reg)
  ) == 1)
  else
    $error(
        "reference Gray count changed %0d bits on one edge",
        $countones(
            ref_gray_reg ^ $past(ref_gray_reg)
        )
    );

  // GATES
  // The checker counts reference edges itself and sees the reference reset without the
  // synchronizer delay; its view of the reset is delayed past that of the meter before it is
  // compared, so it never flags a gate the meter could not have seen.
  int unsigned ref_edges = 0;
  always_ff @(posedge ref_clk) ref_edges <= ref_edges + 1;

  int unsigned edges_at_start;
  int unsigned edges_expected;
  logic [4:0] ref_reset_delay;
  logic gate_hit;

  always_ff @(posedge clk) begin
    ref_reset_delay <= {ref_reset_delay[3:0], !ref_rst_n};
    if (gate_start) begin
      edges_at_start <= ref_edges;
      gate_hit <= ref_reset_delay[4];
    end else if (ref_reset_delay[4]) begin
      gate_hit <= 1'b1;
    end
    if (gate_good) edges_expected <= ref_edges - edges_at_start;
  end

  // A reference reset that begins inside a gate counts for the cover only when the gate started
  // after the core reset. The reset held from power-up overlaps the first gate too, and would hit
  // the cover in every run.
  logic gate_running = 1'b0;
  logic ref_reset_before = 1'b1;
  logic gate_reset_inside = 1'b0;

  always_ff @(posedge clk) begin
    ref_reset_before <= ref_reset_delay[4];
    if (!rst_n) begin
      gate_running <= 1'b0;
      gate_reset_inside <= 1'b0;
    end else if (gate_start) begin
      gate_running <= 1'b1;
      gate_reset_inside <= 1'b0;
    end else if (gate_running && ref_reset_delay[4] === 1'b1 && ref_reset_before === 1'b0) begin
      gate_reset_inside <= 1'b1;
    end
  end

  a_gate_left :
  assert property (gate_left_reg != 24'd0)
  else $error("frequency gate counter at zero");

  a_gate_reset :
  assert property (gate_good |-> !gate_hit)
  else $error("a gate that overlapped a reference reset gave a count");

  a_count_bound :
  assert property (ev_freq_done |->
                   st_freq_count + 32'd1 >= edges_expected &&
                   st_freq_count <= edges_expected + 32'd1)
  else
    $error("frequency count %0d, %0d reference edges in the gate", st_freq_count, edges_expected);

  a_done_pulse :
  assert property (ev_freq_done |=> !ev_freq_done)
  else $error("frequency done longer than one cycle");

  a_valid_rise :
  assert property (disable iff (!rst_n || reset_seen || after_reset) $rose(
      st_freq_valid
  ) |-> ev_freq_done)
  else $error("FREQ_STATUS.valid set without a completed gate");

  a_count_change :
  assert property (disable iff (!rst_n || reset_seen || after_reset) $changed(
      st_freq_count
  ) |-> ev_freq_done)
  else $error("FREQ_COUNT changed without a completed gate");

  a_done_valid :
  assert property (ev_freq_done |-> st_freq_valid)
  else $error("gate completed and FREQ_STATUS.valid is clear");

  a_ref_reset_invalid :
  assert property (!ref_rst_n |-> ##[0:5] !st_freq_valid)
  else $error("FREQ_STATUS.valid still set during a reference reset");

  a_freq_known :
  assert property (!$isunknown({st_freq_valid, ev_freq_done}))
  else $error("frequency meter status unknown");

  // BUSY MONITOR
  // An independent count of the busy crossings over each interval.
  wire count_now = phase_locked && phase == 4'd1 && xing_valid;
  longint unsigned position;
  longint unsigned length;
  int unsigned counts[TW_PORTS];
  logic [32*TW_PORTS-1:0] fraction_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= 0;
      length <= 1;
      fraction_expected <= '0;
      for (int r = 0; r < TW_PORTS; r++) counts[r] <= 0;
    end else if (count_now) begin
      longint unsigned span;
      span = (position == 0) ? (64'd1 << cfg_busy_mon_k) : length;
      length <= span;
      if (position + 1 == span) begin
        position <= 0;
        for (int r = 0; r < TW_PORTS; r++) begin
          fraction_expected[32*r+:32] <= counts[r] + busy_sample[r];
          counts[r] <= 0;
        end
      end else begin
        position <= position + 1;
        for (int r = 0; r < TW_PORTS; r++) counts[r] <= counts[r] + busy_sample[r];
      end
    end
  end

  a_busy_fraction :
  assert property (disable iff (!rst_n || reset_seen)
                   !(phase_locked && phase == 4'd2) |-> st_busy_fraction == fraction_expected)
  else $error("BUSY_FRACTION differs from the busy crossings of the last interval");

  // COVERAGE
  c_freq_done :
  cover property (ev_freq_done);

  c_gate_ref_reset :
  cover property (gate_start && gate_reset_inside);

  c_busy_interval :
  cover property (phase_locked && phase == 4'd3 && $changed(st_busy_fraction));

endmodule

bind gctp_monitor gctp_monitor_chk #(
    .TW_PORTS(TW_PORTS)
) u_gctp_monitor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ref_clk(ref_clk),
    .ref_rst_n(ref_rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .xing_valid(xing_valid),
    .busy_sample(busy_sample),
    .cfg_busy_mon_k(cfg_busy_mon_k),
    .st_freq_count(st_freq_count),
    .st_freq_valid(st_freq_valid),
    .ev_freq_done(ev_freq_done),
    .st_busy_fraction(st_busy_fraction),
    .ref_count_reg(u_freq.ref_count_reg),
    .ref_gray_reg(u_freq.ref_gray_reg),
    .gate_start(u_freq.gate_start),
    .gate_good(u_freq.gate_good),
    .gate_left_reg(u_freq.gate_left_reg)
);
