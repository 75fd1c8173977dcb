// Core assertions of the isolation, counter conservation and record proofs, for simulation.
module gctp_formal_props_chk #(
    parameter int ITEMS = 1024,
    parameter int PARTS = 4,
    parameter int IN_PORTS = 12,
    parameter int TW_PORTS = 32
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE
    input logic [3:0] phase,
    input logic phase_locked,
    input logic xing_valid,
    input logic blk_first,
    input logic blk_parity,
    input logic [6:0] blk_swap,

    // BUSY AND CALIBRATION
    input logic [TW_PORTS-1:0] busy_sync,
    input logic [TW_PORTS*PARTS-1:0] cfg_busy_mask,
    input logic [2*TW_PORTS-1:0] cfg_port_partition,
    input logic [3*TW_PORTS-1:0] cal_type,
    input logic [399:0] in_bits,
    input logic m_tw_valid,
    input logic [16*TW_PORTS-1:0] m_tw_data,

    // EVENT STREAMS AND RESULTS
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic [ITEMS/8-1:0] tbp_bits,
    input logic tbp_blk_first,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic [ITEMS/8-1:0] tap_bits,
    input logic tap_blk_first,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,
    input logic [TW_PORTS-1:0] busy_sample,
    input logic [PARTS-1:0] res_l1a,
    input logic [PARTS-1:0] res_tap_or,
    input logic [PARTS-1:0] res_veto,
    input logic [7*PARTS-1:0] res_veto_src,
    input logic [32*PARTS-1:0] rec_l1id,

    // COUNTER READS
    input logic cnt_rd_valid,
    input logic cnt_rd_open,
    input logic [9:0] cnt_rd_group,
    input logic cnt_rd_ack,
    input logic [191:0] cnt_rd_data,
    input logic cnt_closed_ready,

    // RECORDS
    input logic [1:0] cfg_ro_window,
    input logic [3:0] cfg_ro_enable,
    input logic [PARTS-1:0] cfg_readout_busy_en,
    input logic slave_dec_active,
    input logic [127:0] m_axis_tdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic ev_readout_overflow
);

  localparam int LANES = ITEMS / 8;
  localparam int SPEC_COUNTERS = 3568;
  localparam int TW_DELAY = 8;
  localparam int REGS = 0;  // LB_ARM bit of the REGS group

  // Checks start two cycles after reset.
  logic [1:0] armed_reg;

  always_ff @(posedge clk) armed_reg <= {armed_reg[0], rst_n};

  wire checks_off = !rst_n || armed_reg != 2'b11;

  // CROSSING FRAME
  // Per-crossing signals are compared in phase 9, the last cycle of their crossing.
  wire xend = phase_locked && phase == 4'd9;
  wire regs_swap = blk_first && blk_swap[REGS];

  logic [TW_DELAY:1] valid_hist;
  logic [TW_DELAY:1] parity_hist;
  logic [TW_DELAY:1] first_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_hist  <= '0;
      parity_hist <= '0;
      first_hist  <= '0;
    end else if (xend) begin
      valid_hist  <= {valid_hist[TW_DELAY-1:1], xing_valid};
      parity_hist <= {parity_hist[TW_DELAY-1:1], blk_parity};
      first_hist  <= {first_hist[TW_DELAY-1:1], blk_first && xing_valid};
    end
  end

  // ACTIVE REGS COPIES OF EACH EVENT
  // The shadow is taken at the first crossing of a block that swaps REGS, inside the hold window.
  logic [TW_PORTS*PARTS-1:0] mask_active;
  logic [2*TW_PORTS-1:0] map_active;
  logic [1:0] window_active;
  logic [3:0] enable_active;
  logic [PARTS-1:0] busy_en_active;
  logic [TW_PORTS*PARTS-1:0] mask_hist[1:3];
  logic [2*TW_PORTS-1:0] map_hist[1:TW_DELAY];
  logic [3:0] enable_hist[1:3];
  logic [PARTS-1:0] busy_en_hist[1:3];

  wire [TW_PORTS*PARTS-1:0] mask_now = regs_swap ? cfg_busy_mask : mask_active;
  wire [2*TW_PORTS-1:0] map_now = regs_swap ? cfg_port_partition : map_active;
  wire [3:0] enable_now = regs_swap ? cfg_ro_enable : enable_active;
  wire [PARTS-1:0] busy_en_now = regs_swap ? cfg_readout_busy_en : busy_en_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_active <= '0;
      map_active <= '0;
      window_active <= '0;
      enable_active <= '0;
      busy_en_active <= '0;
      for (int k = 1; k <= 3; k++) begin
        mask_hist[k] <= '0;
        enable_hist[k] <= '0;
        busy_en_hist[k] <= '0;
      end
      for (int k = 1; k <= TW_DELAY; k++) map_hist[k] <= '0;
    end else if (xend) begin
      mask_active <= mask_now;
      map_active <= map_now;
      enable_active <= enable_now;
      busy_en_active <= busy_en_now;
      mask_hist[1] <= mask_now;
      map_hist[1] <= map_now;
      enable_hist[1] <= enable_now;
      busy_en_hist[1] <= busy_en_now;
      for (int k = 2; k <= 3; k++) begin
        mask_hist[k] <= mask_hist[k-1];
        enable_hist[k] <= enable_hist[k-1];
        busy_en_hist[k] <= busy_en_hist[k-1];
      end
      for (int k = 2; k <= TW_DELAY; k++) map_hist[k] <= map_hist[k-1];
    end
  end

  // BUSY ISOLATION
  // The sample of local crossing c-1 belongs to the decision of event c-3, whose results are
  // held in crossing c.
  logic [TW_PORTS-1:0] sample_reg;
  logic [TW_PORTS-1:0] sample_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_reg <= '0;
      sample_prev_reg <= '0;
    end else begin
      if (phase_locked && phase == 4'd0) sample_reg <= busy_sync;
      if (xend) sample_prev_reg <= sample_reg;
    end
  end

  wire [TW_PORTS*PARTS-1:0] mask_decided = mask_hist[3];

  generate
    for (genvar q = 0; q < PARTS; q++) begin : g_part
      wire expected = valid_hist[3] && |(sample_prev_reg & mask_decided[TW_PORTS*q+:TW_PORTS]);

      a_busy_isolation :
      assert property (@(posedge clk) disable iff (checks_off)
          xend |-> res_veto_src[7*q] == expected)
      else
        $error(
            "busy veto of partition %0d is %0d, masked samples give %0d",
            q,
            res_veto_src[7*q],
            expected
        );
    end
  endgenerate

  // CALIBRATION ISOLATION
  logic [3:0] cal_expected;
  logic [TW_PORTS-1:0] granted;

  always_comb begin
    cal_expected = 4'd0;
    for (int r = 0; r < TW_PORTS; r++) begin
      granted[r] = cal_type[3*r+:3] != 3'd0;
      if (granted[r] && int'(map_now[2*r+:2]) < PARTS) cal_expected[map_now[2*r+:2]] = 1'b1;
    end
  end

  a_cal_isolation :
  assert property (@(posedge clk) disable iff (checks_off) xend |-> in_bits[393:390] == cal_expected)
  else
    $error(
        "calibration inputs %b, grants give %b", $sampled(in_bits[393:390]), $sampled(cal_expected)
    );

  a_cal_one_grant :
  assert property (@(posedge clk) disable iff (checks_off) xend |-> $onehot0(granted))
  else $error("calibration grants %b for one event", granted);

  logic [3*TW_PORTS-1:0] type_hist[1:TW_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= TW_DELAY; k++) type_hist[k] <= '0;
    end else if (xend) begin
      type_hist[1] <= cal_type;
      for (int k = 2; k <= TW_DELAY; k++) type_hist[k] <= type_hist[k-1];
    end
  end

  wire [3*TW_PORTS-1:0] type_sent = type_hist[TW_DELAY];
  wire [2*TW_PORTS-1:0] map_sent = map_hist[TW_DELAY];

  generate
    for (genvar r = 0; r < TW_PORTS; r++) begin : g_port
      a_tw_calibration :
      assert property (@(posedge clk) disable iff (checks_off)
          xend && valid_hist[TW_DELAY] |->
          m_tw_data[16*r+13+:3] == type_sent[3*r+:3] && m_tw_data[16*r+1+:2] == map_sent[2*r+:2])
      else
        $error(
            "timing word of port %0d carries %h, grant %0d partition %0d",
            r,
            m_tw_data[16*r+:16],
            type_sent[3*r+:3],
            map_sent[2*r+:2]
        );
    end
  endgenerate

  // COUNTER CONSERVATION
  // A reference count per counter and block parity, taken when the engine sees each event: its
  // stream beat, or phase 2 of the crossing holding its inputs, busy sample or results. The
  // closed set takes the block that just ended in local crossing n0+3 of the next block.
  longint unsigned ref_count[2][SPEC_COUNTERS];
  longint unsigned closed_count[SPEC_COUNTERS];
  logic tbp_parity_reg;
  logic tap_parity_reg;

  wire tbp_parity = (tbp_slot == 3'd0) ? tbp_parity_reg ^ tbp_blk_first : tbp_parity_reg;
  wire tap_parity = (tap_slot == 3'd0) ? tap_parity_reg ^ tap_blk_first : tap_parity_reg;
  wire capture = phase_locked && phase == 4'd2;
  wire changeover = phase_locked && phase == 4'd0 && valid_hist[3] && first_hist[3];
  wire block_start = phase_locked && phase == 4'd0 && blk_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbp_parity_reg <= 1'b0;
      tap_parity_reg <= 1'b0;
      // whole-array assignments, because per-element loops over the counters cost the
      // simulator most of a top-level run even when their branch is not taken
      ref_count[0] = '{default: 0};
      ref_count[1] = '{default: 0};
      closed_count = '{default: 0};
    end else begin
      if (tbp_valid && tbp_slot == 3'd0) tbp_parity_reg <= tbp_parity;
      if (tap_valid && tap_slot == 3'd0) tap_parity_reg <= tap_parity;

      if (changeover) closed_count = ref_count[!parity_hist[3]];

      // a new block of parity p starts from zero, its older namesake being closed and drained
      if (block_start) ref_count[blk_parity] = '{default: 0};

      if (tbp_valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (tbp_bits[l]) ref_count[tbp_parity][tbp_slot*LANES+l]++;
        end
      end
      if (tap_valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (tap_bits[l]) ref_count[tap_parity][1024+tap_slot*LANES+l]++;
        end
      end
      if (tav_valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (tav_bits[l]) ref_count[parity_hist[3]][2048+tav_slot*LANES+l]++;
        end
      end
      if (capture && xing_valid) begin
        for (int b = 0; b < 400; b++) begin
          if (in_bits[b] && (b < 32 * IN_PORTS || b >= 384)) ref_count[blk_parity][3072+b]++;
        end
      end
      if (capture && valid_hist[2]) begin
        for (int r = 0; r < TW_PORTS; r++) begin
          if (busy_sample[r]) ref_count[parity_hist[2]][3472+r]++;
        end
      end
      if (capture && valid_hist[3]) begin
        for (int q = 0; q < PARTS; q++) begin
          logic [9:0] kinds;
          kinds = {res_veto_src[7*q+:7], res_veto[q], res_tap_or[q], res_l1a[q]};
          for (int k = 0; k < 10; k++) begin
            if (kinds[k]) ref_count[parity_hist[3]][3504+16*q+k]++;
          end
        end
      end
    end
  end

  // Reads: the ready flag is followed over the whole request, and the open set must not change
  // over during it.
  logic rd_seen_reg;
  logic ready_all_reg;
  logic ready_none_reg;
  logic open_parity_reg;
  logic open_same_reg;
  wire  rd_first = cnt_rd_valid && !rd_seen_reg;
  wire  open_parity = parity_hist[3];
  wire  ready_all = (rd_first || ready_all_reg) && cnt_closed_ready;
  wire  ready_none = (rd_first || ready_none_reg) && !cnt_closed_ready;
  wire  rd_open_parity = rd_first ? open_parity : open_parity_reg;
  wire  open_same = (rd_first || open_same_reg) && open_parity == rd_open_parity;

  always_ff @(posedge clk) begin
    if (!rst_n || cnt_rd_ack) rd_seen_reg <= 1'b0;
    else if (cnt_rd_valid) rd_seen_reg <= 1'b1;
    ready_all_reg   <= ready_all;
    ready_none_reg  <= ready_none;
    open_parity_reg <= rd_open_parity;
    open_same_reg   <= open_same;
  end

  // The comparison is made at the edge that ends the ack cycle and checked at the next edge.
  bit closed_ok;
  bit open_ok;

  always @(posedge clk) begin
    closed_ok = 1'b1;
    open_ok   = 1'b1;
    if (rst_n && cnt_rd_ack) begin
      for (int j = 0; j < 4; j++) begin
        int k;
        longint unsigned closed_value;
        longint unsigned open_value;
        k = 4 * cnt_rd_group + j;
        closed_value = (k < SPEC_COUNTERS) ? closed_count[k] : 0;
        open_value = (k < SPEC_COUNTERS) ? ref_count[rd_open_parity][k] : 0;
        if (!cnt_rd_open && ready_all && cnt_rd_data[48*j+:48] != closed_value[47:0])
          closed_ok = 1'b0;
        if (!cnt_rd_open && ready_none && cnt_rd_data[48*j+:48] != 48'd0) closed_ok = 1'b0;
        if (cnt_rd_open && open_same && cnt_rd_data[48*j+:48] > open_value[47:0]) open_ok = 1'b0;
      end
    end
  end

  a_counters_closed :
  assert property (@(posedge clk) disable iff (checks_off) closed_ok)
  else $error("a_counters_closed: closed counter read differs from the closed block's counts");

  a_counters_open :
  assert property (@(posedge clk) disable iff (checks_off) open_ok)
  else $error("a_counters_open: open counter read above the counts of the block so far");

  // RECORDS
  // Every L1A of a partition with readout enabled is owed a record. One whose partition also
  // enables readout busy is guarded and must never be dropped; while nothing has been dropped,
  // records leave in L1A order with their own partition and L1ID. In slave mode the readout busy
  // cannot stop an upstream L1A, so a record is guarded only when no decision of the last four
  // crossings was taken in slave mode.
  logic [4:0] slave_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) slave_hist <= '0;
    else if (xend) slave_hist <= {slave_hist[3:0], slave_dec_active};
  end

  wire local_mode = !slave_dec_active && slave_hist == '0;
  typedef struct {
    logic [1:0]  part;
    logic [31:0] l1id;
    bit          guarded;
  } owed_t;

  owed_t owed[$];
  int fill_at[PARTS];
  bit dropped;
  bit overflow_seen;
  bit in_record;
  bit header_ok;
  bit header_owed;
  bit overflow_guarded;
  wire header = m_axis_tvalid && m_axis_tready && !in_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed.delete();
      dropped = 1'b0;
      overflow_seen = 1'b0;
      in_record = 1'b0;
      for (int p = 0; p < PARTS; p++) fill_at[p] = -1;
    end else begin
      // L1IDs of event c-4, held for crossing c
      if (phase_locked && phase == 4'd0) begin
        for (int p = 0; p < PARTS; p++) begin
          if (fill_at[p] >= 0 && fill_at[p] < owed.size())
            owed[fill_at[p]].l1id = rec_l1id[32*p+:32];
          fill_at[p] = -1;
        end
      end

      // records of event c-3, and a drop among them only for an unguarded partition
      overflow_guarded = 1'b0;
      if (ev_readout_overflow) overflow_seen = 1'b1;
      if (xend) begin
        bit all_guarded;
        all_guarded = 1'b1;
        for (int p = 0; p < PARTS; p++) begin
          if (valid_hist[3] && res_l1a[p] && enable_hist[3][p]) begin
            owed_t entry;
            entry.part = 2'(p);
            entry.l1id = '0;
            entry.guarded = busy_en_hist[3][p] && local_mode;
            if (!entry.guarded) all_guarded = 1'b0;
            owed.push_back(entry);
            fill_at[p] = owed.size() - 1;
          end
        end
        if (overflow_seen) begin
          overflow_guarded = all_guarded;
          dropped = 1'b1;
        end
        overflow_seen = 1'b0;
      end

      header_ok   = 1'b1;
      header_owed = 1'b1;
      if (header && !dropped) begin
        if (owed.size() == 0) begin
          header_owed = 1'b0;
        end else begin
          header_ok = m_axis_tdata[49:48] == owed[0].part && m_axis_tdata[31:0] == owed[0].l1id;
          void'(owed.pop_front());
          for (int p = 0; p < PARTS; p++) if (fill_at[p] >= 0) fill_at[p]--;
        end
      end
      if (m_axis_tvalid && m_axis_tready) in_record = !m_axis_tlast;
    end
  end

  a_records_guarded :
  assert property (@(posedge clk) disable iff (checks_off) !overflow_guarded)
  else $error("a_records_guarded: record dropped from a crossing that readout busy guards");

  a_records_owed :
  assert property (@(posedge clk) disable iff (checks_off) header_owed)
  else $error("a_records_owed: record of partition %0d sent with none owed", m_axis_tdata[49:48]);

  a_records_order :
  assert property (@(posedge clk) disable iff (checks_off) header_ok)
  else $error("a_records_order: record header %h is not the oldest owed one", m_axis_tdata[63:0]);

endmodule

bind gctp_core gctp_formal_props_chk #(
    .ITEMS(ITEMS),
    .PARTS(PARTS),
    .IN_PORTS(IN_PORTS),
    .TW_PORTS(TW_PORTS)
) u_formal_props_chk (.*);
