// Assertions bound to the readout builder.
module gctp_readout_chk #(
    parameter int ITEMS = 1024,
    parameter int PARTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic [11:0] xing_bcid,
    input logic blk_first,
    input logic [6:0] blk_swap,
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [PARTS-1:0] res_l1a,
    input logic [32*PARTS-1:0] rec_l1id,
    input logic [1:0] cfg_ro_window,
    input logic [3:0] cfg_ro_enable,
    input logic [127:0] m_axis_tdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic readout_busy,
    input logic ev_readout_overflow,
    input logic [4:0] queued,
    input logic [6:0] used_slots,
    input logic alloc_ok,
    input logic push_accept,
    input logic [39:0] push_slots,
    input logic record_done,
    input logic [4:0] head_tag,
    input logic [39:0] head_slots
);

  localparam int RECORDS = 16;
  localparam int QUEUE_SLOTS = 80;
  localparam int BEATS_PER_CROSSING = 27;

  wire beat = m_axis_tvalid && m_axis_tready;
  wire last_beat = beat && m_axis_tlast;
  wire crossing_end = phase_locked && phase == 4'd9;

  // STREAM TIMING
  // The store writes each stream row at a fixed phase, which holds while slot 0 of TBP comes in
  // phases 2 to 6 and slot 0 of TAP in phases 5 to 9 of crossing n+1 (now 4 and 7), with the slots
  // on consecutive cycles, and TAV slot s comes in phase s+1 of crossing n+3.
  a_tbp_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbp_valid && tbp_slot == 3'd0 |-> phase >= 4'd2 && phase <= 4'd6);
  a_tbp_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbp_valid && tbp_slot != 3'd7 |=> tbp_valid && tbp_slot == $past(
      tbp_slot
  ) + 3'd1);
  a_tap_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_slot == 3'd0 |-> phase >= 4'd5 && phase <= 4'd9);
  a_tap_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && tap_slot != 3'd7 |=> tap_valid && tap_slot == $past(
      tap_slot
  ) + 3'd1);
  a_tav_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid |-> phase_locked && phase == {1'b0, tav_slot} + 4'd1);

  // Where item 512 falls inside a slot, the lower TBP and TAP rows are written from the whole
  // vector in phases 1 and 4 of crossing n+3, so the next event's slot 7 must not come earlier.
  if (ITEMS > 512 && ITEMS < 1024) begin : g_late_low
    a_tbp_late_low :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbp_valid && tbp_slot == 3'd0 |-> phase >= 4'd4);
    a_tap_late_low :
    assert property (@(posedge clk) disable iff (!rst_n)
        tap_valid && tap_slot == 3'd0 |-> phase >= 4'd7);
  end

  // NO TRANSFER IN RESET
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // STREAM HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axis_tvalid, readout_busy, ev_readout_overflow, queued, used_slots}
  ));
  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  ));

  // RECORD LENGTH
  // The header gives the window, and tlast comes exactly on the last of its 1 + 27(2W+1) beats.
  int unsigned beat_count;
  int unsigned record_beats;
  wire [1:0] header_window = m_axis_tdata[51:50];
  int unsigned expected_beats;

  always_comb begin
    expected_beats = (beat_count == 0) ? 1 + BEATS_PER_CROSSING * (2 * header_window + 1) :
        record_beats;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count   <= 0;
      record_beats <= 0;
    end else if (beat) begin
      if (beat_count == 0) record_beats <= expected_beats;
      beat_count <= m_axis_tlast ? 0 : beat_count + 1;
    end
  end

  // The store registers the oldest record's tag and slots two cycles ahead of its last beat.
  a_last_beats_apart :
  assert property (@(posedge clk) disable iff (!rst_n) last_beat |=> !last_beat);

  a_head_settled :
  assert property (@(posedge clk) disable iff (!rst_n) record_done |-> $past(
      head_slots, 1
  ) == head_slots && $past(
      head_slots, 2
  ) == head_slots && $past(
      head_tag, 1
  ) == head_tag && $past(
      head_tag, 2
  ) == head_tag);
  a_header_window :
  assert property (@(posedge clk) disable iff (!rst_n) beat && beat_count == 0 |-> header_window <= 2);
  a_tlast_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> m_axis_tlast == (beat_count + 1 == expected_beats));

  // QUEUE AND SLOT BOUNDS
  a_queued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= RECORDS);
  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_slots <= QUEUE_SLOTS);
  a_slots_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queued == 0 |-> used_slots == 0);

  // A record fits exactly when the queue is not full at the start of its push cycle.
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> queued < RECORDS);
  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) ev_readout_overflow |-> $past(
      queued
  ) == RECORDS);

  // A record holds at most five crossings, so the slots never limit the queue and the store
  // always has a free slot for the next crossing.
  a_slots_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) used_slots <= 5 * queued);
  a_store_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) crossing_end |-> alloc_ok);

  // A record queued and the oldest record leaving in the same cycle never share a crossing, so
  // the slots a push newly takes and those a last beat frees can be counted in either order.
  function automatic logic share_slot(input logic [39:0] first, input logic [39:0] second);
    share_slot = 1'b0;
    for (int a = 0; a < 5; a++) begin
      for (int b = 0; b < 5; b++) begin
        if (first[8*a+7] && second[8*b+7] && first[8*a+:7] == second[8*b+:7]) share_slot = 1'b1;
      end
    end
  endfunction

  a_push_pop_apart :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept && record_done |-> !share_slot(
      push_slots, head_slots
  ));

  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push_accept && record_done);

  // BUSY HELD FOR THE DECISION
  a_busy_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_locked && phase != 4'd9 && $past(
      phase_locked
  ) |-> $stable(
      readout_busy
  ));

  // NO OVERFLOW WHILE BUSY IS ENABLED
  // A record that does not fit is dropped at phase 2+p of crossing n+3. With readout busy
  // enabled for its partition the L1A only exists if busy was low at its decision, in phase 9 of
  // crossing n+2, so an overflow must follow a decision taken with busy high.
  logic busy_at_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_at_decision <= 1'b0;
    else if (phase_locked && phase == 4'd9) busy_at_decision <= readout_busy;
  end

  a_overflow_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ev_readout_overflow |-> busy_at_decision);

