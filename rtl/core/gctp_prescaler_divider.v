// Shift-subtract divider for the random-mode cut of the prescaler.
module gctp_prescaler_divider (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [31:0] prescale,
    output wire done,
    output wire [24:0] cut
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEPS = 26;  // quotient bits 25 to 0, bit 25 drops out of the register
  localparam integer CYCLES = STEPS / 2;
  localparam integer COUNT_W = 4;
  localparam integer TRIAL_W = 33;

  // The dividend bits above bit 25 leave 2^6 behind, and every prescale of at least 256 exceeds
  // it, so the quotient bits above bit 25 are zero and the loop starts from there.
  localparam [31:0] REMAINDER_START = 32'd64;

  localparam [24:0] CUT_ALL = 25'h1000000;  // accepts every 24-bit number

  // Two subtractions in series must fit one cycle, so the borrow uses a parallel-prefix chain
  // rather than a ripple chain. Returns {no borrow, difference}.
  function automatic [TRIAL_W:0] subtract(input [TRIAL_W-1:0] minuend,
                                          input [TRIAL_W-1:0] subtrahend);
    reg [TRIAL_W-1:0] generate_bits;
    reg [TRIAL_W-1:0] propagate_bits;
    reg [TRIAL_W-1:0] half_sum;
    reg [TRIAL_W:0] carry;
    integer distance;
    integer index;
    begin
      half_sum = minuend ^ ~subtrahend;
      generate_bits = minuend & ~subtrahend;
      propagate_bits = half_sum;
      // carry in of one
      generate_bits[0] = generate_bits[0] | propagate_bits[0];
      for (distance = 1; distance < TRIAL_W; distance = distance * 2) begin
        for (index = TRIAL_W - 1; index >= distance; index = index - 1) begin
          generate_bits[index] = generate_bits[index] |
              (propagate_bits[index] & generate_bits[index-distance]);
          propagate_bits[index] = propagate_bits[index] & propagate_bits[index-distance];
        end
      end
      carry = {generate_bits, 1'b1};
      subtract = {carry[TRIAL_W], half_sum ^ carry[TRIAL_W-1:0]};
    end
  endfunction

  reg busy_reg;
  reg done_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [31:0] divisor_reg;
  reg [31:0] remainder_reg;
  reg [GCTP_CUT_W-1:0] quotient_reg;

  // TWO QUOTIENT BITS A CYCLE
  // A remainder stays below the divisor, so the shifted remainder fits 33 bits and what is
  // left after a step fits 32.
  wire [TRIAL_W-1:0] shifted_high;
  wire [TRIAL_W-1:0] shifted_low;
  wire [TRIAL_W:0] trial_high;
  wire [TRIAL_W:0] trial_low;
  wire fits_high;
  wire fits_low;
  wire [31:0] remainder_mid;
  wire [31:0] remainder_next;

  assign shifted_high = {remainder_reg, 1'b0};
  assign trial_high = subtract(shifted_high, {1'b0, divisor_reg});
  assign fits_high = trial_high[TRIAL_W];
  assign remainder_mid = fits_high ? trial_high[31:0] : shifted_high[31:0];

  assign shifted_low = {remainder_mid, 1'b0};
  assign trial_low = subtract(shifted_low, {1'b0, divisor_reg});
  assign fits_low = trial_low[TRIAL_W];
  assign remainder_next = fits_low ? trial_low[31:0] : shifted_low[31:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= CYCLES[COUNT_W-1:0];
      end else if (busy_reg) begin
        count_reg <= count_reg - 1'b1;
        if (count_reg == 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      divisor_reg   <= prescale;
      remainder_reg <= REMAINDER_START;
      quotient_reg  <= {GCTP_CUT_W{1'b0}};
    end else if (busy_reg) begin
      remainder_reg <= remainder_next;
      quotient_reg  <= {quotient_reg[GCTP_CUT_W-3:0], fits_high, fits_low};
    end
  end

  // PRESCALES BELOW ONE
  wire divisor_zero;
  wire divisor_small;

  assign divisor_zero = divisor_reg == 32'd0;
  assign divisor_small = divisor_reg[31:GCTP_PS_FRAC_W] == 24'd0;

  assign done = done_reg;
  assign cut = divisor_zero ? 25'd0 : divisor_small ? CUT_ALL : quotient_reg;

endmodule
