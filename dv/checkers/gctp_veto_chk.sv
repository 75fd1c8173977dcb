// Assertions bound to the veto unit.
module gctp_veto_chk #(
    parameter int ITEMS = 1024,
    parameter int PARTS = 4,
    parameter int BUSY_INPUTS = 32,
    parameter int STANDALONE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic dec_valid,
    input logic host_valid,
    input logic host_ack,
    input logic host_err,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic [ITEMS/8-1:0] tap_bits,
    input logic [BUSY_INPUTS-1:0] busy_sync,
    input logic [PARTS-1:0] res_l1a,
    input logic [8*PARTS-1:0] res_ttype,
    input logic [PARTS-1:0] res_tap_or,
    input logic [PARTS-1:0] res_veto,
    input logic [7*PARTS-1:0] res_veto_src,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,
    input logic [4*PARTS-1:0] act_bucket_mask_reg,
    input logic [BUSY_INPUTS*PARTS-1:0] act_busy_mask_reg,
    input logic [16*PARTS-1:0] act_deadtime_reg,
    input logic [24*PARTS-1:0] act_bucket_limit_reg,
    input logic [64*PARTS-1:0] act_bucket_window_reg,
    input logic slave_dec_active,
    input logic slave_dec_l1a,
    input logic [7:0] slave_dec_ttype
);

  localparam int LANES = ITEMS / 8;
  localparam int SRCS = 7;
  localparam int HISTORY = 32;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  // TAP STREAM BOOKKEEPING
  // The TAP stream of event n ends between phase 7 of local crossing n+1 and phase 6 of n+2, so
  // the stream last completed at phase 6 of the decision crossing is the one decided there.
  logic [LANES-1:0] tap_cur[8];
  logic [LANES-1:0] tap_done[8];
  logic [LANES-1:0] tap_pick[8];
  logic [LANES-1:0] tap_ref[8];
  logic tap_seen;
  logic [2:0] tap_next_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_seen <= 1'b0;
      tap_next_slot <= '0;
    end else if (tap_valid) begin
      tap_seen <= 1'b1;
      tap_next_slot <= tap_slot + 3'd1;
      tap_cur[tap_slot] <= tap_bits;
      if (tap_slot == 3'd7) begin
        for (int s = 0; s < 7; s++) tap_done[s] <= tap_cur[s];
        tap_done[7] <= tap_bits;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_locked && phase == 4'd6) begin
      for (int s = 0; s < 8; s++) begin
        if (tap_valid && tap_slot == 3'd7) tap_pick[s] <= (s == 7) ? tap_bits : tap_cur[s];
        else tap_pick[s] <= tap_done[s];
      end
    end
    if (phase_locked && phase == 4'd9) tap_ref <= tap_pick;
  end

  // RESULT BOOKKEEPING
  logic res_event;
  logic [BUSY_INPUTS-1:0] busy_sample;
  int unsigned since[PARTS];
  int unsigned event_count;
  int unsigned stamps[PARTS][$];
  logic [3:0] bucket_full[PARTS];
  wire result_cycle = phase_locked && phase == 4'd0 && res_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_event   <= 1'b0;
      busy_sample <= '0;
      event_count <= 0;
      for (int q = 0; q < PARTS; q++) begin
        since[q] <= NEVER;
        stamps[q].delete();
      end
    end else begin
      if (phase_locked && phase == 4'd9) res_event <= dec_valid;
      if (phase_locked && phase == 4'd0) busy_sample <= busy_sync;
      if (result_cycle) begin
        event_count <= event_count + 1;
        for (int q = 0; q < PARTS; q++) begin
          if (res_l1a[q]) begin
            since[q] <= 1;
            stamps[q].push_front(event_count);
            if (stamps[q].size() > HISTORY) void'(stamps[q].pop_back());
          end else if (since[q] != NEVER) begin
            since[q] <= since[q] + 1;
          end
        end
      end
    end
  end

  // Live tokens for the event on the results, counted from the checker's own L1A list.
  always_comb begin
    for (int q = 0; q < PARTS; q++) begin
      for (int b = 0; b < 4; b++) begin
        int unsigned limit;
        int unsigned window;
        int unsigned live;
        limit  = act_bucket_limit_reg[24*q+6*b+:6];
        window = act_bucket_window_reg[64*q+16*b+:16];
        if (limit > HISTORY) limit = HISTORY;
        live = 0;
        for (int i = 0; i < stamps[q].size(); i++) begin
          if (event_count - stamps[q][i] < window) live++;
        end
        bucket_full[q][b] = limit != 0 && window != 0 && live >= limit;
      end
    end
  end

  // SLAVE DECISION OF THE EVENT ON THE RESULTS
  // The stand-alone build takes the L1A and trigger type of partition 0 from the slave interface.
  // The copy is taken with the results, so it stays with them until the next decision.
  logic slave_res_reg;
  logic slave_l1a_reg;
  logic [7:0] slave_ttype_reg;
  logic [PARTS-1:0] slave_res;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slave_res_reg   <= 1'b0;
      slave_l1a_reg   <= 1'b0;
      slave_ttype_reg <= 8'd0;
    end else if (phase_locked && phase == 4'd9) begin
      slave_res_reg   <= slave_dec_active;
      slave_l1a_reg   <= slave_dec_l1a;
      slave_ttype_reg <= slave_dec_ttype;
    end
  end

  always_comb begin
    slave_res = '0;
    if (STANDALONE != 0) slave_res[0] = slave_res_reg;
  end

  // HOST HANDSHAKE
  a_host_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_valid);
  a_host_err_ack :
  assert property (@(posedge clk) disable iff (!rst_n) host_err |-> host_ack);
  a_host_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |=> !host_ack);

  // NO UNKNOWN OUTPUTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        res_l1a,
        res_ttype,
        res_tap_or,
        res_veto,
        res_veto_src,
        tav_valid,
        tav_slot,
        tav_bits,
        host_ack,
        host_err
      }
  ));

  // TAP STREAM ORDER AND PERIOD
  a_tap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_seen |-> tap_slot == tap_next_slot);
  a_tap_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_slot == 3'd7 |-> ##10 (tap_valid && tap_slot == 3'd7));

  // TAV STREAM SCHEDULE
  a_tav_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid |-> phase_locked && phase >= 4'd1 && phase <= 4'd8 && tav_slot == phase - 4'd1);
  a_tav_every :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_locked && phase == 4'd0 |=> tav_valid [* 8]);

  // TAV IMPLIES TAP
  a_tav_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid |-> (tav_bits & ~tap_ref[tav_slot]) == '0);

  // RESULTS HELD THROUGH THE CROSSING
  // Checked on the whole vectors outside the partition loop. Verilator takes $past, $stable and
  // every delay of a signal declared inside a generate loop from the loop's first iteration.
  a_results_held :
  assert property (@(posedge clk) disable iff (!rst_n) phase_locked && phase != 4'd0 && $past(
      phase_locked
  ) |-> $stable(
      {res_l1a, res_ttype, res_tap_or, res_veto, res_veto_src}
  ));

  generate
    for (genvar q = 0; q < PARTS; q++) begin : g_part
      wire [SRCS-1:0] src = res_veto_src[SRCS*q+:SRCS];
      wire [BUSY_INPUTS-1:0] mask = act_busy_mask_reg[BUSY_INPUTS*q+:BUSY_INPUTS];
      wire slave = slave_res[q];

      // RESULT CONSISTENCY
      a_l1a_tap :
      assert property (@(posedge clk) disable iff (!rst_n) res_l1a[q] && !slave |-> res_tap_or[q]);
      a_l1a_veto :
      assert property (@(posedge clk) disable iff (!rst_n) res_l1a[q] && !slave |-> !res_veto[q]);
      a_veto_sources :
      assert property (@(posedge clk) disable iff (!rst_n) res_veto[q] == (|src));
      a_ttype_l1a :
      assert property (@(posedge clk) disable iff (!rst_n)
          res_ttype[8*q+:8] != 8'd0 |-> res_l1a[q]);

      // SIMPLE DEAD-TIME
      a_deadtime :
      assert property (@(posedge clk) disable iff (!rst_n)
          result_cycle && res_l1a[q] && !slave |-> since[q] > act_deadtime_reg[16*q+:16]);

      // LEAKY BUCKETS
      a_bucket :
      assert property (@(posedge clk) disable iff (!rst_n)
          result_cycle && res_l1a[q] && !slave |->
          (bucket_full[q] & act_bucket_mask_reg[4*q+:4]) == 4'd0);

      // A MASKED BUSY NEVER VETOES
      a_busy_mask :
      assert property (@(posedge clk) disable iff (!rst_n)
          result_cycle |-> src[0] == |(busy_sample & mask));

      // SLAVE MODE
      // The upstream decision is taken whatever the local veto. Dead-time and buckets still count
      // the upstream L1As and raise their sources, which only veto in local mode.
      if (STANDALONE != 0 && q == 0) begin : g_slave
        a_slave_l1a :
        assert property (@(posedge clk) disable iff (!rst_n) slave |-> res_l1a[q] == slave_l1a_reg);
        a_slave_ttype :
        assert property (@(posedge clk) disable iff (!rst_n)
            slave |-> res_ttype[8*q+:8] == (slave_l1a_reg ? slave_ttype_reg : 8'd0));
        a_slave_deadtime :
        assert property (@(posedge clk) disable iff (!rst_n)
            result_cycle && slave |-> src[2] == (since[q] <= act_deadtime_reg[16*q+:16]));
        a_slave_bucket :
        assert property (@(posedge clk) disable iff (!rst_n)
            result_cycle && slave |-> src[3] == |(bucket_full[q] & act_bucket_mask_reg[4*q+:4]));
      end
    end
  endgenerate

endmodule

bind gctp_veto gctp_veto_chk #(
    .ITEMS(ITEMS),
    .PARTS(PARTS),
    .BUSY_INPUTS(BUSY_INPUTS),
    .STANDALONE(STANDALONE)
) u_veto_chk (.*);
