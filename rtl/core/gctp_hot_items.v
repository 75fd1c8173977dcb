// Hot-item rule: empty-bunch counts, window judgment, flags and the raised-item masks.
module gctp_hot_items #(
    parameter integer ITEMS = 1024,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Windows are at most 2^15 orbits long.
    input wire [31:0] orbit_number,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire blk_first,
    input wire blk_decided,
    input wire [6:0] blk_swap,
    input wire dec_orbit_busy,

    // HOT_CTRL SHADOW
    input wire cfg_hot_enable,
    input wire [3:0] cfg_hot_group,
    input wire [3:0] cfg_hot_window,

    // HOST TABLE ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // ITEM STREAM IN
    input wire item_valid,
    input wire [2:0] item_slot,
    input wire [ITEMS/8-1:0] item_bits,
    input wire item_blk_first,
    input wire [15:0] item_bg_bits,  // group word of the event of the beat

    // MASKS AND EVENTS
    output wire [ITEMS-1:0] hot_mask_next,
    output wire [ITEMS-1:0] hot_mask_closed,
    output wire st_lb_closed_raised,
    output wire ev_hot_item
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer WORDS = (ITEMS + 31) / 32;
  localparam integer FLAT_W = 32 * WORDS;
  localparam integer INDEX_W = 10;
  localparam integer WORD_W = 5;
  localparam integer COUNT_W = GCTP_HOT_COUNT_W;
  localparam integer ORBIT_BITS = (1 << GCTP_HOT_WINDOW_W) - 1;  // orbit-number bits of a window
  localparam [3:0] PHASE_WINDOW = 4'd1;  // active window and enable load
  localparam [3:0] PHASE_EVENT = 4'd2;  // event of this crossing known
  localparam [3:0] PHASE_ITEM_EARLY = 4'd6;
  localparam [3:0] PHASE_PLAN = GCTP_PHASES[3:0] - 4'd2;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;
  localparam [11:0] XING_BEFORE_DECISION = ORBIT[11:0] - GCTP_DECIDE_BEFORE[11:0] - 12'd1;

  // HOST ADDRESS FIELDS (WORD ADDRESS)
  localparam [7:0] REGION_THRESH = GCTP_TAB_HOT_THRESH[19:12];
  localparam [12:0] REGION_FLAG = GCTP_REG_HOT_FLAG[19:7];
  localparam [12:0] REGION_MASK = GCTP_REG_HOT_MASK[19:7];

  // HOST STATES
  localparam [1:0] HOST_IDLE = 2'd0;
  localparam [1:0] HOST_DISPATCH = 2'd1;
  localparam [1:0] HOST_THRESH_READ = 2'd2;

  // ACTIVE HOT_CTRL
  reg enable_reg;
  reg [GCTP_HOT_GROUP_W-1:0] group_reg;
  reg [GCTP_HOT_WINDOW_W-1:0] window_reg;
  wire step_window;
  wire swap_prescale;

  assign swap_prescale = blk_swap[GCTP_GRP_PRESCALE];
  assign step_window   = phase_locked && phase == PHASE_WINDOW && blk_first && swap_prescale;

  // EVENTS OF THE LAST TWO CROSSINGS
  // In local crossing c the current entry holds event c from phase 3 on and the previous entry
  // holds event c - 1 in every phase.
  reg current_valid_reg;
  reg current_orbit_reg;
  reg current_start_reg;
  reg current_judge_reg;
  reg current_first_reg;
  reg current_menu_reg;
  reg older_start_reg;
  reg previous_valid_reg;
  reg previous_orbit_reg;
  reg previous_start_reg;
  reg previous_judge_reg;
  reg previous_first_reg;
  reg previous_menu_reg;
  wire step_event;
  wire step_plan;
  wire step_last;
  wire [ORBIT_BITS-1:0] window_bits;
  wire orbit_start;
  wire window_start;

  assign step_event = phase_locked && phase == PHASE_EVENT;
  assign step_plan = phase_locked && phase == PHASE_PLAN;
  assign step_last = phase_locked && phase == PHASE_LAST;
  assign window_bits = ~({ORBIT_BITS{1'b1}} << window_reg);
  assign orbit_start = xing_valid && xing_bcid == 12'd0;
  assign window_start = orbit_start && (orbit_number[ORBIT_BITS-1:0] & window_bits) == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      window_reg <= {GCTP_HOT_WINDOW_W{1'b0}};
      current_valid_reg <= 1'b0;
      current_orbit_reg <= 1'b0;
      current_start_reg <= 1'b0;
      current_judge_reg <= 1'b0;
      current_first_reg <= 1'b0;
      current_menu_reg <= 1'b0;
      older_start_reg <= 1'b0;
      previous_valid_reg <= 1'b0;
      previous_orbit_reg <= 1'b0;
      previous_start_reg <= 1'b0;
      previous_judge_reg <= 1'b0;
      previous_first_reg <= 1'b0;
      previous_menu_reg <= 1'b0;
    end else begin
      if (step_window) begin
        enable_reg <= cfg_hot_enable;
        window_reg <= cfg_hot_window;
      end
      // A window start within two crossings of the last one comes from a re-lock, so its window
      // is dropped. It is not judged, which keeps the candidates of the window before it until
      // their transfer.
      if (step_event) begin
        current_valid_reg <= xing_valid;
        current_orbit_reg <= orbit_start;
        current_start_reg <= window_start;
        current_judge_reg <= window_start && !current_start_reg && !older_start_reg;
        current_first_reg <= blk_first;
        current_menu_reg  <= blk_first && |(blk_swap & GCTP_MENU_GROUPS);
        older_start_reg   <= current_start_reg;
      end
      if (step_last) begin
        previous_valid_reg <= current_valid_reg;
        previous_orbit_reg <= current_orbit_reg;
        previous_start_reg <= current_start_reg;
        previous_judge_reg <= current_judge_reg;
        previous_first_reg <= current_first_reg;
        previous_menu_reg  <= current_menu_reg;
      end
    end
  end

  // INPUT STAGE
  // Slot 0 of event n comes between phase 6 of crossing n and phase 5 of crossing n + 1, and the
  // event is kept for the later slots.
  wire beat_first;
  wire beat_swap;
  wire beat_early;
  wire beat_valid;
  wire beat_start;
  wire beat_judge;
  wire [GCTP_HOT_GROUP_W-1:0] beat_group;
  wire beat_in_group;
  reg hold_valid_reg;
  reg hold_start_reg;
  reg hold_judge_reg;
  reg in_valid_reg;
  reg [2:0] in_slot_reg;
  reg [LANES-1:0] in_source_reg;
  reg in_start_reg;
  reg in_judge_reg;

  assign beat_first = item_valid && item_slot == 3'd0;
  assign beat_swap = beat_first && item_blk_first && swap_prescale;
  assign beat_early = phase >= PHASE_ITEM_EARLY;
  assign beat_valid = !beat_first ? hold_valid_reg :
      beat_early ? current_valid_reg : previous_valid_reg;
  assign beat_start = !beat_first ? hold_start_reg :
      beat_early ? current_start_reg : previous_start_reg;
  assign beat_judge = !beat_first ? hold_judge_reg :
      beat_early ? current_judge_reg : previous_judge_reg;
  assign beat_group = beat_swap ? cfg_hot_group : group_reg;
  assign beat_in_group = item_bg_bits[beat_group];

  always @(posedge clk) begin
    if (!rst_n) begin
      group_reg <= {GCTP_HOT_GROUP_W{1'b0}};
      hold_valid_reg <= 1'b0;
      hold_start_reg <= 1'b0;
      hold_judge_reg <= 1'b0;
      in_valid_reg <= 1'b0;
      in_slot_reg <= 3'd0;
      in_source_reg <= {LANES{1'b0}};
      in_start_reg <= 1'b0;
      in_judge_reg <= 1'b0;
    end else begin
      if (beat_swap) begin
        group_reg <= cfg_hot_group;
      end
      if (beat_first) begin
        hold_valid_reg <= beat_valid;
        hold_start_reg <= beat_start;
        hold_judge_reg <= beat_judge;
      end
      in_valid_reg  <= item_valid && beat_valid;
      in_slot_reg   <= item_slot;
      in_source_reg <= item_bits & {LANES{beat_in_group}};
      in_start_reg  <= beat_start;
      in_judge_reg  <= beat_judge;
    end
  end

  // WINDOW PLAN
  // Event c - 1 and the orbit-error busy of event c - 2 decide, in phase 8 of local crossing c,
  // what the edge at the end of the crossing does. A commit, a menu clear and the mask switch of
  // event c - 1 so land in phase 0 of crossing c + 1.
  reg  window_ok_reg;  // the window in progress can still commit
  reg  pending_ok_reg;  // the judged window waiting for its following orbit
  reg  transfer_due_reg;
  reg  plan_commit_reg;
  reg  plan_menu_reg;
  reg  plan_switch_reg;
  reg  plan_transfer_reg;
  wire window_ok_now;
  wire pending_ok_now;

  assign window_ok_now  = window_ok_reg && !dec_orbit_busy;
  assign pending_ok_now = pending_ok_reg && !dec_orbit_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_ok_reg <= 1'b0;
      pending_ok_reg <= 1'b0;
      transfer_due_reg <= 1'b0;
      plan_commit_reg <= 1'b0;
      plan_menu_reg <= 1'b0;
      plan_switch_reg <= 1'b0;
      plan_transfer_reg <= 1'b0;
    end else if (step_plan) begin
      plan_commit_reg <= previous_orbit_reg && pending_ok_now && !previous_menu_reg;
      plan_menu_reg <= previous_menu_reg;
      plan_switch_reg <= previous_first_reg;
      plan_transfer_reg <= transfer_due_reg;
      transfer_due_reg <= previous_judge_reg;
      if (previous_start_reg) begin
        window_ok_reg  <= 1'b1;
        pending_ok_reg <= window_ok_now && previous_judge_reg && !previous_menu_reg;
      end else if (previous_valid_reg) begin
        window_ok_reg  <= window_ok_now && !previous_menu_reg;
        pending_ok_reg <= pending_ok_now && !previous_orbit_reg;
      end
    end else if (step_last) begin
      plan_commit_reg   <= 1'b0;
      plan_menu_reg     <= 1'b0;
      plan_switch_reg   <= 1'b0;
      plan_transfer_reg <= 1'b0;
    end
  end

  // HOST REQUEST
  reg [1:0] host_state_reg;
  reg host_write_reg;
  reg [17:0] host_addr_reg;
  reg [31:0] host_wdata_reg;
  reg host_ack_reg;
  reg host_err_reg;
  reg [31:0] host_rdata_reg;

  always @(posedge clk) begin
    if (host_state_reg == HOST_IDLE) begin
      host_write_reg <= host_write;
      host_addr_reg  <= host_addr;
      host_wdata_reg <= host_wdata;
    end
  end

  // LANES
  wire apply_commit;
  wire apply_menu;
  wire apply_switch;
  wire apply_transfer;
  wire [2:0] read_slot;
  wire [LANES*COUNT_W-1:0] lane_threshold;
  wire [ITEMS-1:0] candidate_flat;
  reg [2:0] host_slot;
  reg [LANE_W-1:0] host_lane;
  reg write_threshold;

  // The plan registers are high in phase 9 only.
  assign apply_commit = plan_commit_reg;
  assign apply_menu = plan_menu_reg;
  assign apply_switch = plan_switch_reg;
  assign apply_transfer = plan_transfer_reg;
  assign read_slot = in_valid_reg ? in_slot_reg : host_slot;

  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [GCTP_SLOTS-1:0] lane_candidates;

      gctp_hot_items_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .update_valid(in_valid_reg),
          .update_slot(in_slot_reg),
          .update_source(in_source_reg[lane]),
          .update_start(in_start_reg),
          .update_judge(in_judge_reg),
          .transfer(apply_transfer),
          .candidates(lane_candidates),
          .read_slot(read_slot),
          .read_threshold(lane_threshold[COUNT_W*lane+:COUNT_W]),
          .write_threshold(write_threshold && host_lane == lane),
          .write_slot(host_slot),
          .write_data(host_wdata_reg[COUNT_W-1:0])
      );

      for (slot = 0; slot < GCTP_SLOTS; slot = slot + 1) begin : g_slot
        assign candidate_flat[slot*LANES+lane] = lane_candidates[slot];
      end
    end
  endgenerate

  // FLAGS
  reg [ITEMS-1:0] flags_reg;
  reg hot_event_reg;
  reg clear_apply_reg;
  reg [WORD_W-1:0] clear_word_reg;
  reg [31:0] clear_bits_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits past the last item are padding of the last word.
  wire [FLAT_W-1:0] clear_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ITEMS-1:0] commit_flat;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_clear
      assign clear_flat[32*word+:32] = clear_bits_reg & {32{clear_apply_reg && clear_word_reg == word}};
    end
  endgenerate

  assign commit_flat = candidate_flat & {ITEMS{apply_commit}};

  // The commit wins over a clear in the same cycle, and a menu clear over both.
  always @(posedge clk) begin
    if (!rst_n) begin
      flags_reg <= {ITEMS{1'b0}};
      hot_event_reg <= 1'b0;
    end else begin
      flags_reg <= apply_menu ? {ITEMS{1'b0}} : (flags_reg & ~clear_flat[ITEMS-1:0]) | commit_flat;
      hot_event_reg <= |(commit_flat & ~flags_reg);
    end
  end

  // MASKS
  reg decided_reg;
  reg [ITEMS-1:0] mask_next_reg;
  reg [ITEMS-1:0] mask_current_reg;
  reg [ITEMS-1:0] mask_closed_reg;
  reg next_raised_reg;
  reg current_raised_reg;
  wire decide_seen;

  // The decision falls in phase 0 and blk_decided rises in phase 1. No clear lands in those two
  // cycles (see the host access), so the flags of phase 1 are those the decision saw.
  assign decide_seen = blk_decided && !decided_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decided_reg <= 1'b0;
      mask_next_reg <= {ITEMS{1'b0}};
      mask_current_reg <= {ITEMS{1'b0}};
      mask_closed_reg <= {ITEMS{1'b0}};
      next_raised_reg <= 1'b0;
      current_raised_reg <= 1'b0;
    end else begin
      decided_reg <= blk_decided;
      next_raised_reg <= |mask_next_reg;
      if (decide_seen) begin
        mask_next_reg <= (|(blk_swap & GCTP_MENU_GROUPS)) ? {ITEMS{1'b0}} :
            flags_reg & {ITEMS{enable_reg}};
      end
      if (apply_switch) begin
        mask_current_reg <= mask_next_reg;
        mask_closed_reg <= mask_current_reg;
        current_raised_reg <= next_raised_reg;
      end
    end
  end

  // HOST ACCESS
  reg host_bad;
  reg host_thresh;
  reg host_flag;
  // Bits above the lane field are zero for every item the build has.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INDEX_W-1:0] host_lane_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] item_index;
  wire [WORD_W-1:0] word_index;
  wire [FLAT_W-1:0] flags_flat;
  wire [FLAT_W-1:0] mask_flat;
  reg [31:0] word_read;
  integer word_pick;
  wire read_hold;
  wire clear_hold;
  integer slot_index;

  assign item_index = host_addr_reg[INDEX_W-1:0];
  assign word_index = host_addr_reg[WORD_W-1:0];
  assign flags_flat = {{(FLAT_W - ITEMS) {1'b0}}, flags_reg};
  assign mask_flat  = {{(FLAT_W - ITEMS) {1'b0}}, mask_current_reg};

  // Words are picked by compare, so an index past the last word selects nothing.
  always @(*) begin
    word_read = 32'd0;
    for (word_pick = 0; word_pick < WORDS; word_pick = word_pick + 1) begin
      if ({27'd0, word_index} == word_pick) begin
        word_read = host_flag ? flags_flat[32*word_pick+:32] : mask_flat[32*word_pick+:32];
      end
    end
  end

  // Flags and masks change only on the edge into phase 0, so a read answered outside phase 0
  // returns the value of its answer cycle. A clear is kept off phase 9 of crossing ORBIT - 4 and
  // phase 0 of the decision crossing, the cycles that the latched mask would see it in.
  assign read_hold  = phase_locked && phase == PHASE_LAST;
  assign clear_hold = phase_locked && xing_bcid == XING_BEFORE_DECISION && phase >= PHASE_PLAN;

  // Item i sits in slot i div L and lane i mod L, found without a divider by comparing against
  // the slot bases.
  always @(*) begin
    host_slot = 3'd0;
    host_lane_wide = item_index;
    for (slot_index = 1; slot_index < GCTP_SLOTS; slot_index = slot_index + 1) begin
      if ({22'd0, item_index} >= slot_index * LANES) begin
        host_slot = slot_index[2:0];
        host_lane_wide = item_index - slot_index[INDEX_W-1:0] * LANES[INDEX_W-1:0];
      end
    end
    host_lane   = host_lane_wide[LANE_W-1:0];
    host_thresh = host_addr_reg[17:10] == REGION_THRESH;
    host_flag   = host_addr_reg[17:5] == REGION_FLAG;
    if (host_thresh) begin
      host_bad = {22'd0, item_index} >= ITEMS;
    end else if (host_flag) begin
      host_bad = {27'd0, word_index} >= WORDS;
    end else if (host_addr_reg[17:5] == REGION_MASK) begin
      host_bad = host_write_reg || {27'd0, word_index} >= WORDS;
    end else begin
      host_bad = 1'b1;
    end
    write_threshold = host_state_reg == HOST_DISPATCH && !host_bad && host_thresh && host_write_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg <= HOST_IDLE;
      host_ack_reg <= 1'b0;
      host_err_reg <= 1'b0;
      host_rdata_reg <= 32'd0;
      clear_apply_reg <= 1'b0;
      clear_word_reg <= {WORD_W{1'b0}};
      clear_bits_reg <= 32'd0;
    end else begin
      host_ack_reg <= 1'b0;
      host_err_reg <= 1'b0;
      host_rdata_reg <= 32'd0;
      clear_apply_reg <= 1'b0;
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
          end else if (host_thresh) begin
            if (host_write_reg) begin
              host_state_reg <= HOST_IDLE;
              host_ack_reg   <= 1'b1;
            end else begin
              host_state_reg <= HOST_THRESH_READ;
            end
          end else if (host_write_reg) begin
            if (!clear_hold) begin
              host_state_reg  <= HOST_IDLE;
              host_ack_reg    <= 1'b1;
              clear_apply_reg <= 1'b1;
              clear_word_reg  <= word_index;
              clear_bits_reg  <= host_wdata_reg;
            end
          end else if (!read_hold) begin
            host_state_reg <= HOST_IDLE;
            host_ack_reg   <= 1'b1;
            host_rdata_reg <= word_read;
          end
        end
        HOST_THRESH_READ: begin
          if (!in_valid_reg) begin
            host_state_reg <= HOST_IDLE;
            host_ack_reg <= 1'b1;
            host_rdata_reg <= {{(32 - COUNT_W) {1'b0}}, lane_threshold[COUNT_W*host_lane+:COUNT_W]};
          end
        end
        default: begin
          host_state_reg <= HOST_IDLE;
        end
      endcase
    end
  end

  // OUTPUTS
  assign hot_mask_next = mask_next_reg;
  assign hot_mask_closed = mask_closed_reg;
  assign st_lb_closed_raised = current_raised_reg;
  assign ev_hot_item = hot_event_reg;
  assign host_ack = host_ack_reg;
  assign host_err = host_err_reg;
  assign host_rdata = host_rdata_reg;

endmodule
