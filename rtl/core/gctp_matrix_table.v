// Two-bank flop table with one entry per bank and slot, written one field at a time.
module gctp_matrix_table #(
    parameter integer FIELDS  = 256,
    parameter integer FIELD_W = 9,
    parameter integer INDEX_W = 8,
    parameter integer RESET   = 0
) (
    input wire clk,
    input wire rst_n,

    // HOST WRITE
    input wire write_en,
    input wire [3:0] write_page,
    input wire [INDEX_W-1:0] write_field,
    input wire [FIELD_W-1:0] write_data,

    // ENTRY READ
    input wire [3:0] read_page,
    output reg [FIELDS*FIELD_W-1:0] read_data
);

  localparam integer PAGES = 16;
  localparam integer WIDTH = FIELDS * FIELD_W;

  wire [PAGES*WIDTH-1:0] entries;

  // ENTRIES
  genvar page;
  generate
    for (page = 0; page < PAGES; page = page + 1) begin : g_page
      reg [WIDTH-1:0] entry_reg;
      wire hit = write_en && write_page == page;

      if (RESET != 0) begin : g_reset
        always @(posedge clk) begin
          if (!rst_n) begin
            entry_reg <= {WIDTH{1'b0}};
          end else if (hit) begin
            entry_reg[write_field*FIELD_W+:FIELD_W] <= write_data;
          end
        end
      end else begin : g_plain
        always @(posedge clk) begin
          if (hit) begin
            entry_reg[write_field*FIELD_W+:FIELD_W] <= write_data;
          end
        end
      end

      assign entries[page*WIDTH+:WIDTH] = entry_reg;
    end
  endgenerate

  // Data tables have no reset.
  generate
    if (RESET == 0) begin : g_no_reset
      wire unused_rst_n = rst_n;
    end
  endgenerate

  // READ
  integer index;

  always @(*) begin
    read_data = {WIDTH{1'b0}};
    for (index = 0; index < PAGES; index = index + 1) begin
      read_data = read_data | (entries[index*WIDTH+:WIDTH] & {WIDTH{{28'd0, read_page} == index}});
    end
  end

endmodule
