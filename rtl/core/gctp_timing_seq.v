// Luminosity block sequencer with the release and the closed-block record.
module gctp_timing_seq (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input  wire        tick,
    input  wire        step,
    input  wire        last,
    input  wire        at_decision,
    input  wire        wrap_next,
    input  wire        relock_now,
    input  wire        relock_armed,
    input  wire [31:0] orbit_number,
    output wire        relock_allow,

    // COUNTER ENGINE
    input wire cnt_draining,

    // CONFIGURATION
    input  wire        cfg_lb_auto,
    input  wire [23:0] cfg_lb_orbits,
    input  wire        cmd_lb_close,
    input  wire        cmd_lb_release,
    input  wire [ 6:0] cfg_lb_arm,
    output wire [ 6:0] lb_arm_clear,

    // BLOCK
    output wire        blk_first,
    output wire        blk_decided,
    output wire [ 6:0] blk_swap,
    output wire [31:0] blk_number,
    output wire        blk_parity,

    // STATUS
    output wire        st_lb_waiting,
    output wire        st_lb_unreleased,
    output wire        st_lb_close_pending,
    output wire [31:0] st_lb_closed_number,
    output wire [31:0] st_lb_closed_first_orbit,
    output wire [31:0] st_lb_closed_orbits,
    output wire        ev_block_closed,
    output wire        ev_boundary_waiting
);

  `include "gctp_defs.vh"

  localparam [3:0] SWAP_CROSSINGS = GCTP_SWAP_AFTER[3:0];

  reg         decided_reg;
  reg         deferred_reg;  // the last decision point deferred its boundary
  reg  [ 6:0] swap_reg;
  reg  [ 3:0] swap_left_reg;
  reg  [ 6:0] arm_clear_reg;
  reg         close_pending_reg;
  reg         unreleased_reg;
  reg         waiting_reg;
  reg         auto_due_reg;
  reg         first_reg;
  reg  [31:0] number_reg;
  reg  [31:0] number_plus_reg;  // number_reg + 1 from the cycle after each change
  reg  [31:0] first_orbit_reg;
  reg  [31:0] orbits_reg;
  reg  [31:0] orbits_plus_reg;  // orbits_reg + 1 from the cycle after each change
  reg  [31:0] closed_number_reg;
  reg  [31:0] closed_first_orbit_reg;
  reg  [31:0] closed_orbits_reg;
  reg         closed_reg;
  reg         waiting_event_reg;

  // DECISION
  wire [31:0] orbits_wanted = (cfg_lb_orbits == 24'd0) ? 32'd1 : {8'd0, cfg_lb_orbits};
  wire        due = close_pending_reg || auto_due_reg;
  wire        decision_point = tick && at_decision;
  wire        held_back = unreleased_reg || cnt_draining;
  wire        boundary = wrap_next && decided_reg;

  // An armed re-lock defers the decision by one orbit, so that a pulse moved into the last three
  // crossings re-locks even when a boundary is due every orbit. The decision after a deferred one
  // is never deferred, so pulses that hop between those crossings cannot hold a block open.
  wire        ready = decision_point && due && !held_back;
  wire        defer_now = ready && relock_armed && !deferred_reg;
  wire        decide_now = ready && !defer_now;

  // A re-lock in the decision cycle would renumber a crossing whose boundary is already taken.
  assign relock_allow = !decided_reg && !decide_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      decided_reg            <= 1'b0;
      deferred_reg           <= 1'b0;
      swap_reg               <= 7'd0;
      swap_left_reg          <= 4'd0;
      arm_clear_reg          <= 7'd0;
      close_pending_reg      <= 1'b0;
      unreleased_reg         <= 1'b0;
      waiting_reg            <= 1'b0;
      auto_due_reg           <= 1'b0;
      first_reg              <= 1'b0;
      number_reg             <= 32'd0;
      number_plus_reg        <= 32'd1;
      first_orbit_reg        <= 32'd0;
      orbits_reg             <= 32'd1;
      orbits_plus_reg        <= 32'd2;
      closed_number_reg      <= 32'd0;
      closed_first_orbit_reg <= 32'd0;
      closed_orbits_reg      <= 32'd0;
      closed_reg             <= 1'b0;
      waiting_event_reg      <= 1'b0;
    end else begin
      // The counts change in phase 9 and at a re-lock in phase 0, which never follows a wrap. They
      // step at most every second cycle, so their increments are registered a cycle ahead.
      number_plus_reg   <= number_reg + 32'd1;
      orbits_plus_reg   <= orbits_reg + 32'd1;

      // The decision sees LB_CTRL and LB_ORBITS as they stood in the cycle before it.
      auto_due_reg      <= cfg_lb_auto && (orbits_reg >= orbits_wanted);
      arm_clear_reg     <= decide_now ? cfg_lb_arm : 7'd0;
      closed_reg        <= boundary;
      waiting_event_reg <= decision_point && due && held_back;

      // requests
      close_pending_reg <= (close_pending_reg && !decide_now) || cmd_lb_close;
      if (decision_point) begin
        waiting_reg  <= due && held_back;
        deferred_reg <= defer_now;
      end

      // decision
      if (decide_now) begin
        decided_reg <= 1'b1;
        swap_reg    <= cfg_lb_arm;
      end

      // boundary
      if (last) begin
        first_reg <= boundary;
        if (boundary) begin
          decided_reg            <= 1'b0;
          swap_left_reg          <= SWAP_CROSSINGS;
          number_reg             <= number_plus_reg;
          orbits_reg             <= 32'd1;
          closed_number_reg      <= number_reg;
          closed_first_orbit_reg <= first_orbit_reg;
          closed_orbits_reg      <= orbits_reg;
        end else begin
          if (wrap_next) begin
            orbits_reg <= orbits_plus_reg;
          end
          // In a 12-crossing orbit the next decision falls in crossing 9 and takes over blk_swap.
          if (swap_left_reg != 4'd0) begin
            swap_left_reg <= swap_left_reg - 4'd1;
            if (swap_left_reg == 4'd1 && !decided_reg) begin
              swap_reg <= 7'd0;
            end
          end
        end
      end
      if (relock_now) begin
        orbits_reg <= orbits_plus_reg;
      end
      if (step && first_reg) begin
        first_orbit_reg <= orbit_number;
      end

      // release
      if (boundary) begin
        unreleased_reg <= 1'b1;
      end else if (cmd_lb_release) begin
        unreleased_reg <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign lb_arm_clear             = arm_clear_reg;
  assign blk_first                = first_reg;
  assign blk_decided              = decided_reg;
  assign blk_swap                 = swap_reg;
  assign blk_number               = number_reg;
  assign blk_parity               = number_reg[0];
  assign st_lb_waiting            = waiting_reg;
  assign st_lb_unreleased         = unreleased_reg;
  assign st_lb_close_pending      = close_pending_reg;
  assign st_lb_closed_number      = closed_number_reg;
  assign st_lb_closed_first_orbit = closed_first_orbit_reg;
  assign st_lb_closed_orbits      = closed_orbits_reg;
  assign ev_block_closed          = closed_reg;
  assign ev_boundary_waiting      = waiting_event_reg;

endmodule
