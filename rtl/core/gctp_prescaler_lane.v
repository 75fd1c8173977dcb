// One prescaler lane with the eight items it serves.
module gctp_prescaler_lane #(
    parameter integer LANE = 0
) (
    input wire clk,
    input wire rst_n,

    // INPUT STAGE
    input wire input_valid,
    input wire [2:0] input_slot,
    input wire input_first,
    input wire [7:0] mask_next,  // raised mask of the next block, one bit per slot
    input wire [3:0] raise_shift,

    // READ STAGE
    input wire read_valid,
    input wire [2:0] read_slot,
    input wire read_load,
    input wire read_clear,
    input wire read_tbp,
    input wire [3:0] read_entry,

    // DECISION STAGE
    input wire decide_valid,
    input wire [2:0] decide_slot,
    input wire decide_clear,
    output wire tap,

    // HOST
    input wire write_prescale,
    input wire write_mode,
    input wire write_seed,
    input wire [3:0] write_entry,
    input wire [31:0] write_data,
    input wire [24:0] write_cut,
    input wire [1:0] host_kind,
    output wire [31:0] host_word
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 2 * GCTP_SLOTS;
  localparam integer ACCUMULATOR_W = GCTP_PS_W + 1;
  localparam [ACCUMULATOR_W-1:0] ACCUMULATOR_STEP = 33'd256;
  localparam [31:0] STATE_RESET = GCTP_PS_SEED_STEP * (LANE + 1);
  localparam [GCTP_PS_W-1:0] PRESCALE_ONE = 32'd256;
  localparam [GCTP_PS_W-1:0] PRESCALE_MAX = 32'hFFFF_FFFF;
  localparam [GCTP_CUT_W-1:0] CUT_MIN = 25'd1;

  localparam [1:0] KIND_PRESCALE = 2'd0;
  localparam [1:0] KIND_MODE = 2'd1;
  localparam [1:0] KIND_CUT = 2'd2;

  // TABLES, INDEXED BY {BANK, SLOT}
  wire [ENTRIES*GCTP_PS_W-1:0] prescale_flat;
  wire [ENTRIES*GCTP_CUT_W-1:0] cut_flat;
  wire [ENTRIES-1:0] mode_flat;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg [GCTP_PS_W-1:0] prescale_reg;
      reg [GCTP_CUT_W-1:0] cut_reg;
      reg mode_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          prescale_reg <= {GCTP_PS_W{1'b0}};
          cut_reg <= {GCTP_CUT_W{1'b0}};
          mode_reg <= 1'b0;
        end else begin
          if (write_prescale && write_entry == entry) begin
            prescale_reg <= write_data;
            cut_reg <= write_cut;
          end
          if (write_mode && write_entry == entry) begin
            mode_reg <= write_data[0];
          end
        end
      end

      assign prescale_flat[GCTP_PS_W*entry+:GCTP_PS_W] = prescale_reg;
      assign cut_flat[GCTP_CUT_W*entry+:GCTP_CUT_W] = cut_reg;
      assign mode_flat[entry] = mode_reg;
    end
  endgenerate

  // SEED SHADOW
  reg [31:0] seed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seed_reg <= 32'd0;
    end else if (write_seed) begin
      seed_reg <= write_data;
    end
  end

  // XORSHIFT STATE, ONE STEP A BEAT
  reg  [31:0] state_reg;
  wire [31:0] seed_fixed;
  wire [31:0] state_base;
  wire [31:0] shift_a;
  wire [31:0] shift_b;
  wire [31:0] state_step;

  assign seed_fixed = (seed_reg == 32'd0) ? GCTP_SEED_ZERO_FIX : seed_reg;
  assign state_base = read_load ? seed_fixed : state_reg;
  assign shift_a = state_base ^ (state_base << 13);
  assign shift_b = shift_a ^ (shift_a >> 17);
  assign state_step = shift_b ^ (shift_b << 5);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_RESET;
    end else if (read_valid) begin
      state_reg <= state_step;
    end
  end

  // RAISED MASK, ONE BIT PER SLOT
  // The mask of a slot is loaded on its beat of the first event of every block. A beat whose
  // mask bit changes there restarts the accumulator.
  reg [GCTP_SLOTS-1:0] mask_reg;
  reg raise_beat_reg;
  reg restart_beat_reg;
  wire mask_old;
  wire mask_new;

  assign mask_old = mask_reg[input_slot];
  assign mask_new = mask_next[input_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {GCTP_SLOTS{1'b0}};
      raise_beat_reg <= 1'b0;
      restart_beat_reg <= 1'b0;
    end else begin
      raise_beat_reg   <= input_valid && (input_first ? mask_new : mask_old);
      restart_beat_reg <= input_valid && input_first && (mask_new != mask_old);
      if (input_valid && input_first) begin
        mask_reg[input_slot] <= mask_new;
      end
    end
  end

  // ACCUMULATORS, ONE PER SLOT
  wire [GCTP_SLOTS*ACCUMULATOR_W-1:0] accumulator_flat;
  wire [ACCUMULATOR_W-1:0] accumulator_read;
  wire [ACCUMULATOR_W-1:0] accumulator_next;
  wire accumulator_update;

  // READ STAGE REGISTERS
  // They load in every cycle, so the host can sample the shadow entry in a cycle without a beat.
  reg [GCTP_PS_W-1:0] prescale_read_reg;
  reg [GCTP_CUT_W-1:0] cut_read_reg;
  reg mode_read_reg;
  reg zero_read_reg;
  reg small_read_reg;
  reg [GCTP_RND_W-1:0] random_read_reg;
  reg [ACCUMULATOR_W-1:0] sum_read_reg;
  reg tbp_read_reg;
  reg restart_read_reg;
  wire [GCTP_PS_W-1:0] prescale_read;
  wire [GCTP_CUT_W-1:0] cut_read;
  wire small_read;
  wire read_restart;

  assign prescale_read = prescale_flat[GCTP_PS_W*read_entry+:GCTP_PS_W];
  assign cut_read = cut_flat[GCTP_CUT_W*read_entry+:GCTP_CUT_W];
  assign small_read = prescale_read[GCTP_PS_W-1:GCTP_PS_FRAC_W] == 24'd0;
  assign read_restart = read_clear || restart_beat_reg;
  assign accumulator_read = read_restart ?
      {ACCUMULATOR_W{1'b0}} : accumulator_flat[ACCUMULATOR_W*read_slot+:ACCUMULATOR_W];

  // RAISE
  // Q below 256 is raised from 256. The product saturates when Q has a bit set in its top k
  // bits, which Q below 256 never has.
  wire [GCTP_PS_W-1:0] prescale_base;
  wire [GCTP_PS_W-1:0] prescale_shifted;
  wire [GCTP_PS_W-1:0] saturate_bits;
  wire raise_saturated;
  wire [GCTP_PS_W-1:0] prescale_raised;
  wire [GCTP_CUT_W-1:0] cut_raised;

  assign prescale_base = small_read ? PRESCALE_ONE : prescale_read;
  assign prescale_shifted = prescale_base << raise_shift;
  assign saturate_bits = ~(PRESCALE_MAX >> raise_shift);
  assign raise_saturated = (prescale_read & saturate_bits) != {GCTP_PS_W{1'b0}};
  assign prescale_raised = raise_saturated ? PRESCALE_MAX : prescale_shifted;
  assign cut_raised = raise_saturated ? CUT_MIN : cut_read >> raise_shift;

  always @(posedge clk) begin
    prescale_read_reg <= raise_beat_reg ? prescale_raised : prescale_read;
    cut_read_reg <= raise_beat_reg ? cut_raised : cut_read;
    mode_read_reg <= mode_flat[read_entry];
    zero_read_reg <= prescale_read == 32'd0;
    small_read_reg <= small_read && !raise_beat_reg;
    random_read_reg <= state_step[31:32-GCTP_RND_W];
    sum_read_reg <= accumulator_read + ACCUMULATOR_STEP;
    tbp_read_reg <= read_tbp;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_read_reg <= 1'b0;
    end else begin
      restart_read_reg <= restart_beat_reg;
    end
  end

  // DECISION
  wire accumulator_reached;
  wire [GCTP_PS_FRAC_W-1:0] accumulator_remainder;
  wire random_accept;
  wire accept;
  reg tap_reg;

  assign accumulator_reached = sum_read_reg >= {1'b0, prescale_read_reg};
  assign random_accept = {1'b0, random_read_reg} < cut_read_reg;
  assign accept = !zero_read_reg &&
      (small_read_reg || (mode_read_reg ? accumulator_reached : random_accept));
  assign accumulator_update = decide_valid && tbp_read_reg && mode_read_reg && !small_read_reg;
  // The accumulator stays below its prescale, so a sum that reaches the prescale exceeds it by
  // less than 256 and only the low byte of the difference is needed. This keeps the wide
  // subtraction off the decision path.
  assign accumulator_remainder =
      sum_read_reg[GCTP_PS_FRAC_W-1:0] - prescale_read_reg[GCTP_PS_FRAC_W-1:0];
  assign accumulator_next = accumulator_reached ?
      {{(ACCUMULATOR_W - GCTP_PS_FRAC_W) {1'b0}}, accumulator_remainder} : sum_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_reg <= 1'b0;
    end else begin
      tap_reg <= decide_valid && tbp_read_reg && accept;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < GCTP_SLOTS; slot = slot + 1) begin : g_accumulator
      reg [ACCUMULATOR_W-1:0] accumulator_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          accumulator_reg <= {ACCUMULATOR_W{1'b0}};
        end else if (decide_valid && decide_slot == slot) begin
          if (accumulator_update) begin
            accumulator_reg <= accumulator_next;
          end else if (decide_clear || restart_read_reg) begin
            accumulator_reg <= {ACCUMULATOR_W{1'b0}};
          end
        end
      end

      assign accumulator_flat[ACCUMULATOR_W*slot+:ACCUMULATOR_W] = accumulator_reg;
    end
  endgenerate

  // HOST READ WORD
  reg [31:0] host_word_mux;

  always @(*) begin
    case (host_kind)
      KIND_PRESCALE: host_word_mux = prescale_read_reg;
      KIND_MODE: host_word_mux = {31'd0, mode_read_reg};
      KIND_CUT: host_word_mux = {7'd0, cut_read_reg};
      default: host_word_mux = seed_reg;
    endcase
  end

  assign tap = tap_reg;
  assign host_word = host_word_mux;

endmodule
