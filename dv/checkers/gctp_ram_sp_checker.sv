// Interface rules of the single-port RAM wrapper.
module gctp_ram_sp_checker #(
    parameter integer DEPTH  = 512,
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 9
) (
    input wire              clk,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata,
    input wire [ WIDTH-1:0] rdata
);

  // PARAMETERS
  initial begin
    if (ADDR_W != $clog2(DEPTH)) begin
      $error("ADDR_W %0d does not fit DEPTH %0d", ADDR_W, DEPTH);
    end
  end

  // ACCESSES
  // A read address may be unknown when it comes from a table software has not written yet. The
  // read data is then unknown, and the checkers downstream see it if it reaches a used output.
  // The first edge samples the control flops before the synchronous reset has acted on them.
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  a_control_known :
  assert property (@(posedge clk) clocked |-> !$isunknown(en) && (!en || !$isunknown(we)));

  a_write_address_known :
  assert property (@(posedge clk) clocked && en && we |-> !$isunknown(addr));

  a_address_in_range :
  assert property (@(posedge clk) clocked && en && !$isunknown(addr) |-> addr < DEPTH);

endmodule

bind gctp_ram_sp gctp_ram_sp_checker #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
