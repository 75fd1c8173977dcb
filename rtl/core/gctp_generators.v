// Random and periodic trigger generators on internal inputs 384 to 389.
module gctp_generators #(
    /* verilator lint_off UNUSEDPARAM */
    // Crossing numbers arrive already wrapped.
    parameter integer ORBIT = 3564
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire [11:0] xing_bcid_next,
    input wire blk_decided,
    input wire [6:0] blk_swap,

    // SHADOW CONFIGURATION
    input wire [4*32-1:0] cfg_rgen_seed,
    input wire [4*24-1:0] cfg_rgen_thresh,
    input wire [2*16-1:0] cfg_pgen_period,
    input wire [2*12-1:0] cfg_pgen_start,

    // GENERATOR BITS, EVENT n IN LOCAL CROSSING n: [3:0] random, [5:4] periodic
    output wire [5:0] gen_bits
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] PHASE_STEP = 4'd0;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;

  // SCHEDULE STROBES
  // Crossing n - 1 prepares event n: the random states step in phase 0 and the bits of event n are
  // registered at the end of phase 9.
  wire step_prep = phase_locked && (phase == PHASE_STEP);
  wire step_last = phase_locked && (phase == PHASE_LAST);
  wire cfg_swap = blk_decided && (xing_bcid_next == 12'd0) && blk_swap[GCTP_GRP_REGS];
  wire load = step_prep && cfg_swap;

  // First event of a block that swaps REGS, from phase 1 to phase 9
  reg  first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
    end else if (step_prep) begin
      first_reg <= cfg_swap;
    end
  end

  // RANDOM GENERATORS
  genvar g;
  generate
    for (g = 0; g < GCTP_RGENS; g = g + 1) begin : g_random
      wire [31:0] seed = cfg_rgen_seed[32*g+:32];
      wire [31:0] seed_fixed = (seed == 32'd0) ? GCTP_SEED_ZERO_FIX : seed;
      reg [31:0] state_reg;
      reg [23:0] thresh_reg;
      reg fire_reg;

      wire [31:0] state_from = load ? seed_fixed : state_reg;
      wire [31:0] shift_a = state_from ^ (state_from << 13);
      wire [31:0] shift_b = shift_a ^ (shift_a >> 17);
      wire [31:0] stepped = shift_b ^ (shift_b << 5);

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg  <= GCTP_RGEN_SEED_RESET + g;
          thresh_reg <= 24'd0;
        end else if (step_prep) begin
          state_reg <= stepped;
          if (cfg_swap) begin
            thresh_reg <= cfg_rgen_thresh[24*g+:24];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          fire_reg <= 1'b0;
        end else if (step_last) begin
          fire_reg <= state_reg[31:8] < thresh_reg;
        end
      end

      assign gen_bits[g] = fire_reg;
    end
  endgenerate

  // PERIODIC GENERATORS
  genvar j;
  generate
    for (j = 0; j < GCTP_PGENS; j = j + 1) begin : g_periodic
      reg [15:0] period_reg;
      reg [11:0] start_reg;
      reg started_reg;
      reg [15:0] count_reg;
      reg [15:0] count_plus_reg;  // count_reg + 1 from the cycle after each change
      reg fire_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          period_reg <= 16'd0;
          start_reg  <= 12'd0;
        end else if (load) begin
          period_reg <= cfg_pgen_period[16*j+:16];
          start_reg  <= cfg_pgen_start[12*j+:12];
        end
      end

      // Crossing numbers before the lock are no predictions, but the active period stays zero from
      // reset to the first swap, so those crossings never start a generator.
      wire started = started_reg && !first_reg;
      wire at_start = (xing_bcid_next == start_reg);
      wire at_period = (count_reg == period_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          started_reg <= 1'b0;
          count_reg <= 16'd0;
          count_plus_reg <= 16'd1;
          fire_reg <= 1'b0;
        end else begin
          // The count changes at most once a crossing, so its increment is registered a cycle
          // ahead and the crossing end only selects it.
          count_plus_reg <= count_reg + 16'd1;

          if (step_last) begin
            if (period_reg == 16'd0) begin
              started_reg <= 1'b0;
              fire_reg <= 1'b0;
            end else if (at_start || (started && at_period)) begin
              started_reg <= 1'b1;
              count_reg <= 16'd1;
              fire_reg <= 1'b1;
            end else begin
              started_reg <= started;
              count_reg <= count_plus_reg;
              fire_reg <= 1'b0;
            end
          end
        end
      end

      assign gen_bits[GCTP_RGENS+j] = fire_reg;
    end
  endgenerate

endmodule
