// Realized prescale ratios in random and deterministic mode, plain and raised by the hot-item rule.
module tb;

  localparam int ITEMS = 64;
  localparam int LANES = ITEMS / 8;
  localparam int RANDOM_LANES = 4;  // lanes 0 to 3 random, 4 to 7 deterministic
  localparam int SEGMENT_CROSSINGS = 12_500;  // 8 slots x 12,500 = 100,000 TBPs per lane
  // 0 before the first swap, 1 distinct seeds, 2 zero seeds, 3 and 4 every item raised
  localparam int SEGMENTS = 5;
  localparam int RAISED_FIRST = 3;
  localparam int GRP_PRESCALE = 4;
  localparam bit [17:0] WORD_PRESCALE = 18'h0D000;
  localparam bit [17:0] WORD_MODE = 18'h0D400;
  localparam bit [17:0] WORD_CUT = 18'h0D800;
  localparam bit [17:0] WORD_SEED = 18'h00180;

  // P = 1, 1.5, 7.25 and 1,000 as 24.8 values
  localparam bit [31:0] PRESCALES[RANDOM_LANES] = '{32'd256, 32'd384, 32'd1856, 32'd256000};

  // Raise shifts of segments 3 and 4
  localparam int SHIFTS[2] = '{1, 3};

  logic clk = 0;
  always #1 clk = !clk;

  logic rst_n;
  logic [6:0] blk_swap;
  logic host_valid;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  logic tbp_valid;
  logic [2:0] tbp_slot;
  logic [LANES-1:0] tbp_bits;
  logic tbp_blk_first;
  logic [ITEMS-1:0] hot_mask_next;
  logic [3:0] cfg_hot_shift;
  wire tap_valid;
  wire [2:0] tap_slot;
  wire [LANES-1:0] tap_bits;
  wire tap_blk_first;

  gctp_prescaler #(
      .ITEMS(ITEMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(4'd0),
      .phase_locked(1'b1),
      .blk_swap(blk_swap),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .hot_mask_next(hot_mask_next),
      .cfg_hot_shift(cfg_hot_shift),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first)
  );

  int errors = 0;

  // Prescale of lane l in segment s: segments 2 and 4 rotate the set by one lane.
  function automatic bit [31:0] prescale_of(int segment, int lane);
    int k = lane % RANDOM_LANES;
    if (segment == 0) return 0;
    if (segment == 2 || segment == 4) k = (k + 1) % RANDOM_LANES;
    return PRESCALES[k];
  endfunction

  function automatic int shift_of(int segment);
    return (segment >= RAISED_FIRST) ? SHIFTS[segment-RAISED_FIRST] : 0;
  endfunction

  // Prescale in effect: Q times 2^k for a raised item (no set prescale here saturates)
  function automatic longint unsigned effective_of(int segment, int lane);
    return longint'(prescale_of(segment, lane)) << shift_of(segment);
  endfunction

  // HOST ACCESS
  task automatic host_access(input bit write, input bit [17:0] addr, input bit [31:0] data,
                             output bit [31:0] rdata, output bit err);
    host_valid <= 1;
    host_write <= write;
    host_addr  <= addr;
    host_wdata <= data;
    do @(posedge clk); while (!host_ack);
    rdata = host_rdata;
    err   = host_err;
    host_valid <= 0;
    @(posedge clk);
  endtask

  task automatic configure(int segment);
    bit [31:0] rdata;
    bit err;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < 8; s++) begin
        int i = s * LANES + l;
        host_access(1, WORD_PRESCALE + i, prescale_of(segment, l), rdata, err);
        if (err) begin
          $error("prescale write of item %0d refused", i);
          errors++;
        end
        host_access(1, WORD_MODE + i, l >= RANDOM_LANES, rdata, err);
        host_access(0, WORD_CUT + i, 0, rdata, err);
        if (err || rdata != (64'h1_0000_0000 / prescale_of(segment, l))) begin
          $error("cut of item %0d reads %0d, expected %0d", i, rdata,
                 64'h1_0000_0000 / prescale_of(segment, l));
          errors++;
        end
      end
      // distinct seeds first, then zero seeds in every lane, then distinct seeds again
      host_access(1, WORD_SEED + l,
                  (segment == 1 || segment == 3) ? 32'h1234_5678 * (l + segment + 2) : 32'd0, rdata,
                  err);
    end
    // The raise settings reach the prescaler ahead of the boundary, as the shadow copy and the
    // decision do, and must not act before the first event of the segment.
    cfg_hot_shift = 4'(shift_of(segment));
    hot_mask_next = (segment >= RAISED_FIRST) ? '1 : '0;
  endtask

  // STREAM: every item has a TBP in every crossing
  int phase = 0;
  int crossing = 0;
  int segment_sent = 0;
  int segment_crossings = 0;
  bit configured[SEGMENTS];
  bit stream_done = 0;
  int segment_of_beat[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 0;
      tbp_valid <= 0;
      blk_swap <= 0;
    end else if (!stream_done) begin
      bit first;
      if (phase == 0) begin
        if (segment_sent == 0 && configured[1] ||
            segment_sent > 0 && segment_sent < SEGMENTS - 1 &&
            segment_crossings == SEGMENT_CROSSINGS) begin
          if (!configured[segment_sent+1])
            $fatal(1, "segment %0d not configured in time", segment_sent + 1);
          segment_sent = segment_sent + 1;
          segment_crossings = 0;
          first = 1;
        end else if (segment_sent == SEGMENTS - 1 && segment_crossings == SEGMENT_CROSSINGS) begin
          stream_done = 1;
        end else begin
          first = 0;
        end
        tbp_blk_first <= first;
        blk_swap <= first ? (7'd1 << GRP_PRESCALE) | 7'h41 : 7'd0;
        segment_crossings = segment_crossings + 1;
        crossing = crossing + 1;
      end
      if (!stream_done && phase >= 1 && phase <= 8) begin
        tbp_valid <= 1;
        tbp_slot  <= phase - 1;
        tbp_bits  <= '1;
        segment_of_beat.push_back(segment_sent);
      end else begin
        tbp_valid <= 0;
      end
      phase <= (phase == 9) ? 0 : phase + 1;
    end else begin
      tbp_valid <= 0;
    end
  end

  // COUNTS PER SEGMENT AND ITEM, FROM THE TAP SIDE
  int tbp_count[SEGMENTS][ITEMS];
  int tap_count[SEGMENTS][ITEMS];

  always @(posedge clk) begin
    if (rst_n && tap_valid) begin
      automatic int segment = segment_of_beat.pop_front();
      for (int l = 0; l < LANES; l++) begin
        automatic int i = tap_slot * LANES + l;
        tbp_count[segment][i]++;
        tap_count[segment][i] += tap_bits[l];
      end
    end
  end

  // CHECKS
  function automatic string label_of(int segment, int lane);
    string seeds = (segment == 1 || segment == 3) ? "distinct seeds," : "zero seeds,";
    if (segment < RAISED_FIRST) return seeds;
    return $sformatf(
        "%s P = %.2f raised by 2^%0d,", seeds, prescale_of(segment, lane) / 256.0, shift_of(segment)
    );
  endfunction

  task automatic check_segment(int segment);
    for (int l = 0; l < LANES; l++) begin
      longint unsigned q = effective_of(segment, l);
      string label = label_of(segment, l);
      int tbps = 0;
      int taps = 0;
      for (int s = 0; s < 8; s++) begin
        tbps += tbp_count[segment][s*LANES+l];
        taps += tap_count[segment][s*LANES+l];
      end
      if (segment == 0) begin
        if (taps != 0 || tbps == 0) begin
          $error("prescale 0: lane %0d accepted %0d of %0d TBPs", l, taps, tbps);
          errors++;
        end
      end else if (l < RANDOM_LANES) begin
        real p = 256.0 / q;
        real ratio = real'(taps) / tbps;
        real sigma = $sqrt(p * (1.0 - p) / tbps);
        real deviation = (sigma > 0.0) ? (ratio - p) / sigma : 0.0;
        $display(
            "segment %0d %s random P = %8.2f: TAP/TBP = %0d/%0d = %.6f, 1/P = %.6f, sigma %.6f, deviation %.2f sigma",
            segment, label, q / 256.0, taps, tbps, ratio, p, sigma, deviation);
        if (tbps != 8 * SEGMENT_CROSSINGS || (ratio - p) > 3.0 * sigma || (p - ratio) > 3.0 * sigma) begin
          $error("random P = %.2f outside three sigma", q / 256.0);
          errors++;
        end
      end else begin
        int exact = 1;
        for (int s = 0; s < 8; s++) begin
          int i = s * LANES + l;
          longint unsigned want = (longint'(tbp_count[segment][i]) * 256) / q;
          if (tap_count[segment][i] != want || tbp_count[segment][i] != SEGMENT_CROSSINGS) begin
            $error("deterministic item %0d P = %.2f: %0d of %0d TBPs, expected %0d", i, q / 256.0,
                   tap_count[segment][i], tbp_count[segment][i], want);
            errors++;
            exact = 0;
          end
        end
        $display(
            "segment %0d %s deterministic P = %8.2f: %0d of %0d TBPs per item, floor(K/P) = %0d, %s",
            segment, label, q / 256.0, tap_count[segment][l], tbp_count[segment][l],
            (longint'(tbp_count[segment][l]) * 256) / q,
            exact ? "exact in all 8 items" : "MISMATCH");
      end
    end
  endtask

  initial begin
    rst_n = 0;
    host_valid = 0;
    host_write = 0;
    host_addr = 0;
    host_wdata = 0;
    tbp_valid = 0;
    tbp_slot = 0;
    tbp_bits = 0;
    tbp_blk_first = 0;
    blk_swap = 0;
    hot_mask_next = '0;
    cfg_hot_shift = 0;
    configured = '{1, 0, 0, 0, 0};
    repeat (4) @(posedge clk);
    rst_n <= 1;
    configure(1);
    configured[1] = 1;
    for (int segment = 2; segment < SEGMENTS; segment++) begin
      wait (segment_sent == segment - 1);
      repeat (20) @(posedge clk);
      configure(segment);
      configured[segment] = 1;
    end
    wait (stream_done);
    repeat (10) @(posedge clk);
    for (int segment = 0; segment < SEGMENTS; segment++) check_segment(segment);
    if (segment_of_beat.size() != 0) begin
      $error("%0d TAP beats never came", segment_of_beat.size());
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #4_000_000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