`ifndef FORMAL
  // NO RECORD LOST OR DUPLICATED
  // Every L1A of a partition whose readout is enabled for its block is expected once, in L1A
  // order and partition order, unless the queue held 16 records at its push. The same queue
  // gives the queued records, the used slots and the readout busy.
  typedef struct {
    int unsigned number;
    int crossing;  // local crossings since reset, for the slots of the window
    int unsigned bcid;
    int unsigned part;
    int unsigned window;
    logic [31:0] l1id;
    bit l1id_known;
    bit dropped;
  } expected_t;

  expected_t expected[$];
  logic [1:0] act_window;
  logic [3:0] act_enable;
  logic [1:0] event_window[4];
  logic [3:0] event_enable[4];
  int unsigned event_bcid[4];
  int unsigned next_number;
  bit fill_pending[PARTS];
  int unsigned fill_number[PARTS];
  bit push_pending;
  int unsigned push_number;
  int unsigned records_seen;
  int crossing_now;
  expected_t sending;
  bit sending_valid;
  bit drop_pending;
  int unsigned model_queued;
  int unsigned model_used;
  bit busy_expected;
  bit busy_known;

  function automatic logic [1:0] effective(logic [1:0] window);
    return (window == 2'd3) ? 2'd2 : window;
  endfunction

  function automatic int find(int unsigned number);
    foreach (expected[i]) if (expected[i].number == number) return i;
    return -1;
  endfunction

  // Crossings before the phase lock have no slot.
  function automatic void hold(ref bit held[int], input expected_t e);
    int first = e.crossing - int'(e.window);
    int last = e.crossing + int'(e.window);
    for (int x = first; x <= last; x++) if (x >= 0) held[x] = 1'b1;
  endfunction

  function automatic int unsigned distinct_crossings();
    bit held[int];
    foreach (expected[i]) if (!expected[i].dropped) hold(held, expected[i]);
    if (sending_valid) hold(held, sending);
    return held.num();
  endfunction

  always @(posedge clk) begin
    int i;
    int unsigned count_now;
    if (!rst_n) begin
      expected.delete();
      crossing_now = 0;
      sending_valid = 1'b0;
      drop_pending = 1'b0;
      model_queued = 0;
      model_used = 0;
      busy_known = 1'b0;
      act_window = 2'd0;
      act_enable = 4'd0;
      for (int k = 0; k < 4; k++) begin
        event_window[k] = 2'd0;
        event_enable[k] = 4'd0;
        event_bcid[k]   = 0;
      end
      for (int p = 0; p < PARTS; p++) fill_pending[p] = 1'b0;
      push_pending = 1'b0;
    end else begin
      // occupancy as it stands in this cycle
      if (queued != model_queued[4:0] || used_slots != model_used[6:0]) begin
        $error("readout occupancy %0d records %0d slots, expected %0d records %0d slots", queued,
               used_slots, model_queued, model_used);
      end
      if (phase_locked && phase == 4'd9 && busy_known && readout_busy != busy_expected) begin
        $error("readout busy %0b, expected %0b with %0d records queued at phase 8", readout_busy,
               busy_expected, model_queued);
      end
      if (phase_locked && phase == 4'd8) begin
        busy_expected = RECORDS - model_queued < PARTS;
        busy_known = 1'b1;
      end

      // the overflow answers the push of the cycle before
      if (ev_readout_overflow != drop_pending) begin
        $error("readout overflow %0b, expected %0b", ev_readout_overflow, drop_pending);
      end
      if (ev_readout_overflow && !push_pending) $error("readout overflow with no record pushed");
      drop_pending = 1'b0;
      push_pending = 1'b0;
      count_now = model_queued;

      // header beat
      if (beat && beat_count == 0) begin
        while (expected.size() > 0 && expected[0].dropped) void'(expected.pop_front());
        a_records_owed :
        assert (expected.size() != 0)
        else
          $error(
              "a_records_owed: record of partition %0d L1ID %h sent with none expected",
              m_axis_tdata[49:48],
              m_axis_tdata[31:0]
          );
        if (expected.size() != 0) begin
          expected_t e;
          e = expected.pop_front();
          a_records_order :
          assert (m_axis_tdata[49:48] == e.part[1:0] && m_axis_tdata[43:32] == e.bcid[11:0] &&
                  m_axis_tdata[51:50] == e.window[1:0] && e.l1id_known &&
                  m_axis_tdata[31:0] == e.l1id)
          else
            $error(
                "a_records_order: header %h, expected partition %0d bcid %0d window %0d L1ID %h",
                m_axis_tdata[63:0],
                e.part,
                e.bcid,
                e.window,
                e.l1id
            );
          sending = e;
          sending_valid = 1'b1;
          records_seen++;
        end
      end
      if (beat && m_axis_tlast) sending_valid = 1'b0;

      if (phase_locked && phase == 4'd1) begin
        // L1IDs of the records of the previous crossing
        for (int p = 0; p < PARTS; p++) begin
          if (fill_pending[p]) begin
            i = find(fill_number[p]);
            if (i >= 0) begin
              expected[i].l1id = rec_l1id[32*p+:32];
              expected[i].l1id_known = 1'b1;
            end
          end
          fill_pending[p] = 1'b0;
        end

        // active RO_CTRL of the event of this crossing
        if (blk_first && blk_swap[0]) begin
          act_window = effective(cfg_ro_window);
          act_enable = cfg_ro_enable;
        end
        for (int k = 3; k > 0; k--) begin
          event_window[k] = event_window[k-1];
          event_enable[k] = event_enable[k-1];
          event_bcid[k]   = event_bcid[k-1];
        end
        event_window[0] = act_window;
        event_enable[0] = act_enable;
        event_bcid[0]   = xing_bcid;
      end

      // expected records of event c-3, one partition per phase from phase 2
      if (phase_locked && phase >= 4'd2 && phase - 2 < PARTS) begin
        int p;
        p = phase - 2;
        if (res_l1a[p] && event_enable[3][p]) begin
          expected_t e;
          e.number = next_number;
          e.crossing = crossing_now - 3;
          e.bcid = event_bcid[3];
          e.part = p;
          e.window = event_window[3];
          e.l1id = '0;
          e.l1id_known = 1'b0;
          e.dropped = count_now >= RECORDS;
          drop_pending = e.dropped;
          expected.push_back(e);
          fill_pending[p] = 1'b1;
          fill_number[p] = next_number;
          push_pending = 1'b1;
          push_number = next_number;
          next_number++;
        end
      end

      if (crossing_end) crossing_now++;
      model_queued = sending_valid;
      foreach (expected[i]) if (!expected[i].dropped) model_queued++;
      model_used = distinct_crossings();
    end
  end

  // PROGRESS WHILE TREADY IS HIGH
  // A record waits for its rows until local crossing n + 7 and is then read at three or more rows
  // per crossing, so with TREADY held high some record must end well inside the limit. This
  // catches a record that is never sent at the end of a run, where no later header would show it.
  localparam int PROGRESS_LIMIT = 1000;
  int unsigned stall_cycles;
  bit records_waiting;

  always @(posedge clk) begin
    records_waiting = beat_count != 0;
    foreach (expected[i]) if (!expected[i].dropped) records_waiting = 1'b1;
    if (!rst_n || !m_axis_tready || !records_waiting || (beat && m_axis_tlast)) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_cycles < PROGRESS_LIMIT)
  else $error("no record ended in %0d cycles with TREADY high and records queued", PROGRESS_LIMIT);

  final begin
    int waiting;
    waiting = 0;
    foreach (expected[i]) if (!expected[i].dropped) waiting++;
    $display("gctp_readout_chk: %0d records checked, %0d expected still queued", records_seen,
             waiting);
  end
`endif

endmodule

bind gctp_readout gctp_readout_chk #(
    .ITEMS(ITEMS),
    .PARTS(PARTS)
) u_readout_chk (.*);
