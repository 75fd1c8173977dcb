// Per-item fractional prescale in random or deterministic mode.
module gctp_prescaler #(
    parameter integer ITEMS = 1024
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    /* verilator lint_off UNUSEDSIGNAL */
    // The TBP stream paces the lanes, and of the swap bits only PRESCALE is used.
    input wire [3:0] phase,
    input wire phase_locked,
    input wire [6:0] blk_swap,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOT-ITEM RULE
    input wire [ITEMS-1:0] hot_mask_next,
    input wire [3:0] cfg_hot_shift,

    // HOST TABLE ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // TBP STREAM IN
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tbp_blk_first,

    // TAP STREAM OUT
    output wire tap_valid,
    output wire [2:0] tap_slot,
    output wire [ITEMS/8-1:0] tap_bits,
    output wire tap_blk_first
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer INDEX_W = 10;
  localparam integer SEED_INDEX_W = 7;
  localparam [GCTP_HOT_SHIFT_W-1:0] SHIFT_MIN = 1;  // a shift of 0 acts as 1

  // HOST ADDRESS FIELDS (WORD ADDRESS)
  localparam [7:0] REGION_PRESCALE = GCTP_TAB_ITEM_PRESCALE[19:12];
  localparam [7:0] REGION_MODE = GCTP_TAB_ITEM_PSMODE[19:12];
  localparam [7:0] REGION_CUT = GCTP_TAB_ITEM_CUT[19:12];
  localparam [10:0] REGION_SEED = GCTP_REG_PS_SEED[19:9];

  localparam [1:0] KIND_PRESCALE = 2'd0;
  localparam [1:0] KIND_MODE = 2'd1;
  localparam [1:0] KIND_CUT = 2'd2;
  localparam [1:0] KIND_SEED = 2'd3;

  // HOST STATES
  localparam [2:0] HOST_IDLE = 3'd0;
  localparam [2:0] HOST_DISPATCH = 3'd1;
  localparam [2:0] HOST_READ_WAIT = 3'd2;
  localparam [2:0] HOST_READ_TAKE = 3'd3;
  localparam [2:0] HOST_DIVIDE = 3'd4;

  // INPUT STAGE
  reg beat_valid_reg;
  reg [2:0] beat_slot_reg;
  reg [LANES-1:0] beat_bits_reg;
  reg beat_first_reg;
  reg beat_load_reg;
  reg beat_clear_reg;
  reg event_swap_reg;  // the event in the input stage starts a PRESCALE block
  reg bank_reg;
  reg [GCTP_HOT_SHIFT_W-1:0] shift_reg;  // active raise shift, 1 to 15
  wire swap_start;
  wire beat_clear;

  assign swap_start = tbp_valid && tbp_slot == 3'd0 && tbp_blk_first && blk_swap[GCTP_GRP_PRESCALE];
  assign beat_clear = (tbp_slot == 3'd0) ? swap_start : event_swap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_slot_reg <= 3'd0;
      beat_bits_reg <= {LANES{1'b0}};
      beat_first_reg <= 1'b0;
      beat_load_reg <= 1'b0;
      beat_clear_reg <= 1'b0;
      event_swap_reg <= 1'b0;
      bank_reg <= 1'b0;
      shift_reg <= SHIFT_MIN;
    end else begin
      beat_valid_reg <= tbp_valid;
      beat_slot_reg  <= tbp_slot;
      beat_bits_reg  <= tbp_bits;
      beat_first_reg <= tbp_blk_first;
      beat_load_reg  <= swap_start;
      beat_clear_reg <= tbp_valid && beat_clear;
      if (tbp_valid && tbp_slot == 3'd0) begin
        event_swap_reg <= swap_start;
      end
      // The flip lands with the slot-0 beat in the input stage, so the read stage uses the new
      // bank from that beat on.
      if (swap_start) begin
        bank_reg  <= !bank_reg;
        shift_reg <= (cfg_hot_shift == {GCTP_HOT_SHIFT_W{1'b0}}) ? SHIFT_MIN : cfg_hot_shift;
      end
    end
  end

  // READ STAGE
  reg read_valid_reg;
  reg [2:0] read_slot_reg;
  reg read_first_reg;
  reg read_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_slot_reg  <= 3'd0;
      read_first_reg <= 1'b0;
      read_clear_reg <= 1'b0;
    end else begin
      read_valid_reg <= beat_valid_reg;
      read_slot_reg  <= beat_slot_reg;
      read_first_reg <= beat_first_reg;
      read_clear_reg <= beat_clear_reg;
    end
  end

  // DECISION STAGE
  reg tap_valid_reg;
  reg [2:0] tap_slot_reg;
  reg tap_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_reg <= 1'b0;
      tap_slot_reg  <= 3'd0;
      tap_first_reg <= 1'b0;
    end else begin
      tap_valid_reg <= read_valid_reg;
      tap_slot_reg  <= read_slot_reg;
      tap_first_reg <= read_first_reg;
    end
  end

  // HOST ACCESS
  reg [2:0] host_state_reg;
  reg host_write_reg;
  reg [17:0] host_addr_reg;
  reg [31:0] host_wdata_reg;
  reg host_ack_reg;
  reg host_err_reg;
  reg [31:0] host_rdata_reg;

  reg [1:0] host_kind;
  reg host_bad;
  reg [2:0] host_slot;
  // Bits above the lane field are zero for every item the build has.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W-1:0] host_lane_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] item_index;
  wire [SEED_INDEX_W-1:0] seed_index;
  wire [LANE_W-1:0] host_lane;
  wire [3:0] read_entry;
  wire [3:0] write_entry;
  wire divider_done;
  wire [24:0] divider_cut;
  wire write_prescale;
  wire write_mode;
  wire write_seed;
  wire [LANES*32-1:0] host_word_flat;
  integer slot_index;

  assign item_index = host_addr_reg[INDEX_W-1:0];
  assign seed_index = host_addr_reg[SEED_INDEX_W-1:0];

  // Item i sits in slot i div L and lane i mod L, found without a divider by comparing against
  // the slot bases.
  always @(*) begin
    host_slot = 3'd0;
    host_lane_wide = item_index;
    host_kind = KIND_SEED;
    host_bad = 1'b0;
    for (slot_index = 1; slot_index < GCTP_SLOTS; slot_index = slot_index + 1) begin
      if ({22'd0, item_index} >= slot_index * LANES) begin
        host_slot = slot_index[2:0];
        host_lane_wide = item_index - slot_index[INDEX_W-1:0] * LANES[INDEX_W-1:0];
      end
    end
    if (host_addr_reg[17:10] == REGION_PRESCALE) begin
      host_kind = KIND_PRESCALE;
      host_bad  = {22'd0, item_index} >= ITEMS;
    end else if (host_addr_reg[17:10] == REGION_MODE) begin
      host_kind = KIND_MODE;
      host_bad  = {22'd0, item_index} >= ITEMS;
    end else if (host_addr_reg[17:10] == REGION_CUT) begin
      host_kind = KIND_CUT;
      host_bad  = host_write_reg || {22'd0, item_index} >= ITEMS;
    end else if (host_addr_reg[17:7] == REGION_SEED) begin
      host_lane_wide = {{(INDEX_W - SEED_INDEX_W) {1'b0}}, seed_index};
      host_bad = {25'd0, seed_index} >= LANES;
    end else begin
      host_bad = 1'b1;
    end
  end

  assign host_lane = host_lane_wide[LANE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg <= HOST_IDLE;
      host_ack_reg   <= 1'b0;
      host_err_reg   <= 1'b0;
      host_rdata_reg <= 32'd0;
    end else begin
      host_ack_reg   <= 1'b0;
      host_err_reg   <= 1'b0;
      host_rdata_reg <= 32'd0;
      case (host_state_reg)
        HOST_IDLE: begin
          // host_valid is still high in the cycle of the ack
          if (host_valid && !host_ack_reg) begin
            host_state_reg <= HOST_DISPATCH;
          end
        end
        HOST_DISPATCH: begin
          if (host_bad) begin
            host_state_reg <= HOST_IDLE;
            host_ack_reg   <= 1'b1;
            host_err_reg   <= 1'b1;
          end else if (!host_write_reg) begin
            host_state_reg <= HOST_READ_WAIT;
          end else if (host_kind == KIND_PRESCALE) begin
            host_state_reg <= HOST_DIVIDE;
          end else begin
            host_state_reg <= HOST_IDLE;
            host_ack_reg   <= 1'b1;
          end
        end
        HOST_READ_WAIT: begin
          if (!beat_valid_reg) begin
            host_state_reg <= HOST_READ_TAKE;
          end
        end
        HOST_READ_TAKE: begin
          host_state_reg <= HOST_IDLE;
          host_ack_reg   <= 1'b1;
          host_rdata_reg <= host_word_flat[32*host_lane+:32];
        end
        HOST_DIVIDE: begin
          if (divider_done) begin
            host_state_reg <= HOST_IDLE;
            host_ack_reg   <= 1'b1;
          end
        end
        default: begin
          host_state_reg <= HOST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (host_state_reg == HOST_IDLE) begin
      host_write_reg <= host_write;
      host_addr_reg  <= host_addr;
      host_wdata_reg <= host_wdata;
    end
  end

  // The host reads the shadow entry through the lanes' table multiplexers in a cycle without a
  // beat in the input stage.
  assign read_entry = beat_valid_reg ? {bank_reg, beat_slot_reg} : {!bank_reg, host_slot};
  assign write_entry = {!bank_reg, host_slot};

  assign write_prescale = host_state_reg == HOST_DIVIDE && divider_done;
  assign write_mode = host_state_reg == HOST_DISPATCH && !host_bad && host_write_reg &&
      host_kind == KIND_MODE;
  assign write_seed = host_state_reg == HOST_DISPATCH && !host_bad && host_write_reg &&
      host_kind == KIND_SEED;

  gctp_prescaler_divider u_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(host_state_reg == HOST_DISPATCH && !host_bad && host_write_reg &&
             host_kind == KIND_PRESCALE),
      .prescale(host_wdata_reg),
      .done(divider_done),
      .cut(divider_cut)
  );

  // LANES
  wire [LANES-1:0] tap_lanes;

  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire host_hit;
      wire [GCTP_SLOTS-1:0] lane_mask_next;

      assign host_hit = host_lane == lane;

      // Bit s of the lane is item s * L + l of the mask.
      for (slot = 0; slot < GCTP_SLOTS; slot = slot + 1) begin : g_mask
        assign lane_mask_next[slot] = hot_mask_next[slot*LANES+lane];
      end

      gctp_prescaler_lane #(
          .LANE(lane)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .input_valid(tbp_valid),
          .input_slot(tbp_slot),
          .input_first(tbp_blk_first),
          .mask_next(lane_mask_next),
          .raise_shift(shift_reg),
          .read_valid(beat_valid_reg),
          .read_slot(beat_slot_reg),
          .read_load(beat_load_reg),
          .read_clear(beat_clear_reg),
          .read_tbp(beat_bits_reg[lane]),
          .read_entry(read_entry),
          .decide_valid(read_valid_reg),
          .decide_slot(read_slot_reg),
          .decide_clear(read_clear_reg),
          .tap(tap_lanes[lane]),
          .write_prescale(write_prescale && host_hit),
          .write_mode(write_mode && host_hit),
          .write_seed(write_seed && host_hit),
          .write_entry(write_entry),
          .write_data(host_wdata_reg),
          .write_cut(divider_cut),
          .host_kind(host_kind),
          .host_word(host_word_flat[32*lane+:32])
      );
    end
  endgenerate

  // OUTPUTS
  assign tap_valid = tap_valid_reg;
  assign tap_slot = tap_slot_reg;
  assign tap_bits = tap_lanes;
  assign tap_blk_first = tap_first_reg;
  assign host_ack = host_ack_reg;
  assign host_err = host_err_reg;
  assign host_rdata = host_rdata_reg;

endmodule
