// Hot-item assertions of the mask proofs: block-long raise, raised TAP implies TBP, flags to mask.
module gctp_hot_props_chk #(
    parameter int ITEMS = 1024
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE
    input logic [3:0] phase,
    input logic phase_locked,
    input logic blk_first,
    input logic blk_decided,
    input logic [6:0] blk_swap,

    // HOT-ITEM RULE
    input logic cfg_hot_enable,
    input logic [ITEMS-1:0] hot_flags,
    input logic [ITEMS-1:0] hot_mask_next,

    // EVENT STREAMS
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic [ITEMS/8-1:0] tbp_bits,
    input logic tbp_blk_first,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic [ITEMS/8-1:0] tap_bits
);

  localparam int SLOTS = 8;
  localparam int LANES = ITEMS / SLOTS;
  localparam int PRESCALE = 4;  // LB_ARM bit of the PRESCALE group
  localparam logic [6:0] MENU_GROUPS = 7'b0111110;  // TERM_SELECT to BUNCH_GROUP

  // Checks start two cycles after reset.
  logic [1:0] armed_reg;

  always_ff @(posedge clk) armed_reg <= {armed_reg[0], rst_n};

  wire checks_off = !rst_n || armed_reg != 2'b11;

  // RAISE THE LANES APPLY
  // Each lane registers the raise of a TBP beat as the beat enters its input stage, so the raise
  // of the beat in cycle t is read in cycle t + 1.
  logic [LANES-1:0] lane_raise;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_raise[l] = u_prescaler.g_lane[l].u_lane.raise_beat_reg;
  end

  logic beat_valid_reg;
  logic [2:0] beat_slot_reg;
  logic beat_first_reg;
  logic [LANES-1:0] beat_next_reg;  // hot_mask_next bits of the beat's slot
  logic [SLOTS-1:0][LANES-1:0] applied_reg;  // raise of the last beat of each slot

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_slot_reg  <= 3'd0;
      beat_first_reg <= 1'b0;
      beat_next_reg  <= '0;
      for (int s = 0; s < SLOTS; s++) applied_reg[s] <= '0;
    end else begin
      beat_valid_reg <= tbp_valid;
      beat_slot_reg  <= tbp_slot;
      beat_first_reg <= tbp_blk_first;
      beat_next_reg  <= hot_mask_next[tbp_slot*LANES+:LANES];
      if (beat_valid_reg) applied_reg[beat_slot_reg] <= lane_raise;
    end
  end

  // The raise of an item changes only on a beat of the first event of a block, and that beat
  // takes the mask latched at the decision.
  a_hot_mask_held :
  assert property (@(posedge clk) disable iff (checks_off)
      !beat_valid_reg || beat_first_reg || lane_raise == applied_reg[beat_slot_reg])
  else
    $error(
        "a_hot_mask_held: raise %b of slot %0d changed within a block", lane_raise, beat_slot_reg
    );

  a_hot_mask_loaded :
  assert property (@(posedge clk) disable iff (checks_off)
      !(beat_valid_reg && beat_first_reg) || lane_raise == beat_next_reg)
  else
    $error(
        "a_hot_mask_loaded: first event of a block raises %b of slot %0d, latched mask %b",
        lane_raise,
        beat_slot_reg,
        beat_next_reg
    );

  // RAISED TAP IMPLIES TBP
  // The raised items of an event follow from the ports alone: the mask latched at the decision,
  // taken on the first event of a block and held to its end. Each slot keeps the TBP bits of its
  // last beat until its TAP beat, which comes before the next TBP beat of the slot.
  logic [SLOTS-1:0][LANES-1:0] model_mask_reg;
  logic [SLOTS-1:0][LANES-1:0] tbp_held_reg;
  logic [SLOTS-1:0][LANES-1:0] raised_held_reg;
  logic [SLOTS-1:0] pending_reg;

  wire [LANES-1:0] beat_raised =
      tbp_blk_first ? hot_mask_next[tbp_slot*LANES+:LANES] : model_mask_reg[tbp_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        model_mask_reg[s]  <= '0;
        tbp_held_reg[s]    <= '0;
        raised_held_reg[s] <= '0;
      end
    end else begin
      if (tap_valid) pending_reg[tap_slot] <= 1'b0;
      if (tbp_valid) begin
        pending_reg[tbp_slot] <= 1'b1;
        model_mask_reg[tbp_slot] <= beat_raised;
        tbp_held_reg[tbp_slot] <= tbp_bits;
        raised_held_reg[tbp_slot] <= beat_raised;
      end
    end
  end

  a_hot_tap_follows_tbp :
  assert property (@(posedge clk) disable iff (checks_off)
      !(tbp_valid && pending_reg[tbp_slot]) && !(tap_valid && !pending_reg[tap_slot]))
  else $error("a_hot_tap_follows_tbp: TAP beat of slot %0d without its TBP beat", tap_slot);

  a_hot_tap_raised :
  assert property (@(posedge clk) disable iff (checks_off)
      !tap_valid || (tap_bits & raised_held_reg[tap_slot] & ~tbp_held_reg[tap_slot]) == '0)
  else
    $error(
        "a_hot_tap_raised: raised TAP %b of slot %0d without TBP %b",
        tap_bits & raised_held_reg[tap_slot],
        tap_slot,
        tbp_held_reg[tap_slot]
    );

  // FLAGS TO MASK
  // The decision is the cycle before blk_decided rises and sees the flags held in it. The enable
  // is the active copy, taken in the first crossing of a block that swaps PRESCALE, where the hold
  // window keeps HOT_CTRL still.
  logic decided_reg;
  logic [ITEMS-1:0] flags_reg;
  logic enable_active_reg;
  logic [ITEMS-1:0] expected_reg;

  wire decision_seen = blk_decided && !decided_reg;
  wire menu = |(blk_swap & MENU_GROUPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_reg <= 1'b0;
      flags_reg <= '0;
      enable_active_reg <= 1'b0;
      expected_reg <= '0;
    end else begin
      decided_reg <= blk_decided;
      flags_reg   <= hot_flags;
      if (phase_locked && phase == 4'd1 && blk_first && blk_swap[PRESCALE])
        enable_active_reg <= cfg_hot_enable;
      if (decision_seen) expected_reg <= menu ? '0 : flags_reg & {ITEMS{enable_active_reg}};
    end
  end

  a_hot_mask_latched :
  assert property (@(posedge clk) disable iff (checks_off)
      !(tbp_valid && tbp_blk_first) || hot_mask_next == expected_reg)
  else
    $error(
        "a_hot_mask_latched: mask %h for the new block, flags at the decision give %h",
        hot_mask_next,
        expected_reg
    );

endmodule

bind gctp_core gctp_hot_props_chk #(
    .ITEMS(ITEMS)
) u_hot_props_chk (
    .hot_flags(u_hot_items.flags_reg),
    .*
);
