// Readout builder unit test: random streams, L1As and back-pressure, every record beat checked.

`ifndef READOUT_ITEMS
`define READOUT_ITEMS 1024
`endif
`ifndef READOUT_PARTS
`define READOUT_PARTS 4
`endif

module tb;

  localparam int ITEMS = `READOUT_ITEMS;
  localparam int PARTS = `READOUT_PARTS;
  localparam int SLOT_BITS = ITEMS / 8;
  localparam int RECORDS = 16;
  localparam int QUEUE_SLOTS = 80;
  localparam int ORBIT_FULL = 3564;
  localparam int RUN_CROSSINGS = 12000;  // crossings of traffic in each run
  localparam int DRAIN_CROSSINGS = 400;
  localparam longint WATCHDOG_CYCLES = 1_000_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [3:0] phase;
  logic phase_locked;
  logic xing_valid;
  logic [11:0] xing_bcid;
  logic [31:0] orbit_number;
  logic [31:0] blk_number;
  logic blk_first;
  logic [6:0] blk_swap;
  logic [383:0] align_bits;
  logic tbp_valid;
  logic [2:0] tbp_slot;
  logic [SLOT_BITS-1:0] tbp_bits;
  logic tap_valid;
  logic [2:0] tap_slot;
  logic [SLOT_BITS-1:0] tap_bits;
  logic tav_valid;
  logic [2:0] tav_slot;
  logic [SLOT_BITS-1:0] tav_bits;
  logic [PARTS-1:0] res_l1a;
  logic [8*PARTS-1:0] res_ttype;
  logic [32*PARTS-1:0] rec_l1id;
  logic [1:0] cfg_ro_window;
  logic [3:0] cfg_ro_enable;
  wire [127:0] m_axis_tdata;
  wire m_axis_tvalid;
  logic m_axis_tready;
  wire m_axis_tlast;
  wire readout_busy;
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
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .orbit_number(orbit_number),
      .blk_number(blk_number),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .align_bits(align_bits),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .rec_l1id(rec_l1id),
      .cfg_ro_window(cfg_ro_window),
      .cfg_ro_enable(cfg_ro_enable),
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

  always #1 clk = !clk;

  // EVENTS DRIVEN
  // Everything of event x is drawn at the start of local crossing x, counted from the phase lock.
  typedef struct {
    bit event_valid;
    int unsigned bcid;
    logic [31:0] orbit;
    logic [31:0] block;
    logic [383:0] inputs;
    logic [ITEMS-1:0] tbp;
    logic [ITEMS-1:0] tap;
    logic [ITEMS-1:0] tav;
    logic [PARTS-1:0] l1a;
    logic [7:0] ttype[PARTS];
    logic [31:0] l1id[PARTS];
    int unsigned window;  // active RO_CTRL of the event's block, a window of 3 as 2
    bit window_3;
    logic [3:0] enable;
  } crossing_t;

  crossing_t crossings[int];

  // expected records, in push order
  typedef struct {
    int unsigned event_crossing;
    int unsigned part;
    int unsigned window;
    bit dropped;
    logic [127:0] beats[$];
  } record_t;

  record_t expected[$];

  int errors = 0;
  int records_checked = 0;
  int records_dropped = 0;
  int records_pushed = 0;
  int window_records[3] = '{0, 0, 0};
  int back_to_back = 0;  // records of adjacent events
  int overlapping = 0;  // records whose windows share a crossing with the record before
  int same_crossing = 0;  // records of two partitions of one event
  int window_3 = 0;
  int boundary_windows = 0;  // records whose window crosses a block boundary
  int stalled_beats = 0;
  int overflow_seen = 0;
  int busy_vetoes = 0;
  int resets_with_record_open = 0;

  // stimulus settings, stepped in segments
  int tbp_start;  // phase of TBP slot 0 in crossing n+1
  int tap_start;  // phase of TAP slot 0, may run into crossing n+2
  int l1a_mode;
  int l1a_segment_end;
  logic [PARTS-1:0] busy_enable;
  int ready_mode;
  int ready_segment_end;
  int cycle;

  function automatic logic [ITEMS-1:0] random_items(int density);
    logic [ITEMS-1:0] bits;
    for (int k = 0; k < ITEMS; k += 32) begin
      logic [31:0] word;
      word = $urandom;
      if (density == 1) word = word & $urandom & $urandom;
      if (density == 2) word = word | $urandom;
      for (int j = 0; j < 32 && k + j < ITEMS; j++) bits[k+j] = word[j];
    end
    return bits;
  endfunction

  function automatic logic [383:0] random_inputs();
    logic [383:0] bits;
    for (int k = 0; k < 12; k++) bits[32*k+:32] = $urandom;
    return bits;
  endfunction

  // RECORD FORMAT
  // Beat k of a group holds items 128k to 128k+127, zero above ITEMS.
  function automatic logic [127:0] vector_beat(logic [ITEMS-1:0] vector, int k);
    logic [127:0] beat;
    for (int j = 0; j < 128; j++) beat[j] = (128 * k + j < ITEMS) ? vector[128*k+j] : 1'b0;
    return beat;
  endfunction

  function automatic record_t build_record(int n, int p);
    record_t r;
    crossing_t e;
    logic [127:0] header;
    e = crossings[n];
    r.event_crossing = n;
    r.part = p;
    r.window = e.window;
    r.dropped = 1'b0;
    header = '0;
    header[31:0] = e.l1id[p];
    header[43:32] = 12'(e.bcid);
    header[49:48] = 2'(p);
    header[51:50] = 2'(e.window);
    header[63:56] = e.ttype[p];
    header[95:64] = e.block;
    header[127:96] = e.orbit;
    r.beats.push_back(header);
    for (int x = n - int'(e.window); x <= n + int'(e.window); x++) begin
      crossing_t w;
      w = crossings[x];
      if (!w.event_valid) begin
        errors++;
        $error("testbench: crossing %0d of the window of event %0d is not an event", x, n);
      end
      for (int k = 0; k < 3; k++) r.beats.push_back(w.inputs[128*k+:128]);
      for (int k = 0; k < 8; k++) r.beats.push_back(vector_beat(w.tbp, k));
      for (int k = 0; k < 8; k++) r.beats.push_back(vector_beat(w.tap, k));
      for (int k = 0; k < 8; k++) r.beats.push_back(vector_beat(w.tav, k));
    end
    return r;
  endfunction

  // STREAM CHECK
  // A push is judged on the queue as it stood at the start of its cycle, before a last beat
  // handshaken in the same cycle, as the specification states.
  int queue_count;  // records pushed and not yet ended by their last beat
  int beat_index;
  int current_crossing;  // local crossing of the cycle that ends at this edge
  bit run_active;
  bit drop_pending;
  int last_pushed_event;
  int unsigned last_pushed_window;
  int lock_crossing;

  bit status_busy;
  bit status_busy_known;
  int used;

  // The used slots are the distinct crossings in the windows of the records queued or being sent.
  function automatic int used_slots();
    bit held[int];
    foreach (expected[i]) begin
      if (!expected[i].dropped) begin
        int n;
        int w;
        n = expected[i].event_crossing;
        w = expected[i].window;
        for (int x = n - w; x <= n + w; x++) held[x] = 1'b1;
      end
    end
    return held.num();
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !run_active) begin
      status_busy_known = 1'b0;
      if (beat_index != 0 && !rst_n) resets_with_record_open++;
      expected.delete();
      queue_count = 0;
      beat_index = 0;
      drop_pending = 1'b0;
      last_pushed_event = -10;
      last_pushed_window = 0;
    end else begin
      // occupancy as it stands, from the cycle after a push to the cycle of a last handshake
      used = used_slots();
      if (ro_free_records !== 5'(RECORDS - queue_count) || st_ro_status[4:0] !== 5'(queue_count) ||
          ro_free_slots !== 7'(QUEUE_SLOTS - used) || st_ro_status[14:8] !== 7'(used)) begin
        errors++;
        if (errors < 20) begin
          $error(
              "occupancy: RO_STATUS %h, free %0d records %0d slots, expected %0d records %0d slots",
              st_ro_status, ro_free_records, ro_free_slots, queue_count, used);
        end
      end
      if (phase_locked && phase == 4'd9) status_busy = readout_busy;
      if (status_busy_known && st_ro_status[16] !== status_busy) begin
        errors++;
        if (errors < 20) $error("RO_STATUS busy %b, expected %b", st_ro_status[16], status_busy);
      end
      if (phase_locked && phase == 4'd9) status_busy_known = 1'b1;
      if (st_ro_status[31:17] !== '0 || st_ro_status[15] !== 1'b0 || st_ro_status[7:5] !== '0) begin
        errors++;
        $error("RO_STATUS %h has bits set outside its fields", st_ro_status);
      end

      // overflow answers the push of the cycle before
      if (ev_readout_overflow !== drop_pending) begin
        errors++;
        $error("readout overflow %b, expected %b", ev_readout_overflow, drop_pending);
      end
      if (ev_readout_overflow === 1'b1) overflow_seen++;
      drop_pending = 1'b0;

      // push of event c-3, partition p, in phase 2+p
      if (phase_locked && phase >= 2 && phase - 2 < PARTS) begin
        int p;
        int n;
        p = phase - 2;
        n = current_crossing - 3;
        if (crossings.exists(n) && crossings[n].l1a[p] && crossings[n].enable[p]) begin
          record_t r;
          r = build_record(n, p);
          r.dropped = queue_count >= RECORDS;
          drop_pending = r.dropped;
          if (r.dropped) begin
            records_dropped++;
          end else begin
            records_pushed++;
            queue_count++;
            window_records[crossings[n].window]++;
            if (crossings[n-int'(crossings[n].window)].block !=
                crossings[n+int'(crossings[n].window)].block)
              boundary_windows++;
            if (crossings[n].window_3) window_3++;
            if (last_pushed_event == n - 1) back_to_back++;
            if (last_pushed_event == n) same_crossing++;
            if (last_pushed_event != n && last_pushed_event >= n - int'(crossings[n].window) -
                int'(last_pushed_window))
              overlapping++;
            last_pushed_event  = n;
            last_pushed_window = crossings[n].window;
          end
          expected.push_back(r);
        end
      end

      // beats
      if (m_axis_tvalid === 1'b1 && m_axis_tready) begin
        while (expected.size() != 0 && expected[0].dropped) void'(expected.pop_front());
        if (expected.size() == 0) begin
          errors++;
          $error("beat %h with no record expected", m_axis_tdata);
        end else begin
          logic [127:0] want;
          bit last;
          want = expected[0].beats[beat_index];
          last = beat_index == expected[0].beats.size() - 1;
          if (m_axis_tdata !== want || m_axis_tlast !== last) begin
            errors++;
            if (errors < 20) begin
              $error("record of event %0d partition %0d beat %0d of %0d: %h tlast %b, expected %h",
                     expected[0].event_crossing, expected[0].part, beat_index,
                     expected[0].beats.size(), m_axis_tdata, m_axis_tlast, want);
            end
          end
          if (last) begin
            void'(expected.pop_front());
            records_checked++;
            queue_count--;
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end
      if (m_axis_tvalid === 1'b1 && !m_axis_tready) stalled_beats++;
    end
  end

  // STIMULUS SEGMENTS
  task automatic next_l1a_segment();
    l1a_mode = $urandom_range(0, 9);
    l1a_segment_end = current_crossing + $urandom_range(20, 200);
    for (int p = 0; p < PARTS; p++) busy_enable[p] = $urandom_range(0, 9) != 0;
  endtask

  task automatic next_ready_segment();
    ready_mode = $urandom_range(0, 7);
    ready_segment_end = cycle +
        ((ready_mode == 7) ? $urandom_range(50, 400) : $urandom_range(200, 2000));
  endtask

  function automatic bit draw_l1a();
    case (l1a_mode)
      0: return 1'b0;
      1, 2: return $urandom_range(0, 19) == 0;
      3, 4, 5: return $urandom_range(0, 3) == 0;
      6, 7: return $urandom_range(0, 1) == 0;
      default: return 1'b1;  // every crossing
    endcase
  endfunction

  function automatic bit draw_ready();
    case (ready_mode)
      0, 1, 2: return 1'b1;
      3, 4: return $urandom_range(0, 9) != 0;
      5: return $urandom_range(0, 1) == 0;
      6: return $urandom_range(0, 9) == 0;
      default: return 1'b0;
    endcase
  endfunction

  // ORBITS AND BLOCKS
  int orbit_length;
  int bcid_now;
  logic [31:0] orbit_now;
  logic [31:0] block_now;
  bit boundary_due;  // this orbit ends a block
  logic [6:0] swap_now;
  bit swap_held;
  logic [1:0] active_window;
  logic [3:0] active_enable;

  task automatic idle_inputs();
    phase = 4'd0;
    phase_locked = 1'b0;
    xing_valid = 1'b0;
    xing_bcid = '0;
    orbit_number = '0;
    blk_number = '0;
    blk_first = 1'b0;
    blk_swap = '0;
    align_bits = '0;
    tbp_valid = 1'b0;
    tbp_slot = '0;
    tbp_bits = '0;
    tap_valid = 1'b0;
    tap_slot = '0;
    tap_bits = '0;
    tav_valid = 1'b0;
    tav_slot = '0;
    tav_bits = '0;
    res_l1a = '0;
    res_ttype = '0;
    rec_l1id = '0;
  endtask

  // Short orbits give many boundaries. One orbit of each run has the full length, so the
  // header shows crossing numbers up to 3563.
  int orbits_in_run;

  function automatic int draw_orbit_length();
    orbits_in_run++;
    return (orbits_in_run == 3) ? ORBIT_FULL : $urandom_range(16, 96);
  endfunction

  // Draws event x at the start of its crossing.
  task automatic open_crossing(int x);
    crossing_t e;
    bit new_orbit;
    new_orbit = 1'b0;
    if (x > lock_crossing) begin
      bcid_now++;
      if (bcid_now == orbit_length) begin
        bcid_now = 0;
        orbit_now++;
        new_orbit = 1'b1;
      end
    end

    // block boundary at the start of a new orbit
    blk_first = 1'b0;
    if (new_orbit) begin
      if (boundary_due) begin
        blk_first = 1'b1;
        block_now++;
        if (swap_now[0]) begin
          active_window = cfg_ro_window;
          active_enable = cfg_ro_enable;
        end
      end
      orbit_length = draw_orbit_length();
      boundary_due = $urandom_range(0, 2) != 0;
    end

    // boundary decided at crossing ORBIT-3, groups held to crossing 5 of the new block
    if (x >= lock_crossing && boundary_due && bcid_now == orbit_length - 3) begin
      swap_now  = 7'($urandom) | 7'($urandom_range(0, 3) != 0);
      swap_held = 1'b1;
    end
    if (x >= lock_crossing && bcid_now == 6) swap_held = 1'b0;

    // shadow RO_CTRL outside the host hold window
    if (x >= lock_crossing && bcid_now == 6 && $urandom_range(0, 1) == 0) begin
      cfg_ro_window = 2'($urandom);
      cfg_ro_enable = 4'($urandom) | 4'($urandom);
    end

    e.event_valid = x >= lock_crossing;
    e.bcid = bcid_now;
    e.orbit = orbit_now;
    e.block = block_now;
    e.inputs = random_inputs();
    e.tbp = e.event_valid ? random_items($urandom_range(0, 2)) : '0;
    e.tap = e.event_valid ? random_items($urandom_range(0, 2)) : '0;
    e.tav = e.event_valid ? random_items($urandom_range(0, 2)) : '0;
    e.l1a = '0;
    for (int p = 0; p < PARTS; p++) begin
      e.ttype[p] = e.event_valid ? 8'($urandom) : 8'd0;
      e.l1id[p]  = $urandom;
    end
    e.window = (active_window == 2'd3) ? 2 : active_window;
    e.window_3 = active_window == 2'd3;
    e.enable = active_enable;
    crossings[x] = e;
    if (crossings.exists(x - 40)) crossings.delete(x - 40);
  endtask

  function automatic logic [SLOT_BITS-1:0] stream_slot(logic [ITEMS-1:0] vector, int slot);
    return vector[slot*SLOT_BITS+:SLOT_BITS];
  endfunction

  // Slot s of a stream whose slot 0 comes in phase start of crossing n+offset, in cycle t.
  function automatic bit stream_beat(int t, int offset, int start, output int n, output int s);
    int m;
    m = t - 10 * offset - start;
    if (m < 0) return 1'b0;
    n = m / 10;
    s = m % 10;
    return s < 8;
  endfunction

  // One cycle of a run, driven at the falling edge before the edge that samples it.
  task automatic drive_cycle(int x, int ph, bit traffic);
    int n;
    int s;
    int t;
    t = 10 * x + ph;
    current_crossing = x;
    if (ph == 0) open_crossing(x);
    phase = 4'(ph);
    phase_locked = 1'b1;
    xing_valid = x > lock_crossing || (x == lock_crossing && ph >= 1);
    xing_bcid = 12'(crossings[x].bcid);
    orbit_number = crossings[x].orbit;
    blk_number = crossings[x].block;
    blk_swap = swap_held ? swap_now : 7'd0;
    align_bits = crossings[x].inputs;

    tbp_valid = stream_beat(t, 1, tbp_start, n, s);
    tbp_slot = tbp_valid ? 3'(s) : 3'd0;
    tbp_bits = tbp_valid ? stream_slot(crossings[n].tbp, s) : '0;
    tap_valid = stream_beat(t, 1, tap_start, n, s);
    tap_slot = tap_valid ? 3'(s) : 3'd0;
    tap_bits = tap_valid ? stream_slot(crossings[n].tap, s) : '0;
    tav_valid = stream_beat(t, 3, 1, n, s);
    tav_slot = tav_valid ? 3'(s) : 3'd0;
    tav_bits = tav_valid ? stream_slot(crossings[n].tav, s) : '0;

    res_l1a = '0;
    res_ttype = '0;
    if (crossings.exists(x - 3)) begin
      res_l1a = crossings[x-3].l1a;
      for (int p = 0; p < PARTS; p++) res_ttype[8*p+:8] = crossings[x-3].ttype[p];
    end
    for (int p = 0; p < PARTS; p++) begin
      rec_l1id[32*p+:32] = crossings.exists(x - 4) ? crossings[x-4].l1id[p] : 32'($urandom);
    end

    // decision of event x-2 with the readout busy of phase 9
    if (ph == 9 && crossings.exists(x - 2) && crossings[x-2].event_valid && traffic) begin
      if (x - 2 >= l1a_segment_end) next_l1a_segment();
      for (int p = 0; p < PARTS; p++) begin
        // more L1As next to a boundary, for windows that span two blocks
        if (draw_l1a() || (swap_held && $urandom_range(0, 2) == 0)) begin
          if (busy_enable[p] && readout_busy) busy_vetoes++;
          else crossings[x-2].l1a[p] = 1'b1;
        end
      end
    end

    if (cycle >= ready_segment_end) next_ready_segment();
    m_axis_tready = traffic ? draw_ready() : 1'b1;
  endtask

  // RUNS
  // A run starts from reset, locks the phase and the crossing counter and sends traffic. Unless it
  // drains, it ends in a core reset under traffic.
  task automatic run(int traffic_crossings, bit drain);
    int x;
    run_active = 1'b0;
    idle_inputs();
    m_axis_tready = 1'b1;
    rst_n = 1'b0;
    repeat ($urandom_range(2, 6)) @(negedge clk);
    rst_n = 1'b1;
    crossings.delete();
    repeat ($urandom_range(
        1, 15
    )) begin
      @(negedge clk);
      cycle++;
    end

    tbp_start = (ITEMS > 512 && ITEMS < 1024) ? $urandom_range(4, 6) : $urandom_range(2, 6);
    tap_start = (ITEMS > 512 && ITEMS < 1024) ? $urandom_range(7, 9) : $urandom_range(5, 9);
    $display("run: TBP slot 0 in phase %0d, TAP slot 0 in phase %0d", tbp_start, tap_start);
    lock_crossing = $urandom_range(2, 5);
    bcid_now = 0;
    orbits_in_run = 0;
    orbit_length = draw_orbit_length();
    orbit_now = $urandom;
    block_now = $urandom;
    boundary_due = 1'b1;
    swap_now = 7'd0;
    swap_held = 1'b0;
    active_window = 2'd0;
    active_enable = 4'd0;
    cfg_ro_window = 2'($urandom);
    cfg_ro_enable = 4'($urandom) | 4'($urandom);
    next_l1a_segment();
    next_ready_segment();
    run_active = 1'b1;

    x = 0;
    while (x < traffic_crossings + (drain ? DRAIN_CROSSINGS : 0)) begin
      for (int ph = 0; ph < 10; ph++) begin
        @(negedge clk);
        cycle++;
        drive_cycle(x, ph, x < traffic_crossings);
      end
      x++;
    end

    if (drain) begin
      int waiting;
      waiting = 0;
      foreach (expected[i]) if (!expected[i].dropped) waiting++;
      if (waiting != 0 || beat_index != 0) begin
        errors++;
        $error("%0d records never sent after %0d crossings with TREADY high", waiting,
               DRAIN_CROSSINGS);
      end
    end
    @(negedge clk);
    run_active = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    m_axis_tready = 1'b1;
    cfg_ro_window = '0;
    cfg_ro_enable = '0;
    run_active = 1'b0;
    cycle = 0;
    run(RUN_CROSSINGS / 2, 1'b0);
    run(RUN_CROSSINGS, 1'b1);

    $display("ITEMS %0d PARTS %0d: %0d records checked, %0d pushed, %0d dropped (%0d overflows)",
             ITEMS, PARTS, records_checked, records_pushed, records_dropped, overflow_seen);
    $display("windows 0/1/2: %0d/%0d/%0d (%0d set as 3), adjacent events %0d, overlapping %0d",
             window_records[0], window_records[1], window_records[2], window_3, back_to_back,
             overlapping);
    $display("%0d records of a partition after another of the same event, %0d across a boundary",
             same_crossing, boundary_windows);
    $display("%0d stalled beats, %0d readout-busy vetoes, %0d resets with a record open",
             stalled_beats, busy_vetoes, resets_with_record_open);

    // stimulus that the test needs to have seen
    if (window_records[0] < 10 || window_records[1] < 10 || window_records[2] < 10 ||
        window_3 < 10 || back_to_back < 10 || overlapping < 50 || boundary_windows < 10 ||
        records_dropped < 1 || busy_vetoes < 10 || stalled_beats < 100 ||
        (PARTS > 1 && same_crossing < 10)) begin
      errors++;
      $error("the stimulus missed a case the test must cover");
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
