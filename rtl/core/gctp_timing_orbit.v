// Phase and crossing counters with the orbit checks and the host hold window.
module gctp_timing_orbit #(
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // CLOCK RECOVERY
    input wire bc_strobe,
    input wire orbit_pulse,

    // CONFIGURATION
    input wire [3:0] cfg_relock_count,
    input wire       relock_allow,

    // SCHEDULE
    output wire [ 3:0] phase,
    output wire        phase_locked,
    output wire        tick,             // phase 0 of a running crossing
    output wire        step,             // phase 1
    output wire        last,             // phase 9
    output wire        xing_valid,
    output wire [11:0] xing_bcid,
    output wire [11:0] xing_bcid_next,
    output wire [11:0] xing_bcid_next2,
    output wire [31:0] orbit_number,
    output wire        at_decision,      // flywheel crossing ORBIT-3
    output wire        wrap_next,        // at last: the next crossing is numbered 0
    output wire        zero_now,         // at tick: this crossing is numbered 0
    output wire        relock_now,       // at tick
    output wire        relock_armed,     // the candidate's next pulse re-locks
    output wire        orbit_busy,
    output wire        host_hold,

    // STATUS
    output wire [31:0] st_phase_errors,
    output wire [31:0] st_early_orbits,
    output wire [31:0] st_missing_orbits,
    output wire [31:0] st_relocks,
    output wire        ev_phase_error,
    output wire        ev_early_orbit,
    output wire        ev_missing_orbit,
    output wire        ev_relock
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;
  localparam [12:0] ORBIT_W13 = ORBIT[12:0];
  localparam [11:0] XING_LAST = ORBIT[11:0] - 12'd1;
  localparam [11:0] XING_DECIDE = ORBIT[11:0] - GCTP_DECIDE_BEFORE[11:0];
  localparam [11:0] XING_HOLD_FROM = ORBIT[11:0] - GCTP_HOLD_BEFORE[11:0];
  localparam [11:0] XING_HOLD_TO = GCTP_HOLD_AFTER[11:0] - 12'd1;
  localparam [3:0] COUNT_MAX = 4'd15;

  // Crossing number a few crossings ahead, wrapped at the orbit.
  function [11:0] ahead;
    input [11:0] number;
    input [1:0] distance;
    reg [12:0] sum;
    begin
      sum   = {1'b0, number} + {11'd0, distance};
      ahead = (sum >= ORBIT_W13) ? sum[11:0] - ORBIT_W13[11:0] : sum[11:0];
    end
  endfunction

  function in_hold_window;
    input [11:0] number;
    begin
      in_hold_window = (number >= XING_HOLD_FROM) || (number <= XING_HOLD_TO);
    end
  endfunction

  // PHASE COUNTER
  reg        phase_locked_reg;
  reg  [3:0] phase_reg;
  reg        phase_error_reg;

  wire       phase_first = phase_reg == 4'd0;
  wire       phase_last = phase_reg == PHASE_LAST;
  wire       phase_error = phase_locked_reg && (bc_strobe != phase_first);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_locked_reg <= 1'b0;
      phase_reg        <= 4'd0;
      phase_error_reg  <= 1'b0;
    end else begin
      if (!phase_locked_reg) begin
        if (bc_strobe) begin
          phase_locked_reg <= 1'b1;
          phase_reg        <= 4'd1;
        end
      end else begin
        phase_reg <= phase_last ? 4'd0 : phase_reg + 4'd1;
      end
      phase_error_reg <= phase_error;
    end
  end

  assign tick = phase_locked_reg && phase_first;
  assign step = phase_locked_reg && (phase_reg == 4'd1);
  assign last = phase_locked_reg && phase_last;

  gctp_event_count #(
      .WIDTH(32)
  ) u_phase_errors (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(phase_error),
      .count   (st_phase_errors)
  );

  // ORBIT CHECK
  reg xing_locked_reg;
  reg [11:0] xing_reg;
  reg [11:0] xing_next_reg;
  reg [11:0] xing_next2_reg;
  reg at_zero_reg;
  reg at_decision_reg;
  reg [11:0] candidate_reg;
  reg [3:0] candidate_count_reg;
  reg candidate_match_reg;
  reg candidate_late_reg;  // candidate at crossing ORBIT-3 or later
  reg busy_reg;
  reg hold_reg;
  reg [31:0] orbit_reg;
  reg [31:0] orbit_plus_reg;  // orbit_reg + 1 from the cycle after each change

  wire pulse = tick && orbit_pulse;
  wire lock_now = pulse && !xing_locked_reg;
  wire early_now = pulse && xing_locked_reg && !at_zero_reg;
  wire missing_now = tick && at_zero_reg && !orbit_pulse;
  wire stale_now = tick && candidate_match_reg && !orbit_pulse;

  // re-lock candidate
  wire [3:0] candidate_count_joined = (candidate_count_reg == COUNT_MAX) ?
      COUNT_MAX : candidate_count_reg + 4'd1;
  wire [3:0] candidate_count_new = candidate_match_reg ? candidate_count_joined : 4'd1;
  wire relock_ready = (cfg_relock_count != 4'd0) && (candidate_count_new >= cfg_relock_count);

  assign relock_now = early_now && relock_ready && relock_allow;

  // armed re-lock
  // The sequencer reads this in the decision cycle, where the candidate still holds its state from
  // before that cycle's pulse. The count is compared as if the next pulse joined.
  assign relock_armed = candidate_late_reg && (candidate_count_reg != 4'd0) &&
      (cfg_relock_count != 4'd0) && (candidate_count_joined >= cfg_relock_count);

  wire renumber_now = lock_now || relock_now;
  assign zero_now = renumber_now || (tick && at_zero_reg);

  // FLYWHEEL
  wire [11:0] xing_advance = !xing_locked_reg ? 12'd0 :
      (xing_reg == XING_LAST) ? 12'd0 : xing_reg + 12'd1;
  wire wrap = last && (xing_reg == XING_LAST);  // the counter rests at 0 before the lock

  assign wrap_next = wrap;

  always @(posedge clk) begin
    if (!rst_n) begin
      xing_locked_reg     <= 1'b0;
      xing_reg            <= 12'd0;
      xing_next_reg       <= 12'd0;
      xing_next2_reg      <= 12'd0;
      at_zero_reg         <= 1'b0;
      at_decision_reg     <= 1'b0;
      candidate_reg       <= 12'd0;
      candidate_count_reg <= 4'd0;
      candidate_match_reg <= 1'b0;
      candidate_late_reg  <= 1'b0;
      busy_reg            <= 1'b0;
      hold_reg            <= 1'b0;
      orbit_reg           <= 32'd0;
      orbit_plus_reg      <= 32'd1;
    end else begin
      // The orbit number steps at most once a crossing, so its increment is registered a cycle
      // ahead and kept off the step's enable, which only selects it.
      orbit_plus_reg <= orbit_reg + 32'd1;

      // next crossing
      if (last) begin
        xing_reg <= xing_advance;
        xing_next_reg <= xing_locked_reg ? ahead(xing_advance, 2'd1) : 12'd0;
        xing_next2_reg <= xing_locked_reg ? ahead(xing_advance, 2'd2) : 12'd0;
        at_zero_reg <= xing_locked_reg && (xing_advance == 12'd0);
        at_decision_reg <= xing_advance == XING_DECIDE;
        candidate_match_reg <= (candidate_count_reg != 4'd0) && (xing_advance == candidate_reg);
        hold_reg <= xing_locked_reg && in_hold_window(xing_advance);
        if (wrap) begin
          orbit_reg <= orbit_plus_reg;
        end
      end

      // orbit pulse
      // A lock or re-lock renumbers this crossing and its predictions from phase 1 on, so units
      // that need the number of the next crossings read them from phase 1.
      if (tick) begin
        if (lock_now) begin
          xing_locked_reg <= 1'b1;
        end
        if (renumber_now) begin
          xing_reg       <= 12'd0;
          xing_next_reg  <= ahead(12'd0, 2'd1);
          xing_next2_reg <= ahead(12'd0, 2'd2);
          hold_reg       <= 1'b1;
        end
        if (relock_now) begin
          orbit_reg <= orbit_plus_reg;
        end

        if (early_now || missing_now) begin
          busy_reg <= 1'b1;
        end else if (zero_now) begin
          busy_reg <= 1'b0;
        end

        // A candidate joins only a pulse one orbit after its last one, so a candidate phase
        // passed without a pulse is dropped. A blocked re-lock keeps its count.
        if (early_now) begin
          candidate_reg       <= xing_reg;
          candidate_count_reg <= relock_now ? 4'd0 : candidate_count_new;
          candidate_late_reg  <= xing_reg >= XING_DECIDE;
        end else if (pulse || stale_now) begin
          candidate_count_reg <= 4'd0;
        end
      end
    end
  end

  // ORBIT ERROR COUNTERS
  reg early_reg;
  reg missing_reg;
  reg relock_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      early_reg   <= 1'b0;
      missing_reg <= 1'b0;
      relock_reg  <= 1'b0;
    end else begin
      early_reg   <= early_now;
      missing_reg <= missing_now;
      relock_reg  <= relock_now;
    end
  end

  gctp_event_count #(
      .WIDTH(32)
  ) u_early_orbits (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(early_now),
      .count   (st_early_orbits)
  );

  gctp_event_count #(
      .WIDTH(32)
  ) u_missing_orbits (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(missing_now),
      .count   (st_missing_orbits)
  );

  gctp_event_count #(
      .WIDTH(32)
  ) u_relocks (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(relock_now),
      .count   (st_relocks)
  );

  // OUTPUTS
  assign phase            = phase_reg;
  assign phase_locked     = phase_locked_reg;
  assign xing_valid       = xing_locked_reg;
  assign xing_bcid        = xing_reg;
  assign xing_bcid_next   = xing_next_reg;
  assign xing_bcid_next2  = xing_next2_reg;
  assign orbit_number     = orbit_reg;
  assign at_decision      = at_decision_reg;
  assign orbit_busy       = busy_reg;
  assign host_hold        = hold_reg;
  assign ev_phase_error   = phase_error_reg;
  assign ev_early_orbit   = early_reg;
  assign ev_missing_orbit = missing_reg;
  assign ev_relock        = relock_reg;

endmodule
