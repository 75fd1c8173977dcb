// ITEM_OUTPUT flop table, one row of all lanes per bank and slot, with its host port.
module gctp_veto_table #(
    parameter integer ITEMS = 1024
) (
    input wire clk,
    input wire rst_n,

    // HOST TABLE ACCESS, SHADOW BANK
    input wire shadow_bank,
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // TAP READ PORT, ROW {BANK, SLOT}
    input wire [3:0] tap_row,
    output wire [ITEMS/8-1:0] tap_enable,
    output wire [2*(ITEMS/8)-1:0] tap_partition,
    output wire [8*(ITEMS/8)-1:0] tap_ttype,

    // TAV READ PORT, ROW {BANK, SLOT}
    input wire [3:0] tav_row,
    output wire [ITEMS/8-1:0] tav_enable,
    output wire [2*(ITEMS/8)-1:0] tav_partition
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer ROWS = 2 * GCTP_SLOTS;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer INDEX_W = 10;
  localparam [7:0] REGION = GCTP_TAB_ITEM_OUTPUT[19:12];
  localparam [INDEX_W-1:0] LANES_INDEX = LANES[INDEX_W-1:0];
  localparam [INDEX_W:0] ITEMS_INDEX = ITEMS[INDEX_W:0];

  // ITEM_OUTPUT fields
  localparam integer FIELD_PART_LO = 0;
  localparam integer FIELD_ENABLE = 2;
  localparam integer FIELD_TTYPE_LO = 8;

  // HOST REQUEST DECODE
  wire [INDEX_W-1:0] host_item = host_addr[INDEX_W-1:0];
  wire host_region_ok = (host_addr[17:10] == REGION);
  wire host_start;
  reg [GCTP_SLOT_W-1:0] host_slot;
  // The lane is below LANES, so its upper bits are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W-1:0] host_lane_full;
  /* verilator lint_on UNUSEDSIGNAL */
  integer k;

  always @(*) begin
    host_slot = {GCTP_SLOT_W{1'b0}};
    for (k = 1; k < GCTP_SLOTS; k = k + 1) begin
      if ({1'b0, host_item} >= k[GCTP_SLOT_W-1:0] * {1'b0, LANES_INDEX}) begin
        host_slot = k[GCTP_SLOT_W-1:0];
      end
    end
    host_lane_full = host_item - {{(INDEX_W - GCTP_SLOT_W) {1'b0}}, host_slot} * LANES_INDEX;
  end

  // HOST PIPELINE
  reg request_reg;
  reg busy_reg;
  reg write_reg;
  reg bad_reg;
  reg [GCTP_SLOT_W-1:0] slot_reg;
  reg [LANE_W-1:0] lane_reg;
  reg [GCTP_PART_W-1:0] write_part_reg;
  reg write_enable_reg;
  reg [GCTP_TTYPE_W-1:0] write_ttype_reg;
  reg ack_reg;
  reg err_reg;
  reg [31:0] rdata_reg;

  assign host_start = host_valid & ~busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
      busy_reg <= 1'b0;
      ack_reg <= 1'b0;
      err_reg <= 1'b0;
    end else begin
      request_reg <= host_start;
      busy_reg <= (busy_reg | host_start) & ~ack_reg;
      ack_reg <= request_reg;
      err_reg <= request_reg & bad_reg;
    end
  end

  always @(posedge clk) begin
    if (host_start) begin
      write_reg        <= host_write;
      bad_reg          <= ~host_region_ok | ({1'b0, host_item} >= ITEMS_INDEX);
      slot_reg         <= host_slot;
      lane_reg         <= host_lane_full[LANE_W-1:0];
      write_part_reg   <= host_wdata[FIELD_PART_LO+:GCTP_PART_W];
      write_enable_reg <= host_wdata[FIELD_ENABLE];
      write_ttype_reg  <= host_wdata[FIELD_TTYPE_LO+:GCTP_TTYPE_W];
    end
  end

  // ROWS
  wire [3:0] host_row = {shadow_bank, slot_reg};
  wire host_write_now = request_reg & write_reg & ~bad_reg;
  wire host_read_now = request_reg & ~write_reg & ~bad_reg;
  wire [ROWS*LANES-1:0] enable_flat;
  wire [ROWS*GCTP_PART_W*LANES-1:0] part_flat;
  wire [ROWS*GCTP_TTYPE_W*LANES-1:0] ttype_flat;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      reg [LANES-1:0] enable_reg;
      reg [GCTP_PART_W*LANES-1:0] part_reg;
      reg [GCTP_TTYPE_W*LANES-1:0] ttype_reg;
      wire row_write = host_write_now & (host_row == row);

      always @(posedge clk) begin
        if (!rst_n) begin
          enable_reg <= {LANES{1'b0}};
        end else if (row_write) begin
          enable_reg[lane_reg] <= write_enable_reg;
        end
      end

      always @(posedge clk) begin
        if (row_write) begin
          part_reg[GCTP_PART_W*lane_reg+:GCTP_PART_W] <= write_part_reg;
          ttype_reg[GCTP_TTYPE_W*lane_reg+:GCTP_TTYPE_W] <= write_ttype_reg;
        end
      end

      assign enable_flat[LANES*row+:LANES] = enable_reg;
      assign part_flat[GCTP_PART_W*LANES*row+:GCTP_PART_W*LANES] = part_reg;
      assign ttype_flat[GCTP_TTYPE_W*LANES*row+:GCTP_TTYPE_W*LANES] = ttype_reg;
    end
  endgenerate

  // HOST READ
  wire [LANES-1:0] host_enable = enable_flat[LANES*host_row+:LANES];
  wire [GCTP_PART_W*LANES-1:0] host_part = part_flat[GCTP_PART_W*LANES*host_row+:GCTP_PART_W*LANES];
  wire [GCTP_TTYPE_W*LANES-1:0] host_ttype =
      ttype_flat[GCTP_TTYPE_W*LANES*host_row+:GCTP_TTYPE_W*LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
    end else if (host_read_now) begin
      rdata_reg <= 32'd0;
      rdata_reg[FIELD_PART_LO+:GCTP_PART_W] <= host_part[GCTP_PART_W*lane_reg+:GCTP_PART_W];
      rdata_reg[FIELD_ENABLE] <= host_enable[lane_reg];
      rdata_reg[FIELD_TTYPE_LO+:GCTP_TTYPE_W] <= host_ttype[GCTP_TTYPE_W*lane_reg+:GCTP_TTYPE_W];
    end else if (request_reg) begin
      rdata_reg <= 32'd0;
    end
  end

  assign host_ack = ack_reg;
  assign host_err = err_reg;
  assign host_rdata = rdata_reg;

  // TRIGGER READ PORTS
  assign tap_enable = enable_flat[LANES*tap_row+:LANES];
  assign tap_partition = part_flat[GCTP_PART_W*LANES*tap_row+:GCTP_PART_W*LANES];
  assign tap_ttype = ttype_flat[GCTP_TTYPE_W*LANES*tap_row+:GCTP_TTYPE_W*LANES];
  assign tav_enable = enable_flat[LANES*tav_row+:LANES];
  assign tav_partition = part_flat[GCTP_PART_W*LANES*tav_row+:GCTP_PART_W*LANES];

endmodule
