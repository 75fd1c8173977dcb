// Event counter whose enable selects a registered increment.
module gctp_event_count #(
    parameter integer WIDTH    = 32,
    parameter integer SATURATE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             count_en,
    output wire [WIDTH-1:0] count
);

  localparam integer UPPER_W = WIDTH - 1;
  localparam [WIDTH-1:0] COUNT_MAX = {WIDTH{1'b1}};

  reg                low_reg;
  reg  [UPPER_W-1:0] upper_reg;
  reg  [UPPER_W-1:0] upper_plus_reg;  // upper_reg + 1 from the cycle after each change

  wire               full = (SATURATE != 0) && (count == COUNT_MAX);
  wire               step = count_en && !full;

  // COUNT
  // The enable may come late in the cycle, from an input pin or the phase decode. The upper bits
  // step at most every second cycle, so their increment is registered a cycle ahead and the
  // enable only selects it, which keeps the enable out of the carry chain.
  always @(posedge clk) begin
    if (!rst_n) begin
      low_reg        <= 1'b0;
      upper_reg      <= {UPPER_W{1'b0}};
      upper_plus_reg <= {{(UPPER_W - 1) {1'b0}}, 1'b1};
    end else begin
      upper_plus_reg <= upper_reg + 1'b1;
      if (step) begin
        low_reg <= !low_reg;
        if (low_reg) begin
          upper_reg <= upper_plus_reg;
        end
      end
    end
  end

  assign count = {upper_reg, low_reg};

endmodule
