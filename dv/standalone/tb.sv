// Stand-alone build test: pattern generator in local mode, and slave mode behind an upstream processor.
module tb;

  localparam int ORBIT = 3564;
  localparam int RECORD_BEATS = 27;
  localparam int POLL_CYCLES = 200;  // between status reads while waiting

  // REGISTERS (byte addresses)
  localparam bit [19:0] STATUS = 20'h00008;
  localparam bit [19:0] TIM_STATUS = 20'h00104;
  localparam bit [19:0] LB_CMD = 20'h00188;
  localparam bit [19:0] LB_ARM = 20'h0018C;
  localparam bit [19:0] LB_NUMBER = 20'h00194;
  localparam bit [19:0] L1ID = 20'h0013C;
  localparam bit [19:0] RO_CTRL = 20'h00880;
  localparam bit [19:0] SA_CTRL = 20'h00C00;
  localparam bit [19:0] SA_UPSTREAM = 20'h00C04;
  localparam bit [19:0] SA_BUSY_THRESH = 20'h00C08;
  localparam bit [19:0] SA_STATUS = 20'h00C0C;
  localparam bit [19:0] SA_UP_ERRORS = 20'h00C10;
  localparam bit [19:0] SA_PATTERN_CTRL = 20'h00C20;
  localparam bit [19:0] SA_PATTERN_RANGE = 20'h00C24;
  localparam bit [19:0] TERM_SELECT = 20'h10000;
  localparam bit [19:0] TERM_TABLE = 20'h20000;
  localparam bit [19:0] ITEM_TERMS = 20'h30000;
  localparam bit [19:0] ITEM_ENABLE = 20'h31000;
  localparam bit [19:0] ITEM_BGMASK = 20'h32000;
  localparam bit [19:0] ITEM_OUTPUT = 20'h33000;
  localparam bit [19:0] ITEM_PRESCALE = 20'h34000;
  localparam bit [19:0] BUNCH_GROUP = 20'h40000;
  localparam bit [19:0] PATTERN = 20'h50000;

  logic clk = 0;
  logic rst_n = 0;
  logic ref_clk = 0;
  logic ref_rst_n = 0;
  logic bc_strobe = 0;
  logic orbit_pulse = 0;
  logic [7:0] s_in_valid = 0;
  logic [255:0] s_in_data = 0;
  logic [95:0] s_in_tag = 0;
  logic [7:0] s_in_parity = 0;
  logic [7:0] busy_in = 0;
  logic [23:0] cal_req_in = 0;
  logic m_tw_valid;
  logic [127:0] m_tw_data;
  logic [19:0] s_axil_awaddr = 0;
  logic s_axil_awvalid = 0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = 0;
  logic [3:0] s_axil_wstrb = 0;
  logic s_axil_wvalid = 0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 0;
  logic [19:0] s_axil_araddr = 0;
  logic s_axil_arvalid = 0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 0;
  logic [127:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready = 0;
  logic m_axis_tlast;
  logic irq;
  logic s_tw_in_valid = 0;
  logic [15:0] s_tw_in_data = 0;
  logic busy_out;

  always #5 clk = !clk;
  always #17 ref_clk = !ref_clk;

  gctp_standalone dut (
      .clk(clk),
      .rst_n(rst_n),
      .ref_clk(ref_clk),
      .ref_rst_n(ref_rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .s_in_valid(s_in_valid),
      .s_in_data(s_in_data),
      .s_in_tag(s_in_tag),
      .s_in_parity(s_in_parity),
      .busy_in(busy_in),
      .cal_req_in(cal_req_in),
      .m_tw_valid(m_tw_valid),
      .m_tw_data(m_tw_data),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axi_awid(4'd0),
      .s_axi_awaddr(25'd0),
      .s_axi_awlen(8'd0),
      .s_axi_awsize(3'd0),
      .s_axi_awburst(2'd0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(),
      .s_axi_wdata(64'd0),
      .s_axi_wstrb(8'd0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(),
      .s_axi_bid(),
      .s_axi_bresp(),
      .s_axi_bvalid(),
      .s_axi_bready(1'b1),
      .s_axi_arid(4'd0),
      .s_axi_araddr(25'd0),
      .s_axi_arlen(8'd0),
      .s_axi_arsize(3'd0),
      .s_axi_arburst(2'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(),
      .s_axi_rid(),
      .s_axi_rdata(),
      .s_axi_rresp(),
      .s_axi_rlast(),
      .s_axi_rvalid(),
      .s_axi_rready(1'b1),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq),
      .s_tw_in_valid(s_tw_in_valid),
      .s_tw_in_data(s_tw_in_data),
      .busy_out(busy_out)
  );

  int errors = 0;
  string scenario;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // CYCLES AND LOCAL BEAM
  // Local phase 0 is every cycle with cyc % 10 == 0. The local beam numbers crossing index L as
  // (L - local_origin) mod ORBIT, and the orbit pulse marks its crossing 0 in local mode.
  int cyc = 0;
  bit beam_on = 0;
  bit local_pulses = 1;
  int local_origin = 17;

  always @(posedge clk) cyc <= cyc + 1;

  always @(negedge clk) begin
    bc_strobe   = beam_on && (cyc % 10 == 0);
    orbit_pulse = bc_strobe && local_pulses && ((cyc / 10 - local_origin) % ORBIT == 0);
  end

  // AXI4-LITE MASTER
  task automatic axil_write(bit [19:0] addr, bit [31:0] data, output bit [1:0] resp);
    @(negedge clk);
    s_axil_awaddr = addr;
    s_axil_awvalid = 1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hF;
    s_axil_wvalid = 1;
    s_axil_bready = 1;
    fork
      begin
        @(posedge clk);
        while (!s_axil_awready) @(posedge clk);
        @(negedge clk) s_axil_awvalid = 0;
      end
      begin
        @(posedge clk);
        while (!s_axil_wready) @(posedge clk);
        @(negedge clk) s_axil_wvalid = 0;
      end
    join
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 0;
  endtask

  task automatic axil_read(bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    @(negedge clk);
    s_axil_araddr = addr;
    s_axil_arvalid = 1;
    s_axil_rready = 1;
    @(posedge clk);
    while (!s_axil_arready) @(posedge clk);
    @(negedge clk) s_axil_arvalid = 0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 0;
  endtask

  task automatic write_reg(bit [19:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != 0) fail($sformatf("write %05h answered %0d", addr, resp));
  endtask

  task automatic read_reg(bit [19:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != 0) fail($sformatf("read %05h answered %0d", addr, resp));
  endtask

  // Requests a boundary that swaps the given groups and waits for it.
  task automatic boundary(bit [6:0] groups = 7'h7F);
    bit [31:0] start_number, now;
    read_reg(LB_NUMBER, start_number);
    write_reg(LB_ARM, groups);
    write_reg(LB_CMD, 32'h1);
    do begin
      repeat (POLL_CYCLES) @(negedge clk);
      read_reg(LB_NUMBER, now);
    end while (now == start_number);
    write_reg(LB_CMD, 32'h2);  // release the closed block
  endtask

  // UPSTREAM PROCESSOR
  // A behavioural processor of this design: phase 0 at cycles with (cyc - up_phase) % 10 == 0,
  // crossing u numbered u mod ORBIT, decision of event m from its busy sample of crossing m+2,
  // which sees its busy_in in phase 8 of crossing m+1, and its word at phase 0 of crossing m+8.
  int up_phase = 6;
  int link_tw = 7;  // cycles, upstream m_tw_valid to s_tw_in_valid
  int link_busy = 5;  // cycles, busy_out to upstream busy_in
  bit up_on = 0;
  int up_l1a_percent = 100;
  int up_bcr_at = 0;
  bit up_ecr_request = 0;
  int up_drop_from = -1;  // words of events from this one on are lost on the link
  int up_drop_count = 0;
  bit busy_seen[int];  // busy_out by cycle
  bit [15:0] word_at[int];  // arrivals by cycle
  int event_at[int];  // upstream event of each arrival
  bit [7:0] up_ecr_count = 0;
  bit [23:0] up_event_count = 0;
  bit [31:0] up_l1id[int];
  int up_l1as = 0;
  int up_vetoed = 0;
  int up_ecrs = 0;

  always @(negedge clk) begin
    busy_seen[cyc] = busy_out;
    if (word_at.exists(cyc)) begin
      s_tw_in_valid = 1;
      s_tw_in_data = word_at[cyc];
    end else begin
      s_tw_in_valid = 0;
      s_tw_in_data = $urandom();
    end
  end

  always @(posedge clk) begin
    int m;
    int t;
    bit veto;
    bit [15:0] word;
    if (up_on && (cyc - up_phase) % 10 == 9 && cyc > 40 + up_phase) begin
      m = (cyc - up_phase) / 10 - 2;
      t = (m + 1) * 10 + up_phase + 8 - link_busy;
      veto = busy_seen.exists(t) ? busy_seen[t] : 1'b1;
      word = 0;
      if ($urandom_range(0, 99) < up_l1a_percent) begin
        if (veto) begin
          up_vetoed++;
        end else begin
          word[0] = 1;
          word[10:3] = $urandom_range(1, 255);
        end
      end
      word[11] = (m % ORBIT) == up_bcr_at;
      if (up_ecr_request && (m % ORBIT) == 100) begin
        up_ecr_request = 0;
        word[12] = 1;
        up_ecr_count++;
        up_event_count = 0;
        up_ecrs++;
      end
      if (word[0]) begin
        up_l1id[m] = {up_ecr_count, up_event_count};
        up_event_count++;
        up_l1as++;
      end
      if (up_drop_from >= 0 && m >= up_drop_from && up_drop_count > 0) begin
        up_drop_count--;
      end else begin
        word_at[(m + 8) * 10 + up_phase + link_tw] = word;
        event_at[(m + 8) * 10 + up_phase + link_tw] = m;
      end
    end
  end

  // TIMING WORDS OF PORT 0 BY LOCAL CROSSING
  bit [15:0] tw_seen[int];

  always @(posedge clk) begin
    if (rst_n && m_tw_valid) tw_seen[cyc/10] = m_tw_data[15:0];
  end

  // RECORDS
  typedef struct {
    bit [31:0] l1id;
    int crossing;
    int ttype;
  } header_t;
  header_t headers[$];
  int beat = 0;
  int record_beats = 1;
  int ready_percent = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat = 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (beat == 0) begin
        header_t h;
        h.l1id = m_axis_tdata[31:0];
        h.crossing = m_axis_tdata[43:32];
        h.ttype = m_axis_tdata[63:56];
        headers.push_back(h);
        record_beats = 1 + RECORD_BEATS * (2 * m_axis_tdata[51:50] + 1);
      end
      beat++;
      if (m_axis_tlast !== (beat == record_beats)) begin
        fail($sformatf("tlast %b on beat %0d of %0d", m_axis_tlast, beat, record_beats));
      end
      if (m_axis_tlast) beat = 0;
    end
  end

  always @(negedge clk) m_axis_tready = ($urandom_range(0, 99) < ready_percent);

  // LOCK
  task automatic start_beam();
    rst_n = 0;
    ref_rst_n = 0;
    repeat (20) @(negedge clk);
    rst_n = 1;
    ref_rst_n = 1;
    repeat (10) @(negedge clk);
    beam_on = 1;
  endtask

  task automatic wait_crossing_lock();
    bit [31:0] value;
    do begin
      repeat (POLL_CYCLES) @(negedge clk);
      read_reg(TIM_STATUS, value);
    end while (!value[1]);
  endtask

  // Compares the timing words of port 0 with the upstream words that arrived from cycle first to
  // cycle last. After a gap in the arrivals the words up to the next BCR word are expected as zero
  // words, because the slave interface has lost its lock there.
  int blind_words;

  function automatic int compare_words(int first, int last);
    int compared = 0;
    bit blind = 0;
    int previous = -1;
    foreach (word_at[t]) begin
      int c;
      bit [15:0] w;
      bit [15:0] want;
      if (t < first || t > last) continue;
      w = word_at[t];
      if (previous >= 0 && t - previous > 10) blind = 1;
      previous = t;
      if (blind && w[11]) blind = 0;
      if (blind) blind_words++;
      c = t / 10;
      want = blind ? 16'd0 : {3'd0, w[12], w[11], w[0] ? w[10:3] : 8'd0, 2'd0, w[0]};
      if (!tw_seen.exists(c + 7)) continue;
      compared++;
      if (tw_seen[c+7] !== want) begin
        fail($sformatf("timing word at local crossing %0d is %h, expected %h (upstream %h)", c + 7,
                       tw_seen[c+7], want, w));
      end
    end
    return compared;
  endfunction

  // SLAVE MODE READOUT
  // The threshold covers the round trip, or not, and the upstream sends an L1A on every crossing
  // it is not vetoed while m_axis_tready is low for long stretches.
  task automatic slave_readout(bit enough);
    bit [31:0] value;
    int round_trip;
    int records_threshold;
    int slots_threshold;
    int window;
    int first_checked;
    int matched;
    int lost;
    int last_index;
    int words_checked;
    int idle;
    header_t h;
    int expect_l1as[$];
    bit found;

    window = 1;
    void'($value$plusargs("link_tw=%d", link_tw));
    void'($value$plusargs("link_busy=%d", link_busy));
    round_trip = 12 + (link_tw + link_busy + 9) / 10;
    records_threshold = enough ? round_trip + 1 : 3;
    slots_threshold = enough ? round_trip + 2 * window + 1 : 4;
    if ($value$plusargs("records_threshold=%d", records_threshold)) enough = 0;
    if ($value$plusargs("slots_threshold=%d", slots_threshold)) enough = 0;
    void'($value$plusargs("link_tw=%d", link_tw));
    void'($value$plusargs("link_busy=%d", link_busy));
    void'($value$plusargs("up_phase=%d", up_phase));
    $display("round trip %0d crossings, thresholds %0d records and %0d slots", round_trip,
             records_threshold, slots_threshold);

    start_beam();
    local_pulses = 0;
    up_on = 1;
    write_reg(SA_UPSTREAM, up_bcr_at);
    write_reg(SA_CTRL, 1);
    write_reg(SA_BUSY_THRESH, (slots_threshold << 8) | records_threshold);
    wait_crossing_lock();
    do begin
      repeat (POLL_CYCLES) @(negedge clk);
      read_reg(SA_STATUS, value);
    end while (!value[9]);
    write_reg(RO_CTRL, 32'h10 | window);
    boundary();
    write_reg(STATUS, 32'hFFFF_FFFF);
    write_reg(SA_STATUS, 32'hF);

    // from the next ECR on, local and upstream L1IDs agree
    up_ecr_request = 1;
    while (up_ecr_request) @(negedge clk);
    first_checked = cyc;
    repeat (200) @(negedge clk);

    // backpressure in long stretches
    for (int k = 0; k < 40; k++) begin
      ready_percent = 0;
      repeat ($urandom_range(2000, 6000)) @(negedge clk);
      ready_percent = 100;
      repeat ($urandom_range(300, 2000)) @(negedge clk);
    end
    up_on = 0;
    ready_percent = 100;

    // the last words arrive and the queued records leave
    repeat (2000) @(negedge clk);
    idle = 0;
    while (idle < 2000) begin
      @(negedge clk);
      idle = m_axis_tvalid ? 0 : idle + 1;
    end

    // timing words follow the upstream words
    words_checked = compare_words(first_checked, cyc);

    // records against the upstream L1As since the ECR
    foreach (word_at[t]) begin
      if (t >= first_checked - 100 && word_at[t][0] && up_l1id[event_at[t]][31:24] != 0)
        expect_l1as.push_back(event_at[t]);
    end
    matched = 0;
    lost = 0;
    last_index = -1;
    foreach (headers[i]) begin
      h = headers[i];
      if (h.l1id[31:24] == 0) continue;
      found = 0;
      for (int k = last_index + 1; k < expect_l1as.size(); k++) begin
        if (up_l1id[expect_l1as[k]] == h.l1id) begin
          lost += k - last_index - 1;
          last_index = k;
          found = 1;
          if (h.crossing != expect_l1as[k] % ORBIT) begin
            fail($sformatf("record L1ID %h crossing %0d, upstream crossing %0d", h.l1id,
                           h.crossing, expect_l1as[k] % ORBIT));
          end
          break;
        end
      end
      if (!found) fail($sformatf("record L1ID %h is not an upstream L1A in order", h.l1id));
      else matched++;
    end
    lost += expect_l1as.size() - 1 - last_index;
    read_reg(STATUS, value);
    $display("%0d upstream L1As, %0d vetoed by busy_out, %0d words and %0d records checked, %0d lost",
             up_l1as, up_vetoed, words_checked, matched, lost);
    if (up_vetoed < 100) fail("busy_out never stopped the upstream processor");
    if (words_checked < 15000) fail("too few timing words compared");
    if (enough) begin
      if (lost != 0) fail($sformatf("%0d records lost with the threshold set for the round trip", lost));
      if (value[7]) fail("STATUS.readout_overflow set with the threshold set for the round trip");
      if (matched < 300) fail("too few records");
    end else begin
      if (lost == 0) fail("no record lost with a threshold below the round trip");
      if (!value[7]) fail("STATUS.readout_overflow not set although records were lost");
    end
  endtask

  // LOCAL MODE WITH THE PATTERN GENERATOR
  // Item 0 is input 0 in bunch group 0 at prescale 1, so its L1A follows bit 0 of pattern port 0.
  bit [31:0] pattern_bits[2][256];
  bit pattern_bank;

  task automatic configure_item();
    for (int k = 0; k < 8; k++) write_reg(TERM_SELECT + 4 * k, (k == 0) ? 0 : 400);
    write_reg(TERM_TABLE, 32'h02);
    write_reg(ITEM_TERMS, 32'h0);
    write_reg(ITEM_ENABLE, 32'h1);
    write_reg(ITEM_BGMASK, 32'h1);
    write_reg(ITEM_OUTPUT, 32'h5A04);
    write_reg(ITEM_PRESCALE, 32'h100);
    write_reg(ITEM_PRESCALE + 20'h1000, 32'h1);
    for (int n = 0; n < ORBIT; n++) write_reg(BUNCH_GROUP + 4 * n, 32'h1);
  endtask

  task automatic load_pattern(int length);
    for (int k = 0; k < length; k++) begin
      pattern_bits[!pattern_bank][k] = $urandom();
      write_reg(PATTERN + 32 * k, pattern_bits[!pattern_bank][k]);
      write_reg(PATTERN + 32 * k + 4, $urandom());  // port 1 is not replaced
    end
  endtask

  // Expected port 0 word of local crossings first to last, with the block's settings.
  function automatic int compare_pattern(int first, int last, int start, int length, bit loop);
    int compared = 0;
    for (int l = first; l <= last; l++) begin
      int x;
      int entry;
      bit show;
      bit [15:0] want;
      x = ((l - local_origin) % ORBIT + ORBIT) % ORBIT;
      if (loop) begin
        show = 1;
        entry = ((x - start) % ORBIT + ORBIT) % ORBIT % length;
      end else begin
        show = x >= start && x < start + length;
        entry = x - start;
      end
      want = 0;
      if (show && pattern_bits[pattern_bank][entry][0]) want = 16'h5A << 3 | 16'h1;
      if (!tw_seen.exists(l + 8)) continue;
      compared++;
      if (tw_seen[l+8] !== want) begin
        fail($sformatf("crossing %0d (number %0d): timing word %h, expected %h", l, x,
                       tw_seen[l+8], want));
      end
    end
    return compared;
  endfunction

  task automatic pattern_local();
    int first;
    int compared;
    bit [31:0] value;
    start_beam();
    wait_crossing_lock();
    configure_item();
    pattern_bank = 0;

    // a loop of 37 entries from crossing 100
    load_pattern(37);
    write_reg(SA_PATTERN_CTRL, 32'h0103);
    write_reg(SA_PATTERN_RANGE, (37 << 16) | 100);
    read_reg(SA_PATTERN_RANGE, value);
    if (value != ((37 << 16) | 100)) fail($sformatf("SA_PATTERN_RANGE reads %h", value));
    boundary();
    pattern_bank = 1;
    repeat (10 * ORBIT + 1000) @(negedge clk);
    first = cyc / 10;
    repeat (20 * ORBIT) @(negedge clk);
    compared = compare_pattern(first, cyc / 10 - 20, 100, 37, 1);

    // a new pattern played once per orbit from crossing 3000, taken at the next boundary
    load_pattern(200);
    write_reg(SA_PATTERN_RANGE, (200 << 16) | 3000);
    write_reg(SA_PATTERN_CTRL, 32'h0101);
    repeat (5 * ORBIT) @(negedge clk);
    compared += compare_pattern(first, cyc / 10 - 20, 100, 37, 1);
    boundary(7'h01);  // the pattern swaps with the REGS group only
    pattern_bank = 0;
    repeat (10 * ORBIT + 1000) @(negedge clk);
    first = cyc / 10;
    repeat (20 * ORBIT) @(negedge clk);
    compared += compare_pattern(first, cyc / 10 - 20, 3000, 200, 0);
    $display("%0d crossings compared against the pattern", compared);
    if (compared < 6000) fail("too few crossings compared");
  endtask

  // MODE CHANGE, WORD LOSS AND RESETS IN SLAVE MODE
  task automatic slave_changes();
    bit [31:0] value;
    bit [1:0] resp;
    int first;
    int compared;
    int drop_at;

    // local mode first, with a local numbering that differs from the upstream one
    start_beam();
    up_on = 1;
    up_bcr_at = 0;
    local_origin = 1234;
    write_reg(SA_UPSTREAM, up_bcr_at);
    wait_crossing_lock();
    write_reg(SA_CTRL, 1);
    boundary();

    // the counter re-locks to the upstream numbering, then the interface locks
    do begin
      repeat (POLL_CYCLES) @(negedge clk);
      read_reg(SA_STATUS, value);
    end while (!value[9]);
    read_reg(20'h00118, value);
    if (value == 0) fail("no re-lock after the change to slave mode");
    first = cyc + 100;
    repeat (20 * ORBIT) @(negedge clk);
    compared = compare_words(first, cyc - 200);

    // twenty words lost on the link
    write_reg(SA_STATUS, 32'hF);
    read_reg(SA_UP_ERRORS, value);
    drop_at = cyc;
    up_drop_from = (cyc - up_phase) / 10 + 20;
    up_drop_count = 20;
    repeat (3 * ORBIT * 10) @(negedge clk);
    read_reg(SA_STATUS, value);
    if (value[3:0] != 4'b0101) fail($sformatf("SA_STATUS %h after a word loss", value));
    read_reg(SA_UP_ERRORS, value);
    if (value[15:0] != 20) fail($sformatf("%0d missing words counted, 20 expected", value[15:0]));
    blind_words = 0;
    compared += compare_words(drop_at, cyc - 200);
    if (blind_words < 100) fail($sformatf("only %0d words after the loss", blind_words));

    // a reference reset alone changes nothing on the trigger path
    first = cyc;
    @(negedge clk) ref_rst_n = 0;
    repeat (200) @(negedge clk);
    ref_rst_n = 1;
    axil_read(SA_BUSY_THRESH, value, resp);
    if (resp != 0 || value != 32'h5010) fail($sformatf("read after the reference reset: %h", value));
    repeat (2 * ORBIT * 10) @(negedge clk);
    compared += compare_words(first, cyc - 200);

    // a core reset in mid-traffic, and an access in the first cycle after it
    @(negedge clk) rst_n = 0;
    repeat (100) begin
      @(negedge clk);
      if (m_tw_valid !== 0 || busy_out !== 1 || m_axis_tvalid !== 0 || s_axil_awready !== 0)
        fail("outputs not at rest during the core reset");
    end
    s_axil_araddr = SA_BUSY_THRESH;
    s_axil_arvalid = 1;
    s_axil_rready = 1;
    rst_n = 1;
    @(posedge clk);
    while (!s_axil_arready) @(posedge clk);
    @(negedge clk) s_axil_arvalid = 0;
    while (!s_axil_rvalid) @(negedge clk);
    if (s_axil_rresp != 0 || s_axil_rdata != 32'h5010)
      fail($sformatf("first read after the core reset: %h resp %0d", s_axil_rdata, s_axil_rresp));
    @(negedge clk) s_axil_rready = 0;
    read_reg(SA_CTRL, value);
    if (value != 0) fail("SA_CTRL not reset");
    write_reg(SA_CTRL, 1);  // taken at once before the crossing lock
    wait_crossing_lock();
    do begin
      repeat (POLL_CYCLES) @(negedge clk);
      read_reg(SA_STATUS, value);
    end while (!value[9]);
    first = cyc + 100;
    repeat (5 * ORBIT * 10) @(negedge clk);
    compared += compare_words(first, cyc - 200);
    $display("%0d timing words compared", compared);
    if (compared < 20000) fail("too few timing words compared");
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "slave_readout";
    case (scenario)
      "slave_readout": slave_readout(1);
      "slave_readout_small": slave_readout(0);
      "pattern_local": pattern_local();
      "slave_changes": slave_changes();
      default: fail({"unknown scenario ", scenario});
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (8000000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
