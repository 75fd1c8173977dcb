// Reciprocal bunch-clock frequency meter on a Gray-coded reference count.
module gctp_monitor_freq (
    input wire clk,
    input wire rst_n,
    input wire ref_clk,
    input wire ref_rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,

    // CONFIGURATION AND STATUS
    input wire [23:0] cfg_freq_gate,
    output wire [31:0] st_freq_count,
    output wire st_freq_valid,
    output wire ev_freq_done
);

  localparam integer COUNT_W = 32;
  localparam integer GATE_W = 24;
  localparam integer STRETCH = 3;  // cycles a reference reset is held after it is seen

  // REFERENCE COUNTER
  reg  [COUNT_W-1:0] ref_count_reg;
  reg  [COUNT_W-1:0] ref_gray_reg;
  reg                ref_reset_reg;  // the reset as the counter took it

  wire [COUNT_W-1:0] ref_count_next = ref_count_reg + 1'b1;

  always @(posedge ref_clk) begin
    ref_reset_reg <= !ref_rst_n;
    if (!ref_rst_n) begin
      ref_count_reg <= {COUNT_W{1'b0}};
      ref_gray_reg  <= {COUNT_W{1'b0}};
    end else begin
      ref_count_reg <= ref_count_next;
      ref_gray_reg  <= ref_count_next ^ (ref_count_next >> 1);
    end
  end

  // CROSSING TO THE CORE CLOCK
  // These synchronizers are not cleared by the core reset: they only carry the reference domain's
  // state and are refilled every cycle, so the first gate after a core reset starts from a settled
  // count.
  wire [COUNT_W-1:0] gray_sync;
  wire ref_rst_sync;
  wire ref_reset_taken_sync;

  gctp_sync #(
      .WIDTH(COUNT_W)
  ) u_gray_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (ref_gray_reg),
      .q    (gray_sync)
  );

  gctp_sync #(
      .WIDTH(1)
  ) u_reset_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (ref_rst_n),
      .q    (ref_rst_sync)
  );

  gctp_sync #(
      .WIDTH(1)
  ) u_taken_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (ref_reset_reg),
      .q    (ref_reset_taken_sync)
  );

  function [COUNT_W-1:0] gray_to_binary;
    input [COUNT_W-1:0] gray;
    integer b;
    begin
      gray_to_binary[COUNT_W-1] = gray[COUNT_W-1];
      for (b = COUNT_W - 2; b >= 0; b = b - 1) begin
        gray_to_binary[b] = gray_to_binary[b+1] ^ gray[b];
      end
    end
  endfunction

  // The reference reset is seen a cycle before the count it cleared, and is stretched so that
  // no gate starts on a count taken across the reset jump. A pulse on ref_rst_n shorter than a
  // core period restarts the counter when a reference edge catches it, and the core's own sample
  // can miss it. So the level that the counter took, which lasts a reference period, is watched too.
  reg [COUNT_W-1:0] ref_binary_reg;
  reg [STRETCH-1:0] reset_level_reg;

  always @(posedge clk) begin
    ref_binary_reg  <= gray_to_binary(gray_sync);
    reset_level_reg <= {reset_level_reg[STRETCH-2:0], !ref_rst_sync};
  end

  wire ref_reset_seen = !ref_rst_sync || (reset_level_reg != {STRETCH{1'b0}}) ||
      ref_reset_taken_sync;

  // GATES
  // The first gate starts at the phase lock, in the cycle of the first strobe, and each gate ends
  // at phase 0 after N more crossings.
  wire tick = phase_locked && (phase == 4'd0);
  wire [GATE_W-1:0] gate_length = (cfg_freq_gate == {GATE_W{1'b0}}) ? {{(GATE_W - 1) {1'b0}}, 1'b1} :
      cfg_freq_gate;

  reg [GATE_W-1:0] gate_left_reg;
  reg [GATE_W-1:0] gate_left_minus_reg;  // gate_left_reg - 1 from the cycle after each change
  reg gate_bad_reg;

  wire gate_end = tick && (gate_left_reg == {{(GATE_W - 1) {1'b0}}, 1'b1});
  wire gate_start = !phase_locked || gate_end;
  wire gate_good = gate_end && !gate_bad_reg && !ref_reset_seen;

  // The count is reloaded every cycle until the lock, whose first cycle is phase 1, and then
  // changes only at phase 0, so its decrement is registered a cycle ahead for the tick to select.
  always @(posedge clk) begin
    if (!rst_n) begin
      gate_left_reg       <= {{(GATE_W - 1) {1'b0}}, 1'b1};
      gate_left_minus_reg <= {GATE_W{1'b0}};
      gate_bad_reg        <= 1'b0;
    end else begin
      gate_left_minus_reg <= gate_left_reg - 1'b1;
      if (gate_start) begin
        gate_left_reg <= gate_length;
        gate_bad_reg  <= ref_reset_seen;
      end else begin
        if (tick) begin
          gate_left_reg <= gate_left_minus_reg;
        end
        gate_bad_reg <= gate_bad_reg || ref_reset_seen;
      end
    end
  end

  // Reference count at the start of the gate, taken every cycle until the phase lock
  reg [COUNT_W-1:0] mark_reg;

  always @(posedge clk) begin
    if (gate_start) begin
      mark_reg <= ref_binary_reg;
    end
  end

  // RESULT
  reg [COUNT_W-1:0] count_reg;
  reg valid_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      valid_reg <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= gate_good;
      if (gate_good) begin
        count_reg <= ref_binary_reg - mark_reg;
        valid_reg <= 1'b1;
      end else if (ref_reset_seen) begin
        valid_reg <= 1'b0;
      end
    end
  end

  assign st_freq_count = count_reg;
  assign st_freq_valid = valid_reg;
  assign ev_freq_done  = done_reg;

endmodule
