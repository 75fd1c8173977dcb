// Slot allocation of the readout store: a slot per crossing, held while a record may read it.
module gctp_readout_slots #(
    parameter integer SLOTS  = 96,
    parameter integer SLOT_W = 7,
    parameter integer TAG_W  = 5
) (
    input wire clk,
    input wire rst_n,
    input wire crossing_end,

    // SLOT OF CROSSING c-k IN BITS 8k+7:8k, BIT 7 SET WHEN THE CROSSING HAS ONE
    output wire [8*6-1:0] crossing_slots,

    // CLAIM BY A PUSHED RECORD, WINDOW POSITIONS n-2 TO n+2
    input wire claim_valid,
    input wire [TAG_W-1:0] claim_tag,
    input wire [8*5-1:0] claim_slots,

    // RELEASE BY THE OLDEST RECORD, IN THE CYCLE OF ITS LAST BEAT
    input wire release_valid,
    input wire [TAG_W-1:0] release_tag,
    input wire [8*5-1:0] release_slots,

    output wire [SLOT_W-1:0] used_slots,
    output wire alloc_ok
);

  localparam integer RECENT = 6;  // crossings c to c-5
  localparam integer WINDOW = 5;
  localparam integer ENTRY_W = 8;
  localparam integer SPAN = 1 << SLOT_W;  // every slot number, for selects by number
  localparam integer COUNT_W = 3;  // counts of up to five window positions

  // A crossing may be claimed until the records of event c-3 are pushed in crossing c, so it stays
  // recent for five crossings after its own. A slot is free when it is neither recent nor held by a
  // queued record. Sixteen records hold at most 80 crossings, so with the six recent ones a free
  // slot always remains among 96.

  // RECENT CROSSINGS
  reg [ENTRY_W-1:0] map_reg[0:RECENT-1];
  reg [SLOTS-1:0] recent_reg;

  // HOLDERS
  reg [SLOTS-1:0] held_reg;
  reg [TAG_W-1:0] owner_reg[0:SLOTS-1];

  // ALLOCATION
  // The lowest free slot is found one cycle ahead. Between that cycle and the crossing end
  // slots are only released, so the slot found is still free when it is taken.
  reg [SLOT_W-1:0] alloc_reg;
  reg alloc_ok_reg;
  reg [SLOT_W-1:0] first_free;
  reg any_free;
  wire [SLOTS-1:0] free = ~(held_reg | recent_reg);
  integer s;

  always @(*) begin
    first_free = {SLOT_W{1'b0}};
    any_free   = 1'b0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (free[s]) begin
        first_free = s[SLOT_W-1:0];
        any_free   = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= {SLOT_W{1'b0}};
      alloc_ok_reg <= 1'b0;
    end else begin
      alloc_reg <= first_free;
      alloc_ok_reg <= any_free;
    end
  end

  // CLAIM MASK
  reg [SLOTS-1:0] claim_mask;
  integer w;
  integer c;

  always @(*) begin
    claim_mask = {SLOTS{1'b0}};
    for (w = 0; w < WINDOW; w = w + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (claim_valid && claim_slots[8*w+7] && claim_slots[8*w+:SLOT_W] == s[SLOT_W-1:0]) begin
          claim_mask[s] = 1'b1;
        end
      end
    end
  end

  // OLDEST RECORD'S SLOTS, TWO CYCLES AHEAD
  // The oldest record changes at a last beat or at a push into an empty queue, and its own last
  // beat comes at least 28 cycles after either. So its tag and slots are registered on the way
  // in, and the slots it still owns, the newest holder being its own tag, are registered a cycle
  // later, by window position and by slot. A claim in that cycle takes its slots over.
  reg [TAG_W-1:0] head_tag_reg;
  reg [8*WINDOW-1:0] head_slots_reg;
  reg [WINDOW-1:0] owned_position;
  reg [SLOTS-1:0] owned_mask;
  wire [SPAN-1:0] held_by_number = {{(SPAN - SLOTS) {1'b0}}, held_reg};
  reg [TAG_W*SPAN-1:0] owner_by_number;

  always @(*) begin
    owner_by_number = {TAG_W * SPAN{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      owner_by_number[TAG_W*s+:TAG_W] = owner_reg[s];
    end
  end

  always @(*) begin
    owned_mask = {SLOTS{1'b0}};
    for (w = 0; w < WINDOW; w = w + 1) begin
      owned_position[w] = head_slots_reg[8*w+7] &&
          held_by_number[head_slots_reg[8*w+:SLOT_W]] &&
          (owner_by_number[TAG_W*head_slots_reg[8*w+:SLOT_W]+:TAG_W] == head_tag_reg);
      for (c = 0; c < WINDOW; c = c + 1) begin
        if (claim_valid && claim_slots[8*c+7] &&
            claim_slots[8*c+:SLOT_W] == head_slots_reg[8*w+:SLOT_W]) begin
          owned_position[w] = 1'b0;
        end
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (owned_position[w] && head_slots_reg[8*w+:SLOT_W] == s[SLOT_W-1:0]) begin
          owned_mask[s] = 1'b1;
        end
      end
    end
  end

  reg [ SLOTS-1:0] owned_reg;
  reg [WINDOW-1:0] owned_position_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_tag_reg <= {TAG_W{1'b0}};
      head_slots_reg <= {8 * WINDOW{1'b0}};
      owned_reg <= {SLOTS{1'b0}};
      owned_position_reg <= {WINDOW{1'b0}};
    end else begin
      head_tag_reg <= release_tag;
      head_slots_reg <= release_slots;
      owned_reg <= owned_mask;
      owned_position_reg <= owned_position;
    end
  end

  reg [COUNT_W-1:0] owned_count;

  always @(*) begin
    owned_count = {COUNT_W{1'b0}};
    for (w = 0; w < WINDOW; w = w + 1) begin
      owned_count = owned_count + {{(COUNT_W - 1) {1'b0}}, owned_position_reg[w]};
    end
  end

  wire [SLOTS-1:0] release_mask = release_valid ? owned_reg : {SLOTS{1'b0}};

  // USED SLOTS
  // Counted by window position, because a claim or a release touches at most five slots. A slot
  // that is released and claimed in one cycle stays held and is counted by neither.
  reg [COUNT_W-1:0] claim_new;
  reg [COUNT_W-1:0] claim_taken;  // claimed slots that the oldest record owns
  wire [SPAN-1:0] owned_reg_by_number = {{(SPAN - SLOTS) {1'b0}}, owned_reg};

  always @(*) begin
    claim_new   = {COUNT_W{1'b0}};
    claim_taken = {COUNT_W{1'b0}};
    for (w = 0; w < WINDOW; w = w + 1) begin
      if (claim_valid && claim_slots[8*w+7] && !held_by_number[claim_slots[8*w+:SLOT_W]]) begin
        claim_new = claim_new + 1'b1;
      end
      if (claim_valid && claim_slots[8*w+7] && owned_reg_by_number[claim_slots[8*w+:SLOT_W]]) begin
        claim_taken = claim_taken + 1'b1;
      end
    end
  end

  wire [COUNT_W-1:0] release_count = release_valid ? owned_count - claim_taken : {COUNT_W{1'b0}};
  wire [SLOT_W-1:0] used_delta = {{(SLOT_W - COUNT_W) {1'b0}}, claim_new} -
      {{(SLOT_W - COUNT_W) {1'b0}}, release_count};
  reg [SLOT_W-1:0] used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {SLOT_W{1'b0}};
    end else begin
      used_reg <= used_reg + used_delta;
    end
  end

  // STATE
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_reg[0] <= {1'b1, {SLOT_W{1'b0}}};
      for (k = 1; k < RECENT; k = k + 1) begin
        map_reg[k] <= {ENTRY_W{1'b0}};
      end
      recent_reg <= {{(SLOTS - 1) {1'b0}}, 1'b1};
      held_reg   <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        owner_reg[s] <= {TAG_W{1'b0}};
      end
    end else begin
      // a claim wins over a release of the same slot
      held_reg <= (held_reg & ~release_mask) | claim_mask;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (claim_mask[s]) begin
          owner_reg[s] <= claim_tag;
        end
      end

      if (crossing_end) begin
        map_reg[0] <= {1'b1, alloc_reg};
        for (k = 1; k < RECENT; k = k + 1) begin
          map_reg[k] <= map_reg[k-1];
        end
        recent_reg <= (recent_reg & ~({{(SLOTS - 1) {1'b0}}, map_reg[RECENT-1][ENTRY_W-1]} <<
            map_reg[RECENT-1][SLOT_W-1:0])) | ({{(SLOTS - 1) {1'b0}}, 1'b1} << alloc_reg);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < RECENT; g = g + 1) begin : g_map
      assign crossing_slots[8*g+:8] = map_reg[g];
    end
  endgenerate

  assign used_slots = used_reg;
  assign alloc_ok   = alloc_ok_reg;

endmodule
