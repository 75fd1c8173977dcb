// Simulation model of the ASAP7 fakeram7_64x28 macro.
module fakeram7_64x28 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [27:0] wd_in,
    output reg [27:0] rd_out
);

  reg [27:0] mem[0:63];

  // Read data is valid only in the cycle after a read. A write returns the old word and an idle
  // cycle leaves the output unknown, as in the PDK's behavioural model. The output is made unknown
  // once per idle stretch, so idle macros cost the simulator nothing.
  reg unknown_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
      unknown_reg <= 1'b0;
    end else if (!unknown_reg) begin
      rd_out <= {28{1'bx}};
      unknown_reg <= 1'b1;
    end
  end

endmodule
