// Single-port RAM: a flop array below 4,096 bits, tiled PDK macros from there up.
module gctp_ram_sp #(
    parameter integer DEPTH  = 512,
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer MACRO_KINDS = 15;

  // MACRO TABLE
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 512;  // fakeram_512x8
        1: macro_depth = 256;  // fakeram7_256x32
        2: macro_depth = 256;  // fakeram7_256x34
        3: macro_depth = 256;  // fakeram_256x64
        4: macro_depth = 128;  // fakeram7_128x64
        5: macro_depth = 256;  // fakeram_256x128
        6: macro_depth = 256;  // fakeram7_256x256
        7: macro_depth = 2048;  // fakeram7_2048x39
        8: macro_depth = 32;  // fakeram_32x46
        9: macro_depth = 64;  // fakeram_64x20
        10: macro_depth = 64;  // fakeram7_64x21
        11: macro_depth = 64;  // fakeram_64x22
        12: macro_depth = 64;  // fakeram7_64x25
        13: macro_depth = 64;  // fakeram7_64x28
        14: macro_depth = 64;  // fakeram7_64x256
        default: macro_depth = 0;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 8;
        1: macro_width = 32;
        2: macro_width = 34;
        3: macro_width = 64;
        4: macro_width = 64;
        5: macro_width = 128;
        6: macro_width = 256;
        7: macro_width = 39;
        8: macro_width = 46;
        9: macro_width = 20;
        10: macro_width = 21;
        11: macro_width = 22;
        12: macro_width = 25;
        13: macro_width = 28;
        14: macro_width = 256;
        default: macro_width = 0;
      endcase
    end
  endfunction

  // Placed area in square microns with the 2 um halo on every side, so that a tiling of many
  // small macros pays for its halos.
  function integer macro_footprint;
    input integer kind;
    begin
      case (kind)
        0: macro_footprint = 376;
        1: macro_footprint = 569;
        2: macro_footprint = 595;
        3: macro_footprint = 953;
        4: macro_footprint = 530;
        5: macro_footprint = 1823;
        6: macro_footprint = 3278;
        7: macro_footprint = 4151;
        8: macro_footprint = 153;
        9: macro_footprint = 142;
        10: macro_footprint = 145;
        11: macro_footprint = 150;
        12: macro_footprint = 171;
        13: macro_footprint = 186;
        14: macro_footprint = 1892;
        default: macro_footprint = 0;
      endcase
    end
  endfunction

  // The kind with the least total footprint wins; on a tie, the one with fewer macros.
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer count;
    integer cost;
    integer best_cost;
    integer best_count;
    begin
      best_kind  = 0;
      best_cost  = 0;
      best_count = 0;
      for (kind = 0; kind < MACRO_KINDS; kind = kind + 1) begin
        count = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind));
        cost = count * macro_footprint(kind);
        if (kind == 0 || cost < best_cost || (cost == best_cost && count < best_count)) begin
          best_kind  = kind;
          best_cost  = cost;
          best_count = count;
        end
      end
    end
  endfunction

  generate
    if (DEPTH * WIDTH < MACRO_MIN_BITS) begin : g_flops

      // FLOP ARRAY
      localparam integer SLOTS = 1 << ADDR_W;

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      wire [WIDTH-1:0] words[0:SLOTS-1];
      genvar index;

      // Words past DEPTH read zero, so the read mux has a defined value for every address.
      for (index = 0; index < SLOTS; index = index + 1) begin : g_word
        if (index < DEPTH) begin : g_used
          assign words[index] = mem[index];
        end else begin : g_unused
          assign words[index] = {WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= words[addr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      localparam integer KIND = best_kind(DEPTH, WIDTH);
      localparam integer MACRO_DEPTH = macro_depth(KIND);
      localparam integer MACRO_WIDTH = macro_width(KIND);
      localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_BITS = COLS * MACRO_WIDTH;
      localparam integer PAD = ROW_BITS - WIDTH;
      localparam integer ROW_SLOTS = (ROWS > 1) ? (1 << (ADDR_W - MACRO_AW)) : 1;

      wire [MACRO_AW-1:0] macro_addr;
      wire [ROWS-1:0] row_ce;
      wire [ROW_BITS-1:0] wdata_pad;
      wire [ROW_BITS-1:0] row_data[0:ROW_SLOTS-1];
      wire [ROW_BITS-1:0] read_word;
      wire read = en && !we;

      // The macro output is valid only in the cycle after a read, so the last read word is held
      // here. read_reg has no reset: it is defined from the first clock with en driven, and
      // rdata is undefined until the first read anyway.
      reg read_reg;
      reg [WIDTH-1:0] hold_reg;

      // ROW DECODE
      if (ROWS == 1) begin : g_one_row
        if (ADDR_W < MACRO_AW) begin : g_addr_pad
          assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
        end else begin : g_addr
          assign macro_addr = addr;
        end
        assign row_ce = en;
        assign read_word = row_data[0];
      end else begin : g_rows
        localparam integer ROW_W = ADDR_W - MACRO_AW;
        wire [ROW_W-1:0] row_index = addr[ADDR_W-1:MACRO_AW];
        reg  [ROW_W-1:0] row_reg;
        genvar index;

        assign macro_addr = addr[MACRO_AW-1:0];
        for (index = 0; index < ROWS; index = index + 1) begin : g_ce
          localparam [ROW_W-1:0] ROW_INDEX = index;
          assign row_ce[index] = en && (row_index == ROW_INDEX);
        end

        // Rows past DEPTH read zero, so the row mux has a defined value for every index too.
        for (index = ROWS; index < ROW_SLOTS; index = index + 1) begin : g_no_row
          assign row_data[index] = {ROW_BITS{1'b0}};
        end

        always @(posedge clk) begin
          if (read) begin
            row_reg <= row_index;
          end
        end

        assign read_word = row_data[row_reg];
      end

      // PADDING
      if (PAD > 0) begin : g_pad
        wire [PAD-1:0] read_unused = read_word[ROW_BITS-1:WIDTH];
        assign wdata_pad = {{PAD{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // MACRO TILES
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          case (KIND)
            0: begin : g_macro
              fakeram_512x8 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            1: begin : g_macro
              fakeram7_256x32 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            2: begin : g_macro
              fakeram7_256x34 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            3: begin : g_macro
              fakeram_256x64 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            4: begin : g_macro
              fakeram7_128x64 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            5: begin : g_macro
              fakeram_256x128 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            6: begin : g_macro
              fakeram7_256x256 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            7: begin : g_macro
              fakeram7_2048x39 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            8: begin : g_macro
              fakeram_32x46 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            9: begin : g_macro
              fakeram_64x20 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            10: begin : g_macro
              fakeram7_64x21 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            11: begin : g_macro
              fakeram_64x22 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            12: begin : g_macro
              fakeram7_64x25 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            13: begin : g_macro
              fakeram7_64x28 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
            14: begin : g_macro
              fakeram7_64x256 u_ram (
                  .clk(clk),
                  .ce_in(row_ce[row]),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rd_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end
          endcase
        end
      end

      // READ HOLD
      always @(posedge clk) begin
        read_reg <= read;
        if (read_reg) begin
          hold_reg <= read_word[WIDTH-1:0];
        end
      end

      assign rdata = read_reg ? read_word[WIDTH-1:0] : hold_reg;

    end
  endgenerate

endmodule
