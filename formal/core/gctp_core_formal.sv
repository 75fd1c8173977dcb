// Formal environment of the core at the formal build size.
module gctp_core_formal #(
    parameter int ITEMS = 16,
    parameter int TERMS = 8,
    parameter int PARTS = 2,
    parameter int IN_PORTS = 1,
    parameter int TW_PORTS = 2,
    parameter int ORBIT = 12,
    parameter bit ALIGN_PLAIN = 1  // aligner delays and error masks written as 0
) (
    input logic clk,

    // FREE INPUTS, NEW EVERY CYCLE
    input logic first_strobe,
    input logic orbit_pulse,
    input logic [IN_PORTS-1:0] s_in_valid,
    input logic [32*IN_PORTS-1:0] s_in_data,
    input logic [12*IN_PORTS-1:0] s_in_tag,
    input logic [IN_PORTS-1:0] s_in_parity,
    input logic [TW_PORTS-1:0] busy_in,
    input logic [3*TW_PORTS-1:0] cal_req_in,
    input logic m_axis_tready,
    input logic [3:0] s_axi_awid,
    input logic [24:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awvalid,
    input logic [63:0] s_axi_wdata,
    input logic [7:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    input logic s_axi_bready,
    input logic [3:0] s_axi_arid,
    input logic [24:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    input logic s_axi_rready,

    // HOST CHOICES
    input logic host_go,
    input logic [4:0] host_kind,
    input logic [7:0] host_index,
    input logic [31:0] host_data,
    input logic [3:0] host_strb,
    input logic host_bready,

    // PROOF CHOICES
    input logic [PARTS-1:0] pick_l1a  // follow this partition's L1A of the counted event
);

  `include "gctp_defs.vh"

  // HOST CHOICES
  // Writes go to a small set of registers and tables. Table contents that are never written start
  // from any value. A zero aligner delay and no error masking keep the 64-crossing buffer and the
  // tag check out of the proofs.
  logic [19:0] pick_addr;

  wire  [ 3:0] item = host_index[3:0];
  wire  [19:0] part = {13'd0, host_index[0], 6'd0};

  always_comb begin
    case (host_kind)
      5'd0: pick_addr = GCTP_TAB_ITEM_ENABLE + {14'd0, item, 2'd0};
      5'd1: pick_addr = GCTP_TAB_ITEM_OUTPUT + {14'd0, item, 2'd0};
      5'd2: pick_addr = GCTP_TAB_ITEM_PRESCALE + {14'd0, item, 2'd0};
      5'd3: pick_addr = GCTP_TAB_ITEM_PSMODE + {14'd0, item, 2'd0};
      5'd4: pick_addr = GCTP_TAB_ITEM_TERMS + {14'd0, item, 2'd0};
      5'd5: pick_addr = GCTP_TAB_TERM_SELECT + {12'd0, host_index[5:0], 2'd0};
      5'd6: pick_addr = GCTP_REG_PART_CTRL + part;
      5'd7: pick_addr = GCTP_REG_PART_BUSY_MASK + part;
      5'd8: pick_addr = GCTP_REG_PART_DEADTIME + part;
      5'd9: pick_addr = GCTP_REG_PART_BUCKET + part + {16'd0, host_index[2:1], 2'd0};
      5'd10: pick_addr = GCTP_REG_PART_ONDEMAND + part;
      5'd11: pick_addr = GCTP_REG_LB_ARM;
      5'd12: pick_addr = GCTP_REG_LB_CMD;
      5'd13: pick_addr = GCTP_REG_PORT_PARTITION;
      5'd14: pick_addr = host_index[0] ? GCTP_REG_ALIGN_MASK : GCTP_REG_ALIGN_CFG;
      5'd15: pick_addr = GCTP_REG_RGEN_SEED + {15'd0, host_index[2:0], 2'd0};
      5'd16: pick_addr = GCTP_TAB_TERM_TABLE + {10'd0, host_index, 2'd0};
      5'd17: pick_addr = GCTP_TAB_BUNCH_GROUP + {14'd0, host_index[3:0], 2'd0};
      default: pick_addr = GCTP_TAB_ITEM_BGMASK + {14'd0, item, 2'd0};
    endcase
  end

  wire [31:0] pick_data = (ALIGN_PLAIN && host_kind == 5'd14 && !host_index[0]) ?
      {host_data[31:25], 1'b0, host_data[23:6], 6'd0} : host_data;

  `include "gctp_core_env.svh"

  // DEAD-TIME AND BUCKET INVARIANTS
  // Through a crossing the veto unit has already counted the event whose results are held, and the
  // checker counts it at the end of the crossing. After that event the checker's age of its newest
  // L1A equals the unit's events since the last L1A, and its age of the j-th newest L1A equals the
  // unit's stamp age of entry j until the checker's age saturates at 2^16. The rules only need ages
  // below 2^16, so past that the invariant leaves the stamp free.
  localparam int HISTORY = `GCTP_CORE_CHK_BUCKETS;
  localparam int STAMPS = GCTP_BUCKET_MAX;  // stamp entries of the unit
  localparam logic [16:0] AGE_TOP = 17'h10000;

  function automatic logic [16:0] older(input logic [16:0] age);
    return (age == AGE_TOP) ? age : age + 17'd1;
  endfunction

  // Entry of a stamp history, as a plain multiplexer rather than a shift by a product.
  function automatic logic [16:0] entry_of(input logic [17*STAMPS-1:0] stamps,
                                           input logic [5:0] index);
    entry_of = 17'd0;
    for (int j = 0; j < STAMPS; j++) if (index == 6'(j)) entry_of = stamps[17*j+:17];
  endfunction

  wire counted = u_core.u_core_chk.decided_event;
  wire [16:0] tick = u_core.u_veto.tick_reg;

  // Stages of the decision crossing already done in the current cycle: select in phase 1, compare
  // in phase 2, sources in phase 3.
  wire selected = u_core.phase_locked && u_core.phase >= 4'd2;
  wire compared = u_core.phase_locked && u_core.phase >= 4'd3;
  wire sourced = u_core.phase_locked && u_core.phase >= 4'd4;

  // The event flag of the decision stage is the checker's flag of crossing c-2, and no event is
  // seen before the phase lock.
  a_inv_valid :
  assert property (@(posedge clk) !boot_reg || u_core.dec_valid == u_core.u_core_chk.valid_at[2]);

  a_inv_lock :
  assert property (@(posedge clk)
      !boot_reg || u_core.phase_locked || u_core.u_core_chk.valid_hist == '0);

  generate
    for (genvar q = 0; q < PARTS; q++) begin : g_inv
      wire l1a = u_core.res_l1a[q];
      wire [16:0] since = u_core.u_veto.g_part[q].u_partition.since_reg;
      wire [5:0] count = u_core.u_veto.g_part[q].u_partition.count_reg;
      wire [17*STAMPS-1:0] stamps = u_core.u_veto.g_part[q].u_partition.stamps_reg;
      wire [16:0] oldest_reg = u_core.u_veto.g_part[q].u_partition.oldest_reg;
      wire expire_reg = u_core.u_veto.g_part[q].u_partition.expire_reg;
      wire [6:0] early = u_core.u_veto.g_part[q].u_partition.early_source_reg;
      wire [15:0] deadtime = u_core.u_veto.act_deadtime_reg[16*q+:16];
      wire [3:0] bucket_mask = u_core.u_veto.act_bucket_mask_reg[4*q+:4];
      wire [3:0] full;

      logic [16:0] age_next[HISTORY];

      always_comb begin
        for (int j = 0; j < HISTORY; j++) begin
          if (!counted) age_next[j] = u_core.u_core_chk.ages[q][j];
          else if (!l1a) age_next[j] = older(u_core.u_core_chk.ages[q][j]);
          else if (j == 0) age_next[j] = 17'd1;
          else age_next[j] = older(u_core.u_core_chk.ages[q][j-1]);
        end
      end

      // CHECKER AGES AGAINST THE UNIT
      always_comb if (boot_reg) a_inv_since : assert final (since == age_next[0]);

      for (genvar j = 0; j < HISTORY; j++) begin : g_entry
        wire [16:0] stamp_age = tick - stamps[17*j+:17];
        wire live = count > 6'(j);
        wire saturated = age_next[j] == AGE_TOP;

        always_comb
          if (boot_reg)
            a_inv_stamp : assert final (live ? saturated || stamp_age == age_next[j] : saturated);

        always_comb
          if (boot_reg) a_inv_age : assert final (u_core.u_core_chk.ages[q][j] <= AGE_TOP);
      end

      // STAGES OF THE DECISION CROSSING
      always_comb if (boot_reg) a_inv_count : assert final (count <= 6'(STAMPS));

      // Each stage register holds what its stage computed from state that stays still until the
      // decision in phase 9.
      wire [16:0] oldest_stamp = (count == 6'd0) ? tick : entry_of(stamps, count - 6'd1);
      wire [16:0] oldest_age = tick - oldest_stamp;

      always_comb
        if (boot_reg && selected) a_inv_oldest : assert final (oldest_reg == oldest_stamp);

      always_comb
        if (boot_reg && compared) a_inv_expire : assert final (expire_reg == oldest_age[16]);

      for (genvar b = 0; b < 4; b++) begin : g_bucket
        wire [5:0] limit = u_core.u_veto.act_bucket_limit_reg[24*q+6*b+:6];
        wire [15:0] window = u_core.u_veto.act_bucket_window_reg[64*q+16*b+:16];
        wire enabled = limit != 6'd0 && window != 16'd0;
        wire [5:0] limit_used = (limit > 6'(STAMPS)) ? 6'(STAMPS) : limit;
        wire [5:0] entry = (limit == 6'd0) ? 6'd0 : limit_used - 6'd1;
        wire have = u_core.u_veto.g_part[q].u_partition.g_bucket[b].u_bucket.have_reg;
        wire [16:0] stamp = u_core.u_veto.g_part[q].u_partition.g_bucket[b].u_bucket.stamp_reg;

        assign full[b] = u_core.u_veto.g_part[q].u_partition.g_bucket[b].u_bucket.full_reg;

        always_comb
          if (boot_reg && selected)
            a_inv_select :
            assert final (have == (enabled && count >= limit_used) &&
                          stamp == entry_of(stamps, entry));

        always_comb
          if (boot_reg && compared)
            a_inv_full : assert final (full[b] == (have && (tick - stamp) < {1'b0, window}));
      end

      always_comb
        if (boot_reg && sourced)
          a_inv_sources :
          assert final (early[GCTP_VETO_DEADTIME] == (since <= {1'b0, deadtime}) &&
                        early[GCTP_VETO_BUCKET] == |(full & bucket_mask));

      // ONE PICKED L1A
      // The harness follows one free L1A of the partition with its age and the number of newer
      // L1As, counted as the checker counts them. The picked L1A stands for the N-th newest L1A of
      // every limit N, so the bucket rule below covers every limit, where the checker's own history
      // covers only the first few. While the picked stamp is live and not saturated, it is the
      // unit's entry of its rank.
      logic picked_reg = 1'b0;
      logic [5:0] rank_reg;  // newer L1As, saturating
      logic [16:0] picked_age_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          picked_reg <= 1'b0;
        end else if (u_core.u_core_chk.xend && counted) begin
          if (picked_reg) begin
            if (l1a && rank_reg != 6'd63) rank_reg <= rank_reg + 6'd1;
            picked_age_reg <= older(picked_age_reg);
          end else if (l1a && pick_l1a[q]) begin
            picked_reg <= 1'b1;
            rank_reg <= 6'd0;
            picked_age_reg <= 17'd1;
          end
        end
      end

      wire [5:0] rank_next = (counted && l1a && rank_reg != 6'd63) ? rank_reg + 6'd1 : rank_reg;
      wire [16:0] picked_age_next = counted ? older(picked_age_reg) : picked_age_reg;
      wire [16:0] picked_stamp_age = tick - entry_of(stamps, rank_next);

      always_comb
        if (boot_reg && picked_reg) a_inv_picked_age : assert final (picked_age_reg <= AGE_TOP);

      always_comb
        if (boot_reg && picked_reg && picked_age_next != AGE_TOP && rank_next < 6'(STAMPS))
          a_inv_picked :
          assert final (count > rank_next && picked_stamp_age == picked_age_next);

      // An L1A of event n with the picked L1A as the N-th newest before it needs the picked L1A
      // at least W events old, for every selected bucket. The check holds in every cycle in which
      // the results are held.
      for (genvar b = 0; b < 4; b++) begin : g_pick
        wire selected = u_core.u_core_chk.g_part[q].g_bucket[b].selected;
        wire [5:0] limit = u_core.u_core_chk.g_part[q].g_bucket[b].limit;
        wire [15:0] window = u_core.u_core_chk.g_part[q].g_bucket[b].window;
        wire nth = picked_reg && limit != 6'd0 && rank_reg + 6'd1 == limit;

        always_comb
          if (boot_reg && counted && l1a && selected && window != 16'd0 && nth)
            a_p2_bucket_picked : assert final (picked_age_reg >= {1'b0, window});
      end

      // RESULTS
      // The checks of the checker hold in every cycle in which the results are held, not only in
      // the last one.
      wire [5:0] checker_count = u_core.u_core_chk.g_part[q].count;

      always_comb
        if (boot_reg && counted && l1a && checker_count != 6'd0)
          a_inv_deadtime :
          assert final (u_core.u_core_chk.g_part[q].since_last >
                        {1'b0, u_core.u_core_chk.g_part[q].deadtime});

      for (genvar b = 0; b < 4; b++) begin : g_rule
        wire checked = u_core.u_core_chk.g_part[q].g_bucket[b].checked;
        wire [5:0] limit = u_core.u_core_chk.g_part[q].g_bucket[b].limit;
        wire [15:0] window = u_core.u_core_chk.g_part[q].g_bucket[b].window;
        wire [16:0] nth_age = u_core.u_core_chk.g_part[q].g_bucket[b].nth_age;

        always_comb
          if (boot_reg && counted && l1a && checked && checker_count >= limit)
            a_inv_bucket : assert final (nth_age >= {1'b0, window});
      end
    end
  endgenerate

endmodule
