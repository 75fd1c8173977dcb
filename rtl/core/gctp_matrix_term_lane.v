// One term lane with its eight crossbar selections and lookup-table RAM.
module gctp_matrix_term_lane (
    input wire clk,

    // CROSSBAR
    input wire [399:0] sources,
    input wire [ 71:0] selects,
    input wire         route,

    // LOOKUP
    input wire       lookup,
    input wire [3:0] lookup_page,

    // PICK
    input wire       pick,
    input wire [2:0] pick_slot,

    // HOST ACCESS
    input wire       host_en,
    input wire       host_we,
    input wire [8:0] host_addr,
    input wire [7:0] host_wdata,

    output wire [7:0] terms,
    output wire [7:0] host_rdata
);

  `include "gctp_defs.vh"

  localparam integer SOURCE_SPAN = 1 << GCTP_SEL_W;
  localparam integer TABLE_DEPTH = 2 * GCTP_SLOTS * (GCTP_TERM_ENTRIES / 8);
  localparam integer TABLE_ADDR_W = 9;

  // Select indices 400 to 511 land on the zero padding.
  wire [SOURCE_SPAN-1:0] source_span = {{(SOURCE_SPAN - GCTP_SOURCES) {1'b0}}, sources};

  reg [GCTP_TERM_SELS-1:0] address_reg;
  reg [2:0] entry_reg;
  reg [GCTP_SLOTS-1:0] terms_reg;
  integer select;

  // CROSSBAR
  always @(posedge clk) begin
    if (route) begin
      for (select = 0; select < GCTP_TERM_SELS; select = select + 1) begin
        address_reg[select] <= source_span[selects[select*GCTP_SEL_W+:GCTP_SEL_W]];
      end
    end
  end

  // LOOKUP
  wire ram_en = lookup || host_en;
  wire ram_we = host_en && host_we;
  wire [TABLE_ADDR_W-1:0] ram_addr = host_en ? host_addr : {lookup_page, address_reg[7:3]};
  wire [7:0] ram_rdata;

  gctp_ram_sp #(
      .DEPTH (TABLE_DEPTH),
      .WIDTH (8),
      .ADDR_W(TABLE_ADDR_W)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(host_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (lookup) begin
      entry_reg <= address_reg[2:0];
    end
  end

  // PICK
  always @(posedge clk) begin
    if (pick) begin
      terms_reg[pick_slot] <= ram_rdata[entry_reg];
    end
  end

  assign terms = terms_reg;
  assign host_rdata = ram_rdata;

endmodule
