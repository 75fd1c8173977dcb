// Assertions bound to the counter engine, with a reference count per counter and set.
module gctp_counters_chk #(
    parameter int ITEMS = 1024,
    parameter int PARTS = 4,
    parameter int IN_PORTS = 12,
    parameter int TW_PORTS = 32,
    localparam int WINDOWS =
    ((3 * ITEMS + 32 * IN_PORTS + 16 + 4 * ((TW_PORTS + 3) / 4) + 16 * PARTS) / 4 + 3) / 4,
    localparam int ADDR_W = $clog2(4 * WINDOWS)
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic xing_valid,
    input logic blk_parity,
    input logic dec_valid,
    input logic dec_blk_first,
    input logic [399:0] in_bits,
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
    input logic cnt_rd_valid,
    input logic cnt_rd_open,
    input logic [9:0] cnt_rd_group,
    input logic cnt_rd_ack,
    input logic [191:0] cnt_rd_data,
    input logic cnt_closed_ready,
    input logic cnt_draining,
    input logic ev_closed_ready,

    // INTERNALS
    input logic ram_en0,
    input logic ram_en1,
    input logic ram_we0,
    input logic ram_we1,
    input logic [ADDR_W-1:0] ram_addr0,
    input logic [ADDR_W-1:0] ram_addr1,
    input logic [191:0] wdata0,
    input logic [191:0] wdata1,
    input logic [128*WINDOWS-1:0] front0,
    input logic [128*WINDOWS-1:0] front1,
    input logic pass_active
);

  // LAYOUT
  localparam int LANES = ITEMS / 8;
  localparam int SPEC_COUNTERS = 3568;
  localparam int EXT_INPUTS = 32 * IN_PORTS;
  localparam int BUSY_BASE = 3 * ITEMS + EXT_INPUTS + 16;
  localparam int PART_BASE = BUSY_BASE + 4 * ((TW_PORTS + 3) / 4);
  localparam int ROWS = (PART_BASE + 16 * PARTS) / 4;
  localparam int DEPTH = 4 * WINDOWS;
  localparam int COUNTERS = 4 * DEPTH;
  localparam int PHASES = 10;
  localparam int ACK_BOUND = PHASES + 3;  // one crossing of wait, then RAM and answer
  localparam int FLUSH_BOUND = 256;  // crossings
  localparam int DRAIN_CYCLES = PHASES * WINDOWS + 1;  // from the changeover cycle to the ready

  // Physical index of each specification index, -1 for counters the build does not have.
  int phys_of[SPEC_COUNTERS];

  initial begin
    for (int k = 0; k < SPEC_COUNTERS; k++) begin
      int item;
      int b;
      phys_of[k] = -1;
      item = k % 1024;
      if (k < 3072) begin
        if (item < ITEMS) phys_of[k] = (k / 1024) * ITEMS + item;
      end else if (k < 3472) begin
        b = k - 3072;
        if (b < EXT_INPUTS) phys_of[k] = 3 * ITEMS + b;
        else if (b >= 384) phys_of[k] = 3 * ITEMS + EXT_INPUTS + b - 384;
      end else if (k < 3504) begin
        if (k - 3472 < TW_PORTS) phys_of[k] = BUSY_BASE + k - 3472;
      end else begin
        if ((k - 3504) / 16 < PARTS && (k - 3504) % 16 < 10) phys_of[k] = PART_BASE + k - 3504;
      end
    end
    if (ITEMS == 1024 && PARTS == 4 && IN_PORTS == 12 && TW_PORTS == 32) begin
      if (ROWS != 892 || WINDOWS != 223) $error("central build has %0d rows", ROWS);
      // the specification's bound on a drain, counted from the changeover crossing
      if (WINDOWS > 240) $error("drain of %0d crossings", WINDOWS);
    end
  end

  // EVENT HISTORY
  // par_hist[d] is the block parity of event c-d from phase 1 of local crossing c to phase 0 of
  // c+1, event_hist[d] its event flag from phase 2, sampled after xing_valid settles in the
  // crossing of the lock.
  logic [3:0] par_hist;
  logic [3:0] event_hist;
  logic tbp_par;
  logic tap_par;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      par_hist <= '0;
      event_hist <= '0;
      tbp_par <= 1'b0;
      tap_par <= 1'b0;
    end else begin
      if (phase_locked && phase == 4'd0) par_hist <= {par_hist[2:0], blk_parity};
      if (phase_locked && phase == 4'd1) event_hist <= {event_hist[2:0], xing_valid};
      if (tbp_valid && tbp_slot == 3'd0) tbp_par <= tbp_par ^ tbp_blk_first;
      if (tap_valid && tap_slot == 3'd0) tap_par <= tap_par ^ tap_blk_first;
    end
  end

  // The set of event c-3 is the open set for the whole of local crossing c.
  wire open_set = (phase_locked && phase == 4'd0) ? par_hist[2] : par_hist[3];
  wire beat_tbp_par = (tbp_slot == 3'd0) ? tbp_par ^ tbp_blk_first : tbp_par;
  wire beat_tap_par = (tap_slot == 3'd0) ? tap_par ^ tap_blk_first : tap_par;
  wire capture = phase_locked && phase == 4'd2;

  // REFERENCE
  // Increments seen in one cycle are applied at the next edge, the edge where the engine's front
  // counters take them. So in every cycle ref_count - front is what the RAM must hold once the
  // counter's last snapshot is written.
  longint unsigned ref_count[2][COUNTERS];
  longint unsigned shadow[2][COUNTERS];
  bit written[2][DEPTH];
  int unsigned age[2][DEPTH];
  bit dirty[2][DEPTH];
  int pending_index[$];
  bit pending_set[$];
  logic open_prev;

  function automatic logic [7:0] front_of(input bit set, input int p);
    return set ? front1[8*p+:8] : front0[8*p+:8];
  endfunction

  function automatic void expect_inc(input int spec_index, input bit set);
    if (phys_of[spec_index] < 0) return;
    pending_index.push_back(phys_of[spec_index]);
    pending_set.push_back(set);
    // only the open set and the block after the changeover may count
    a_inc_closed_set :
    assert (set == open_set || set == blk_parity)
    else $error("counter %0d increments closed set %0d", spec_index, set);
  endfunction

  function automatic void check_write(input bit set, input logic [ADDR_W-1:0] addr,
                                      input logic [191:0] data);
    for (int b = 0; b < 4; b++) begin
      int p;
      longint unsigned want;
      p = 4 * addr + b;
      want = ref_count[set][p] - front_of(set, p);
      a_write_conserves :
      assert (data[48*b+:48] == want[47:0])
      else
        $error(
            "a_write_conserves: set %0d counter %0d writes %0d, reference %0d less front %0d",
            set,
            p,
            data[48*b+:48],
            ref_count[set][p],
            front_of(
                set, p
            )
        );
      shadow[set][p] = data[48*b+:48];
    end
    written[set][addr] = 1'b1;
    dirty[set][addr] = (front_of(set, 4 * addr) | front_of(set, 4 * addr + 1) |
                        front_of(set, 4 * addr + 2) | front_of(set, 4 * addr + 3)) != 8'd0;
    age[set][addr] = 0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < COUNTERS; p++) begin
          ref_count[s][p] = 0;
          shadow[s][p] = 0;
        end
        for (int r = 0; r < DEPTH; r++) begin
          written[s][r] = 1'b0;
          dirty[s][r] = 1'b0;
          age[s][r] = 0;
        end
      end
      pending_index.delete();
      pending_set.delete();
      open_prev = 1'b0;
    end else begin
      // a set that opens starts with no rows of its block
      if (open_set != open_prev) begin
        for (int r = 0; r < DEPTH; r++) written[open_set][r] = 1'b0;
      end
      open_prev = open_set;

      // RAM writes of this cycle
      if (ram_en0 && ram_we0) check_write(1'b0, ram_addr0, wdata0);
      if (ram_en1 && ram_we1) check_write(1'b1, ram_addr1, wdata1);

      // end of a drain: every counter of the closed set is in its RAM
      if (ev_closed_ready) begin
        for (int p = 0; p < COUNTERS; p++) begin
          a_drain_conserves :
          assert (shadow[!open_set][p] == ref_count[!open_set][p] && front_of(!open_set, p) == 8'd0)
          else
            $error(
                "drained set %0d counter %0d holds %0d, reference %0d, front %0d",
                !open_set,
                p,
                shadow[!open_set][p],
                ref_count[!open_set][p],
                front_of(
                    !open_set, p
                )
            );
          ref_count[!open_set][p] = 0;
        end
      end

      // increments of the previous cycle reach the front counters at this edge
      while (pending_index.size() > 0) begin
        int p;
        bit s;
        p = pending_index.pop_front();
        s = pending_set.pop_front();
        a_front_no_wrap :
        assert (front_of(s, p) != 8'hFF)
        else $error("front counter %0d of set %0d wraps", p, s);
        ref_count[s][p]++;
        if (!dirty[s][p/4]) age[s][p/4] = 0;
        dirty[s][p/4] = 1'b1;
      end

      // increments seen in this cycle
      if (tbp_valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (tbp_bits[l]) expect_inc(tbp_slot * LANES + l, beat_tbp_par);
        end
      end
      if (tap_valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (tap_bits[l]) expect_inc(1024 + tap_slot * LANES + l, beat_tap_par);
        end
      end
      if (tav_valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (tav_bits[l]) expect_inc(2048 + tav_slot * LANES + l, par_hist[3]);
        end
      end
      if (capture && xing_valid) begin
        for (int b = 0; b < 400; b++) begin
          if (in_bits[b]) expect_inc(3072 + b, blk_parity);
        end
      end
      if (capture && event_hist[2]) begin
        for (int r = 0; r < TW_PORTS; r++) begin
          if (busy_sample[r]) expect_inc(3472 + r, par_hist[2]);
        end
      end
      if (capture && event_hist[3]) begin
        for (int q = 0; q < PARTS; q++) begin
          logic [9:0] kinds;
          kinds = {res_veto_src[7*q+:7], res_veto[q], res_tap_or[q], res_l1a[q]};
          for (int k = 0; k < 10; k++) begin
            if (kinds[k]) expect_inc(3504 + 16 * q + k, par_hist[3]);
          end
        end
      end

      // age of unflushed counts, in crossings
      if (phase_locked && phase == 4'd0) begin
        for (int s = 0; s < 2; s++) begin
          for (int r = 0; r < DEPTH; r++) begin
            if (dirty[s][r]) begin
              age[s][r]++;
              a_flush_bound :
              assert (age[s][r] < FLUSH_BOUND)
              else $error("row %0d of set %0d unflushed for %0d crossings", r, s, age[s][r]);
            end
          end
        end
      end
    end
  end

  // SOFTWARE READS
  // The answer must equal the expected group in one of the cycles from the request to the ack.
  bit rd_outstanding;
  logic [191:0] rd_expected[$];

  function automatic logic [191:0] expected_group(input bit open, input logic [9:0] group);
    logic [191:0] data;
    bit set;
    data = '0;
    set  = open ? open_set : !open_set;
    for (int j = 0; j < 4; j++) begin
      int k;
      int p;
      k = 4 * group + j;
      p = (k < SPEC_COUNTERS) ? phys_of[k] : -1;
      if (p >= 0) begin
        if (open ? written[set][p/4] : cnt_closed_ready) data[48*j+:48] = shadow[set][p][47:0];
      end
    end
    return data;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_outstanding <= 1'b0;
      rd_expected.delete();
    end else begin
      if (cnt_rd_valid) rd_expected.push_back(expected_group(cnt_rd_open, cnt_rd_group));
      if (cnt_rd_ack) begin
        bit found;
        found = 1'b0;
        foreach (rd_expected[i]) if (rd_expected[i] == cnt_rd_data) found = 1'b1;
        a_read_value :
        assert (found)
        else
          $error(
              "read of group %0d (open %0d) answers %h, expected %h",
              cnt_rd_group,
              cnt_rd_open,
              cnt_rd_data,
              rd_expected[$]
          );
        rd_expected.delete();
        rd_outstanding <= 1'b0;
      end else if (cnt_rd_valid) begin
        rd_outstanding <= 1'b1;
      end
    end
  end

  wire rd_start = cnt_rd_valid && !rd_outstanding;

  // HANDSHAKE
  a_ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |-> cnt_rd_valid);
  a_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |=> !cnt_rd_ack);
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> ##[1:ACK_BOUND] cnt_rd_ack);
  a_env_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_valid && !cnt_rd_ack |=> cnt_rd_valid && $stable(
      cnt_rd_open
  ) && $stable(
      cnt_rd_group
  ));
  a_env_request_gap :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |=> !cnt_rd_valid);

  // DRAIN
  // The first event n0 of a block is marked by dec_blk_first in local crossing n0+2, and the
  // changeover takes effect with crossing n0+3.
  wire changeover = phase_locked && phase == 4'd9 && dec_valid && dec_blk_first;
  int unsigned since_changeover;
  bit draining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_changeover <= 0;
      draining <= 1'b0;
    end else if (changeover) begin
      since_changeover <= 1;
      draining <= 1'b1;
    end else begin
      since_changeover <= since_changeover + 1;
      if (ev_closed_ready) draining <= 1'b0;
    end
  end

  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      changeover |=> cnt_draining && !cnt_closed_ready);
  a_changeover_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) changeover |-> !pass_active);
  a_draining_held :
  assert property (@(posedge clk) disable iff (!rst_n) draining && !ev_closed_ready |-> cnt_draining);
  a_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_closed_ready |-> draining && since_changeover == DRAIN_CYCLES);
  a_drain_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining && since_changeover == DRAIN_CYCLES |-> ev_closed_ready);
  a_ready_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cnt_closed_ready) |-> ev_closed_ready);
  a_event_sets_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ev_closed_ready |-> cnt_closed_ready);

  // An open-set read answered after a changeover that it was issued before must not carry the
  // old open set; the new one reads zero everywhere then.
  logic [1:0] changeover_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) changeover_recent <= 2'b00;
    else changeover_recent <= {changeover_recent[0], changeover};
  end

  a_open_read_across_changeover :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_ack && cnt_rd_open && |changeover_recent |-> cnt_rd_data == '0);
  c_open_read_across_changeover :
  cover property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_ack && cnt_rd_open && changeover_recent[0]);

  // NO UNKNOWN OUTPUTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cnt_rd_ack, cnt_closed_ready, cnt_draining, ev_closed_ready}
  ));
  a_known_data :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |-> !$isunknown(cnt_rd_data));

endmodule

bind gctp_counters gctp_counters_chk #(
    .ITEMS(ITEMS),
    .PARTS(PARTS),
    .IN_PORTS(IN_PORTS),
    .TW_PORTS(TW_PORTS)
) u_counters_chk (.*);
