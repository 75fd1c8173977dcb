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

  // The dividend bits above bit 25 leave 2^6 behind, and every prescale of at least 256 exceeds
  // it, so the quotient bits above bit 25 are zero and the loop starts from there.
  localparam [31:0] REMAINDER_START = 32'd64;

  localparam [24:0] CUT_ALL = 25'h1000000;  // accepts every 24-bit number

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
  wire [1:0] digit;
  wire [31:0] remainder_next;
  wire [33:0] divisor_triple;  // three times the prescale, a cycle ahead of the first step

  gctp_radix4_step #(
      .WIDTH (32),
      .PREFIX(1)
  ) u_step (
      .remainder(remainder_reg),
      .dividend_bits(2'b00),  // the dividend bits below the start are zero
      .divisor(divisor_reg),
      .divisor_triple(divisor_triple_reg),
      .digit(digit),
      .remainder_next(remainder_next),
      .load_divisor(prescale),
      .load_divisor_triple(divisor_triple)
  );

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
      divisor_triple_reg <= divisor_triple;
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
