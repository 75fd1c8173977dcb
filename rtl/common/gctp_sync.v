// Two-flop synchronizer for asynchronous level inputs.
module gctp_sync #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  (* async_reg = "true", keep = "true" *)reg [WIDTH-1:0] meta_reg;
  (* async_reg = "true", keep = "true" *)reg [WIDTH-1:0] sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= {WIDTH{1'b0}};
      sync_reg <= {WIDTH{1'b0}};
    end else begin
      meta_reg <= d;
      sync_reg <= meta_reg;
    end
  end

  assign q = sync_reg;

endmodule
