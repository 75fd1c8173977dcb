// Flag, mask and host rules of the hot-item unit.
module gctp_hot_items_chk #(
    parameter integer ITEMS = 1024,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid,
    input wire blk_first,
    input wire blk_decided,
    input wire [6:0] blk_swap,
    input wire dec_orbit_busy,
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire host_ack,
    input wire host_err,
    input wire [31:0] host_rdata,
    input wire [ITEMS-1:0] hot_mask_next,
    input wire [ITEMS-1:0] hot_mask_closed,
    input wire st_lb_closed_raised,
    input wire ev_hot_item,
    input wire [ITEMS-1:0] flags_reg,
    input wire [ITEMS-1:0] mask_current_reg,
    input wire [ITEMS-1:0] candidate_flat,
    input wire [ITEMS-1:0] clear_flat,
    input wire enable_reg,
    input wire window_ok_reg,
    input wire pending_ok_reg,
    input wire apply_commit,
    input wire apply_menu,
    input wire apply_switch,
    input wire apply_transfer,
    input wire clear_apply_reg
);

  localparam [6:0] MENU_GROUPS = 7'b0111110;
  localparam [11:0] XING_DECISION = ORBIT[11:0] - 12'd3;
  localparam [7:0] REGION_THRESH = 8'h37;
  localparam integer SWITCH_BACK = 11;  // phase 9 of crossing c0 seen from phase 0 of c0 + 2
  localparam [2:0] READ_ANSWER_MAX = 3'd3;  // host_valid to host_ack, HOT_FLAG and HOT_MASK
  localparam [2:0] WRITE_ANSWER_MAX = 3'd4;

  // Cycles since the end of the last reset, saturating, so no rule looks back into reset. The
  // initial value waits for the first reset.
  reg [3:0] age_reg = 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= 4'd1;
    end else if (age_reg != 4'd0 && age_reg != 4'hF) begin
      age_reg <= age_reg + 4'd1;
    end
  end

  wire live = rst_n && age_reg != 4'd0;
  wire settled = rst_n && age_reg >= 4'd4;
  wire aged = rst_n && age_reg == 4'hF;
  wire menu = |(blk_swap & MENU_GROUPS);

  // VALUES OF THE CYCLE BEFORE
  // Kept in registers of their own, so every rule compares with the value sampled at the last edge.
  reg locked_before_reg;
  reg decided_before_reg;
  reg load_before_reg;
  reg menu_before_reg;
  reg enable_before_reg;
  reg commit_before_reg;
  reg clear_menu_before_reg;
  reg clear_host_before_reg;
  reg switch_before_reg;
  reg raised_before_reg;
  reg [ITEMS-1:0] flags_before_reg;
  reg [ITEMS-1:0] flags_older_reg;
  reg [ITEMS-1:0] candidates_before_reg;
  reg [ITEMS-1:0] next_before_reg;
  reg [ITEMS-1:0] current_before_reg;
  reg [ITEMS-1:0] closed_before_reg;
  reg [SWITCH_BACK-1:0] first_history_reg;
  wire decided_rose = blk_decided && !decided_before_reg;

  always @(posedge clk) begin
    locked_before_reg <= phase_locked;
    decided_before_reg <= rst_n && blk_decided;
    load_before_reg <= decided_rose;
    menu_before_reg <= menu;
    enable_before_reg <= enable_reg;
    commit_before_reg <= apply_commit;
    clear_menu_before_reg <= apply_menu;
    clear_host_before_reg <= clear_apply_reg;
    switch_before_reg <= apply_switch;
    raised_before_reg <= st_lb_closed_raised;
    flags_before_reg <= flags_reg;
    flags_older_reg <= flags_before_reg;
    candidates_before_reg <= candidate_flat;
    next_before_reg <= hot_mask_next;
    current_before_reg <= mask_current_reg;
    closed_before_reg <= hot_mask_closed;
    first_history_reg <= {first_history_reg[SWITCH_BACK-2:0], blk_first};
  end

  wire [ITEMS-1:0] flags_risen = flags_reg & ~flags_before_reg;
  wire [ITEMS-1:0] flags_fallen = flags_before_reg & ~flags_reg;

  // KNOWN OUTPUTS
  a_outputs_known :
  assert property (@(posedge clk) live && age_reg >= 4'd2 |-> !$isunknown(
      {hot_mask_next, hot_mask_closed, st_lb_closed_raised, ev_hot_item, host_ack, host_err}
  ));

  // HOST BUS
  a_ack_valid :
  assert property (@(posedge clk) disable iff (!live) host_ack |-> host_valid);

  a_ack_single :
  assert property (@(posedge clk) disable iff (!live) host_ack |=> !host_ack);

  a_error_data :
  assert property (@(posedge clk) disable iff (!live) host_ack && host_err |-> host_rdata == 32'd0);

  // An access outside the threshold table is answered two cycles after host_valid rises, a read
  // one cycle later when it would be answered in phase 0, and a HOT_FLAG write up to two cycles
  // later when it would land next to the decision.
  reg [2:0] wait_reg;  // cycles of host_valid before this one
  wire register_access = host_valid && host_addr[17:10] != REGION_THRESH;
  wire [2:0] answer_max = host_write ? WRITE_ANSWER_MAX : READ_ANSWER_MAX;

  always @(posedge clk) begin
    if (!rst_n || !host_valid || host_ack) begin
      wait_reg <= 3'd0;
    end else if (wait_reg != 3'd7) begin
      wait_reg <= wait_reg + 3'd1;
    end
  end

  a_register_answer_bound :
  assert property (@(posedge clk) disable iff (!live)
                   register_access && wait_reg >= answer_max |-> host_ack);

  // A flag or mask read is never answered in phase 0, where hardware changes them. Before the
  // phase lock nothing changes them.
  a_read_phase :
  assert property (@(posedge clk) disable iff (!live)
                   host_ack && !host_write && !host_err && host_addr[17:10] != REGION_THRESH &&
                   locked_before_reg |-> phase != 4'd0);

  // NEXT MASK
  // It changes only at the load after a decision, and then holds the flags that the decision saw,
  // ANDed with the enable, or nothing for a new menu.
  a_next_at_decision :
  assert property (@(posedge clk) disable iff (!settled)
                   hot_mask_next != next_before_reg |-> load_before_reg);

  a_next_flags :
  assert property (@(posedge clk) disable iff (!settled)
                   load_before_reg && !menu_before_reg |->
                   hot_mask_next == (flags_before_reg & {ITEMS{enable_before_reg}}));

  a_next_menu :
  assert property (@(posedge clk) disable iff (!settled)
                   load_before_reg && menu_before_reg |-> hot_mask_next == '0);

  // The decision in phase 0 sees the flags of phase 9, and the load in phase 1 must see the same.
  a_flags_held_at_decision :
  assert property (@(posedge clk) disable iff (!settled)
                   decided_rose |-> flags_reg == flags_older_reg);

  a_decision_phase :
  assert property (@(posedge clk) disable iff (!settled)
                   decided_rose |-> phase == 4'd1 && xing_bcid == XING_DECISION);

  // FLAGS
  a_plan_phase :
  assert property (@(posedge clk) disable iff (!live)
                   apply_commit || apply_menu || apply_switch || apply_transfer |->
                   phase_locked && phase == 4'd9);

  a_commit_not_menu :
  assert property (@(posedge clk) disable iff (!live) !(apply_commit && apply_menu));

  a_flags_rise :
  assert property (@(posedge clk) disable iff (!settled) flags_risen != '0 |-> commit_before_reg);

  a_flags_fall :
  assert property (@(posedge clk) disable iff (!settled)
                   flags_fallen != '0 |-> clear_menu_before_reg || clear_host_before_reg);

  // The commit wins over a clear of the same cycle.
  a_commit_wins :
  assert property (@(posedge clk) disable iff (!settled)
                   commit_before_reg |-> (flags_reg & candidates_before_reg) == candidates_before_reg);

  a_menu_clears :
  assert property (@(posedge clk) disable iff (!settled) clear_menu_before_reg |-> flags_reg == '0);

  a_event_new_flag :
  assert property (@(posedge clk) disable iff (!settled) ev_hot_item == (flags_risen != '0));

  // CURRENT AND CLOSED MASKS
  // Both change only at the edge into phase 0 of crossing c0 + 2.
  a_masks_at_switch :
  assert property (@(posedge clk) disable iff (!aged)
                   mask_current_reg != current_before_reg || hot_mask_closed != closed_before_reg ||
                   st_lb_closed_raised != raised_before_reg |->
                   switch_before_reg && phase == 4'd0 && first_history_reg[SWITCH_BACK-1] &&
                   !first_history_reg[0]);

  a_raised_is_or :
  assert property (@(posedge clk) disable iff (!settled)
                   st_lb_closed_raised == (mask_current_reg != '0));

  // COVER POINTS
  // Errors of the event of a crossing, classified from the schedule: a crossing renumbered to 0
  // in phase 1 is a re-lock, a busy that starts at any other number is an early pulse, and a
  // busy at an orbit start that is not a re-lock is a missing pulse.
  localparam [1:0] ERROR_NONE = 2'd0;
  localparam [1:0] ERROR_EARLY = 2'd1;
  localparam [1:0] ERROR_MISSING = 2'd2;
  localparam [1:0] ERROR_RELOCK = 2'd3;

  reg [11:0] number_phase0_reg;
  reg valid_phase0_reg;
  reg [2:0] relock_history_reg;  // events c, c-1, c-2
  reg [2:0] zero_history_reg;
  reg busy_before_reg;
  wire [1:0] error_kind;

  always @(posedge clk) begin
    if (!rst_n) begin
      number_phase0_reg <= 12'd0;
      valid_phase0_reg <= 1'b0;
      relock_history_reg <= 3'd0;
      zero_history_reg <= 3'd0;
      busy_before_reg <= 1'b0;
    end else if (phase_locked) begin
      if (phase == 4'd0) begin
        number_phase0_reg  <= xing_bcid;
        valid_phase0_reg   <= xing_valid;
        relock_history_reg <= {relock_history_reg[1:0], 1'b0};
        zero_history_reg   <= {zero_history_reg[1:0], 1'b0};
      end
      if (phase == 4'd1) begin
        relock_history_reg[0] <= xing_valid && valid_phase0_reg && number_phase0_reg != 12'd0 &&
            xing_bcid == 12'd0;
        zero_history_reg[0] <= xing_valid && xing_bcid == 12'd0;
      end
      if (phase == 4'd9) begin
        busy_before_reg <= dec_orbit_busy;
      end
    end
  end

  assign error_kind = !dec_orbit_busy ? ERROR_NONE : relock_history_reg[2] ? ERROR_RELOCK :
      zero_history_reg[2] ? ERROR_MISSING : !busy_before_reg ? ERROR_EARLY : ERROR_NONE;

  wire plan_now = phase_locked && phase == 4'd8;
  wire window_alive = window_ok_reg || pending_ok_reg;

  c_trip :
  cover property (@(posedge clk) disable iff (!live)
                  apply_commit && (candidate_flat & ~flags_reg) != '0);

  c_drop_early :
  cover property (@(posedge clk) disable iff (!live)
                  plan_now && window_alive && error_kind == ERROR_EARLY);

  c_drop_missing :
  cover property (@(posedge clk) disable iff (!live)
                  plan_now && window_alive && error_kind == ERROR_MISSING);

  c_drop_relock :
  cover property (@(posedge clk) disable iff (!live)
                  plan_now && window_alive && error_kind == ERROR_RELOCK);

  c_menu_clear_flags :
  cover property (@(posedge clk) disable iff (!live) apply_menu && flags_reg != '0);

  // A window whose following orbit is one event long commits in the cycle of its transfer.
  c_commit_at_transfer :
  cover property (@(posedge clk) disable iff (!live)
                  apply_commit && apply_transfer && (candidate_flat & ~flags_reg) != '0);

  c_read_answer_at_bound :
  cover property (@(posedge clk) disable iff (!live)
                  register_access && !host_write && host_ack && wait_reg == READ_ANSWER_MAX);

  c_write_answer_at_bound :
  cover property (@(posedge clk) disable iff (!live)
                  register_access && host_write && host_ack && wait_reg == WRITE_ANSWER_MAX);

  c_commit_meets_clear :
  cover property (@(posedge clk) disable iff (!live)
                  apply_commit && clear_apply_reg && (candidate_flat & clear_flat) != '0);

endmodule

bind gctp_hot_items gctp_hot_items_chk #(
    .ITEMS(ITEMS),
    .ORBIT(ORBIT)
) u_gctp_hot_items_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .xing_valid(xing_valid),
    .xing_bcid(xing_bcid),
    .blk_first(blk_first),
    .blk_decided(blk_decided),
    .blk_swap(blk_swap),
    .dec_orbit_busy(dec_orbit_busy),
    .host_valid(host_valid),
    .host_write(host_write),
    .host_addr(host_addr),
    .host_ack(host_ack),
    .host_err(host_err),
    .host_rdata(host_rdata),
    .hot_mask_next(hot_mask_next),
    .hot_mask_closed(hot_mask_closed),
    .st_lb_closed_raised(st_lb_closed_raised),
    .ev_hot_item(ev_hot_item),
    .flags_reg(flags_reg),
    .mask_current_reg(mask_current_reg),
    .candidate_flat(candidate_flat),
    .clear_flat(clear_flat[ITEMS-1:0]),
    .enable_reg(enable_reg),
    .window_ok_reg(window_ok_reg),
    .pending_ok_reg(pending_ok_reg),
    .apply_commit(apply_commit),
    .apply_menu(apply_menu),
    .apply_switch(apply_switch),
    .apply_transfer(apply_transfer),
    .clear_apply_reg(clear_apply_reg)
);
