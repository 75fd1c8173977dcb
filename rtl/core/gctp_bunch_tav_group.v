// One word group of the per-bunch TAV sets: its four banks, the read-add-write stages and incrementers.
module gctp_bunch_tav_group #(
    parameter integer ORBIT  = 3564,
    parameter integer BINS   = 4,
    parameter integer ADDR_W = 14
) (
    input wire clk,

    // BANK PORTS, BANK 2k + p FOR SET k AND SLOT PARITY p
    input wire [         3:0] bank_en,
    input wire [         3:0] bank_we,
    input wire [4*ADDR_W-1:0] bank_addr,

    // READ-ADD-WRITE STAGES
    input wire capture,
    input wire capture_read,
    input wire [1:0] capture_bank,
    input wire add,
    input wire [BINS-1:0] add_bits,
    output wire [32*BINS-1:0] write_data,

    // CLOSED SET READS
    input  wire [        1:0] host_bank,
    output wire [32*BINS-1:0] host_rdata
);

  localparam integer BIN_W = 32;
  localparam integer WORD_W = BIN_W * BINS;
  localparam integer BANKS = 4;

  // BANKS
  wire [WORD_W-1:0] bank_rdata[0:BANKS-1];
  reg  [WORD_W-1:0] sum_reg;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      gctp_ram_sp #(
          .DEPTH (4 * ORBIT),
          .WIDTH (WORD_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .en(bank_en[bank]),
          .we(bank_we[bank]),
          .addr(bank_addr[ADDR_W*bank+:ADDR_W]),
          .wdata(sum_reg),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // CAPTURE
  // The word read in the cycle before is taken after the wrapper's macro select, and a first
  // visit takes zero, so the add that follows starts from a register alone.
  reg [WORD_W-1:0] old_reg;

  always @(posedge clk) begin
    if (capture) begin
      old_reg <= capture_read ? bank_rdata[capture_bank] : {WORD_W{1'b0}};
    end
  end

  // INCREMENTERS
  wire [WORD_W-1:0] sum;

  genvar bin;
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
      assign sum[BIN_W*bin+:BIN_W] = old_reg[BIN_W*bin+:BIN_W] + {{(BIN_W - 1) {1'b0}}, add_bits[bin]};
    end
  endgenerate

  always @(posedge clk) begin
    if (add) begin
      sum_reg <= sum;
    end
  end

  assign write_data = sum_reg;
  assign host_rdata = bank_rdata[host_bank];

endmodule
