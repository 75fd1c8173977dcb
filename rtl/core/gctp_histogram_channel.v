// Source selection of one histogram channel, from the streams and results to one bit per event.
module gctp_histogram_channel #(
    parameter integer ITEMS = 1024,
    parameter integer PARTS = 4,
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,

    // SHADOW SELECTION AND ITS LOADS
    input wire [31:0] sel,
    input wire load_tbp,
    input wire load_tap,
    input wire load_busy,
    input wire load_late,

    // STREAM BEATS, ONE CYCLE AFTER THE PORTS
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tav_valid,
    input wire [2:0] tav_slot,
    input wire [ITEMS/8-1:0] tav_bits,

    // BEAT STROBES ALIGNED WITH THE LANE HITS
    input wire tbp_beat,
    input wire tbp_first,
    input wire tbp_last,
    input wire tap_beat,
    input wire tap_first,
    input wire tap_last,
    input wire tav_beat,
    input wire tav_first,
    input wire tav_last,

    // DECISION AND RESULTS
    input wire [TW_PORTS-1:0] busy_sample,
    input wire [ 7*PARTS-1:0] res_veto_src,

    // EVENT STAGES
    input  wire take,
    output wire count
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer BUSY_W = (TW_PORTS > 1) ? $clog2(TW_PORTS) : 1;
  localparam integer PART_CODES = 4;

  localparam [2:0] KIND_TBP = 3'd1;
  localparam [2:0] KIND_TAP = 3'd2;
  localparam [2:0] KIND_TAV = 3'd3;
  localparam [2:0] KIND_VETO = 3'd4;
  localparam [2:0] KIND_BUSY = 3'd5;

  // SELECTION DECODE
  wire [2:0] kind = sel[2:0];
  wire [9:0] item = sel[13:4];
  wire [1:0] partition = sel[5:4];
  wire [4:0] busy_input = sel[8:4];
  wire [GCTP_VETO_SRCS-1:0] veto_mask = sel[22:16];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] sel_unused = sel;
  /* verilator lint_on UNUSEDSIGNAL */

  wire item_ok = {22'd0, item} < ITEMS;
  wire part_ok = {30'd0, partition} < PARTS;
  wire busy_ok = {27'd0, busy_input} < TW_PORTS;

  // Item i sits in slot i div LANES, lane i mod LANES, found by comparison to avoid a divider.
  reg [GCTP_SLOT_W-1:0] item_slot;
  reg [LANE_W-1:0] item_lane;
  reg [31:0] slot_base;
  reg [31:0] lane_wide;
  integer s;

  always @(*) begin
    item_slot = {GCTP_SLOT_W{1'b0}};
    slot_base = 32'd0;
    for (s = 1; s < GCTP_SLOTS; s = s + 1) begin
      if ({22'd0, item} >= s * LANES) begin
        item_slot = s[GCTP_SLOT_W-1:0];
        slot_base = s * LANES;
      end
    end
    lane_wide = {22'd0, item} - slot_base;
    item_lane = lane_wide[LANE_W-1:0];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] lane_unused = lane_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGED COPIES
  // Each copy switches where its own stage first works on the first event of a block, so the
  // last events of the old block finish with the old selection.
  reg tbp_en_reg;
  reg [GCTP_SLOT_W-1:0] tbp_slot_reg;
  reg [LANE_W-1:0] tbp_lane_reg;
  reg tap_en_reg;
  reg [GCTP_SLOT_W-1:0] tap_slot_reg;
  reg [LANE_W-1:0] tap_lane_reg;
  reg tav_en_reg;
  reg [GCTP_SLOT_W-1:0] tav_slot_reg;
  reg [LANE_W-1:0] tav_lane_reg;
  reg busy_en_reg;
  reg [BUSY_W-1:0] busy_index_reg;
  reg veto_en_reg;
  reg [1:0] veto_part_reg;
  reg [GCTP_VETO_SRCS-1:0] veto_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbp_en_reg <= 1'b0;
      tbp_slot_reg <= {GCTP_SLOT_W{1'b0}};
      tbp_lane_reg <= {LANE_W{1'b0}};
      tap_en_reg <= 1'b0;
      tap_slot_reg <= {GCTP_SLOT_W{1'b0}};
      tap_lane_reg <= {LANE_W{1'b0}};
      tav_en_reg <= 1'b0;
      tav_slot_reg <= {GCTP_SLOT_W{1'b0}};
      tav_lane_reg <= {LANE_W{1'b0}};
      busy_en_reg <= 1'b0;
      busy_index_reg <= {BUSY_W{1'b0}};
      veto_en_reg <= 1'b0;
      veto_part_reg <= 2'd0;
      veto_mask_reg <= {GCTP_VETO_SRCS{1'b0}};
    end else begin
      if (load_tbp) begin
        tbp_en_reg   <= (kind == KIND_TBP) && item_ok;
        tbp_slot_reg <= item_slot;
        tbp_lane_reg <= item_lane;
      end
      if (load_tap) begin
        tap_en_reg   <= (kind == KIND_TAP) && item_ok;
        tap_slot_reg <= item_slot;
        tap_lane_reg <= item_lane;
      end
      if (load_busy) begin
        busy_en_reg <= (kind == KIND_BUSY) && busy_ok;
        busy_index_reg <= busy_input[BUSY_W-1:0];
      end
      if (load_late) begin
        tav_en_reg <= (kind == KIND_TAV) && item_ok;
        tav_slot_reg <= item_slot;
        tav_lane_reg <= item_lane;
        veto_en_reg <= (kind == KIND_VETO) && part_ok;
        veto_part_reg <= partition;
        veto_mask_reg <= veto_mask;
      end
    end
  end

  // REGISTERED LANE MULTIPLEXERS
  reg tbp_hit_reg;
  reg tap_hit_reg;
  reg tav_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbp_hit_reg <= 1'b0;
      tap_hit_reg <= 1'b0;
      tav_hit_reg <= 1'b0;
    end else begin
      tbp_hit_reg <= tbp_valid && tbp_en_reg && (tbp_slot == tbp_slot_reg) &&
          tbp_bits[tbp_lane_reg];
      tap_hit_reg <= tap_valid && tap_en_reg && (tap_slot == tap_slot_reg) &&
          tap_bits[tap_lane_reg];
      tav_hit_reg <= tav_valid && tav_en_reg && (tav_slot == tav_slot_reg) &&
          tav_bits[tav_lane_reg];
    end
  end

  // EVENT BIT PER STREAM
  // The done bits hold an event from the cycle after its slot 7 hit until the next event's.
  reg  tbp_partial_reg;
  reg  tap_partial_reg;
  reg  tav_partial_reg;
  reg  tbp_done_reg;
  reg  tap_done_reg;
  reg  tav_done_reg;
  wire tbp_partial_next = (tbp_first ? 1'b0 : tbp_partial_reg) | tbp_hit_reg;
  wire tap_partial_next = (tap_first ? 1'b0 : tap_partial_reg) | tap_hit_reg;
  wire tav_partial_next = (tav_first ? 1'b0 : tav_partial_reg) | tav_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbp_partial_reg <= 1'b0;
      tap_partial_reg <= 1'b0;
      tav_partial_reg <= 1'b0;
      tbp_done_reg <= 1'b0;
      tap_done_reg <= 1'b0;
      tav_done_reg <= 1'b0;
    end else begin
      if (tbp_beat) tbp_partial_reg <= tbp_partial_next;
      if (tap_beat) tap_partial_reg <= tap_partial_next;
      if (tav_beat) tav_partial_reg <= tav_partial_next;
      if (tbp_beat && tbp_last) tbp_done_reg <= tbp_partial_next;
      if (tap_beat && tap_last) tap_done_reg <= tap_partial_next;
      if (tav_beat && tav_last) tav_done_reg <= tav_partial_next;
    end
  end

  // VETO AND BUSY SOURCES
  reg [GCTP_VETO_SRCS*PART_CODES-1:0] veto_by_code;
  integer q;

  always @(*) begin
    veto_by_code = {GCTP_VETO_SRCS * PART_CODES{1'b0}};
    for (q = 0; q < PARTS && q < PART_CODES; q = q + 1) begin
      veto_by_code[GCTP_VETO_SRCS*q+:GCTP_VETO_SRCS] = res_veto_src[GCTP_VETO_SRCS*q+:GCTP_VETO_SRCS];
    end
  end

  wire [GCTP_VETO_SRCS-1:0] veto_sources = veto_by_code[GCTP_VETO_SRCS*veto_part_reg+:GCTP_VETO_SRCS];
  wire veto_bit = veto_en_reg && |(veto_sources & veto_mask_reg);
  wire busy_bit = busy_en_reg && busy_sample[busy_index_reg];

  // EVENT STAGES
  // Stage 2 takes event n at phase 9 of local crossing n+2, stage 3 at n+3 and stage 4 at n+4.
  reg stage2_reg;
  reg stage3_reg;
  reg stage4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_reg <= 1'b0;
      stage3_reg <= 1'b0;
      stage4_reg <= 1'b0;
    end else if (take) begin
      stage2_reg <= tbp_done_reg | tap_done_reg | busy_bit;
      stage3_reg <= stage2_reg | veto_bit;
      stage4_reg <= stage3_reg | tav_done_reg;
    end
  end

  assign count = stage4_reg;

endmodule
