// Single-port RAM cut to free read data, for proofs where the stored contents do not matter.
module gctp_ram_sp #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 9
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // The read data is left undriven and becomes a free value in every cycle.
  logic [WIDTH-1:0] free_word;

  assign rdata = free_word;

endmodule
