// Closed histogram bins held by the monitoring port, and their beats in both views.
module gctp_mon_axi_bins #(
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,
    input wire closed_ready,

    // BEAT OF THE WALKER
    input wire wanted,  // a mapped bin beat after the set-up
    input wire [13:0] bin_index,
    input wire [4:0] column,
    input wire packed_view,
    input wire beat_push,
    output wire bin_found,
    output wire [63:0] bin_beat,

    // HISTOGRAMMER
    output wire hist_rd_valid,
    output wire [11:0] hist_rd_bin,
    input wire hist_rd_ack,
    input wire [48*32-1:0] hist_rd_data
);

  localparam integer BIN_W = 14;
  localparam [BIN_W-1:0] BINS = ORBIT[BIN_W-1:0];
  localparam [4:0] HIST_COLUMN_LAST = 5'd23;  // 24 beats of two channels per bin
  localparam [4:0] PACKED_COLUMN_LAST = 5'd11;  // 12 beats of four channels per bin
  localparam [15:0] SATURATED = 16'hFFFF;
  localparam integer HIST_DATA_W = 48 * 32;

  // HELD BINS
  reg [1:0] bin_valid_reg;
  reg [23:0] bin_index_reg;
  reg [2*HIST_DATA_W-1:0] bin_data_reg;
  reg bin_used_reg;
  reg hist_req_reg;
  reg [11:0] hist_req_bin_reg;
  reg hist_req_slot_reg;
  reg hist_req_stale_reg;

  wire [11:0] bin = bin_index[11:0];
  wire [1:0] bin_hit;
  wire [1:0] bin_next_hit;
  wire [BIN_W-1:0] bin_after = bin_index + 1'b1;
  wire [11:0] bin_next = bin_after[11:0];
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_bin_tag
      assign bin_hit[slot] = bin_valid_reg[slot] && (bin_index_reg[12*slot+:12] == bin);
      assign bin_next_hit[slot] = bin_valid_reg[slot] && (bin_index_reg[12*slot+:12] == bin_next);
    end
  endgenerate

  wire bin_slot = bin_hit[1];
  wire bin_demand = wanted && !bin_found;
  wire bin_prefetch = wanted && bin_found && (bin_after < BINS) && !(|bin_next_hit);
  wire hist_issue = !hist_req_reg && (bin_demand || bin_prefetch);
  wire [HIST_DATA_W-1:0] bin_data = bin_slot ? bin_data_reg[2*HIST_DATA_W-1:HIST_DATA_W] :
      bin_data_reg[HIST_DATA_W-1:0];
  integer index;

  assign bin_found = |bin_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_req_reg <= 1'b0;
      hist_req_bin_reg <= 12'd0;
      hist_req_slot_reg <= 1'b0;
      hist_req_stale_reg <= 1'b0;
      bin_valid_reg <= 2'b00;
      bin_index_reg <= 24'd0;
      bin_used_reg <= 1'b0;
    end else begin
      if (hist_rd_ack) begin
        hist_req_reg <= 1'b0;
      end else if (hist_issue) begin
        hist_req_reg <= 1'b1;
        hist_req_bin_reg <= bin_demand ? bin : bin_next;
        hist_req_slot_reg <= bin_demand ? !bin_used_reg : !bin_slot;
        hist_req_stale_reg <= 1'b0;
      end else if (!closed_ready) begin
        hist_req_stale_reg <= 1'b1;
      end

      for (index = 0; index < 2; index = index + 1) begin
        if (hist_rd_ack && hist_req_reg && (hist_req_slot_reg == index[0])) begin
          bin_valid_reg[index] <= !hist_req_stale_reg && closed_ready;
          bin_index_reg[12*index+:12] <= hist_req_bin_reg;
        end else if (!closed_ready) begin
          bin_valid_reg[index] <= 1'b0;
        end
      end

      if (beat_push) begin
        bin_used_reg <= bin_slot;
      end
    end
  end

  always @(posedge clk) begin
    if (hist_rd_ack && hist_req_reg) begin
      if (hist_req_slot_reg) begin
        bin_data_reg[2*HIST_DATA_W-1:HIST_DATA_W] <= hist_rd_data;
      end else begin
        bin_data_reg[HIST_DATA_W-1:0] <= hist_rd_data;
      end
    end
  end

  assign hist_rd_valid = hist_req_reg;
  assign hist_rd_bin   = hist_req_bin_reg;

  // BIN BEATS
  wire [48*16-1:0] saturated;
  genvar channel;
  generate
    for (channel = 0; channel < 48; channel = channel + 1) begin : g_saturate
      wire [31:0] value = bin_data[32*channel+:32];
      assign saturated[16*channel+:16] = (value[31:16] != 16'd0) ? SATURATED : value[15:0];
    end
  endgenerate

  reg [63:0] hist_beat;
  reg [63:0] packed_beat;
  integer column_index;

  always @(*) begin
    hist_beat   = 64'd0;
    packed_beat = 64'd0;
    for (column_index = 0; column_index <= HIST_COLUMN_LAST; column_index = column_index + 1) begin
      if (column == column_index[4:0]) begin
        hist_beat = bin_data[64*column_index+:64];
      end
    end
    for (
        column_index = 0; column_index <= PACKED_COLUMN_LAST; column_index = column_index + 1
    ) begin
      if (column == column_index[4:0]) begin
        packed_beat = saturated[64*column_index+:64];
      end
    end
  end

  assign bin_beat = packed_view ? packed_beat : hist_beat;

endmodule
