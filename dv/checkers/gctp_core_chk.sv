// Core assertions: stream implications, dead-time and buckets, busy masks, bank swaps and latency.
module gctp_core_chk #(
    parameter int ITEMS = 1024,
    parameter int PARTS = 4,
    parameter int IN_PORTS = 12,
    parameter int TW_PORTS = 32,
    parameter int ORBIT = 3564,
    parameter int BUCKET_HISTORY = 32,  // limits above this are not checked
    parameter int ALIGN_HISTORY = 64,  // delays from this up are not checked
    parameter int STANDALONE = 0
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE
    input logic [3:0] phase,
    input logic phase_locked,
    input logic xing_valid,
    input logic [11:0] xing_bcid,
    input logic [11:0] xing_bcid_next,
    input logic blk_first,
    input logic [6:0] blk_swap,
    input logic host_hold,
    input logic host_write,
    input logic [17:0] host_addr,
    input logic [31:0] host_wdata,
    input logic [1:0] sa_host_ack,
    input logic [1:0] sa_host_err,

    // PORTS
    input logic [IN_PORTS-1:0] s_in_valid,
    input logic [32*IN_PORTS-1:0] s_in_data,
    input logic [12*IN_PORTS-1:0] s_in_tag,
    input logic [IN_PORTS-1:0] s_in_parity,
    input logic [TW_PORTS-1:0] busy_in,
    input logic m_tw_valid,
    input logic [16*TW_PORTS-1:0] m_tw_data,

    // TRIGGER PATH
    input logic [383:0] align_raw,
    input logic [383:0] align_bits,
    input logic [399:0] in_bits,
    input logic [399:0] matrix_sources,
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic [ITEMS/8-1:0] tbp_bits,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic [ITEMS/8-1:0] tap_bits,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,
    input logic [PARTS-1:0] res_l1a,
    input logic [8*PARTS-1:0] res_ttype,
    input logic [PARTS-1:0] res_tap_or,
    input logic [PARTS-1:0] res_veto,
    input logic [7*PARTS-1:0] res_veto_src,

    // SLAVE MODE
    input logic slave_dec_active,
    input logic slave_dec_l1a,
    input logic [7:0] slave_dec_ttype,

    // SHADOW REGISTERS
    input logic [6*IN_PORTS-1:0] cfg_align_delay,
    input logic [12*IN_PORTS-1:0] cfg_align_tag_offset,
    input logic [IN_PORTS-1:0] cfg_align_error_mask,
    input logic [32*IN_PORTS-1:0] cfg_align_bit_mask,
    input logic [4*24-1:0] cfg_rgen_thresh,
    input logic [2*16-1:0] cfg_pgen_period,
    input logic [2*12-1:0] cfg_pgen_start,
    input logic [PARTS-1:0] cfg_readout_busy_en,
    input logic [PARTS-1:0] cfg_orbit_busy_en,
    input logic [PARTS-1:0] cfg_ecr_guard_en,
    input logic [4*PARTS-1:0] cfg_bucket_mask,
    input logic [TW_PORTS*PARTS-1:0] cfg_busy_mask,
    input logic [16*PARTS-1:0] cfg_deadtime,
    input logic [24*PARTS-1:0] cfg_bucket_limit,
    input logic [64*PARTS-1:0] cfg_bucket_window,
    input logic [2*TW_PORTS-1:0] cfg_port_partition,

    // ACTIVE BANKS AND COPIES INSIDE THE UNITS
    input logic [6:0] bank_bits,
    input logic [PARTS*(3+4+TW_PORTS+16+24+64)-1:0] veto_copy,
    input logic [4*24+2*16+2*12-1:0] gen_copy,
    input logic [1:0] copy_loads,  // veto, generators
    input logic align_swap,
    input logic [2*TW_PORTS-1:0] map_active
);

  localparam int VETO_COPY_W = PARTS * (3 + 4 + TW_PORTS + 16 + 24 + 64);
  localparam int GEN_COPY_W = 4 * 24 + 2 * 16 + 2 * 12;

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LANES = ITEMS / 8;
  localparam int DEPTH = 9;  // crossings of history
  localparam int STREAMS = 3;
  localparam int BANKS = 7;
  localparam int ALIGN_W = 32 * IN_PORTS;
  localparam int PORT_MAP_W = 2 * TW_PORTS;
  localparam logic [12:0] ORBIT_LEN = ORBIT[12:0];

  // Bank bits: matrix select, term table and item tables, bunch-group map and mask, prescaler,
  // item output. Each flips in the crossing where its unit reads the table for the first event of
  // a block, at the given offset from that event.
  function automatic int bank_group(input int index);
    case (index)
      0: return GCTP_GRP_TERM_SELECT;
      1: return GCTP_GRP_TERM_TABLE;
      3: return GCTP_GRP_BUNCH_GROUP;
      5: return GCTP_GRP_PRESCALE;
      default: return GCTP_GRP_ITEM;
    endcase
  endfunction

  function automatic int bank_offset(input int index);
    case (index)
      0, 1: return 0;
      3: return -2;
      default: return 1;
    endcase
  endfunction

  localparam int VETO_OFFSET = 2;

  // Checks start two cycles after reset, so they never see the state from before it, also where a
  // simulator samples the state before the edge and the disable condition after it.
  logic [1:0] armed_reg;

  always_ff @(posedge clk) armed_reg <= {armed_reg[0], rst_n};

  wire checks_off = !rst_n || armed_reg != 2'b11;

  // CROSSING FRAME
  // Every per-crossing signal is sampled in phase 9, the last cycle of its crossing.
  wire xend = phase_locked && phase == 4'd9;

  logic [DEPTH-1:0] valid_hist;
  logic [6:0] swap_hist[DEPTH];
  logic [3:0] crossing_reg;

  wire [6:0] swap_now = blk_first ? blk_swap : 7'd0;
  logic [DEPTH:0] valid_at;  // event flag of crossing c-k, in the last phase of crossing c
  logic [6:0] swap_at[DEPTH+1];  // groups swapped by crossing c-k as the first of a block

  always_comb begin
    valid_at[0] = xing_valid;
    swap_at[0]  = swap_now;
    for (int k = 1; k <= DEPTH; k++) begin
      valid_at[k] = valid_hist[k-1];
      swap_at[k]  = swap_hist[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_hist   <= '0;
      crossing_reg <= '0;
      for (int k = 0; k < DEPTH; k++) swap_hist[k] <= '0;
    end else if (xend) begin
      valid_hist   <= {valid_hist[DEPTH-2:0], xing_valid};
      crossing_reg <= crossing_reg + 4'd1;
      swap_hist[0] <= swap_now;
      for (int k = 1; k < DEPTH; k++) swap_hist[k] <= swap_hist[k-1];
    end
  end

  // The first crossing of a block is numbered 0 and is an event.
  a_p4_blk_first_at_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      !(xend && blk_first) || (xing_valid && xing_bcid == 12'd0));

  // A proof follows one free item, which stands for every item and keeps it narrow.
  logic [ITEMS-1:0] item_watch;

`ifdef GCTP_CORE_CHK_SYMBOLIC
  logic [$clog2(ITEMS)-1:0] item_bit_reg;

  always_ff @(posedge clk) item_bit_reg <= item_bit_reg;

  assign item_watch = ITEMS'(1) << item_bit_reg;
`else
  assign item_watch = '1;
`endif

  // SLAVE DECISIONS
  // The slave interface holds the decision of event c-2 in phase 9 of crossing c, one crossing
  // ahead of the results. The stand-alone build has one partition, and slave mode decides it.
  logic slave_event_reg;  // event on the results is in slave mode
  logic slave_l1a_reg;
  logic [7:0] slave_ttype_reg;
  logic [PARTS-1:0] slave_part;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slave_event_reg <= 1'b0;
      slave_l1a_reg   <= 1'b0;
      slave_ttype_reg <= 8'd0;
    end else if (xend) begin
      slave_event_reg <= slave_dec_active;
      slave_l1a_reg   <= slave_dec_l1a;
      slave_ttype_reg <= slave_dec_ttype;
    end
  end

  always_comb begin
    slave_part = '0;
    if (STANDALONE != 0) slave_part[0] = slave_event_reg;
  end

  wire slave_any = slave_part != '0;

  // STREAMS: TBP, TAP, TAV
  // Slot 0 of event n leaves in local crossing n+1 on the TBP and TAP streams and in n+3 on TAV.
  wire [STREAMS-1:0] st_valid = {tav_valid, tap_valid, tbp_valid};
  wire [2:0] st_slot[STREAMS];
  wire [LANES-1:0] st_bits[STREAMS];
  localparam logic [3:0] ST_OFFSET[STREAMS] = '{4'd1, 4'd1, 4'd3};

  assign st_slot[0] = tbp_slot;
  assign st_slot[1] = tap_slot;
  assign st_slot[2] = tav_slot;
  assign st_bits[0] = tbp_bits;
  assign st_bits[1] = tap_bits;
  assign st_bits[2] = tav_bits;

  logic [ITEMS-1:0] st_acc[STREAMS];
  logic [STREAMS-1:0] st_started;
  logic [2:0] st_next[STREAMS];
  logic [3:0] st_first_crossing[STREAMS];
  logic [ITEMS-1:0] st_vector[STREAMS];  // completed with the current slot-7 beat
  logic [STREAMS-1:0] st_done;
  logic [STREAMS-1:0] st_any_acc;  // some item set in the beats so far, watched or not
  logic [STREAMS-1:0] st_any;
  logic [1:0] tbp_done_count;  // TBP events completed, saturating
  logic [3:0] st_event[STREAMS];

  // Completed TBP and TAP vectors by event, four events deep.
  logic [ITEMS-1:0] tbp_hist[4];
  logic [ITEMS-1:0] tap_hist[4];
  logic [3:0] tbp_hist_event[4];
  logic [3:0] tap_hist_event[4];
  logic [3:0] tbp_hist_ok;
  logic [3:0] tap_hist_ok;
  logic [3:0] tap_any_hist;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      st_any[s] = st_any_acc[s] || st_bits[s] != '0;
      st_vector[s] = st_acc[s];
      st_vector[s][7*LANES+:LANES] = st_bits[s] & item_watch[7*LANES+:LANES];
      st_done[s] = st_valid[s] && st_started[s] && st_slot[s] == 3'd7;
      st_event[s] = st_first_crossing[s] - ST_OFFSET[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_started <= '0;
      st_any_acc <= '0;
      tbp_done_count <= 2'd0;
      tbp_hist_ok <= '0;
      tap_hist_ok <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        st_next[s] <= 3'd0;
        st_first_crossing[s] <= 4'd0;
        st_acc[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (st_valid[s] && (st_started[s] || st_slot[s] == 3'd0)) begin
          st_started[s] <= 1'b1;
          st_next[s] <= st_slot[s] + 3'd1;
          st_acc[s][st_slot[s]*LANES+:LANES] <= st_bits[s] & item_watch[st_slot[s]*LANES+:LANES];
          st_any_acc[s] <= (st_slot[s] != 3'd0 && st_any_acc[s]) || st_bits[s] != '0;
          if (st_slot[s] == 3'd0) st_first_crossing[s] <= crossing_reg;
        end
      end
      if (st_done[0]) begin
        if (tbp_done_count != 2'd3) tbp_done_count <= tbp_done_count + 2'd1;
        tbp_hist[st_event[0][1:0]] <= st_vector[0];
        tbp_hist_event[st_event[0][1:0]] <= st_event[0];
        tbp_hist_ok[st_event[0][1:0]] <= 1'b1;
      end
      if (st_done[1]) begin
        tap_hist[st_event[1][1:0]] <= st_vector[1];
        tap_hist_event[st_event[1][1:0]] <= st_event[1];
        tap_hist_ok[st_event[1][1:0]] <= 1'b1;
        tap_any_hist[st_event[1][1:0]] <= st_any[1];
      end
    end
  end

  generate
    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      wire [2:0] slot = st_slot[s];
      wire [2:0] slot_expected = st_next[s];

      // A stream may start in the middle of the crossing of the phase lock.
      a_p1_slot_order :
      assert property (@(posedge clk) disable iff (checks_off)
          !(st_valid[s] && st_started[s]) || slot == slot_expected);
    end
  endgenerate

  wire [1:0] tap_index = st_event[1][1:0];
  wire [1:0] tav_index = st_event[2][1:0];
  wire tap_matched = tbp_hist_ok[tap_index] && tbp_hist_event[tap_index] == st_event[1];
  // The TAV stream runs from the phase lock, before the first TBP event; its first events are not
  // checked.
  wire tav_ready = st_done[2] && tbp_done_count >= 2'd2;
  wire tav_matched = tap_hist_ok[tav_index] && tap_hist_event[tav_index] == st_event[2] &&
      tbp_hist_ok[tav_index] && tbp_hist_event[tav_index] == st_event[2];
  wire [ITEMS-1:0] tbp_of_tap = tbp_hist[tap_index];
  wire [ITEMS-1:0] tap_of_tav = tap_hist[tav_index];
  wire [ITEMS-1:0] tbp_of_tav = tbp_hist[tav_index];

  // Every TAP and TAV event follows the TBP and TAP vectors of the same event.
  a_p1_tap_schedule :
  assert property (@(posedge clk) disable iff (checks_off) !st_done[1] || tap_matched);

  a_p1_tav_schedule :
  assert property (@(posedge clk) disable iff (checks_off) !tav_ready || tav_matched);

  a_p1_tap_implies_tbp :
  assert property (@(posedge clk) disable iff (checks_off)
      !st_done[1] || (st_vector[1] & ~tbp_of_tap) == '0);

  a_p1_tav_implies_tap :
  assert property (@(posedge clk) disable iff (checks_off)
      !tav_ready || (st_vector[2] & ~tap_of_tav) == '0);

  a_p1_tav_implies_tbp :
  assert property (@(posedge clk) disable iff (checks_off)
      !tav_ready || (st_vector[2] & ~tbp_of_tav) == '0);

  // The last TAV beat of event n is in local crossing n+3, where the results of n are held. In
  // local mode some item is TAV exactly when some partition has an L1A.
  a_p1_tav_needs_l1a :
  assert property (@(posedge clk) disable iff (checks_off)
      !(st_done[2] && st_any[2]) || res_l1a != '0);

  a_p1_l1a_has_tav :
  assert property (@(posedge clk) disable iff (checks_off)
      !(st_done[2] && res_l1a != '0 && !slave_any) || st_any[2]);

  a_p1_tap_or_has_tap :
  assert property (@(posedge clk) disable iff (checks_off)
      !tav_ready || res_tap_or == '0 || tap_any_hist[tav_index]);

  // In slave mode the L1A is the upstream one and TAV is TAP AND L1A, so some item is TAV exactly
  // when a partition with an L1A has some TAP.
  generate
    if (STANDALONE != 0) begin : g_slave_tav
      a_p1_slave_tav :
      assert property (@(posedge clk) disable iff (checks_off)
          !(st_done[2] && slave_any) || st_any[2] == ((res_l1a & res_tap_or) != '0));
    end
  endgenerate

  // DECISIONS
  // In the last phase of crossing c the results of event c-3 are held.
  wire decided_event = valid_at[3];
  wire regs_load_decided = swap_at[3][GCTP_GRP_REGS];
  logic [VETO_COPY_W-1:0] veto_end_reg;  // veto copy at the end of the crossing before

  logic [4*PARTS-1:0] bucket_mask_copy;
  logic [TW_PORTS*PARTS-1:0] busy_mask_copy;
  logic [16*PARTS-1:0] deadtime_copy;
  logic [24*PARTS-1:0] limit_copy;
  logic [64*PARTS-1:0] window_copy;

  wire [TW_PORTS*PARTS-1:0] busy_mask_use = regs_load_decided ? cfg_busy_mask : busy_mask_copy;

`ifdef GCTP_CORE_CHK_SYMBOLIC
  // A proof takes the dead-time and buckets from the veto unit's own active copy, as it stood for
  // the event under decision; the configuration checks prove that copy right.
  wire [ 4*PARTS-1:0] bucket_mask_use = veto_end_reg[104*PARTS+TW_PORTS*PARTS+:4*PARTS];
  wire [16*PARTS-1:0] deadtime_use = veto_end_reg[88*PARTS+:16*PARTS];
  wire [24*PARTS-1:0] limit_use = veto_end_reg[64*PARTS+:24*PARTS];
  wire [64*PARTS-1:0] window_use = veto_end_reg[64*PARTS-1:0];
`else
  wire [ 4*PARTS-1:0] bucket_mask_use = regs_load_decided ? cfg_bucket_mask : bucket_mask_copy;
  wire [16*PARTS-1:0] deadtime_use = regs_load_decided ? cfg_deadtime : deadtime_copy;
  wire [24*PARTS-1:0] limit_use = regs_load_decided ? cfg_bucket_limit : limit_copy;
  wire [64*PARTS-1:0] window_use = regs_load_decided ? cfg_bucket_window : window_copy;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_mask_copy <= '0;
      busy_mask_copy <= '0;
      deadtime_copy <= '0;
      limit_copy <= '0;
      window_copy <= '0;
    end else if (xend && regs_load_decided) begin
      bucket_mask_copy <= cfg_bucket_mask;
      busy_mask_copy <= cfg_busy_mask;
      deadtime_copy <= cfg_deadtime;
      limit_copy <= cfg_bucket_limit;
      window_copy <= cfg_bucket_window;
    end
  end

  // Busy sample of crossing c: the input level in phase 8 of crossing c-1.
  logic [TW_PORTS-1:0] busy_delay_reg;
  logic [TW_PORTS-1:0] busy_sample_reg;  // sample of the current crossing
  logic [TW_PORTS-1:0] busy_sample_prev_reg;  // sample of the crossing before

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_delay_reg <= '0;
      busy_sample_reg <= '0;
      busy_sample_prev_reg <= '0;
    end else begin
      busy_delay_reg <= busy_in;
      if (xend) begin
        busy_sample_reg <= busy_delay_reg;
        busy_sample_prev_reg <= busy_sample_reg;
      end
    end
  end

  // Ages of the newest L1As of each partition, in event crossings from the L1A to the event under
  // decision, newest first. They stop at the top of their range, past every dead-time and window.
  localparam int AGE_W = 17;
  localparam logic [AGE_W-1:0] AGE_TOP = 17'h10000;

  logic [AGE_W-1:0] ages[PARTS][BUCKET_HISTORY];
  logic [5:0] age_count[PARTS];

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == AGE_TOP) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < PARTS; q++) begin
        age_count[q] <= '0;
        for (int j = 0; j < BUCKET_HISTORY; j++) ages[q][j] <= AGE_TOP;
      end
    end else if (xend && decided_event) begin
      for (int q = 0; q < PARTS; q++) begin
        if (res_l1a[q]) begin
          ages[q][0] <= 1'b1;
          for (int j = 1; j < BUCKET_HISTORY; j++) ages[q][j] <= older(ages[q][j-1]);
          if (age_count[q] != BUCKET_HISTORY[5:0]) age_count[q] <= age_count[q] + 6'd1;
        end else begin
          for (int j = 0; j < BUCKET_HISTORY; j++) ages[q][j] <= older(ages[q][j]);
        end
      end
    end
  end

  logic [PARTS-1:0] barred;  // dead-time or a checked bucket forbids an L1A of the decided event

  generate
    for (genvar q = 0; q < PARTS; q++) begin : g_part
      wire [6:0] src = res_veto_src[7*q+:7];
      wire [15:0] deadtime = deadtime_use[16*q+:16];
      wire [5:0] count = age_count[q];
      wire [AGE_W-1:0] since_last = ages[q][0];
      wire busy_expected = |(busy_sample_prev_reg & busy_mask_use[TW_PORTS*q+:TW_PORTS]);
      wire local_event = decided_event && !slave_part[q];

      a_p2_l1a_only_for_events :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && res_l1a[q]) || decided_event);

      a_p2_l1a_rule :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && local_event) || res_l1a[q] == (res_tap_or[q] && !res_veto[q]));

      a_p2_veto_is_or :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && decided_event) || res_veto[q] == |src);

      // No L1A at event n when the last L1A was at m with n - D <= m < n.
      a_p2_deadtime :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && local_event && res_l1a[q] && count != 6'd0) ||
          since_last > {1'b0, deadtime});

      // SLAVE MODE
      // The upstream L1A and trigger type are taken whatever the local veto. Dead-time and buckets
      // count the upstream L1As, and their sources are still formed for the veto counters.
      if (STANDALONE != 0) begin : g_slave
        wire slave_event = decided_event && slave_part[q];

        a_p2_slave_l1a :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && slave_event) || res_l1a[q] == slave_l1a_reg);

        a_p2_slave_ttype :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && slave_event) ||
            res_ttype[8*q+:8] == (slave_l1a_reg ? slave_ttype_reg : 8'd0));

        a_p2_slave_deadtime :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && slave_event) ||
            src[GCTP_VETO_DEADTIME] == (since_last <= {1'b0, deadtime}));
      end

      // The busy source is exactly the OR of the masked-in busy samples, so a masked-out input
      // never vetoes.
      a_p3_busy_masked :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && decided_event) || src[GCTP_VETO_BUSY] == busy_expected);

      logic [GCTP_BUCKETS-1:0] bucket_full;

      assign barred[q] = local_event &&
          ((count != 6'd0 && since_last <= {1'b0, deadtime}) || bucket_full != '0);

      for (genvar b = 0; b < GCTP_BUCKETS; b++) begin : g_bucket
        wire [5:0] limit_set = limit_use[24*q+6*b+:6];
        wire [5:0] limit = (limit_set > 6'd32) ? 6'd32 : limit_set;  // 33 to 63 act as 32
        wire [15:0] window = window_use[64*q+16*b+:16];
        wire selected = bucket_mask_use[4*q+b];
        wire checked = selected && limit != 6'd0 && window != 16'd0 && limit <= BUCKET_HISTORY;
        wire [AGE_W-1:0] nth_age = ages[q][limit-6'd1];
        wire full = checked && count >= limit && nth_age < {1'b0, window};
        wire unknown = selected && limit != 6'd0 && window != 16'd0 && limit > BUCKET_HISTORY;

        assign bucket_full[b] = full;

        // An L1A at event n with N earlier L1As inside n-W+1 to n-1 would put N+1 in W events.
        a_p2_bucket :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && local_event && res_l1a[q] && checked && count >= limit) ||
            nth_age >= {1'b0, window});
      end

      if (STANDALONE != 0) begin : g_slave_bucket
        wire slave_event = decided_event && slave_part[q];
        logic [GCTP_BUCKETS-1:0] full_any;
        logic [GCTP_BUCKETS-1:0] unknown_any;

        for (genvar b = 0; b < GCTP_BUCKETS; b++) begin : g_collect
          assign full_any[b] = g_bucket[b].full;
          assign unknown_any[b] = g_bucket[b].unknown;
        end

        // A selected limit beyond the history can raise the source unseen by the checker.
        wire bucket_expected = full_any != '0;
        wire bucket_possible = bucket_expected || unknown_any != '0;

        a_p2_slave_bucket :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && slave_event) || (src[GCTP_VETO_BUCKET] ? bucket_possible : !bucket_expected));
      end
    end
  endgenerate

  // CONFIGURATION AT BLOCK BOUNDARIES
  // A bank bit flips, and an active copy is loaded, in crossing c only when c is its unit's stage
  // for the first event of a block whose swap includes the group. A bank bit then flips exactly
  // once. A copy changes only in the cycle after its load and then holds the shadow of the load
  // cycle, and shadows hold still through the host hold window.
  logic [BANKS-1:0] bank_end_reg;
  logic [BANKS-1:0] bank_change_hist[2];
  logic [1:0] load_seen_reg;  // veto and generator loads so far in this crossing
  logic gen_load_hist;  // generator load in the crossing before
  logic [1:0] load_prev_reg;
  logic frame_ok_reg;  // a full crossing has been seen since the phase lock
  logic [VETO_COPY_W-1:0] veto_prev_reg;
  logic [GEN_COPY_W-1:0] gen_prev_reg;

  wire [BANKS-1:0] bank_change = bank_bits ^ bank_end_reg;
  wire [1:0] load_crossing = load_seen_reg | copy_loads;

  always_ff @(posedge clk) begin
    veto_prev_reg <= veto_copy;
    gen_prev_reg  <= gen_copy;
    if (!rst_n) begin
      bank_end_reg <= '0;
      bank_change_hist[0] <= '0;
      bank_change_hist[1] <= '0;
      load_seen_reg <= '0;
      gen_load_hist <= 1'b0;
      load_prev_reg <= '0;
      frame_ok_reg <= 1'b0;
    end else begin
      load_prev_reg <= copy_loads;
      if (xend) begin
        bank_end_reg <= bank_bits;
        bank_change_hist[0] <= bank_change;
        bank_change_hist[1] <= bank_change_hist[0];
        veto_end_reg <= veto_copy;
        load_seen_reg <= '0;
        gen_load_hist <= load_crossing[0];
        frame_ok_reg <= 1'b1;
      end else begin
        load_seen_reg <= load_crossing;
      end
    end
  end

  generate
    for (genvar x = 0; x < BANKS; x++) begin : g_bank
      localparam int GROUP = bank_group(x);
      localparam int OFFSET = bank_offset(x);
      localparam int CHANGE_LAG = (OFFSET < 0) ? -OFFSET : 0;
      localparam int EVENT_LAG = (OFFSET > 0) ? OFFSET : 0;
      wire changed = (CHANGE_LAG == 0) ? bank_change[x] : bank_change_hist[CHANGE_LAG-1][x];
      wire expected = swap_at[EVENT_LAG][GROUP];

      a_p4_bank_flip :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && frame_ok_reg) || changed == expected);
    end
  endgenerate

  wire [VETO_COPY_W-1:0] veto_shadow = {
    cfg_readout_busy_en,
    cfg_orbit_busy_en,
    cfg_ecr_guard_en,
    cfg_bucket_mask,
    cfg_busy_mask,
    cfg_deadtime,
    cfg_bucket_limit,
    cfg_bucket_window
  };
  wire [GEN_COPY_W-1:0] gen_shadow = {cfg_pgen_start, cfg_pgen_period, cfg_rgen_thresh};

  wire [51*IN_PORTS+PORT_MAP_W-1:0] other_shadow = {
    cfg_align_delay,
    cfg_align_tag_offset,
    cfg_align_error_mask,
    cfg_align_bit_mask,
    cfg_port_partition
  };
  logic hold_prev_reg;
  logic [VETO_COPY_W-1:0] veto_shadow_prev;
  logic [GEN_COPY_W-1:0] gen_shadow_prev;
  logic [51*IN_PORTS+PORT_MAP_W-1:0] other_shadow_prev;

  always_ff @(posedge clk) begin
    hold_prev_reg <= rst_n && host_hold;
    veto_shadow_prev <= veto_shadow;
    gen_shadow_prev <= gen_shadow;
    other_shadow_prev <= other_shadow;
  end

  a_p4_shadow_held :
  assert property (@(posedge clk) disable iff (checks_off)
      !(host_hold && hold_prev_reg) || (veto_shadow == veto_shadow_prev &&
      gen_shadow == gen_shadow_prev && other_shadow == other_shadow_prev));

  a_p4_veto_load_when :
  assert property (@(posedge clk) disable iff (checks_off)
      !(xend && frame_ok_reg) || load_crossing[1] == swap_at[VETO_OFFSET][GCTP_GRP_REGS]);

  a_p4_gen_load_when :
  assert property (@(posedge clk) disable iff (checks_off)
      !(xend && frame_ok_reg) || gen_load_hist == swap_at[0][GCTP_GRP_REGS]);

  a_p4_veto_copy_changes :
  assert property (@(posedge clk) disable iff (checks_off)
      veto_copy == veto_prev_reg || load_prev_reg[1]);

  a_p4_gen_copy_changes :
  assert property (@(posedge clk) disable iff (checks_off)
      gen_copy == gen_prev_reg || load_prev_reg[0]);

  a_p4_veto_copy_loaded :
  assert property (@(posedge clk) disable iff (checks_off)
      !load_prev_reg[1] || veto_copy == veto_shadow_prev);

  a_p4_gen_copy_loaded :
  assert property (@(posedge clk) disable iff (checks_off)
      !load_prev_reg[0] || gen_copy == gen_shadow_prev);

  // Aligner copies load in phase 0 of the crossing before the first event of a block.
  logic align_load_seen_reg;
  logic align_load_hist;

  wire  align_copy_load = phase_locked && phase == 4'd0 && align_swap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_load_seen_reg <= 1'b0;
      align_load_hist <= 1'b0;
    end else if (xend) begin
      align_load_seen_reg <= 1'b0;
      align_load_hist <= align_load_seen_reg || align_copy_load;
    end else if (align_copy_load) begin
      align_load_seen_reg <= 1'b1;
    end
  end

  a_p4_align_load_when :
  assert property (@(posedge clk) disable iff (checks_off)
      !(xend && frame_ok_reg) || align_load_hist == swap_at[0][GCTP_GRP_REGS]);

  // TIMING WORD LATENCY
  // The word of event n is on the port in local crossing n+8. Its L1A and trigger type are the
  // results held in crossing n+3, for the partition the port had for event n, and the trigger type
  // is zero without an L1A. A proof checks one free bit of the trigger type.
  logic [7:0] ttype_watch;

`ifdef GCTP_CORE_CHK_SYMBOLIC
  logic [2:0] ttype_bit_reg;

  always_ff @(posedge clk) ttype_bit_reg <= ttype_bit_reg;

  assign ttype_watch = 8'd1 << ttype_bit_reg;
`else
  assign ttype_watch = '1;
`endif

  logic [PARTS-1:0] l1a_hist[5];
  logic [PARTS-1:0] barred_hist[5];
  logic [8*PARTS-1:0] ttype_hist[5];
  logic [PORT_MAP_W-1:0] map_copy;
  logic [PORT_MAP_W-1:0] map_hist[8];
  logic [16*TW_PORTS-1:0] tw_prev_reg;
  logic [399:0] in_prev_reg;
  logic sources_seen_reg;

  wire [PORT_MAP_W-1:0] map_now = swap_at[0][GCTP_GRP_REGS] ? cfg_port_partition : map_copy;

  always_ff @(posedge clk) begin
    tw_prev_reg <= m_tw_data;
    in_prev_reg <= in_bits;
    if (!rst_n) begin
      map_copy <= '0;
      sources_seen_reg <= 1'b0;
      for (int k = 0; k < 5; k++) begin
        l1a_hist[k] <= '0;
        barred_hist[k] <= '0;
        ttype_hist[k] <= '0;
      end
      for (int k = 0; k < 8; k++) map_hist[k] <= '0;
    end else begin
      if (phase_locked && phase == 4'd0) sources_seen_reg <= 1'b1;
      if (xend) begin
        map_copy <= map_now;
        map_hist[0] <= map_now;
        l1a_hist[0] <= res_l1a;
        barred_hist[0] <= barred;
        ttype_hist[0] <= res_ttype;
        for (int k = 1; k < 8; k++) map_hist[k] <= map_hist[k-1];
        for (int k = 1; k < 5; k++) begin
          l1a_hist[k] <= l1a_hist[k-1];
          barred_hist[k] <= barred_hist[k-1];
          ttype_hist[k] <= ttype_hist[k-1];
        end
      end
    end
  end

  a_p5_tw_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      m_tw_valid == (phase_locked && phase == 4'd0));

  a_p5_tw_held :
  assert property (@(posedge clk) disable iff (checks_off)
      !(phase_locked && phase != 4'd0) || m_tw_data == tw_prev_reg);

`ifdef GCTP_CORE_CHK_SYMBOLIC
  // A proof follows one free event from its crossing to its word, which keeps the state small. The
  // event takes the results in crossing n+3. The port map is the active map of the timing unit,
  // which the configuration checks prove is the map of the event's block.
  logic pick_event;  // free in a proof
  logic picked_reg;
  logic [3:0] picked_age_reg;  // crossings since the event
  logic [PARTS-1:0] picked_l1a_reg;
  logic [PARTS-1:0] picked_barred_reg;
  logic [8*PARTS-1:0] picked_ttype_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_reg <= 1'b0;
      picked_age_reg <= 4'd0;
    end else if (xend) begin
      if (!picked_reg && pick_event && xing_valid) begin
        picked_reg <= 1'b1;
        picked_age_reg <= 4'd1;
      end else if (picked_reg && picked_age_reg != 4'd9) begin
        picked_age_reg <= picked_age_reg + 4'd1;
      end
      if (picked_reg && picked_age_reg == 4'd3) begin
        picked_l1a_reg <= res_l1a;
        picked_barred_reg <= barred;
        picked_ttype_reg <= res_ttype;
      end
    end
  end

  // The results a picked event takes already keep the dead-time and buckets, which makes the word
  // rule inductive. The first two invariants place the take after the checks start.
  a_inv_word_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !picked_reg || armed_reg[0]);

  a_inv_word_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(picked_reg && picked_age_reg >= 4'd2) || armed_reg == 2'b11);

  a_inv_word_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      !(picked_reg && picked_age_reg >= 4'd4) || (picked_l1a_reg & picked_barred_reg) == '0);

  wire word_check = xend && picked_reg && picked_age_reg == 4'd8;
  wire [PORT_MAP_W-1:0] word_map = map_active;
  wire [PARTS-1:0] word_l1a = picked_l1a_reg;
  wire [PARTS-1:0] word_barred = picked_barred_reg;
  wire [8*PARTS-1:0] word_ttype = picked_ttype_reg;
`else
  wire word_check = xend && valid_at[8];
  wire [PORT_MAP_W-1:0] word_map = map_hist[7];
  wire [PARTS-1:0] word_l1a = l1a_hist[4];
  wire [PARTS-1:0] word_barred = barred_hist[4];
  wire [8*PARTS-1:0] word_ttype = ttype_hist[4];
`endif

  generate
    for (genvar r = 0; r < TW_PORTS; r++) begin : g_tw
      wire [1:0] part = word_map[2*r+:2];
      wire in_build = {30'd0, part} < PARTS;
      wire l1a = in_build && word_l1a[part];
      wire [7:0] ttype = l1a ? word_ttype[8*part+:8] : 8'd0;
      wire [15:0] word = m_tw_data[16*r+:16];

      a_p5_tw_event :
      assert property (@(posedge clk) disable iff (checks_off)
          !word_check || word[2:0] == {part, l1a});

      a_p5_tw_ttype :
      assert property (@(posedge clk) disable iff (checks_off)
          !word_check || ((word[10:3] ^ ttype) & ttype_watch) == 8'd0);

      // The L1A that leaves the core keeps the dead-time and buckets of its partition.
      a_p2_word_rules :
      assert property (@(posedge clk) disable iff (checks_off)
          !(word_check && word[0] && in_build) || !word_barred[part]);

      a_p5_tw_no_event :
      assert property (@(posedge clk) disable iff (checks_off)
          !(xend && frame_ok_reg && !valid_at[8]) || word == 16'd0);
    end
  endgenerate

  // The port map of a block becomes active with the word of its first event, and only then.
  logic [PORT_MAP_W-1:0] map_active_prev_reg;
  logic map_load_prev_reg;

  wire [PORT_MAP_W-1:0] map_of_event = map_hist[7];

  always_ff @(posedge clk) begin
    map_active_prev_reg <= map_active;
    map_load_prev_reg   <= rst_n && xend && swap_at[7][GCTP_GRP_REGS];
  end

  a_p4_map_changes :
  assert property (@(posedge clk) disable iff (checks_off)
      map_active == map_active_prev_reg || map_load_prev_reg);

  a_p4_map_loaded :
  assert property (@(posedge clk) disable iff (checks_off)
      !map_load_prev_reg || map_active == map_of_event);

  // SOURCES OF THE MATRIX
  // The sources of event n are held through local crossing n and taken by the matrix in phase 0.
  a_p5_sources_held :
  assert property (@(posedge clk) disable iff (checks_off)
      !(phase_locked && phase != 4'd0) || in_bits == in_prev_reg);

  a_p5_sources_used :
  assert property (@(posedge clk) disable iff (checks_off)
      !(phase_locked && phase != 4'd0 && sources_seen_reg) || matrix_sources == in_bits);

  a_p5_sources_map :
  assert property (@(posedge clk) disable iff (checks_off)
      in_bits[383:0] == align_bits && in_bits[399:394] == 6'd0);

  generate
    if (ALIGN_W < 384) begin : g_align_pad
      a_p5_align_unused_zero :
      assert property (@(posedge clk) disable iff (checks_off) align_bits[383:ALIGN_W] == '0);
    end
  endgenerate

  // ALIGNER LATENCY
  // A word arriving in local crossing c is presented for event c+1+d, one word per crossing. Words
  // are taken once the phase is locked, so not in the cycle of the first strobe. The check reads
  // the aligner's own output, which the pattern generator of the stand-alone build can replace.
  localparam int WORD_W = 1 + 32 + 12 + 1;

  logic [IN_PORTS-1:0] cap_valid_reg;
  logic [WORD_W-1:0] cap_word_reg[IN_PORTS];
  logic [WORD_W-1:0] word_hist[IN_PORTS][ALIGN_HISTORY];  // crossing c-1-k at k
  logic [11:0] number_next_reg;  // number of crossing c+1 as predicted in crossing c
  logic [5:0] delay_copy[IN_PORTS];
  logic [11:0] offset_copy[IN_PORTS];
  logic [IN_PORTS-1:0] error_mask_copy;
  logic [31:0] bit_mask_copy[IN_PORTS];

  // A proof checks one free bit of the presented data.
  logic [31:0] data_watch;

`ifdef GCTP_CORE_CHK_SYMBOLIC
  logic [4:0] data_bit_reg;

  always_ff @(posedge clk) data_bit_reg <= data_bit_reg;

  assign data_watch = 32'd1 << data_bit_reg;
`else
  assign data_watch = '1;
`endif

  wire capture_on = phase_locked;
  wire align_load = swap_at[0][GCTP_GRP_REGS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg   <= '0;
      number_next_reg <= 12'd0;
      error_mask_copy <= '0;
      for (int p = 0; p < IN_PORTS; p++) begin
        for (int k = 0; k < ALIGN_HISTORY; k++) word_hist[p][k] <= '0;
        delay_copy[p] <= '0;
        offset_copy[p] <= '0;
        bit_mask_copy[p] <= '1;
      end
    end else begin
      for (int p = 0; p < IN_PORTS; p++) begin
        if (xend) begin
          cap_valid_reg[p] <= 1'b0;
          word_hist[p][0] <= cap_valid_reg[p] ? cap_word_reg[p] :
              {s_in_valid[p], s_in_parity[p], s_in_tag[12*p+:12], s_in_data[32*p+:32]};
          for (int k = 1; k < ALIGN_HISTORY; k++) word_hist[p][k] <= word_hist[p][k-1];
          if (align_load) begin
            delay_copy[p] <= cfg_align_delay[6*p+:6];
            offset_copy[p] <= cfg_align_tag_offset[12*p+:12];
            error_mask_copy[p] <= cfg_align_error_mask[p];
            bit_mask_copy[p] <= cfg_align_bit_mask[32*p+:32];
          end
        end else if (capture_on && s_in_valid[p] && !cap_valid_reg[p]) begin
          cap_valid_reg[p] <= 1'b1;
          cap_word_reg[p]  <= {1'b1, s_in_parity[p], s_in_tag[12*p+:12], s_in_data[32*p+:32]};
        end
      end
      if (xend) begin
        // After the lock crossing the next one is numbered 1.
        number_next_reg <= !valid_at[0] ? 12'd0 :
            !valid_at[1] ? ((ORBIT > 1) ? 12'd1 : 12'd0) : xing_bcid_next;
      end
    end
  end

  generate
    for (genvar p = 0; p < IN_PORTS; p++) begin : g_align
      wire [5:0] delay = align_load ? cfg_align_delay[6*p+:6] : delay_copy[p];
      wire [11:0] offset = align_load ? cfg_align_tag_offset[12*p+:12] : offset_copy[p];
      wire error_mask = align_load ? cfg_align_error_mask[p] : error_mask_copy[p];
      wire [31:0] bit_mask = align_load ? cfg_align_bit_mask[32*p+:32] : bit_mask_copy[p];
      wire [WORD_W-1:0] entry = word_hist[p][delay];
      wire captured = entry[WORD_W-1];
      wire parity_bad = ^entry[WORD_W-2:0];
      wire [12:0] tag_sum = {1'b0, number_next_reg} + {1'b0, offset};
      wire [12:0] tag_expected = (tag_sum >= ORBIT_LEN) ? tag_sum - ORBIT_LEN : tag_sum;
      wire tag_bad = entry[43:32] != tag_expected[11:0];
      wire offset_ok = {1'b0, offset} < ORBIT_LEN;
      wire used = captured && !(error_mask && (parity_bad || tag_bad));
      wire [31:0] expected = used ? (entry[31:0] & bit_mask) : 32'd0;
      wire checked = xend && valid_at[0] && delay < ALIGN_HISTORY && (offset_ok || !error_mask);

      a_p5_align_latency :
      assert property (@(posedge clk) disable iff (checks_off)
          !checked || ((align_raw[32*p+:32] ^ expected) & data_watch) == 32'd0);
    end
  endgenerate

  // PATTERN GENERATOR
  // The checker follows the control and range registers and the running flag and entry number of
  // the stand-alone pattern generator. A port that is not replaced shows the aligner output, and
  // a replaced port shows zero while the generator is stopped. Entry contents are not checked.
  generate
    if (STANDALONE != 0) begin : g_pattern
      localparam logic [17:0] CTRL_WORD = GCTP_REG_SA_PATTERN_CTRL[19:2];
      localparam logic [17:0] RANGE_WORD = GCTP_REG_SA_PATTERN_RANGE[19:2];
      localparam int REPLACED = (IN_PORTS < GCTP_PATTERN_PORTS) ? IN_PORTS : GCTP_PATTERN_PORTS;

      logic shadow_enable_reg;
      logic shadow_loop_reg;
      logic [7:0] shadow_ports_reg;
      logic [11:0] shadow_start_reg;
      logic [8:0] shadow_length_reg;
      logic enable_reg;
      logic loop_reg;
      logic [7:0] ports_reg;
      logic [11:0] start_reg;
      logic [7:0] last_entry_reg;
      logic running_reg;
      logic [7:0] next_entry_reg;

      wire write_done = sa_host_ack[GCTP_SA_PATTERN] && !sa_host_err[GCTP_SA_PATTERN] && host_write;
      wire [7:0] shadow_last_entry = (shadow_length_reg == 9'd0) ? 8'd0 :
          (shadow_length_reg > 9'd256) ? 8'd255 : shadow_length_reg[7:0] - 8'd1;

      // Settings and state for the event of the current crossing
      wire load = swap_at[0][GCTP_GRP_REGS];
      wire use_enable = load ? shadow_enable_reg : enable_reg;
      wire use_loop = load ? shadow_loop_reg : loop_reg;
      wire [7:0] use_ports = load ? shadow_ports_reg : ports_reg;
      wire [11:0] use_start = load ? shadow_start_reg : start_reg;
      wire [7:0] use_last_entry = load ? shadow_last_entry : last_entry_reg;
      wire prepared = valid_at[1];  // the crossing before was an event
      wire start_hit = prepared && use_enable && number_next_reg == use_start;
      wire running = prepared && use_enable && running_reg && !load;
      wire show = start_hit || running;
      wire [7:0] entry = start_hit ? 8'd0 : next_entry_reg;
      wire entry_last = entry == use_last_entry;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          shadow_enable_reg <= 1'b0;
          shadow_loop_reg <= 1'b0;
          shadow_ports_reg <= 8'd0;
          shadow_start_reg <= 12'd0;
          shadow_length_reg <= 9'd0;
          enable_reg <= 1'b0;
          loop_reg <= 1'b0;
          ports_reg <= 8'd0;
          start_reg <= 12'd0;
          last_entry_reg <= 8'd0;
          running_reg <= 1'b0;
          next_entry_reg <= 8'd0;
        end else begin
          if (write_done && host_addr == CTRL_WORD) begin
            shadow_enable_reg <= host_wdata[0];
            shadow_loop_reg   <= host_wdata[1];
            shadow_ports_reg  <= host_wdata[15:8];
          end
          if (write_done && host_addr == RANGE_WORD) begin
            shadow_start_reg  <= host_wdata[11:0];
            shadow_length_reg <= host_wdata[24:16];
          end
          if (xend) begin
            if (load) begin
              enable_reg <= shadow_enable_reg;
              loop_reg <= shadow_loop_reg;
              ports_reg <= shadow_ports_reg;
              start_reg <= shadow_start_reg;
              last_entry_reg <= shadow_last_entry;
            end
            running_reg <= show && (!entry_last || use_loop);
            next_entry_reg <= entry_last ? 8'd0 : entry + 8'd1;
          end
        end
      end

      for (genvar p = 0; p < IN_PORTS; p++) begin : g_port
        wire replaced = (p < REPLACED) && prepared && use_enable && use_ports[p];
        wire [31:0] bits = align_bits[32*p+:32];

        a_p5_pattern_pass :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && valid_at[0] && !replaced) || bits == align_raw[32*p+:32]);

        a_p5_pattern_idle :
        assert property (@(posedge clk) disable iff (checks_off)
            !(xend && valid_at[0] && replaced && !show) || bits == 32'd0);
      end
    end
  endgenerate

endmodule

// Proofs define shorter histories, which bound the limits and delays the checker covers.
`ifndef GCTP_CORE_CHK_BUCKETS
`define GCTP_CORE_CHK_BUCKETS 32
`endif
`ifndef GCTP_CORE_CHK_DELAYS
`define GCTP_CORE_CHK_DELAYS 64
`endif

bind gctp_core gctp_core_chk #(
    .ITEMS(ITEMS),
    .PARTS(PARTS),
    .IN_PORTS(IN_PORTS),
    .TW_PORTS(TW_PORTS),
    .ORBIT(ORBIT),
    .BUCKET_HISTORY(`GCTP_CORE_CHK_BUCKETS),
    .ALIGN_HISTORY(`GCTP_CORE_CHK_DELAYS),
    .STANDALONE(STANDALONE)
) u_core_chk (
    .matrix_sources(u_matrix.sources_reg),
    .bank_bits({
      u_veto.item_bank_reg,
      u_prescaler.bank_reg,
      u_bunch_group.item_bank_reg,
      u_bunch_group.map_bank_reg,
      u_matrix.item_bank_reg,
      u_matrix.table_bank_reg,
      u_matrix.select_bank_reg
    }),
    .veto_copy({
      u_veto.act_readout_busy_en_reg,
      u_veto.act_orbit_busy_en_reg,
      u_veto.act_ecr_guard_en_reg,
      u_veto.act_bucket_mask_reg,
      u_veto.act_busy_mask_reg,
      u_veto.act_deadtime_reg,
      u_veto.act_bucket_limit_reg,
      u_veto.act_bucket_window_reg
    }),
    .copy_loads({u_veto.regs_load, u_generators.load}),
    .align_swap(u_aligner.cfg_swap),
    .map_active(u_timing.u_word.map_active_reg),
    .gen_copy({
      u_generators.g_periodic[1].start_reg,
      u_generators.g_periodic[0].start_reg,
      u_generators.g_periodic[1].period_reg,
      u_generators.g_periodic[0].period_reg,
      u_generators.g_random[3].thresh_reg,
      u_generators.g_random[2].thresh_reg,
      u_generators.g_random[1].thresh_reg,
      u_generators.g_random[0].thresh_reg
    }),
    .*
);
