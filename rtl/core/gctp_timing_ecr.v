// Event counter reset and guard window of one partition.
module gctp_timing_ecr #(
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire        step,
    input wire        zero_now,
    input wire [11:0] xing_bcid,

    // CONFIGURATION
    input wire [11:0] cfg_crossing,
    input wire        cfg_periodic,
    input wire        cmd_request,
    input wire [15:0] cfg_period,
    input wire [ 7:0] cfg_guard_before,
    input wire [ 7:0] cfg_guard_after,

    // CURRENT CROSSING, VALID AT STEP
    output wire ecr,
    output wire guard,
    output wire pending
);

  localparam [11:0] XING_LAST = ORBIT[11:0] - 12'd1;

  reg request_reg;  // written, not yet taken by a decision
  reg armed_reg;  // taken by a decision, not yet sent
  reg periodic_reg;
  reg [15:0] count_reg;
  reg [15:0] count_minus_reg;  // count_reg - 1 from the cycle after each change
  reg due_reg;
  reg [11:0] crossing_reg;
  reg crossing_ok_reg;
  reg [11:0] start_reg;
  reg [7:0] after_reg;
  reg [7:0] after_left_reg;

  // ORBIT DECISION
  wire decide = zero_now;  // phase 0 of a crossing numbered 0
  wire periodic_rise = cfg_periodic && !periodic_reg;
  wire [15:0] count_now = periodic_rise ? 16'd0 : count_reg;
  wire periodic_due = cfg_periodic && (count_now == 16'd0);
  wire request_now = request_reg || cmd_request;
  wire due_now = request_now || armed_reg || periodic_due;
  wire [15:0] count_reload = (cfg_period == 16'd0) ? 16'd0 : cfg_period - 16'd1;
  wire [12:0] start_diff = {1'b0, cfg_crossing} - {5'd0, cfg_guard_before};

  // EVENT CROSSING
  // Decisions are taken only at locked crossings, so this state is idle until the lock. A new ECR
  // extends the window left by an earlier one and never shortens it.
  wire fire = due_reg && crossing_ok_reg && (xing_bcid == crossing_reg);
  wire before_window = due_reg && crossing_ok_reg && (xing_bcid >= start_reg) &&
      (xing_bcid <= crossing_reg);
  wire after_window = after_left_reg != 8'd0;
  wire [7:0] after_next = after_window ? after_left_reg - 8'd1 : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg     <= 1'b0;
      armed_reg       <= 1'b0;
      periodic_reg    <= 1'b0;
      count_reg       <= 16'd0;
      count_minus_reg <= 16'hFFFF;
      due_reg         <= 1'b0;
      crossing_reg    <= 12'd0;
      crossing_ok_reg <= 1'b0;
      start_reg       <= 12'd0;
      after_reg       <= 8'd0;
      after_left_reg  <= 8'd0;
    end else begin
      periodic_reg <= cfg_periodic;

      // The count steps down only at a decision, at most once a crossing, and the decision after a
      // clear reloads it. Its decrement is therefore registered a cycle ahead for the decision to
      // select.
      count_minus_reg <= count_reg - 16'd1;

      if (decide) begin
        request_reg     <= 1'b0;
        armed_reg       <= request_now || armed_reg;
        due_reg         <= due_now;
        crossing_reg    <= cfg_crossing;
        crossing_ok_reg <= (cfg_crossing <= XING_LAST);
        start_reg       <= start_diff[12] ? 12'd0 : start_diff[11:0];
        after_reg       <= cfg_guard_after;
        if (cfg_periodic) begin
          count_reg <= periodic_due ? count_reload : count_minus_reg;
        end
      end else begin
        request_reg <= request_now;
        if (periodic_rise) begin
          count_reg <= 16'd0;
        end
      end

      if (step) begin
        if (fire) begin
          armed_reg      <= 1'b0;
          after_left_reg <= (after_reg > after_next) ? after_reg : after_next;
        end else begin
          after_left_reg <= after_next;
        end
      end
    end
  end

  assign ecr     = fire;
  assign guard   = before_window || after_window;
  assign pending = request_reg || armed_reg;

endmodule
