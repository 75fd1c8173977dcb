// Single-port RAM abstraction that stores one free row exactly and reads free data elsewhere.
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

  // The watched row is a free constant that the harness ties to its own, and it starts from any
  // value as the real array does.
  logic [ADDR_W-1:0] watch_reg;
  logic [ WIDTH-1:0] word_reg;
  logic [ WIDTH-1:0] rdata_reg;
  logic [ WIDTH-1:0] other_word;

  always_ff @(posedge clk) watch_reg <= watch_reg;

  always_ff @(posedge clk) begin
    if (en && we && addr == watch_reg) word_reg <= wdata;
    if (en && !we) rdata_reg <= (addr == watch_reg) ? word_reg : other_word;
  end

  assign rdata = rdata_reg;

endmodule
