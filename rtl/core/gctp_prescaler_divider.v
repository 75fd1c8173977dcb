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
  localparam integer TRIAL_W = 35;

  // The dividend bits above bit 25 leave 2^6 behind, and every prescale of at least 256 exceeds
  // it, so the quotient bits above bit 25 are zero and the loop starts from there.
  localparam [31:0] REMAINDER_START = 32'd64;

  localparam [24:0] CUT_ALL = 25'h1000000;  // accepts every 24-bit number

  // Synthesis builds a plain adder as a ripple chain where its estimate shows slack, which leaves
  // this loop with little margin, so the sums here use a parallel-prefix carry. Returns
  // {carry out, sum}.
  function automatic [TRIAL_W:0] add(input [TRIAL_W-1:0] left, input [TRIAL_W-1:0] right,
                                     input carry_in);
    reg [TRIAL_W-1:0] generate_bits;
    reg [TRIAL_W-1:0] propagate_bits;
    reg [TRIAL_W-1:0] half_sum;
    integer distance;
    integer index;
    begin
      half_sum = left ^ right;
      generate_bits = left & right;
      propagate_bits = half_sum;
      generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
      for (distance = 1; distance < TRIAL_W; distance = distance * 2) begin
        for (index = TRIAL_W - 1; index >= distance; index = index - 1) begin
          generate_bits[index] = generate_bits[index] |
              (propagate_bits[index] & generate_bits[index-distance]);
          propagate_bits[index] = propagate_bits[index] & propagate_bits[index-distance];
        end
      end
      add = {generate_bits[TRIAL_W-1], half_sum ^ {generate_bits[TRIAL_W-2:0], carry_in}};
    end
  endfunction

  reg busy_reg;
  reg done_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [31:0] divisor_reg;
  reg [33:0] divisor_triple_reg;
  reg [31:0] remainder_reg;
  reg [GCTP_CUT_W-1:0] quotient_reg;
  reg zero_reg;
  reg small_reg;

  // TWO QUOTIENT BITS A CYCLE
  // The remainder times four is compared with one, two and three divisors side by side, so only
  // one subtraction lies between the remainder flops. The remainder stays below the divisor, so
  // four times it fits 34 bits and what is left after a step fits 32.
  wire [TRIAL_W-1:0] shifted;
  wire [TRIAL_W:0] trial_one;
  wire [TRIAL_W:0] trial_two;
  wire [TRIAL_W:0] trial_three;
  wire fits_one;
  wire fits_two;
  wire fits_three;
  wire [1:0] digit;
  reg [31:0] remainder_next;

  assign shifted = {1'b0, remainder_reg, 2'b00};
  assign trial_one = add(shifted, ~{3'd0, divisor_reg}, 1'b1);
  assign trial_two = add(shifted, ~{2'd0, divisor_reg, 1'b0}, 1'b1);
  assign trial_three = add(shifted, ~{1'b0, divisor_triple_reg}, 1'b1);
  assign fits_one = trial_one[TRIAL_W];
  assign fits_two = trial_two[TRIAL_W];
  assign fits_three = trial_three[TRIAL_W];
  assign digit = {fits_two, fits_three || (fits_one && !fits_two)};

  always @(*) begin
    case (digit)
      2'd3: remainder_next = trial_three[31:0];
      2'd2: remainder_next = trial_two[31:0];
      2'd1: remainder_next = trial_one[31:0];
      default: remainder_next = shifted[31:0];
    endcase
  end

  // Three times the divisor, one cycle ahead of the first step
  // Three times a 32-bit prescale fits 34 bits, so the top of the sum is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRIAL_W:0] divisor_triple;
  /* verilator lint_on UNUSEDSIGNAL */

  assign divisor_triple = add({3'd0, prescale}, {2'd0, prescale, 1'b0}, 1'b0);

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

  // The prescales below one are found at the start, so the cut leaves the divider from flops
  // through one multiplexer to the cut tables of every lane.
  always @(posedge clk) begin
    if (start) begin
      divisor_reg <= prescale;
      divisor_triple_reg <= divisor_triple[33:0];
      remainder_reg <= REMAINDER_START;
      quotient_reg <= {GCTP_CUT_W{1'b0}};
      zero_reg <= prescale == 32'd0;
      small_reg <= prescale[31:GCTP_PS_FRAC_W] == 24'd0;
    end else if (busy_reg) begin
      remainder_reg <= remainder_next;
      quotient_reg  <= {quotient_reg[GCTP_CUT_W-3:0], digit};
    end
  end

  assign done = done_reg;
  assign cut  = zero_reg ? 25'd0 : small_reg ? CUT_ALL : quotient_reg;

endmodule
