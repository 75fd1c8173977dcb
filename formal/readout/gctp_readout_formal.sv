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
  // No record is dropped while readout busy guards every partition that reads out.
  a_no_overflow :
  assert property (@(posedge clk) !rst_n || !ev_readout_overflow);

  // The k-th record out is the k-th owed record, so none is lost, duplicated or reordered, and it
  // carries its own partition and window.
  a_header_number :
  assert property (@(posedge clk) !header || m_axis_tdata[SEQ_W-1:0] == sent_reg);

  a_header_owed :
  assert property (@(posedge clk) !header || owed != '0);

  a_header_partition :
  assert property (@(posedge clk) !header || m_axis_tdata[49:48] == m_axis_tdata[31:30]);

  a_header_window :
  assert property (@(posedge clk) !header || header_window == m_axis_tdata[29:28]);

  // A record ends exactly after the beats of its window.
  a_record_length :
  assert property (@(posedge clk)
      !beat || m_axis_tlast == (header ? record_beats == 8'd0 : beats_left_reg == 8'd1));

  // The queue never holds more records than are owed.
  a_queue_owed :
  assert property (@(posedge clk) !rst_n || {3'd0, dut.queued} <= owed + {7'd0, in_record_reg});

  // REACHABILITY
  c_busy :
  cover property (@(posedge clk) rst_n && readout_busy && owed >= 8'd8);

  c_records :
  cover property (@(posedge clk) header && sent_reg == 8'd3);

endmodule
