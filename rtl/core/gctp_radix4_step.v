// One radix-4 step of a restoring shift-subtract divider.
module gctp_radix4_step #(
    parameter integer WIDTH  = 32,
    parameter integer PREFIX = 0    // 1: parallel-prefix carry in every sum
) (
    input wire [WIDTH-1:0] remainder,  // below the divisor
    input wire [1:0] dividend_bits,
    input wire [WIDTH-1:0] divisor,
    input wire [WIDTH+1:0] divisor_triple,
    output wire [1:0] digit,
    output reg [WIDTH-1:0] remainder_next,

    // TRIPLE OF THE NEXT DIVISOR
    input  wire [WIDTH-1:0] load_divisor,
    output wire [WIDTH+1:0] load_divisor_triple
);

  localparam integer TRIAL_W = WIDTH + 3;

  // Synthesis builds a plain adder as a ripple chain where its estimate shows slack, which can
  // leave a long loop with little margin, so the prefix form spells out the carry tree. Returns
  // {carry out, sum}.
  function automatic [TRIAL_W:0] prefix_add(input [TRIAL_W-1:0] left, input [TRIAL_W-1:0] right,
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
      prefix_add = {generate_bits[TRIAL_W-1], half_sum ^ {generate_bits[TRIAL_W-2:0], carry_in}};
    end
  endfunction

  // Returns {carry out, sum}.
  function automatic [TRIAL_W:0] add(input [TRIAL_W-1:0] left, input [TRIAL_W-1:0] right,
                                     input carry_in);
    begin
      if (PREFIX != 0) begin
        add = prefix_add(left, right, carry_in);
      end else begin
        add = {1'b0, left} + {1'b0, right} + {{TRIAL_W{1'b0}}, carry_in};
      end
    end
  endfunction

  // TRIALS
  // The shifted remainder is compared with one, two and three divisors side by side, so only one
  // subtraction lies between the remainder flops. A kept difference is below the divisor, so only
  // its low WIDTH bits are read.
  wire [TRIAL_W-1:0] shifted = {1'b0, remainder, dividend_bits};

  // The carry out of a subtraction is set when nothing is borrowed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRIAL_W:0] trial_one = add(shifted, ~{3'd0, divisor}, 1'b1);
  wire [TRIAL_W:0] trial_two = add(shifted, ~{2'd0, divisor, 1'b0}, 1'b1);
  wire [TRIAL_W:0] trial_three = add(shifted, ~{1'b0, divisor_triple}, 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */

  wire fits_one = trial_one[TRIAL_W];
  wire fits_two = trial_two[TRIAL_W];
  wire fits_three = trial_three[TRIAL_W];

  assign digit = {fits_two, fits_three || (fits_one && !fits_two)};

  always @(*) begin
    case (digit)
      2'd3: remainder_next = trial_three[WIDTH-1:0];
      2'd2: remainder_next = trial_two[WIDTH-1:0];
      2'd1: remainder_next = trial_one[WIDTH-1:0];
      default: remainder_next = shifted[WIDTH-1:0];
    endcase
  end

  // TRIPLE FOR THE NEXT DIVISOR
  // Three times a WIDTH-bit divisor fits WIDTH + 2 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRIAL_W:0] load_triple_sum = add({3'd0, load_divisor}, {2'd0, load_divisor, 1'b0}, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */

  assign load_divisor_triple = load_triple_sum[WIDTH+1:0];

endmodule
