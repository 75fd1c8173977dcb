// No-loss proof harness of the readout builder at the formal build size.
module gctp_readout_formal #(
    parameter int ITEMS = 16,
    parameter int PARTS = 2
) (
    input logic clk,

    // FREE SCHEDULE CHOICES
    input logic any_lock,
    input logic any_first,
    input logic any_swap,
    input logic any_cfg_change,
    input logic [1:0] any_window,
    input logic [3:0] any_enable,
    input logic [PARTS-1:0] any_l1a,
    input logic [8*PARTS-1:0] any_ttype,

    // FREE DATA, WHICH ONLY REACHES THE STORE
    input logic [11:0] any_bcid,
    input logic [31:0] any_orbit,
    input logic [31:0] any_block,
    input logic [383:0] any_align,
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic [ITEMS/8-1:0] tbp_bits,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic [ITEMS/8-1:0] tap_bits,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,

    // FREE BACKPRESSURE
    input logic m_axis_tready
);

  localparam int SEQ_W = 8;  // record numbers modulo 256, far above the records in flight

  // RESET IN THE FIRST CYCLE, PHASE LOCK FROM THE SECOND
  logic boot_reg = 1'b0;
  always_ff @(posedge clk) boot_reg <= 1'b1;
  wire rst_n = boot_reg;

  logic [3:0] phase;
  wire xend = rst_n && phase == 4'd9;

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= 4'd0;
    else phase <= xend ? 4'd0 : phase + 4'd1;
  end

  // CROSSINGS, BLOCKS AND RO_CTRL
  // The crossing counter locks at a free crossing, whose xing_valid rises in phase 1. Blocks start
  // at free event crossings, and RO_CTRL changes at the start of a crossing that is not the first
  // of a block, so every boundary sees a stable shadow.
  logic locked_reg;
  logic lock_crossing_reg;
  logic first_reg;
  logic swap_reg;
  logic [1:0] cfg_window_reg;
  logic [3:0] cfg_enable_reg;
  logic [1:0] act_window_reg;  // active copy of the event of this crossing
  logic [3:0] act_enable_reg;

  wire xing_valid = locked_reg && !(lock_crossing_reg && phase == 4'd0);
  wire first_next = locked_reg && any_first;
  wire [1:0] effective_window = (cfg_window_reg == 2'd3) ? 2'd2 : cfg_window_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
      lock_crossing_reg <= 1'b0;
      first_reg <= 1'b0;
      swap_reg <= 1'b0;
      cfg_window_reg <= 2'd0;
      cfg_enable_reg <= 4'd0;
    end else if (xend) begin
      lock_crossing_reg <= !locked_reg && any_lock;
      if (!locked_reg && any_lock) locked_reg <= 1'b1;
      first_reg <= first_next;
      swap_reg  <= any_swap;
      if (!first_next && any_cfg_change) begin
        cfg_window_reg <= any_window;
        cfg_enable_reg <= any_enable;
      end
    end
  end

  wire [1:0] act_window = (first_reg && swap_reg) ? effective_window : act_window_reg;
  wire [3:0] act_enable = (first_reg && swap_reg) ? cfg_enable_reg : act_enable_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_window_reg <= 2'd0;
      act_enable_reg <= 4'd0;
    end else if (xend) begin
      act_window_reg <= act_window;
      act_enable_reg <= act_enable;
    end
  end

  // Crossings c-1 to c-3: event flag and the active RO_CTRL of the event
  logic [3:1] valid_hist;
  logic [3:1][1:0] window_hist;
  logic [3:1][3:0] enable_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_hist <= '0;
      for (int k = 1; k <= 3; k++) begin
        window_hist[k] <= 2'd0;
        enable_hist[k] <= 4'd0;
      end
    end else if (xend) begin
      valid_hist <= {valid_hist[2:1], xing_valid};
      window_hist[1] <= act_window;
      enable_hist[1] <= act_enable;
      for (int k = 2; k <= 3; k++) begin
        window_hist[k] <= window_hist[k-1];
        enable_hist[k] <= enable_hist[k-1];
      end
    end
  end

  // L1AS WITH READOUT BUSY
  // Every partition with readout enabled also enables readout busy: its L1A of event n, held in
  // local crossing n+3, exists only if readout busy was low at the decision in phase 9 of n+2.
  // Other partitions are free. Each L1A that makes a record gets the next record number, and its
  // L1ID carries the partition, the window and that number.
  wire [1:0] new_window = window_hist[2];
  wire [3:0] new_enable = enable_hist[2];
  wire readout_busy;
  logic [PARTS-1:0] l1a_reg;
  logic [8*PARTS-1:0] ttype_reg;
  logic [SEQ_W-1:0] expected_reg;  // records owed so far
  logic [PARTS-1:0][31:0] l1id_next;
  logic [PARTS-1:0][31:0] l1id_reg;  // L1IDs of event c-3
  logic [PARTS-1:0][31:0] rec_l1id_reg;  // L1IDs of event c-4
  logic [PARTS-1:0] new_l1a;
  logic [SEQ_W-1:0] expected_next;

  always_comb begin
    expected_next = expected_reg;
    for (int p = 0; p < PARTS; p++) begin
      new_l1a[p]   = valid_hist[2] && any_l1a[p] && !(new_enable[p] && readout_busy);
      l1id_next[p] = {2'(p), new_window, 20'd0, expected_next};
      if (new_l1a[p] && new_enable[p]) expected_next = expected_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1a_reg <= '0;
      ttype_reg <= '0;
      expected_reg <= '0;
      for (int p = 0; p < PARTS; p++) begin
        l1id_reg[p] <= '0;
        rec_l1id_reg[p] <= '0;
      end
    end else if (xend) begin
      l1a_reg <= new_l1a;
      ttype_reg <= any_ttype;
      expected_reg <= expected_next;
      for (int p = 0; p < PARTS; p++) begin
        l1id_reg[p] <= l1id_next[p];
        rec_l1id_reg[p] <= l1id_reg[p];
      end
    end
  end

  wire [32*PARTS-1:0] rec_l1id = rec_l1id_reg;

  // DUT
  wire [127:0] m_axis_tdata;
  wire m_axis_tvalid;
  wire m_axis_tlast;
  wire [31:0] st_ro_status;
  wire ev_readout_overflow;
  wire [4:0] ro_free_records;
  wire [6:0] ro_free_slots;

  gctp_readout #(
      .ITEMS(ITEMS),
      .PARTS(PARTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(rst_n),
      .xing_valid(xing_valid),
      .xing_bcid(any_bcid),
      .orbit_number(any_orbit),
      .blk_number(any_block),
      .blk_first(first_reg),
      .blk_swap({6'd0, swap_reg}),
      .align_bits(any_align),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .res_l1a(l1a_reg),
      .res_ttype(ttype_reg),
      .rec_l1id(rec_l1id),
      .cfg_ro_window(cfg_window_reg),
      .cfg_ro_enable(cfg_enable_reg),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .readout_busy(readout_busy),
      .st_ro_status(st_ro_status),
      .ev_readout_overflow(ev_readout_overflow),
      .ro_free_records(ro_free_records),
      .ro_free_slots(ro_free_slots)
  );

  // RECORDS OUT
  wire beat = rst_n && m_axis_tvalid && m_axis_tready;
  logic in_record_reg;
  logic [7:0] beats_left_reg;  // beats after this one in the current record
  logic [SEQ_W-1:0] sent_reg;  // records whose header has left

  wire header = beat && !in_record_reg;
  wire [1:0] header_window = m_axis_tdata[51:50];
  wire [7:0] record_beats = 8'd27 * (8'd2 * {6'd0, header_window} + 8'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record_reg <= 1'b0;
      beats_left_reg <= 8'd0;
      sent_reg <= '0;
    end else if (beat) begin
      in_record_reg <= !m_axis_tlast;
      if (header) begin
        beats_left_reg <= record_beats;
        sent_reg <= sent_reg + 1'b1;
      end else begin
        beats_left_reg <= beats_left_reg - 8'd1;
      end
    end
  end

  wire [SEQ_W-1:0] owed = expected_reg - sent_reg;

  // PROPERTIES
  // These are checked in the cycle they describe, not at the next edge, so that every one of them
  // constrains the state that induction starts from.
  always_comb begin
    if (rst_n) begin
      // no record is dropped while readout busy guards every partition that reads out
      a_records_guarded : assert (!ev_readout_overflow);

      // the k-th record out is the k-th owed record, so none is lost, duplicated or reordered,
      // and it carries its own partition and window
      a_records_order : assert (!header || m_axis_tdata[SEQ_W-1:0] == sent_reg);
      a_records_owed : assert (!header || owed != '0);
      a_header_partition : assert (!header || m_axis_tdata[49:48] == m_axis_tdata[31:30]);
      a_header_window : assert (!header || header_window == m_axis_tdata[29:28]);

      // a record ends exactly after the beats of its window
      a_record_length :
      assert (!beat || m_axis_tlast == (header ? record_beats == 8'd0 : beats_left_reg == 8'd1));

      // the queue never holds more records than are owed
      a_queue_owed : assert ({3'd0, dut.queued} <= owed + {7'd0, in_record_reg});
    end
  end

  // INVARIANTS
  // These tie the record queue, the L1ID fill and the reader's pipeline to the record numbers of
  // the harness in every reachable state, so that the properties above hold by induction.
  logic [SEQ_W-1:0] pushed_reg;  // records queued so far

  always_ff @(posedge clk) begin
    if (!rst_n) pushed_reg <= '0;
    else if (dut.u_queue.push_accept) pushed_reg <= pushed_reg + 1'b1;
  end

  // Queue occupancy and the records still to be queued in this crossing
  wire [4:0] head_ptr = dut.u_queue.head_reg;
  wire [4:0] tail_ptr = dut.u_queue.tail_reg;
  wire [4:0] issue_ptr = dut.u_queue.issue_reg;
  wire [4:0] count = tail_ptr - head_ptr;
  wire [4:0] issue_offset = issue_ptr - head_ptr;
  logic [1:0] pending;

  always_comb begin
    pending = 2'd0;
    for (int p = 0; p < PARTS; p++) begin
      if (l1a_reg[p] && enable_hist[3][p] && phase <= 4'(2 + p)) pending = pending + 2'd1;
    end
  end

  wire [SEQ_W-1:0] head_number = pushed_reg - SEQ_W'(count);
  wire [SEQ_W-1:0] issue_number = head_number + SEQ_W'(issue_offset);
  wire [1:0] issue_window_now = dut.u_queue.window_reg[issue_ptr[3:0]];

  // Beats of a record from a row on: 27 per crossing, 3 for the inputs row and 4 for the others
  function automatic logic [8:0] beats_from(input logic [1:0] window, input logic [2:0] crossing,
                                            input logic [2:0] row);
    logic [8:0] rest;
    rest = (row == 3'd0) ? 9'd27 : 9'd4 * (9'd7 - 9'(row));
    beats_from = 9'd27 * (9'd2 * 9'(window) - 9'(crossing)) + rest;
  endfunction

  wire [8:0] unissued = dut.u_reader.active_reg ?
      beats_from(issue_window_now, dut.u_reader.crossing_reg, dut.u_reader.row_reg) : 9'd0;

  // HARNESS AND CONFIGURATION
  always_comb begin
    if (rst_n) begin
      assert (phase <= 4'd9);
      assert (valid_hist[1] == (locked_reg && !lock_crossing_reg));
      assert (!lock_crossing_reg || locked_reg);
      assert (act_window_reg <= 2'd2);
      for (int k = 1; k <= 3; k++) assert (window_hist[k] <= 2'd2);
      if (phase >= 4'd2) begin
        assert (dut.cfg_active_reg == {act_window, act_enable});
        assert (dut.cfg_event_reg[0] == {act_window, act_enable});
        assert (dut.cfg_event_reg[1] == {window_hist[1], enable_hist[1]});
        assert (dut.cfg_event_reg[2] == {window_hist[2], enable_hist[2]});
        assert (dut.cfg_event_reg[3] == {window_hist[3], enable_hist[3]});
      end else begin
        assert (dut.cfg_active_reg == {act_window_reg, act_enable_reg});
        assert (dut.cfg_event_reg[0] == {window_hist[1], enable_hist[1]});
        assert (dut.cfg_event_reg[1] == {window_hist[2], enable_hist[2]});
        assert (dut.cfg_event_reg[2] == {window_hist[3], enable_hist[3]});
      end
    end
  end

  // QUEUE
  always_comb begin
    if (rst_n) begin
      assert (count <= 5'd16);
      assert (dut.u_queue.full_reg == (count == 5'd16));
      assert (issue_offset <= count && issue_offset <= 5'd1);
      assert (5'(count) + 5'(pending) <= 5'd16);
      if (phase == 4'd9 && !dut.u_queue.busy_reg) assert (count <= 5'd14);
      assert (pushed_reg + SEQ_W'(pending) == expected_reg);
      assert (head_number == sent_reg - SEQ_W'(in_record_reg));
      assert (!in_record_reg || count != 5'd0);
      for (int p = 0; p < PARTS; p++) begin
        if (l1a_reg[p] && enable_hist[3][p] && phase <= 4'(2 + p)) begin
          logic [SEQ_W-1:0] ahead;
          ahead = '0;
          for (int q = 0; q < p; q++) begin
            if (l1a_reg[q] && enable_hist[3][q] && phase <= 4'(2 + q)) ahead = ahead + 1'b1;
          end
          assert (l1id_reg[p] == {2'(p), window_hist[3], 20'd0, pushed_reg + ahead});
        end
        if (dut.u_queue.fill_pending_reg[p]) begin
          logic [3:0] index;
          logic [SEQ_W-1:0] number;
          logic [31:0] l1id;
          index  = dut.u_queue.fill_index_reg[p];
          number = head_number + SEQ_W'(4'(index - head_ptr[3:0]));
          l1id   = {2'(p), dut.u_queue.window_reg[index], 20'd0, number};
          assert (phase <= 4'd1 || phase >= 4'(3 + p));
          assert (5'(4'(index - head_ptr[3:0])) < count);
          assert (dut.u_queue.part_reg[index] == 2'(p) && !dut.u_queue.l1id_ok_reg[index]);
          if (phase <= 4'd1) assert (rec_l1id_reg[p] == l1id);
          else assert (l1id_reg[p] == l1id);
        end
      end
    end
  end

  generate
    for (genvar x = 0; x < 16; x++) begin : g_entry
      wire [3:0] offset = 4'(x) - head_ptr[3:0];
      wire queued_entry = 5'(offset) < count;
      wire [1:0] part = dut.u_queue.part_reg[x];
      wire [1:0] window = dut.u_queue.window_reg[x];

      always_comb begin
        if (rst_n && queued_entry) begin
          assert (window <= 2'd2 && part < 2'(PARTS));
          // records that the reader has started are filled
          if (5'(offset) < issue_offset + 5'(dut.u_reader.active_reg))
            assert (dut.u_queue.l1id_ok_reg[x]);
          if (dut.u_queue.l1id_ok_reg[x])
            assert (dut.u_queue.l1id_reg[x] == {part, window, 20'd0, head_number + SEQ_W'(offset)});
          else
            assert (dut.u_queue.fill_pending_reg[part] && dut.u_queue.fill_index_reg[part] == 4'(x));
        end
      end
    end
  endgenerate

  // READER PIPELINE
  // The output register, the row buffer from its read pointer and the read in flight hold the
  // rest of the record being sent (while in_record_reg) and then at most the start of the next
  // one, which begins with its header.
  logic walk_bad;
  logic current_done;
  logic next_started;
  logic [8:0] current_beats;
  logic [8:0] next_beats;
  logic [31:0] next_l1id;
  logic [1:0] next_part;
  logic [1:0] next_window;

  always_comb begin
    logic valid;
    logic is_header;
    logic is_last;
    logic [8:0] beats;
    logic [127:0] word;
    walk_bad = 1'b0;
    current_done = !in_record_reg;
    next_started = 1'b0;
    current_beats = 9'd0;
    next_beats = 9'd0;
    next_l1id = 32'd0;
    next_part = 2'd0;
    next_window = 2'd0;
    for (int k = 0; k < 5; k++) begin
      logic [1:0] slot;
      slot = 2'd0;
      valid = 1'b0;
      is_header = 1'b0;
      is_last = 1'b0;
      beats = 9'd0;
      word = 128'd0;
      if (k == 0) begin
        valid = dut.u_reader.out_valid_reg;
        is_header = !in_record_reg;
        is_last = dut.u_reader.out_last_reg;
        beats = 9'd1;
        word = dut.u_reader.out_data_reg;
      end else if (k <= 3) begin
        slot = 2'((3'(dut.u_reader.read_ptr_reg) + 3'(k - 1)) % 3'd3);
        valid = 2'(k - 1) < dut.u_reader.count_reg;
        beats = 9'(dut.u_reader.buffer_beats_reg[slot]);
        if (k == 1) beats = beats - 9'(dut.u_reader.lane_reg);
        is_header = dut.u_reader.buffer_beats_reg[slot] == 3'd1;
        is_last = dut.u_reader.buffer_last_reg[slot];
        word = dut.u_reader.buffer_data_reg[slot][127:0];
      end else begin
        valid = dut.u_reader.flight_valid_reg;
        is_header = dut.u_reader.flight_header_reg;
        is_last = dut.u_reader.flight_last_reg;
        beats = 9'(dut.u_reader.flight_beats_reg);
        word = {
          76'd0,
          dut.u_reader.flight_window_reg,
          dut.u_reader.flight_part_reg,
          16'd0,
          dut.u_reader.flight_l1id_reg
        };
      end
      if (valid) begin
        if (!current_done) begin
          current_beats = current_beats + beats;
          if (is_header && k != 0) walk_bad = 1'b1;
          if (is_last) current_done = 1'b1;
        end else if (!next_started) begin
          if (!is_header || is_last) walk_bad = 1'b1;
          next_started = 1'b1;
          next_l1id = word[31:0];
          next_part = word[49:48];
          next_window = word[51:50];
        end else begin
          next_beats = next_beats + beats;
          if (is_header || is_last) walk_bad = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!walk_bad);
      assert (3'(dut.u_reader.count_reg) + 3'(dut.u_reader.flight_valid_reg) <= 3'd3);
      assert (dut.u_reader.read_ptr_reg <= 2'd2 && dut.u_reader.write_ptr_reg <= 2'd2);
      assert (dut.u_reader.write_ptr_reg ==
              2'((3'(dut.u_reader.read_ptr_reg) + 3'(dut.u_reader.count_reg)) % 3'd3));
      for (int r = 0; r < 3; r++) begin
        if (2'((3'(r) + 3'd3 - 3'(dut.u_reader.read_ptr_reg)) % 3'd3) < dut.u_reader.count_reg)
          assert (dut.u_reader.buffer_beats_reg[r] == 3'd1 ||
                  dut.u_reader.buffer_beats_reg[r] == 3'd3 ||
                  dut.u_reader.buffer_beats_reg[r] == 3'd4);
      end
      if (dut.u_reader.flight_valid_reg)
        assert (dut.u_reader.flight_beats_reg == (dut.u_reader.flight_header_reg ? 3'd1 :
                dut.u_reader.flight_beats_reg == 3'd3 ? 3'd3 : 3'd4));
      if (dut.u_reader.count_reg == 2'd0) assert (dut.u_reader.lane_reg == 2'd0);
      else assert (3'(dut.u_reader.lane_reg) < dut.u_reader.head_beats);
      if (dut.u_reader.active_reg) begin
        assert (dut.u_reader.crossing_reg <= {issue_window_now, 1'b0});
        assert (dut.u_reader.row_reg <= 3'd6);
        assert (issue_ptr != tail_ptr);
      end
      if (in_record_reg && !current_done) begin
        assert (dut.u_reader.active_reg && issue_offset == 5'd0);
        assert (9'(beats_left_reg) == current_beats + unissued);
      end
      if (in_record_reg && current_done) assert (9'(beats_left_reg) == current_beats);
      if (next_started) begin
        assert (dut.u_reader.active_reg && issue_offset == 5'(in_record_reg));
        assert (next_l1id == {next_part, next_window, 20'd0, sent_reg});
        assert (next_window == issue_window_now);
        assert (9'd27 * (9'd2 * 9'(next_window) + 9'd1) == next_beats + unissued);
      end
      if (current_done && !next_started)
        assert (!dut.u_reader.active_reg && issue_offset == 5'(in_record_reg));
    end
  end

  // REACHABILITY
  c_busy :
  cover property (@(posedge clk) rst_n && readout_busy && owed >= 8'd8);

  c_records :
  cover property (@(posedge clk) header && sent_reg == 8'd1);

  // A full queue of sixteen records, all of them owed, with the sink stalled
  c_full_queue :
  cover property (@(posedge clk) rst_n && dut.queued == 5'd16 && owed == 8'd16 && !m_axis_tready);

endmodule
