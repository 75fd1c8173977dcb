// Bunch-group maps, item bunch-group masks and TBP.
module gctp_bunch_group #(
    parameter integer ITEMS = 1024,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid_next2,
    input wire blk_decided,
    input wire [6:0] blk_swap,

    // HOST TABLE ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tables hold 16 bits a word.
    input wire [31:0] host_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // ITEM STREAM IN
    input wire item_valid,
    input wire [2:0] item_slot,
    input wire [ITEMS/8-1:0] item_bits,
    input wire item_blk_first,

    // TBP STREAM OUT
    output wire tbp_valid,
    output wire [2:0] tbp_slot,
    output wire [ITEMS/8-1:0] tbp_bits,
    output wire tbp_blk_first,

    // GROUP BITS OF EVENT c+1 IN LOCAL CROSSING c
    output wire [15:0] bg_bits_next,

    // GROUP BITS OF THE EVENT OF THE ITEM BEAT
    output wire [15:0] item_bg_bits
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer MAP_DEPTH = 2 * ORBIT;
  localparam integer MAP_ADDR_W = $clog2(MAP_DEPTH);
  localparam integer MASK_ENTRIES = 2 * GCTP_SLOTS;
  localparam integer GROUP_W = GCTP_BGROUPS;
  localparam integer ROW_W = GROUP_W * LANES;
  localparam [13:0] ORBIT_LEN = ORBIT[13:0];
  localparam [10:0] ITEM_COUNT = ITEMS[10:0];
  localparam [3:0] PHASE_READ = 4'd1;
  localparam [3:0] PHASE_HOST = 4'd5;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;
  localparam [3:0] PHASE_ITEM_EARLY = 4'd6;

  // HOST ADDRESS REGIONS (word addresses)
  localparam [17:0] MAP_BASE = GCTP_TAB_BUNCH_GROUP[19:2];
  localparam [17:0] MASK_BASE = GCTP_TAB_ITEM_BGMASK[19:2];

  // SCHEDULE STROBES
  wire step_read = phase_locked && (phase == PHASE_READ);
  wire step_last = phase_locked && (phase == PHASE_LAST);
  wire host_phase = !phase_locked || (phase == PHASE_HOST);

  // HOST DECODE
  wire [13:0] map_index = host_addr[13:0];
  wire [9:0] mask_index = host_addr[9:0];
  wire map_hit = (host_addr[17:14] == MAP_BASE[17:14]) && (map_index < ORBIT_LEN);
  wire mask_hit = (host_addr[17:10] == MASK_BASE[17:10]) && ({1'b0, mask_index} < ITEM_COUNT);

  reg host_ack_reg;
  reg host_err_reg;
  reg [31:0] host_rdata_reg;
  reg host_pending_reg;

  wire host_go = host_valid && !host_ack_reg && !host_pending_reg;
  wire host_map_go = host_go && map_hit && host_phase;
  wire host_now_go = host_go && !map_hit;

  // MAP BANKS
  // The map word of event n is read in phase 1 of crossing n - 2, once a lock or re-lock in phase 0
  // has renumbered the prediction. The read of the first event of a block that swaps the maps
  // uses the new bank, and the bank bit flips with it.
  reg map_bank_reg;

  wire map_flip = blk_decided && (xing_bcid_next2 == 12'd0) && blk_swap[GCTP_GRP_BUNCH_GROUP];
  wire trigger_bank = map_bank_reg ^ map_flip;
  wire trigger_read = step_read && xing_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_bank_reg <= 1'b0;
    end else if (step_read && map_flip) begin
      map_bank_reg <= !map_bank_reg;
    end
  end

  // MAP RAM
  wire [13:0] trigger_addr = {2'd0, xing_bcid_next2} + (trigger_bank ? ORBIT_LEN : 14'd0);
  wire [13:0] host_map_addr = map_index + (map_bank_reg ? 14'd0 : ORBIT_LEN);
  /* verilator lint_off UNUSEDSIGNAL */
  // Upper address bits are zero for a short orbit.
  wire [13:0] map_addr = host_map_go ? host_map_addr : trigger_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_W-1:0] map_rdata;

  gctp_ram_sp #(
      .DEPTH (MAP_DEPTH),
      .WIDTH (GROUP_W),
      .ADDR_W(MAP_ADDR_W)
  ) u_map (
      .clk  (clk),
      .en   (trigger_read || host_map_go),
      .we   (host_map_go && host_write),
      .addr (map_addr[MAP_ADDR_W-1:0]),
      .wdata(host_wdata[GROUP_W-1:0]),
      .rdata(map_rdata)
  );

  // GROUP WORD PIPELINE
  // A crossing read before the crossing lock gives no groups.
  reg read_pending_reg;
  reg read_locked_reg;
  reg [GROUP_W-1:0] bg_read_reg;
  reg [GROUP_W-1:0] bg_next_reg;
  reg [GROUP_W-1:0] bg_current_reg;
  reg [GROUP_W-1:0] bg_previous_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      read_locked_reg <= 1'b0;
      bg_read_reg <= {GROUP_W{1'b0}};
      bg_next_reg <= {GROUP_W{1'b0}};
      bg_current_reg <= {GROUP_W{1'b0}};
      bg_previous_reg <= {GROUP_W{1'b0}};
    end else begin
      read_pending_reg <= step_read;
      read_locked_reg  <= trigger_read;
      if (read_pending_reg) begin
        bg_read_reg <= read_locked_reg ? map_rdata : {GROUP_W{1'b0}};
      end
      if (step_last) begin
        bg_next_reg <= bg_read_reg;
        bg_current_reg <= bg_next_reg;
        bg_previous_reg <= bg_current_reg;
      end
    end
  end

  // MASK TABLE, {bank, slot}
  reg item_bank_reg;
  wire [ROW_W*MASK_ENTRIES-1:0] mask_rows;

  // Item index to slot and lane without a divider
  reg [2:0] host_slot;
  integer host_lane_base;
  integer k;

  always @(*) begin
    host_slot = 3'd0;
    host_lane_base = 0;
    for (k = 1; k < GCTP_SLOTS; k = k + 1) begin
      if ({22'd0, mask_index} >= k * LANES) begin
        host_slot = k[2:0];
        host_lane_base = k * LANES;
      end
    end
  end

  wire [31:0] host_lane = {22'd0, mask_index} - host_lane_base;
  wire [3:0] host_entry = {!item_bank_reg, host_slot};
  wire [ROW_W-1:0] host_row = mask_rows[ROW_W*host_entry+:ROW_W];
  wire mask_write = host_now_go && mask_hit && host_write;

  // Lanes are picked by compare, so an index past the last lane selects nothing.
  reg [GROUP_W-1:0] host_mask;
  integer m;

  always @(*) begin
    host_mask = {GROUP_W{1'b0}};
    for (m = 0; m < LANES; m = m + 1) begin
      if (host_lane == m) begin
        host_mask = host_row[GROUP_W*m+:GROUP_W];
      end
    end
  end

  // Each row is a register of its own, so the table stays flops.
  genvar e;
  generate
    for (e = 0; e < MASK_ENTRIES; e = e + 1) begin : g_row
      localparam [3:0] ROW = e;
      reg [ROW_W-1:0] row_reg;
      wire row_write = mask_write && (host_entry == ROW);
      integer w;

      always @(posedge clk) begin
        for (w = 0; w < LANES; w = w + 1) begin
          if (row_write && (host_lane == w)) begin
            row_reg[GROUP_W*w+:GROUP_W] <= host_wdata[GROUP_W-1:0];
          end
        end
      end

      assign mask_rows[ROW_W*e+:ROW_W] = row_reg;
    end
  endgenerate

  // HOST RESPONSE
  always @(posedge clk) begin
    if (!rst_n) begin
      host_pending_reg <= 1'b0;
      host_ack_reg <= 1'b0;
      host_err_reg <= 1'b0;
      host_rdata_reg <= 32'd0;
    end else begin
      host_pending_reg <= host_map_go;
      host_ack_reg <= host_pending_reg || host_now_go;
      if (host_pending_reg) begin
        host_err_reg   <= 1'b0;
        host_rdata_reg <= host_write ? 32'd0 : {{(32 - GROUP_W) {1'b0}}, map_rdata};
      end else if (host_now_go) begin
        host_err_reg   <= !mask_hit;
        host_rdata_reg <= (mask_hit && !host_write) ? {{(32 - GROUP_W) {1'b0}}, host_mask} : 32'd0;
      end
    end
  end

  // TBP STAGE
  // Slot 0 of event n comes between phase 6 of crossing n and phase 5 of crossing n + 1, and the group
  // word is kept for the later slots.
  wire item_flip = item_valid && (item_slot == 3'd0) && item_blk_first && blk_swap[GCTP_GRP_ITEM];
  wire [3:0] item_entry = {item_bank_reg ^ item_flip, item_slot};
  wire [ROW_W-1:0] item_row = mask_rows[ROW_W*item_entry+:ROW_W];
  wire [GROUP_W-1:0] bg_start = (phase >= PHASE_ITEM_EARLY) ? bg_current_reg : bg_previous_reg;
  reg [GROUP_W-1:0] bg_hold_reg;
  wire [GROUP_W-1:0] bg_event = (item_slot == 3'd0) ? bg_start : bg_hold_reg;

  reg [LANES-1:0] tbp_next;
  integer l;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      tbp_next[l] = item_bits[l] && |(item_row[GROUP_W*l+:GROUP_W] & bg_event);
    end
  end

  reg tbp_valid_reg;
  reg [2:0] tbp_slot_reg;
  reg [LANES-1:0] tbp_bits_reg;
  reg tbp_blk_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_bank_reg <= 1'b0;
      bg_hold_reg <= {GROUP_W{1'b0}};
      tbp_valid_reg <= 1'b0;
      tbp_slot_reg <= 3'd0;
      tbp_bits_reg <= {LANES{1'b0}};
      tbp_blk_first_reg <= 1'b0;
    end else begin
      tbp_valid_reg <= item_valid;
      if (item_flip) begin
        item_bank_reg <= !item_bank_reg;
      end
      if (item_valid && (item_slot == 3'd0)) begin
        bg_hold_reg <= bg_start;
      end
      if (item_valid) begin
        tbp_slot_reg <= item_slot;
        tbp_bits_reg <= tbp_next;
        tbp_blk_first_reg <= item_blk_first;
      end
    end
  end

  assign tbp_valid = tbp_valid_reg;
  assign tbp_slot = tbp_slot_reg;
  assign tbp_bits = tbp_bits_reg;
  assign tbp_blk_first = tbp_blk_first_reg;
  assign bg_bits_next = bg_next_reg;
  assign item_bg_bits = bg_event;
  assign host_ack = host_ack_reg;
  assign host_err = host_err_reg;
  assign host_rdata = host_rdata_reg;

endmodule
