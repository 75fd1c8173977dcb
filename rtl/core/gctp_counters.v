// Counter engine: per-block event counters in two sets of front counters and RAM banks.
module gctp_counters #(
    parameter integer ITEMS = 1024,
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire blk_parity,
    input wire dec_valid,
    input wire dec_blk_first,

    // EVENT c IN LOCAL CROSSING c
    input wire [399:0] in_bits,

    // STREAMS
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tbp_blk_first,
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tap_blk_first,
    input wire tav_valid,
    input wire [2:0] tav_slot,
    input wire [ITEMS/8-1:0] tav_bits,

    // DECISION OF EVENT c-2, RESULTS OF EVENT c-3
    input wire [TW_PORTS-1:0] busy_sample,
    input wire [PARTS-1:0] res_l1a,
    input wire [PARTS-1:0] res_tap_or,
    input wire [PARTS-1:0] res_veto,
    input wire [7*PARTS-1:0] res_veto_src,

    // SOFTWARE READS
    input wire cnt_rd_valid,
    input wire cnt_rd_open,
    input wire [9:0] cnt_rd_group,
    output wire cnt_rd_ack,
    output wire [191:0] cnt_rd_data,

    // BLOCK STATUS
    output wire cnt_closed_ready,
    output wire cnt_draining,
    output wire ev_closed_ready
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer WORD_W = 48;
  localparam integer PART_KINDS = 3 + GCTP_VETO_SRCS;  // L1A, tap, veto and the sources
  localparam integer PART_STRIDE = 16;

  // PHYSICAL MAP
  // Regions follow the specification's order with absent counters left out. Every region is a
  // multiple of four counters, so a read group is one row of the four banks.
  localparam integer EXT_INPUTS = GCTP_PORT_BITS * IN_PORTS;
  localparam integer INT_INPUTS = GCTP_SOURCES - GCTP_EXT_INPUTS;
  localparam integer BUSY_ROWS = (TW_PORTS + 3) / 4;
  localparam integer TBP_BASE = 0;
  localparam integer TAP_BASE = ITEMS;
  localparam integer TAV_BASE = 2 * ITEMS;
  localparam integer EXT_BASE = 3 * ITEMS;
  localparam integer INT_BASE = EXT_BASE + EXT_INPUTS;
  localparam integer BUSY_BASE = INT_BASE + INT_INPUTS;
  localparam integer PART_BASE = BUSY_BASE + 4 * BUSY_ROWS;
  localparam integer USED = PART_BASE + PART_STRIDE * PARTS;
  localparam integer ROWS = USED / 4;
  localparam integer WINDOWS = (ROWS + 3) / 4;
  localparam integer COUNTERS = 16 * WINDOWS;
  localparam integer ADDR_W = $clog2(4 * WINDOWS);
  localparam integer WIN_W = ADDR_W - 2;

  // SPECIFICATION GROUPS AND THEIR ROWS
  localparam [9:0] GROUP_TAP = 10'd256;
  localparam [9:0] GROUP_TAV = 10'd512;
  localparam [9:0] GROUP_INPUTS = 10'd768;
  localparam [9:0] GROUP_BUSY = 10'd868;
  localparam [9:0] GROUP_PARTS = 10'd876;
  localparam [9:0] GROUP_END = 10'd892;
  localparam [9:0] GROUP_INTERNAL = 10'd96;  // input 384 within the input region
  localparam integer ITEM_ROWS = ITEMS / 4;
  localparam integer EXT_ROWS = EXT_INPUTS / 4;
  localparam integer PART_ROWS = PART_STRIDE / 4 * PARTS;
  localparam integer ROW_TAP_N = TAP_BASE / 4;
  localparam integer ROW_TAV_N = TAV_BASE / 4;
  localparam integer ROW_EXT_N = EXT_BASE / 4;
  localparam integer ROW_INT_N = INT_BASE / 4;
  localparam integer ROW_BUSY_N = BUSY_BASE / 4;
  localparam integer ROW_PARTS_N = PART_BASE / 4;
  localparam [9:0] ITEM_GROUPS = ITEM_ROWS[9:0];
  localparam [9:0] EXT_GROUPS = EXT_ROWS[9:0];
  localparam [9:0] BUSY_GROUPS = BUSY_ROWS[9:0];
  localparam [9:0] PART_GROUPS = PART_ROWS[9:0];
  localparam [ADDR_W-1:0] ROW_TAP = ROW_TAP_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ROW_TAV = ROW_TAV_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ROW_EXT = ROW_EXT_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ROW_INT = ROW_INT_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ROW_BUSY = ROW_BUSY_N[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ROW_PARTS = ROW_PARTS_N[ADDR_W-1:0];
  localparam integer BUSY_TAIL = TW_PORTS % 4;
  localparam [3:0] BUSY_LAST_MASK = (BUSY_TAIL == 0) ? 4'b1111 : 4'b1111 >> (4 - BUSY_TAIL);

  // PHASES
  // Each bank does four read-modify-writes per crossing: reads in phases 0, 1, 2 and 6, the add
  // two cycles later and the write three cycles later, in phases 3, 4, 5 and 9. Phases 7 and 8
  // are kept for software reads. The snapshot of the window is taken in phase 1, in time for
  // the first add.
  localparam [3:0] PHASE_SNAP = 4'd1;
  localparam [3:0] PHASE_CAPTURE = 4'd2;
  localparam [3:0] PHASE_READ_A = 4'd7;
  localparam [3:0] PHASE_READ_B = 4'd8;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;
  localparam [WIN_W-1:0] WINDOW_LAST = WINDOWS[WIN_W-1:0] - 1'b1;
  localparam [WIN_W:0] PASS_WINDOWS = WINDOWS[WIN_W:0];

  // SCHEDULE STROBES
  // The bank schedule is decoded for the next phase and registered, so the add stage and the
  // bank ports start from local flops.
  wire capture_stage = phase_locked && (phase == PHASE_CAPTURE);
  wire plan = phase_locked && (phase == PHASE_LAST);
  wire [3:0] phase_next = (phase == PHASE_LAST) ? 4'd0 : phase + 4'd1;
  reg sweep_read_next;
  reg sweep_write_next;
  reg rmw_capture_next;
  reg rmw_add_next;
  reg [1:0] sweep_row_next;
  reg [1:0] add_row_next;
  reg sweep_read;
  reg sweep_write;
  reg rmw_capture;
  reg rmw_add;
  reg [1:0] sweep_row;
  reg [1:0] add_row;
  reg snap_phase;
  reg read_phase;

  always @(*) begin
    sweep_read_next  = 1'b0;
    sweep_write_next = 1'b0;
    rmw_capture_next = 1'b0;
    rmw_add_next     = 1'b0;
    sweep_row_next   = 2'd0;
    add_row_next     = 2'd0;
    case (phase_next)
      4'd0:    sweep_read_next = 1'b1;
      4'd1: begin
        sweep_read_next  = 1'b1;
        sweep_row_next   = 2'd1;
        rmw_capture_next = 1'b1;
      end
      4'd2: begin
        sweep_read_next  = 1'b1;
        sweep_row_next   = 2'd2;
        rmw_capture_next = 1'b1;
        rmw_add_next     = 1'b1;
      end
      4'd3: begin
        sweep_write_next = 1'b1;
        rmw_capture_next = 1'b1;
        rmw_add_next     = 1'b1;
        add_row_next     = 2'd1;
      end
      4'd4: begin
        sweep_write_next = 1'b1;
        sweep_row_next   = 2'd1;
        rmw_add_next     = 1'b1;
        add_row_next     = 2'd2;
      end
      4'd5: begin
        sweep_write_next = 1'b1;
        sweep_row_next   = 2'd2;
      end
      4'd6: begin
        sweep_read_next = 1'b1;
        sweep_row_next  = 2'd3;
      end
      4'd7:    rmw_capture_next = 1'b1;
      4'd8: begin
        rmw_add_next = 1'b1;
        add_row_next = 2'd3;
      end
      4'd9: begin
        sweep_write_next = 1'b1;
        sweep_row_next   = 2'd3;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_read  <= 1'b0;
      sweep_write <= 1'b0;
      rmw_capture <= 1'b0;
      rmw_add     <= 1'b0;
      sweep_row   <= 2'd0;
      add_row     <= 2'd0;
      snap_phase  <= 1'b0;
      read_phase  <= 1'b0;
    end else begin
      sweep_read  <= sweep_read_next;
      sweep_write <= sweep_write_next;
      rmw_capture <= rmw_capture_next;
      rmw_add     <= rmw_add_next;
      sweep_row   <= sweep_row_next;
      add_row     <= add_row_next;
      snap_phase  <= (phase_next == PHASE_SNAP);
      read_phase  <= (phase_next == PHASE_READ_A) || (phase_next == PHASE_READ_B);
    end
  end

  // EVENT PARITY
  // res_parity_reg is the block parity of event c-3 in local crossing c, so it also names the
  // open set. It flips for the crossing after dec_blk_first marks event c-2.
  reg  res_parity_reg;
  reg  res_valid_reg;
  wire changeover = plan && dec_valid && dec_blk_first;
  wire dec_parity = res_parity_reg ^ (dec_valid & dec_blk_first);

  always @(posedge clk) begin
    if (!rst_n) begin
      res_parity_reg <= 1'b0;
      res_valid_reg  <= 1'b0;
    end else if (plan) begin
      res_parity_reg <= dec_parity;
      res_valid_reg  <= dec_valid;
    end
  end

  // STREAM CAPTURE
  reg [GCTP_SLOTS-1:0] tbp_hot_reg;
  reg [LANES-1:0] tbp_bits_reg;
  reg tbp_parity_reg;
  reg tbp_event_parity_reg;
  reg [GCTP_SLOTS-1:0] tap_hot_reg;
  reg [LANES-1:0] tap_bits_reg;
  reg tap_parity_reg;
  reg tap_event_parity_reg;
  reg [GCTP_SLOTS-1:0] tav_hot_reg;
  reg [LANES-1:0] tav_bits_reg;
  reg tav_parity_reg;

  wire tbp_start = tbp_valid && (tbp_slot == 3'd0);
  wire tap_start = tap_valid && (tap_slot == 3'd0);
  wire tbp_parity = tbp_start ? (tbp_event_parity_reg ^ tbp_blk_first) : tbp_event_parity_reg;
  wire tap_parity = tap_start ? (tap_event_parity_reg ^ tap_blk_first) : tap_event_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbp_hot_reg <= {GCTP_SLOTS{1'b0}};
      tbp_bits_reg <= {LANES{1'b0}};
      tbp_parity_reg <= 1'b0;
      tbp_event_parity_reg <= 1'b0;
      tap_hot_reg <= {GCTP_SLOTS{1'b0}};
      tap_bits_reg <= {LANES{1'b0}};
      tap_parity_reg <= 1'b0;
      tap_event_parity_reg <= 1'b0;
      tav_hot_reg <= {GCTP_SLOTS{1'b0}};
      tav_bits_reg <= {LANES{1'b0}};
      tav_parity_reg <= 1'b0;
    end else begin
      tbp_hot_reg <= tbp_valid ? (8'd1 << tbp_slot) : 8'd0;
      tbp_bits_reg <= tbp_bits;
      tbp_parity_reg <= tbp_parity;
      if (tbp_start) begin
        tbp_event_parity_reg <= tbp_parity;
      end
      tap_hot_reg <= tap_valid ? (8'd1 << tap_slot) : 8'd0;
      tap_bits_reg <= tap_bits;
      tap_parity_reg <= tap_parity;
      if (tap_start) begin
        tap_event_parity_reg <= tap_parity;
      end
      tav_hot_reg <= tav_valid ? (8'd1 << tav_slot) : 8'd0;
      tav_bits_reg <= tav_bits;
      tav_parity_reg <= res_parity_reg;
    end
  end

  // CROSSING CAPTURE
  // Inputs, busy samples and results are taken once per crossing in phase 2, where all three are
  // valid, also in the crossing of the lock, whose xing_valid rises in phase 1.
  reg [EXT_INPUTS-1:0] ext_reg;
  reg [INT_INPUTS-1:0] int_reg;
  reg in_parity_reg;
  reg [TW_PORTS-1:0] busy_reg;
  reg busy_parity_reg;
  reg [PART_KINDS*PARTS-1:0] part_reg;
  reg part_parity_reg;
  reg [PART_KINDS*PARTS-1:0] part_next;
  integer q;

  always @(*) begin
    for (q = 0; q < PARTS; q = q + 1) begin
      part_next[PART_KINDS*q+:PART_KINDS] = {
        res_veto_src[GCTP_VETO_SRCS*q+:GCTP_VETO_SRCS], res_veto[q], res_tap_or[q], res_l1a[q]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ext_reg <= {EXT_INPUTS{1'b0}};
      int_reg <= {INT_INPUTS{1'b0}};
      in_parity_reg <= 1'b0;
      busy_reg <= {TW_PORTS{1'b0}};
      busy_parity_reg <= 1'b0;
      part_reg <= {PART_KINDS * PARTS{1'b0}};
      part_parity_reg <= 1'b0;
    end else begin
      ext_reg <= (capture_stage && xing_valid) ? in_bits[EXT_INPUTS-1:0] : {EXT_INPUTS{1'b0}};
      int_reg <= (capture_stage && xing_valid) ? in_bits[GCTP_SOURCES-1:GCTP_EXT_INPUTS] :
          {INT_INPUTS{1'b0}};
      in_parity_reg <= blk_parity;
      busy_reg <= (capture_stage && dec_valid) ? busy_sample : {TW_PORTS{1'b0}};
      busy_parity_reg <= dec_parity;
      part_reg <= (capture_stage && res_valid_reg) ? part_next : {PART_KINDS * PARTS{1'b0}};
      part_parity_reg <= res_parity_reg;
    end
  end

  // Inputs of absent ports read zero and have no counter.
  generate
    if (EXT_INPUTS < GCTP_EXT_INPUTS) begin : g_absent_inputs
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_inputs = ^in_bits[GCTP_EXT_INPUTS-1:EXT_INPUTS];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // INCREMENTS
  reg [COUNTERS-1:0] inc;
  reg [COUNTERS-1:0] inc_parity;
  integer item;
  integer bit_index;
  integer kind;

  always @(*) begin
    inc = {COUNTERS{1'b0}};
    inc_parity = {COUNTERS{1'b0}};
    for (item = 0; item < ITEMS; item = item + 1) begin
      inc[TBP_BASE+item] = tbp_hot_reg[item/LANES] & tbp_bits_reg[item%LANES];
      inc[TAP_BASE+item] = tap_hot_reg[item/LANES] & tap_bits_reg[item%LANES];
      inc[TAV_BASE+item] = tav_hot_reg[item/LANES] & tav_bits_reg[item%LANES];
      inc_parity[TBP_BASE+item] = tbp_parity_reg;
      inc_parity[TAP_BASE+item] = tap_parity_reg;
      inc_parity[TAV_BASE+item] = tav_parity_reg;
    end
    for (bit_index = 0; bit_index < EXT_INPUTS; bit_index = bit_index + 1) begin
      inc[EXT_BASE+bit_index] = ext_reg[bit_index];
      inc_parity[EXT_BASE+bit_index] = in_parity_reg;
    end
    for (bit_index = 0; bit_index < INT_INPUTS; bit_index = bit_index + 1) begin
      inc[INT_BASE+bit_index] = int_reg[bit_index];
      inc_parity[INT_BASE+bit_index] = in_parity_reg;
    end
    for (bit_index = 0; bit_index < TW_PORTS; bit_index = bit_index + 1) begin
      inc[BUSY_BASE+bit_index] = busy_reg[bit_index];
      inc_parity[BUSY_BASE+bit_index] = busy_parity_reg;
    end
    for (q = 0; q < PARTS; q = q + 1) begin
      for (kind = 0; kind < PART_KINDS; kind = kind + 1) begin
        inc[PART_BASE+PART_STRIDE*q+kind] = part_reg[PART_KINDS*q+kind];
        inc_parity[PART_BASE+PART_STRIDE*q+kind] = part_parity_reg;
      end
    end
  end

  wire [COUNTERS-1:0] inc_set0 = inc & ~inc_parity;
  wire [COUNTERS-1:0] inc_set1 = inc & inc_parity;

  // SWEEP AND PASSES
  // Both sets sweep the same window, one per crossing. A pass is one full turn from the window
  // where it starts: the first pass of the open set after a reset or a changeover, and with it
  // the drain of the closed set after a changeover.
  reg running_reg;
  reg [WIN_W-1:0] window_reg;
  reg [WINDOWS-1:0] window_hot_reg;
  reg [WIN_W-1:0] pass_start_reg;
  reg [WIN_W:0] pass_left_reg;
  reg pass_on_reg;
  reg drain_reg;
  reg closed_ready_reg;
  reg closed_event_reg;

  wire [WIN_W-1:0] window_next = (window_reg == WINDOW_LAST) ? {WIN_W{1'b0}} : window_reg + 1'b1;
  wire pass_active = pass_on_reg;
  wire pass_ends = running_reg && (pass_left_reg == {{WIN_W{1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      window_reg <= {WIN_W{1'b0}};
      window_hot_reg <= {{(WINDOWS - 1) {1'b0}}, 1'b1};
      pass_start_reg <= {WIN_W{1'b0}};
      pass_left_reg <= PASS_WINDOWS;
      pass_on_reg <= 1'b1;
      drain_reg <= 1'b0;
      closed_ready_reg <= 1'b0;
      closed_event_reg <= 1'b0;
    end else begin
      closed_event_reg <= 1'b0;
      if (plan) begin
        running_reg <= 1'b1;
        if (running_reg) begin
          window_reg <= window_next;
          window_hot_reg <= {window_hot_reg[WINDOWS-2:0], window_hot_reg[WINDOWS-1]};
        end
        if (changeover) begin
          pass_start_reg <= window_next;
          pass_left_reg <= PASS_WINDOWS;
          pass_on_reg <= 1'b1;
          drain_reg <= 1'b1;
          closed_ready_reg <= 1'b0;
        end else if (running_reg && pass_active) begin
          pass_left_reg <= pass_left_reg - 1'b1;
          if (pass_ends) begin
            pass_on_reg <= 1'b0;
          end
          if (pass_ends && drain_reg) begin
            drain_reg <= 1'b0;
            closed_ready_reg <= 1'b1;
            closed_event_reg <= 1'b1;
          end
        end
      end
    end
  end

  wire open_set = res_parity_reg;
  wire sweep_open = running_reg;
  wire sweep_closed = running_reg && drain_reg;
  wire sweep_set0 = open_set ? sweep_closed : sweep_open;
  wire sweep_set1 = open_set ? sweep_open : sweep_closed;
  wire first_set0 = !open_set && pass_active;
  wire first_set1 = open_set && pass_active;
  wire [ADDR_W-1:0] sweep_addr = {window_reg, sweep_row};

  // READ REQUESTS
  // A request is taken into a holding register and served in the next cycle where its set has a
  // free bank cycle: phases 7 and 8 for the open set, any cycle for a closed set, which is idle
  // once complete. A closed set that is not complete, an absent counter and an open-set row that
  // the first pass has not written answer zero without a RAM access.
  // An open-set read in flight at a changeover (read in phase 8, answered in phase 0) answers
  // zero, the value of every counter of the new open set when the answer arrives. Otherwise the
  // port could serve a count of the closing block after its set has stopped being the open one.
  reg [ADDR_W-1:0] group_row;
  reg [3:0] group_mask;
  reg [9:0] group_offset;
  reg [ADDR_W-1:0] group_base;

  always @(*) begin
    group_offset = 10'd0;
    group_base   = {ADDR_W{1'b0}};
    group_mask   = 4'b0000;
    if (cnt_rd_group < GROUP_TAP) begin
      group_offset = cnt_rd_group;
      group_mask   = (group_offset < ITEM_GROUPS) ? 4'b1111 : 4'b0000;
    end else if (cnt_rd_group < GROUP_TAV) begin
      group_offset = cnt_rd_group - GROUP_TAP;
      group_base   = ROW_TAP;
      group_mask   = (group_offset < ITEM_GROUPS) ? 4'b1111 : 4'b0000;
    end else if (cnt_rd_group < GROUP_INPUTS) begin
      group_offset = cnt_rd_group - GROUP_TAV;
      group_base   = ROW_TAV;
      group_mask   = (group_offset < ITEM_GROUPS) ? 4'b1111 : 4'b0000;
    end else if (cnt_rd_group < GROUP_BUSY) begin
      group_offset = cnt_rd_group - GROUP_INPUTS;
      if (group_offset < EXT_GROUPS) begin
        group_base = ROW_EXT;
        group_mask = 4'b1111;
      end else if (group_offset >= GROUP_INTERNAL) begin
        group_offset = group_offset - GROUP_INTERNAL;
        group_base   = ROW_INT;
        group_mask   = 4'b1111;
      end
    end else if (cnt_rd_group < GROUP_PARTS) begin
      group_offset = cnt_rd_group - GROUP_BUSY;
      group_base   = ROW_BUSY;
      if (group_offset < BUSY_GROUPS) begin
        group_mask = (group_offset == BUSY_GROUPS - 10'd1) ? BUSY_LAST_MASK : 4'b1111;
      end
    end else if (cnt_rd_group < GROUP_END) begin
      // counters 10 to 15 of a partition read zero
      group_offset = cnt_rd_group - GROUP_PARTS;
      group_base   = ROW_PARTS;
      if (group_offset < PART_GROUPS) begin
        case (group_offset[1:0])
          2'd2: group_mask = 4'b0011;
          2'd3: group_mask = 4'b0000;
          default: group_mask = 4'b1111;
        endcase
      end
    end
    group_row = group_base + group_offset[ADDR_W-1:0];
  end

  reg rd_busy_reg;
  reg rd_wait_reg;
  reg rd_open_reg;
  reg [ADDR_W-1:0] rd_row_reg;
  reg [3:0] rd_mask_reg;
  reg resp_reg;
  reg resp_set_reg;
  reg resp_zero_reg;
  reg [3:0] resp_mask_reg;
  reg ack_reg;
  reg [4*WORD_W-1:0] data_reg;

  wire rd_capture = cnt_rd_valid && !rd_busy_reg;
  wire rd_slot = phase_locked && read_phase;
  wire rd_issue = rd_wait_reg && (!rd_open_reg || !running_reg || rd_slot);
  wire rd_set = rd_open_reg ? open_set : !open_set;
  wire rd_turn = rd_open_reg && changeover;

  // rows written by the first pass so far: whole windows since its start, and in the current
  // window rows 0 to 2, which are written before the read phases
  wire [WIN_W-1:0] rd_window = rd_row_reg[ADDR_W-1:2];
  wire rd_in_done = (pass_start_reg <= window_reg) ?
      (rd_window >= pass_start_reg) && (rd_window < window_reg) :
      (rd_window >= pass_start_reg) || (rd_window < window_reg);
  wire rd_in_window = running_reg && (rd_window == window_reg) && (rd_row_reg[1:0] != 2'd3);
  wire rd_visited = !pass_active || rd_in_done || rd_in_window;
  wire rd_zero = (rd_mask_reg == 4'b0000) || rd_turn ||
      (rd_open_reg ? !rd_visited : !closed_ready_reg);
  wire rd_access = rd_issue && !rd_zero;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg <= 1'b0;
      rd_wait_reg <= 1'b0;
      rd_open_reg <= 1'b0;
      rd_row_reg <= {ADDR_W{1'b0}};
      rd_mask_reg <= 4'b0000;
      resp_reg <= 1'b0;
      resp_set_reg <= 1'b0;
      resp_zero_reg <= 1'b0;
      resp_mask_reg <= 4'b0000;
    end else begin
      if (rd_capture) begin
        rd_busy_reg <= 1'b1;
        rd_wait_reg <= 1'b1;
        rd_open_reg <= cnt_rd_open;
        rd_row_reg  <= group_row;
        rd_mask_reg <= group_mask;
      end else if (rd_issue) begin
        rd_wait_reg <= 1'b0;
      end else if (ack_reg) begin
        rd_busy_reg <= 1'b0;
      end
      resp_reg <= rd_issue;
      if (rd_issue) begin
        resp_set_reg  <= rd_set;
        resp_zero_reg <= rd_zero;
        resp_mask_reg <= rd_mask_reg;
      end
    end
  end

  // BANK PORTS
  wire rd_set0 = rd_access && !rd_set;
  wire rd_set1 = rd_access && rd_set;
  wire ram_en0 = (sweep_set0 && (sweep_read || sweep_write)) || rd_set0;
  wire ram_en1 = (sweep_set1 && (sweep_read || sweep_write)) || rd_set1;
  wire ram_we0 = sweep_set0 && sweep_write;
  wire ram_we1 = sweep_set1 && sweep_write;
  wire [ADDR_W-1:0] ram_addr0 = rd_set0 ? rd_row_reg : sweep_addr;
  wire [ADDR_W-1:0] ram_addr1 = rd_set1 ? rd_row_reg : sweep_addr;
  wire flush0 = sweep_set0 && snap_phase;
  wire flush1 = sweep_set1 && snap_phase;

  // SETS
  wire [4*WORD_W-1:0] rdata0;
  wire [4*WORD_W-1:0] rdata1;

  // Write data and front counters are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*WORD_W-1:0] wdata0;
  wire [4*WORD_W-1:0] wdata1;
  wire [8*COUNTERS-1:0] front0;
  wire [8*COUNTERS-1:0] front1;
  /* verilator lint_on UNUSEDSIGNAL */

  gctp_counters_set #(
      .WINDOWS(WINDOWS),
      .ADDR_W (ADDR_W)
  ) u_set0 (
      .clk(clk),
      .rst_n(rst_n),
      .inc(inc_set0),
      .flush(flush0),
      .window_hot(window_hot_reg),
      .ram_en(ram_en0),
      .ram_we(ram_we0),
      .ram_addr(ram_addr0),
      .rmw_capture(rmw_capture && sweep_set0),
      .rmw_add(rmw_add && sweep_set0),
      .rmw_row(add_row),
      .rmw_first(first_set0),
      .rdata(rdata0),
      .wdata(wdata0),
      .front(front0)
  );

  gctp_counters_set #(
      .WINDOWS(WINDOWS),
      .ADDR_W (ADDR_W)
  ) u_set1 (
      .clk(clk),
      .rst_n(rst_n),
      .inc(inc_set1),
      .flush(flush1),
      .window_hot(window_hot_reg),
      .ram_en(ram_en1),
      .ram_we(ram_we1),
      .ram_addr(ram_addr1),
      .rmw_capture(rmw_capture && sweep_set1),
      .rmw_add(rmw_add && sweep_set1),
      .rmw_row(add_row),
      .rmw_first(first_set1),
      .rdata(rdata1),
      .wdata(wdata1),
      .front(front1)
  );

  // READ ANSWER
  wire [4*WORD_W-1:0] resp_rdata = resp_set_reg ? rdata1 : rdata0;
  reg [4*WORD_W-1:0] resp_data;
  integer j;

  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      resp_data[WORD_W*j+:WORD_W] = (resp_zero_reg || rd_turn || !resp_mask_reg[j]) ?
          {WORD_W{1'b0}} : resp_rdata[WORD_W*j+:WORD_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg  <= 1'b0;
      data_reg <= {4 * WORD_W{1'b0}};
    end else begin
      ack_reg <= resp_reg;
      if (resp_reg) begin
        data_reg <= resp_data;
      end
    end
  end

  // OUTPUTS
  // A boundary whose first event has not reached the engine yet counts as draining too.
  assign cnt_rd_ack = ack_reg;
  assign cnt_rd_data = data_reg;
  assign cnt_closed_ready = closed_ready_reg;
  assign cnt_draining = drain_reg || pass_active || (blk_parity != res_parity_reg);
  assign ev_closed_ready = closed_event_reg;

endmodule
