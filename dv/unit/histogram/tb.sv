// Histogrammer and monitoring port test against an independent count per block, channel and bin.
module tb;

`ifdef HIST_SMALL
  localparam int ORBIT = 2;
  localparam int BLOCKS = 4;  // blocks read before the long block
  localparam int LONG_ORBITS = 65_537;
  localparam int SWEEP_PCT = 100;
  localparam int MIN_BIN_BEATS = 100;
  localparam int MIN_STARTS = 3;
`else
  localparam int ORBIT = 40;
  localparam int BLOCKS = 10;
  localparam int LONG_ORBITS = 0;
  localparam int SWEEP_PCT = 40;
  localparam int MIN_BIN_BEATS = 500;
  localparam int MIN_STARTS = 10;
`endif
  localparam int ITEMS = 16;
  localparam int PARTS = 2;
  localparam int TW_PORTS = 4;
  localparam int LANES = ITEMS / 8;
  localparam int CHANNELS = 48;
  localparam int SRCS = 7;
  localparam int RING = 16;
  localparam int SLOTS = 8;  // model blocks kept, by block number
  localparam int GRP_HISTOGRAM = 6;
  localparam int TBP_FIRST = 14;  // cycle of TBP slot 0 from phase 0 of the event crossing
  localparam int TAP_FIRST = 17;
  localparam int PRINT_LIMIT = 100;

  // Taken from the specification
  localparam int COUNTERS = 3568;
  localparam int RECORDS = 16;
  localparam int W_OPEN = 'h2000;  // word addresses, byte address bits 23:3
  localparam int W_RECORD0 = 'h4000;
  localparam int W_RECORD1 = 'h4001;
  localparam int W_MASK = 'h6000;  // raised mask, tied to zero in the pair
  localparam int W_HIST = 'h20000;
  localparam int W_PACKED = 'h40000;
  localparam int W_PACKED_END = 'h60000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [63:0] RECORD_EMPTY = 64'h8000_0000_0000_0000;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b0;

  logic [3:0] phase;
  logic phase_locked;
  logic xing_valid;
  logic [11:0] xing_bcid;
  logic blk_parity;
  logic blk_first;
  logic [6:0] blk_swap;
  logic dec_valid;
  logic dec_blk_first;
  logic tbp_valid;
  logic [2:0] tbp_slot;
  logic [LANES-1:0] tbp_bits;
  logic tbp_blk_first;
  logic tap_valid;
  logic [2:0] tap_slot;
  logic [LANES-1:0] tap_bits;
  logic tap_blk_first;
  logic tav_valid;
  logic [2:0] tav_slot;
  logic [LANES-1:0] tav_bits;
  logic [TW_PORTS-1:0] busy_sample;
  logic [SRCS*PARTS-1:0] res_veto_src;
  logic [CHANNELS*32-1:0] cfg_hist_sel;
  logic [3:0] s_axi_awid;
  logic [23:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  wire s_axi_awready;
  logic [63:0] s_axi_wdata;
  logic [7:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  wire s_axi_wready;
  wire [3:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  logic s_axi_bready;
  logic [3:0] s_axi_arid;
  logic [23:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  wire s_axi_arready;
  wire [3:0] s_axi_rid;
  wire [63:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  logic s_axi_rready;
  wire cnt_rd_valid;
  wire cnt_rd_open;
  wire [9:0] cnt_rd_group;
  logic cnt_rd_ack;
  logic [191:0] cnt_rd_data;
  logic cnt_closed_ready;
  logic ev_block_closed;
  logic [31:0] st_lb_closed_number;
  logic [31:0] st_lb_closed_first_orbit;
  logic [31:0] st_lb_closed_orbits;
  wire [31:0] st_mon_status;

  histogram_pair #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .TW_PORTS(TW_PORTS),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .blk_parity(blk_parity),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .busy_sample(busy_sample),
      .res_veto_src(res_veto_src),
      .cfg_hist_sel(cfg_hist_sel),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .cnt_rd_valid(cnt_rd_valid),
      .cnt_rd_open(cnt_rd_open),
      .cnt_rd_group(cnt_rd_group),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rd_data(cnt_rd_data),
      .cnt_closed_ready(cnt_closed_ready),
      .ev_block_closed(ev_block_closed),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .st_mon_status(st_mon_status)
  );

  // TEST STATE
  longint pe = 0;  // index of the coming rising edge
  int errors = 0;
  int printed = 0;
  bit verbose = $test$plusargs("verbose");

  function automatic void fail(string what);
    errors++;
    if (printed < PRINT_LIMIT) $error("%s (edge %0d)", what, pe);
    else if (printed == PRINT_LIMIT)
      $display("[histogram] further errors are counted, not printed");
    printed++;
  endfunction

  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  function automatic int ring(int n);
    return ((n % RING) + RING) % RING;
  endfunction

  // SCHEDULE
  bit running = 0;
  longint lock_pe = 0;  // phase 0 of local crossing 0, the strobe cycle
  int xlock = 2;  // crossing lock, the first event
  int epoch = 0;

  function automatic longint rel();
    return pe - lock_pe;
  endfunction

  function automatic int crossing_now();
    return (rel() >= 0) ? int'(rel() / 10) : -1;
  endfunction

  function automatic int bcid_of(int c);
    return (c - xlock) % ORBIT;
  endfunction

  // BLOCKS AND SELECTIONS
  int next_block = 0;
  int blk_cur;
  bit parity_cur;
  int blk_start[int];
  int blk_number[int];  // number within the epoch
  logic [31:0] blk_sel[SLOTS][CHANNELS];
  int blk_of_slot[SLOTS];
  int hist[SLOTS][CHANNELS][ORBIT];
  logic [31:0] shadow_sel[CHANNELS];
  int epoch_blocks = 0;

  int bnd_xc = -1;  // first crossing of the decided block
  int decide_xc = -1;
  int co_xc = -1;  // change-over of the counter engine
  longint drain_end_pe = -1;
  int target_xc = 0;
  int last_bnd_xc = -1;
  logic [6:0] swap_groups = 7'd0;
  bit released = 1;
  int hold_boundaries = 0;
  int boundaries = 0;
  bit long_pending = 0;
  bit sel_frozen = 0;
  int long_blk = -1;

  // Per-crossing stimulus rings
  bit ev_ring[RING];
  bit first_ring[RING];
  bit parity_ring[RING];
  int bcid_ring[RING];
  logic [LANES-1:0] tbp_ring[RING][8];
  logic [LANES-1:0] tap_ring[RING][8];
  logic [LANES-1:0] tav_ring[RING][8];
  logic [TW_PORTS-1:0] busy_ring[RING];
  logic [SRCS*PARTS-1:0] src_ring[RING];

  // Profiles: percent of events with the source set
  int item_pct[3][ITEMS];
  int busy_pct[TW_PORTS];
  int src_pct[PARTS][SRCS];

  // COUNTER ENGINE AND CLOSED STATE
  int cnt_open_blk = -1;
  int cnt_closed_blk = -1;
  bit ready_model = 0;  // MON_STATUS.closed_ready as the specification defines it
  int closed_blk = -1;  // block of the closed counter and histogram sets
  longint ev_pe = -1;  // edge of the last ev_block_closed
  bit cnt_busy = 0;
  int cnt_wait = 0;

  // State seen by each rising edge, kept as a list of changes
  longint st_pe[$];
  int st_closed[$];
  int st_open[$];

  // Block-record queue model
  typedef struct {
    int number;
    int first_orbit;
    int orbits;
  } record_t;
  record_t records[$];
  bit record_lost = 0;

  // Statistics and cover points
  longint n_events = 0;
  int beats = 0;
  int beats_hist = 0;
  int beats_packed = 0;
  int beats_counter = 0;
  int beats_record = 0;
  int beats_error = 0;
  int beats_nonzero = 0;
  int blocks_swept = 0;
  int blocks_read = 0;
  int bursts = 0;
  int writes_checked = 0;
  int cover_straddle_hist = 0;
  int cover_straddle_counter = 0;
  int cover_lone_after_empty = 0;
  int cover_record_lost = 0;
  int cover_saturated = 0;
  int cover_at_limit = 0;
  int cover_wide_bin = 0;
  int cover_unmapped_bin = 0;
  int cover_random_start = 0;
  int resets = 0;

  // PROFILES AND SELECTIONS
  function automatic int pick_pct();
    int choice[6] = '{0, 3, 20, 50, 90, 100};
    return choice[$urandom_range(5)];
  endfunction

  function automatic void new_profile(bit everything);
    for (int kind = 0; kind < 3; kind++)
    for (int i = 0; i < ITEMS; i++) item_pct[kind][i] = everything ? 100 : pick_pct();
    for (int r = 0; r < TW_PORTS; r++) busy_pct[r] = everything ? 100 : pick_pct();
    for (int q = 0; q < PARTS; q++)
    for (int s = 0; s < SRCS; s++) src_pct[q][s] = everything ? 100 : pick_pct();
  endfunction

  function automatic logic [31:0] random_sel();
    logic [31:0] sel = '0;
    int r = $urandom_range(99);
    if (r < 5) sel[2:0] = 3'd0;
    else if (r < 23) sel[2:0] = 3'd1;
    else if (r < 41) sel[2:0] = 3'd2;
    else if (r < 59) sel[2:0] = 3'd3;
    else if (r < 80) sel[2:0] = 3'd4;
    else if (r < 95) sel[2:0] = 3'd5;
    else sel[2:0] = 3'd6 + 3'($urandom_range(1));
    // fields of the other kinds hold noise
    sel[13:4]  = pct(90) ? 10'($urandom_range(ITEMS - 1)) : 10'($urandom_range(ITEMS, 1023));
    sel[22:16] = 7'($urandom);
    if (sel[2:0] == 3'd4) begin
      sel[5:4] = pct(85) ? 2'($urandom_range(PARTS - 1)) : 2'($urandom_range(PARTS, 3));
      if (pct(10)) sel[22:16] = 7'd0;
    end
    if (sel[2:0] == 3'd5) begin
      sel[8:4] = pct(85) ? 5'($urandom_range(TW_PORTS - 1)) : 5'($urandom_range(TW_PORTS, 31));
    end
    return sel;
  endfunction

  function automatic void drive_shadow();
    for (int ch = 0; ch < CHANNELS; ch++) cfg_hist_sel[32*ch+:32] = shadow_sel[ch];
  endfunction

  // The source of a channel for the event in ring entry k
  function automatic bit channel_bit(logic [31:0] sel, int k);
    int item = int'(sel[13:4]);
    int q = int'(sel[5:4]);
    int r = int'(sel[8:4]);
    case (sel[2:0])
      3'd1: return item < ITEMS && tbp_ring[k][item/LANES][item%LANES];
      3'd2: return item < ITEMS && tap_ring[k][item/LANES][item%LANES];
      3'd3: return item < ITEMS && tav_ring[k][item/LANES][item%LANES];
      3'd4: return q < PARTS && ((src_ring[k][SRCS*q+:SRCS] & sel[22:16]) != 0);
      3'd5: return r < TW_PORTS && busy_ring[k][r];
      default: return 0;
    endcase
  endfunction

  function automatic void open_block(int x, bit swap_hist);
    int slot;
    int prev = blk_cur;
    blk_cur = next_block++;
    slot = blk_cur % SLOTS;
    blk_of_slot[slot] = blk_cur;
    blk_start[blk_cur] = x;
    blk_number[blk_cur] = epoch_blocks++;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (epoch_blocks == 1) blk_sel[slot][ch] = '0;
      else if (swap_hist) blk_sel[slot][ch] = shadow_sel[ch];
      else blk_sel[slot][ch] = blk_sel[prev%SLOTS][ch];
      for (int b = 0; b < ORBIT; b++) hist[slot][ch][b] = 0;
    end
    target_xc = x + ORBIT * (1 + $urandom_range(2));
    if (long_pending) begin
      long_pending = 0;
      long_blk = blk_cur;
      target_xc = x + ORBIT * LONG_ORBITS;
      new_profile(1);
      $display("[histogram] block %0d runs for %0d orbits", blk_cur, LONG_ORBITS);
    end else if (pct(60)) begin
      new_profile(pct(10));
    end
  endfunction

  // STIMULUS AND COUNT OF ONE CROSSING, MADE AT ITS PHASE 0
  function automatic void make_crossing(int x);
    int k = ring(x);
    bit ev = x >= xlock;
    bit first = ev && x == bnd_xc;
    int slot;
    if (first) begin
      parity_cur  = !parity_cur;
      last_bnd_xc = x;
      open_block(x, swap_groups[GRP_HISTOGRAM]);
    end
    ev_ring[k] = ev;
    first_ring[k] = first;
    parity_ring[k] = parity_cur;
    bcid_ring[k] = ev ? bcid_of(x) : $urandom_range(4095);
    for (int s = 0; s < 8; s++) begin
      tbp_ring[k][s] = '0;
      tap_ring[k][s] = '0;
      tav_ring[k][s] = '0;
      if (!ev) continue;
      for (int l = 0; l < LANES; l++) begin
        int i = s * LANES + l;
        tbp_ring[k][s][l] = pct(item_pct[0][i]);
        tap_ring[k][s][l] = tbp_ring[k][s][l] && pct(item_pct[1][i]);
        tav_ring[k][s][l] = tap_ring[k][s][l] && pct(item_pct[2][i]);
      end
    end
    // In the long block item 1 skips the first two orbits and item 2 the first one, for bins at
    // and just above the packed limit.
    if (ev && blk_cur == long_blk && x - blk_start[blk_cur] < 2 * ORBIT) begin
      tbp_ring[k][0][1] = 1'b0;
      if (x - blk_start[blk_cur] < ORBIT) tbp_ring[k][1][0] = 1'b0;
    end
    for (int r = 0; r < TW_PORTS; r++) busy_ring[k][r] = ev ? pct(busy_pct[r]) : 1'($urandom);
    src_ring[k] = '0;
    if (ev) begin
      for (int q = 0; q < PARTS; q++)
      for (int s = 0; s < SRCS; s++) src_ring[k][SRCS*q+s] = pct(src_pct[q][s]);
    end
    if (!ev) return;

    // independent count of the event
    n_events++;
    slot = blk_cur % SLOTS;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (channel_bit(blk_sel[slot][ch], k)) hist[slot][ch][bcid_ring[k]]++;
    end
  endfunction

  // BEAT EXPECTATIONS
  function automatic logic [47:0] counter_value(int blk, int index, bit open);
    longint unsigned h;
    h = longint'(blk + 1) * 64'h9E3779B97F4A7C15 ^ longint'(index) * 64'hC2B2AE3D27D4EB4F;
    if (open) h = h ^ 64'h1656_67B1_9E37_79F9;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    h = h ^ (h >> 32);
    return h[47:0] | 48'd1;
  endfunction

  function automatic logic [31:0] bin_of(int blk, int ch, int b);
    return 32'(hist[blk%SLOTS][ch][b]);
  endfunction

  function automatic logic [15:0] packed_of(int blk, int ch, int b);
    int v = hist[blk%SLOTS][ch][b];
    return (v > 65535) ? 16'hFFFF : 16'(v);
  endfunction

  // Answer of a beat at word w for the closed and open sets given; records are modelled apart.
  function automatic void expect_beat(int w, bit bad, int closed, int open, output logic [1:0] resp,
                                      output logic [63:0] data);
    int off;
    int b;
    int c;
    resp = SLVERR;
    data = '0;
    if (bad) return;
    if (w < W_OPEN) begin
      if (w < COUNTERS && closed >= 0) begin
        resp = OKAY;
        data = {16'd0, counter_value(closed, w, 0)};
      end
    end else if (w < W_RECORD0) begin
      if (w - W_OPEN < COUNTERS && open >= 0) begin
        resp = OKAY;
        data = {16'd0, counter_value(open, w - W_OPEN, 1)};
      end
    end else if (w >= W_MASK && w < W_MASK + (ITEMS + 63) / 64) begin
      if (closed >= 0) resp = OKAY;
    end else if (w >= W_HIST && w < W_PACKED) begin
      off = w - W_HIST;
      b   = off / 24;
      c   = off % 24;
      if (b < ORBIT && closed >= 0) begin
        resp = OKAY;
        data = {bin_of(closed, 2 * c + 1, b), bin_of(closed, 2 * c, b)};
      end
    end else if (w >= W_PACKED && w < W_PACKED_END) begin
      off = w - W_PACKED;
      b   = off / 12;
      c   = off % 12;
      if (b < ORBIT && closed >= 0) begin
        resp = OKAY;
        for (int j = 0; j < 4; j++) data[16*j+:16] = packed_of(closed, 4 * c + j, b);
      end
    end
  endfunction

  function automatic int state_at(longint p);
    for (int j = st_pe.size() - 1; j >= 0; j--) if (st_pe[j] <= p) return j;
    return 0;
  endfunction

  function automatic void record_state();
    int closed = ready_model ? closed_blk : -1;
    int n = st_pe.size();
    if (n > 0 && st_closed[n-1] == closed && st_open[n-1] == cnt_open_blk) return;
    if (n > 0 && st_pe[n-1] == pe) begin
      st_closed[n-1] = closed;
      st_open[n-1]   = cnt_open_blk;
      return;
    end
    st_pe.push_back(pe);
    st_closed.push_back(closed);
    st_open.push_back(cnt_open_blk);
  endfunction

  // BURSTS
  typedef struct {
    int word;
    int len;  // beats
    bit bad;
    logic [3:0] id;
    bit records;  // touches the record queue, so only started where no record can arrive
    bit sweep;  // part of a whole-set readout
    bit straddle;  // held across a block boundary
  } burst_t;
  burst_t plan[$];
  burst_t cur;
  bit ar_active = 0;  // address driven, not yet taken
  bit burst_open = 0;  // address taken, beats still to come
  longint ar_pe;
  int beats_taken;
  int match_index;
  int last_record_word;
  bit last_record_empty;
  bit lone_armed = 0;  // a beat at 0x020000 found the queue empty and no record was read since
  int sweep_bad = 0;
  bit sweep_planned = 0;
  bit random_off = 0;  // no bursts of the random reader
  // A burst accepted while the set-up of the one before it still runs starts with that burst's bin
  // and column. The reader keeps four cycles between read addresses, unless +setup_overlap asks
  // for the case.
  bit setup_overlap = $test$plusargs("setup_overlap");
  longint last_ar_pe = -100;
  int overlap_pairs = 0;
  bit record_reads_off = 0;  // no record beats from the random reader
  int rready_hold = 0;
  longint straddle_until = -1;

  function automatic burst_t make_burst(int word, int len);
    burst_t b;
    b.word = word;
    b.len = len;
    b.bad = 0;
    b.id = 4'($urandom);
    b.records = (word <= W_RECORD1) && (word + len - 1 >= W_RECORD0);
    b.sweep = 0;
    b.straddle = 0;
    return b;
  endfunction

  function automatic int random_len();
    int r = $urandom_range(99);
    if (r < 40) return 1 + $urandom_range(3);
    if (r < 75) return 4 + $urandom_range(28);
    if (r < 92) return 32 + $urandom_range(96);
    return 128 + $urandom_range(128);
  endfunction

  function automatic burst_t random_burst(bit records_ok);
    int r = $urandom_range(99);
    int len = random_len();
    int word;
    burst_t b;
    if (r < 30) begin
      // histogram view from a random bin and column
      int bin = pct(90) ? $urandom_range(ORBIT - 1) : $urandom_range(ORBIT, 5461);
      word = W_HIST + 24 * bin + $urandom_range(23);
    end else if (r < 55) begin
      int bin = pct(90) ? $urandom_range(ORBIT - 1) : $urandom_range(ORBIT, 10922);
      word = W_PACKED + 12 * bin + $urandom_range(11);
    end else if (r < 68) begin
      word = $urandom_range(COUNTERS + 40);
    end else if (r < 78) begin
      word = W_OPEN + $urandom_range(COUNTERS + 40);
    end else if (r < 86 && records_ok) begin
      word = W_RECORD0 - 1 + $urandom_range(2);
      len  = 1 + $urandom_range(3);
    end else if (r < 93) begin
      // into a view from the space before it
      word = (pct(50) ? W_HIST : W_PACKED) - 1 - $urandom_range(3);
    end else begin
      word = $urandom_range(W_PACKED_END + 4096);
    end
    // A burst that reaches the record queue is kept short, so that it ends before a record can
    // arrive.
    if (word + len - 1 >= W_RECORD0 && word <= W_RECORD1) begin
      word = records_ok ? W_RECORD0 - 1 + $urandom_range(2) : W_HIST;
      len  = 1 + $urandom_range(3);
    end
    b = make_burst(word, len);
    if (pct(3)) b.bad = 1;
    return b;
  endfunction

  function automatic void plan_sweep();
    int total;
    int w;
    int len;
    for (int view = 0; view < 2; view++) begin
      total = ORBIT * (view == 0 ? 24 : 12);
      w = 0;
      while (w < total) begin
        len = random_len();
        if (len > total - w) len = total - w;
        plan.push_back(make_burst((view == 0 ? W_HIST : W_PACKED) + w, len));
        plan[$].sweep = 1;
        w += len;
      end
    end
  endfunction

  // Records may be read while no boundary is decided and none can be within the burst.
  function automatic bit records_quiet();
    int c = crossing_now();
    if (c < xlock + 1 || bnd_xc >= c) return 0;
    if (hold_boundaries > 0) return 1;
    if (ORBIT < 20) return 0;
    return bcid_of(c) >= 1 && bcid_of(c) <= ORBIT - 8;
  endfunction

  // Record beats in burst order: the queue cannot change inside a quiet burst.
  function automatic void check_record_beat(int w, logic [1:0] resp, logic [63:0] data);
    logic [63:0] want;
    bit found_empty = 0;
    beats_record++;
    if (w == W_RECORD0) begin
      if (records.size() > 0) want = {32'(records[0].first_orbit), 32'(records[0].number)};
      else want = '0;
      found_empty = records.size() == 0;
      if (found_empty) lone_armed = 1;
    end else begin
      if (last_record_word == W_RECORD0 && last_record_empty) begin
        want = RECORD_EMPTY;
      end else if (records.size() > 0) begin
        want = {32'd0, 32'(records[0].orbits)};
        if (beats_taken == 0 && lone_armed) cover_lone_after_empty++;
        void'(records.pop_front());
        lone_armed = 0;
      end else begin
        want = RECORD_EMPTY;
      end
    end
    last_record_word  = w;
    last_record_empty = found_empty;
    if (resp !== OKAY || data !== want) begin
      fail($sformatf(
           "record beat at word %h: resp %b data %h, expected OKAY %h (%0d records queued)",
           w,
           resp,
           data,
           want,
           records.size()
           ));
    end
  endfunction

  function automatic void check_beat();
    int w = cur.word + beats_taken;
    bit is_last = beats_taken == cur.len - 1;
    logic [1:0] resp;
    logic [63:0] data;
    int j0;
    int j1;
    int found = -1;
    beats++;
    if (s_axi_rid !== cur.id || s_axi_rlast !== is_last) begin
      fail($sformatf(
           "beat %0d of %0d: rid %h rlast %b, expected %h %b",
           beats_taken,
           cur.len,
           s_axi_rid,
           s_axi_rlast,
           cur.id,
           is_last
           ));
    end
    if (!cur.bad && (w == W_RECORD0 || w == W_RECORD1)) begin
      check_record_beat(w, s_axi_rresp, s_axi_rdata);
    end else begin
      // the beat may hold the state of any edge from the one after its address to its own
      j0 = state_at(ar_pe + 1);
      if (match_index > j0) j0 = match_index;
      j1 = state_at(pe - 1);
      for (int j = j0; j <= j1 && found < 0; j++) begin
        expect_beat(w, cur.bad, st_closed[j], st_open[j], resp, data);
        if (resp === s_axi_rresp && data === s_axi_rdata) found = j;
      end
      if (found < 0) begin
        expect_beat(w, cur.bad, st_closed[j1], st_open[j1], resp, data);
        fail($sformatf(
             "beat at word %h (burst at %h, beat %0d): resp %b data %h, expected %b %h (closed set of block %0d, open %0d)",
             w,
             cur.word,
             beats_taken,
             s_axi_rresp,
             s_axi_rdata,
             resp,
             data,
             st_closed[j1],
             st_open[j1]
             ));
        if (cur.sweep) sweep_bad++;
      end else begin
        match_index = found;
        if (s_axi_rresp == SLVERR) begin
          beats_error++;
          if (cur.sweep) sweep_bad++;
        end else begin
          if (s_axi_rdata != 0) beats_nonzero++;
          if (w < W_RECORD0) beats_counter++;
          else if (w < W_PACKED) beats_hist++;
          else beats_packed++;
          // formed before the boundary, taken after it
          if (ev_pe > ar_pe && ev_pe < pe && st_pe[found] < ev_pe && st_closed[found] >= 0 &&
              w < W_OPEN) begin
            cover_straddle_counter++;
          end
          if (ev_pe > ar_pe && ev_pe < pe && st_pe[found] < ev_pe && st_closed[found] >= 0 &&
              w >= W_HIST) begin
            cover_straddle_hist++;
          end
          if (w >= W_HIST && w < W_PACKED) begin
            if (s_axi_rdata[31:16] != 0 || s_axi_rdata[63:48] != 0) cover_wide_bin++;
          end else if (w >= W_PACKED) begin
            for (int c = 0; c < 4; c++) begin
              int v = hist[st_closed[found]%SLOTS][4*((w-W_PACKED)%12)+c][(w-W_PACKED)/12];
              if (v > 65535) cover_saturated++;
              if (v == 65535) cover_at_limit++;
            end
          end
        end
        if (cur.word >= W_HIST && beats_taken == 0 && !cur.bad && s_axi_rresp == OKAY &&
            (cur.word - W_HIST) % 24 != 0)
          cover_random_start++;
        if (w >= W_HIST && w < W_PACKED_END && !cur.bad &&
            ((w < W_PACKED && (w - W_HIST) / 24 >= ORBIT) || (w >= W_PACKED && (w - W_PACKED) / 12 >= ORBIT)))
          cover_unmapped_bin++;
      end
    end
    if (cur.straddle && verbose) begin
      $display(
          "[histogram] straddling beat %0d at word %h: resp %b data %h, taken at edge %0d, record queued at %0d, state from edge %0d",
          beats_taken, w, s_axi_rresp, s_axi_rdata, pe, ev_pe, found >= 0 ? st_pe[found] : -1);
    end
    beats_taken++;
    if (is_last) burst_open = 0;
  endfunction

  // WRITES, ALL REFUSED
  bit aw_active = 0;
  int w_left = 0;
  bit b_wait = 0;
  logic [3:0] write_id;

  // RISING EDGE: HANDSHAKES AND CHECKS
  always @(posedge clk) begin
    if (rst_n && running) begin
      if (st_mon_status[0] !== ready_model) begin
        fail($sformatf("MON_STATUS.closed_ready %b, expected %b", st_mon_status[0], ready_model));
      end
      if (s_axi_arvalid && s_axi_arready) begin
        if (pe - last_ar_pe == 3) overlap_pairs++;
        last_ar_pe = pe;
        ar_active = 0;
        burst_open = 1;
        ar_pe = pe;
        beats_taken = 0;
        match_index = 0;
        last_record_word = -1;
        last_record_empty = 0;
        bursts++;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (!burst_open) fail("read beat outside a burst");
        else check_beat();
      end
      if (s_axi_awvalid && s_axi_awready) aw_active = 0;
      if (s_axi_wvalid && s_axi_wready) w_left--;
      if (s_axi_bvalid && s_axi_bready) begin
        if (!b_wait || w_left != 0) fail("write response before the write");
        else if (s_axi_bid !== write_id || s_axi_bresp !== SLVERR)
          fail($sformatf(
               "write response id %h resp %b, expected %h SLVERR", s_axi_bid, s_axi_bresp, write_id
               ));
        b_wait = 0;
        writes_checked++;
      end
    end
    pe++;
  end

  // INPUT DRIVERS
  function automatic void drive_idle();
    phase_locked = 1'b0;
    phase = 4'($urandom);
    xing_valid = 1'b0;
    xing_bcid = 12'($urandom);
    blk_parity = 1'($urandom);
    blk_first = 1'b0;
    blk_swap = 7'd0;
    dec_valid = 1'b0;
    dec_blk_first = 1'b0;
    tbp_valid = 1'b0;
    tbp_slot = 3'($urandom);
    tbp_bits = LANES'($urandom);
    tbp_blk_first = 1'($urandom);
    tap_valid = 1'b0;
    tap_slot = 3'($urandom);
    tap_bits = LANES'($urandom);
    tap_blk_first = 1'($urandom);
    tav_valid = 1'b0;
    tav_slot = 3'($urandom);
    tav_bits = LANES'($urandom);
    busy_sample = TW_PORTS'($urandom);
    res_veto_src = '0;
  endfunction

  function automatic void drive_stream(int first_cycle, bit tap, output logic valid,
                                       output logic [2:0] slot, output logic [LANES-1:0] bits,
                                       output logic blk_first_out);
    longint d = rel() - first_cycle;
    int n;
    int s;
    valid = 1'b0;
    slot = 3'($urandom);
    bits = LANES'($urandom);
    blk_first_out = 1'($urandom);
    if (d < 0 || d % 10 >= 8) return;
    n = int'(d / 10);
    s = int'(d % 10);
    valid = 1'b1;
    slot = 3'(s);
    blk_first_out = first_ring[ring(n)];
    bits = tap ? tap_ring[ring(n)][s] : tbp_ring[ring(n)][s];
  endfunction

  function automatic void drive_locked();
    int c = crossing_now();
    int ph = int'(rel() % 10);
    int k = ring(c);
    phase_locked = rel() >= 1;
    phase = phase_locked ? 4'(ph) : 4'($urandom);
    if (rel() < 1) begin
      drive_idle();
      return;
    end
    xing_valid = ev_ring[k] && !(c == xlock && ph == 0);
    xing_bcid = 12'(bcid_ring[k]);
    blk_parity = parity_ring[k];
    blk_first = first_ring[k];
    dec_valid = c - 2 >= xlock;
    dec_blk_first = dec_valid && first_ring[ring(c-2)];
    if (ph == 0) busy_sample = (c >= 3) ? busy_ring[ring(c-3)] : TW_PORTS'($urandom);
    else busy_sample = (c >= 2) ? busy_ring[ring(c-2)] : TW_PORTS'($urandom);
    res_veto_src = (c >= 3) ? src_ring[ring(c-3)] : '0;
    drive_stream(TBP_FIRST, 0, tbp_valid, tbp_slot, tbp_bits, tbp_blk_first);
    drive_stream(TAP_FIRST, 1, tap_valid, tap_slot, tap_bits, tap_blk_first);
    if (ph >= 1 && ph <= 8) begin
      tav_valid = 1'b1;
      tav_slot  = 3'(ph - 1);
      tav_bits  = (c >= 3) ? tav_ring[ring(c-3)][ph-1] : '0;
    end else begin
      tav_valid = 1'b0;
      tav_slot  = 3'($urandom);
      tav_bits  = LANES'($urandom);
    end
    blk_swap = (decide_xc >= 0 && (c > decide_xc || (c == decide_xc && ph >= 1)) &&
                c <= bnd_xc + 5) ? swap_groups : 7'd0;
  endfunction

  // Boundary decision, record, change-over and drain end, at the start of a cycle
  function automatic void advance_blocks();
    int c = crossing_now();
    int ph = int'(rel() % 10);
    ev_block_closed = 1'b0;
    if (ph == 0) begin
      make_crossing(c);

      // decision three crossings ahead of a crossing numbered 0
      if (c + 3 > xlock && bcid_of(
              c + 3
          ) == 0 && bnd_xc < c && released && drain_end_pe < 0 && hold_boundaries == 0 &&
              c + 3 >= target_xc && c - last_bnd_xc >= 8) begin
        bnd_xc = c + 3;
        decide_xc = c;
        co_xc = c + 6;
        swap_groups = 7'($urandom);
        swap_groups[GRP_HISTOGRAM] = pct(65) || long_pending;
        released = 0;
        if (verbose) $display("[histogram] boundary decided for crossing %0d", bnd_xc);
      end

      // selections change outside the boundaries
      if (bnd_xc < c && c - last_bnd_xc > 6 && !sel_frozen && pct(8)) begin
        int n = pct(20) ? CHANNELS : 1 + $urandom_range(5);
        for (int m = 0; m < n; m++) shadow_sel[$urandom_range(CHANNELS-1)] = random_sel();
        drive_shadow();
      end

      if (c == bnd_xc) begin
        int closing = blk_cur - 1;
        ev_block_closed = 1'b1;
        ev_pe = pe;
        ready_model = 0;
        boundaries++;
        st_lb_closed_number = 32'(blk_number[closing]);
        st_lb_closed_first_orbit = 32'((blk_start[closing] - xlock) / ORBIT);
        st_lb_closed_orbits = 32'((c - blk_start[closing]) / ORBIT);
        if (records.size() < RECORDS) begin
          records.push_back('{blk_number[closing], (blk_start[closing] - xlock) / ORBIT,
                            (c - blk_start[closing]) / ORBIT});
        end else begin
          if (!record_lost) $display("[histogram] record of block %0d dropped", closing);
          record_lost = 1;
        end
      end
      if (c == co_xc) begin
        cnt_closed_ready = 1'b0;
        cnt_open_blk = blk_cur;
        cnt_closed_blk = blk_cur - 1;
        // The drain ends after the histogrammer has closed its set, in crossing n0 + 5.
        drain_end_pe = pe + 10 * (3 + $urandom_range(20)) + $urandom_range(9);
      end
    end
    if (pe == drain_end_pe) begin
      drain_end_pe = -1;
      cnt_closed_ready = 1'b1;
      ready_model = 1;
      closed_blk = cnt_closed_blk;
      blocks_read++;
      sweep_bad = 0;
      sweep_planned = cnt_closed_blk == long_blk || pct(SWEEP_PCT);
      if (sweep_planned) plan_sweep();
      for (int n = $urandom_range(2, 12); n > 0; n--) plan.push_back(random_burst(0));
      // a one-beat burst outside the views, then a burst in a view read without a gap
      if (setup_overlap) begin
        for (int n = 0; n < 4; n++) begin
          plan.push_back(make_burst($urandom_range(COUNTERS, W_OPEN - 1), 1));
          plan.push_back(
              make_burst(
              W_HIST + 24 * $urandom_range(ORBIT - 1) + $urandom_range(23), 1 + $urandom_range(30)
              ));
          plan[$].sweep = pct(50);
        end
      end
      if (verbose) $display("[histogram] closed set of block %0d ready", closed_blk);
    end
  endfunction

  // Counter engine: one request at a time, answered after a few cycles
  function automatic void drive_counters();
    cnt_rd_ack  = 1'b0;
    cnt_rd_data = {192{1'bx}};
    if (!cnt_busy && cnt_rd_valid === 1'b1 && !(cnt_wait < 0)) begin
      cnt_busy = 1;
      cnt_wait = pct(70) ? $urandom_range(3) : $urandom_range(9);
    end
    if (cnt_busy) begin
      if (cnt_wait > 0) begin
        cnt_wait--;
      end else begin
        cnt_busy   = 0;
        cnt_wait   = -1;  // the request drops in the cycle after the answer
        cnt_rd_ack = 1'b1;
        for (int j = 0; j < 4; j++) begin
          int index = 4 * int'(cnt_rd_group) + j;
          logic [47:0] value = '0;
          if (index < COUNTERS) begin
            if (cnt_rd_open) value = counter_value(cnt_open_blk, index, 1);
            else if (cnt_closed_ready) value = counter_value(cnt_closed_blk, index, 0);
          end
          cnt_rd_data[48*j+:48] = value;
        end
      end
    end else if (cnt_wait < 0) begin
      cnt_wait = 0;
    end
  endfunction

  function automatic void drive_axi();
    burst_t b;
    // read address, dropped after its handshake
    if (!ar_active) begin
      s_axi_arvalid = 1'b0;
      s_axi_araddr  = 24'($urandom);
      s_axi_arlen   = 8'($urandom);
    end
    if (!ar_active && !burst_open && (setup_overlap || pe - last_ar_pe >= 4)) begin
      bit quiet = records_quiet();
      if (plan.size() > 0 && (!plan[0].records || quiet)) begin
        b = plan.pop_front();
        ar_active = 1;
      end else if (plan.size() == 0 && ready_model && !released && bnd_xc < crossing_now() && pct(
              30
          )) begin
        if (sweep_planned && sweep_bad == 0) blocks_swept++;
        sweep_planned = 0;
        released = 1;
      end else if (!random_off && pct(2)) begin
        b = random_burst(quiet && !record_reads_off);
        ar_active = 1;
      end
      if (ar_active) begin
        cur = b;
        s_axi_arvalid = 1'b1;
        s_axi_arid = b.id;
        s_axi_araddr = {b.word[20:0], 3'($urandom)};
        s_axi_arlen = 8'(b.len - 1);
        s_axi_arsize = b.bad && pct(50) ? 3'($urandom_range(2)) : 3'd3;
        s_axi_arburst = (b.bad && s_axi_arsize == 3'd3) ? 2'b10 : 2'b01;
        if (b.records) rready_hold = 0;
      end
    end
    // read data, slowed at random and held low across a boundary for a straddling burst
    if (pe < straddle_until) begin
      s_axi_rready = 1'b0;
    end else if (rready_hold > 0) begin
      rready_hold--;
      s_axi_rready = 1'b0;
    end else if (setup_overlap && cur.len == 1) begin
      s_axi_rready = 1'b1;
    end else begin
      s_axi_rready = pct(75);
      if (!cur.records && pct(2)) rready_hold = $urandom_range(1, 30);
    end
    // refused writes
    if (!aw_active && w_left == 0 && !b_wait && pct(1)) begin
      aw_active = 1;
      write_id = 4'($urandom);
      w_left = 1 + $urandom_range(3);
      b_wait = 1;
      s_axi_awid = write_id;
      s_axi_awaddr = 24'($urandom);
      s_axi_awlen = 8'(w_left - 1);
    end
    s_axi_awvalid = aw_active;
    s_axi_wvalid  = w_left > 0 && pct(70);
    s_axi_wlast   = w_left == 1;
    s_axi_wdata   = {$urandom, $urandom};
    s_axi_bready  = pct(60);
  endfunction

  // EPOCH START
  function automatic void start_epoch();
    epoch++;
    running = 1;
    lock_pe = pe + 2 + $urandom_range(20);
    xlock = 1 + $urandom_range(4);
    parity_cur = 0;
    epoch_blocks = 0;
    bnd_xc = -1;
    decide_xc = -1;
    co_xc = -1;
    last_bnd_xc = -100;
    drain_end_pe = -1;
    released = 1;
    swap_groups = 0;
    new_profile(0);
    blk_cur = -1;
    open_block(xlock, 0);
    target_xc = xlock + ORBIT * (1 + $urandom_range(2));
    cnt_open_blk = blk_cur;
    cnt_closed_blk = -1;
    closed_blk = -1;
    ready_model = 0;
    cnt_closed_ready = 1'b0;
    records.delete();
    record_lost = 0;
    lone_armed  = 0;
    $display("[histogram] epoch %0d: phase lock at edge %0d, crossing lock at crossing %0d", epoch,
             lock_pe, xlock);
  endfunction

  // ONE CYCLE, AT THE FALLING EDGE
  int reset_left = 0;
  int reset_request = 0;

  always @(negedge clk) begin
    if (reset_request > 0 && reset_left == 0) begin
      reset_left = reset_request;
      reset_request = 0;
      running = 0;
      resets++;
      $display("[histogram] core reset for %0d cycles at edge %0d", reset_left, pe);
    end
    if (reset_left > 0) begin
      rst_n = 1'b0;
      drive_idle();
      cnt_rd_ack = 1'b0;
      cnt_busy = 0;
      cnt_wait = 0;
      cnt_closed_ready = 1'b0;
      ev_block_closed = 1'b0;
      ar_active = 0;
      burst_open = 0;
      aw_active = 0;
      w_left = 0;
      b_wait = 0;
      s_axi_arvalid = 1'b0;
      s_axi_awvalid = 1'b0;
      s_axi_wvalid = 1'b0;
      s_axi_rready = 1'($urandom);
      plan.delete();
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        start_epoch();
      end
    end else if (running) begin
      if (rel() >= 0) advance_blocks();
      if (rel() >= 0) drive_locked();
      else drive_idle();
      drive_counters();
      drive_axi();
      record_state();
    end
  end

  // MAIN
  task automatic core_reset(int cycles);
    reset_request = cycles;
    @(posedge clk);
    while (reset_request != 0 || reset_left != 0) @(posedge clk);
  endtask

  task automatic wait_boundaries(int n);
    int goal = boundaries + n;
    longint start = pe;
    while (boundaries < goal) begin
      @(posedge clk);
      if (pe - start > 10 * ORBIT * (4 * (n + 1) + LONG_ORBITS) + 50_000) begin
        $fatal(1, "watchdog: %0d boundaries not reached", n);
      end
    end
  endtask

  task automatic wait_idle();
    longint start = pe;
    while (ar_active || burst_open || plan.size() > 0) begin
      @(posedge clk);
      if (pe - start > 200_000) $fatal(1, "watchdog: a read burst did not end");
    end
  endtask

  task automatic wait_quiet();
    while (!records_quiet()) @(posedge clk);
  endtask

  // A closed-set burst taken at the end of a block, with its beats held until after the boundary
  task automatic straddle(bit counters);
    int word;
    longint start;
    wait_idle();
    random_off = 1;
    wait_idle();
    start = pe;
    while (!(bnd_xc > crossing_now() && crossing_now() == bnd_xc - 2 && ready_model)) begin
      @(posedge clk);
      if (pe - start > 200_000) $fatal(1, "watchdog: no boundary for the straddling burst");
    end
    word = counters ? $urandom_range(COUNTERS - 40) :
        W_HIST + 24 * $urandom_range(ORBIT - 1) + $urandom_range(23);
    straddle_until = lock_pe + 10 * (bnd_xc + 1) + $urandom_range(9);
    plan.push_front(make_burst(word, 8 + $urandom_range(8)));
    plan[0].straddle = 1;
    if (verbose) $display("[histogram] straddling burst at word %h planned at edge %0d", word, pe);
    wait_idle();
    random_off = 0;
  endtask

  task automatic record_bursts(int word, int len);
    wait_idle();
    wait_quiet();
    plan.push_back(make_burst(word, len));
    wait_idle();
  endtask

  task automatic check_status(string when);
    wait_quiet();
    @(negedge clk);
    if (st_mon_status[5:1] !== 5'(records.size()) || st_mon_status[6] !== record_lost) begin
      fail($sformatf(
           "%s: MON_STATUS records %0d lost %b, expected %0d %b",
           when,
           st_mon_status[5:1],
           st_mon_status[6],
           records.size(),
           record_lost
           ));
    end
  endtask

  initial begin
    for (int ch = 0; ch < CHANNELS; ch++) shadow_sel[ch] = random_sel();
    drive_shadow();
    for (int s = 0; s < SLOTS; s++) blk_of_slot[s] = -1;
    drive_idle();
    cnt_rd_ack = 1'b0;
    cnt_closed_ready = 1'b0;
    ev_block_closed = 1'b0;
    st_lb_closed_number = '0;
    st_lb_closed_first_orbit = '0;
    st_lb_closed_orbits = '0;
    s_axi_arvalid = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_wstrb = 8'hFF;
    s_axi_awsize = 3'd3;
    s_axi_awburst = 2'b01;
    s_axi_rready = 1'b0;
    s_axi_bready = 1'b0;
    $display("[histogram] ORBIT %0d, ITEMS %0d, PARTS %0d, TW_PORTS %0d", ORBIT, ITEMS, PARTS,
             TW_PORTS);
    core_reset(4);
    wait_boundaries(BLOCKS);

`ifdef HIST_SMALL
    // one block of more than 65,535 orbits, with every channel on sources that fire often
    wait_idle();
    sel_frozen = 1;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      shadow_sel[ch] = random_sel();
      if (shadow_sel[ch][2:0] == 3'd0 || shadow_sel[ch][2:0] > 3'd5) shadow_sel[ch][2:0] = 3'd4;
    end
    shadow_sel[0] = 32'h0000_0001;  // TBP of item 0, every event
    shadow_sel[1] = 32'h0000_0011;  // item 1 from the second orbit on
    shadow_sel[2] = 32'h0000_0021;  // item 2 from the third orbit on
    drive_shadow();
    long_pending = 1;
    while (long_blk < 0) @(posedge clk);
    wait_boundaries(1);
    while (closed_blk != long_blk) @(posedge clk);
    wait_idle();
    while (!released) @(posedge clk);
`else
    // a closed-set beat formed before a boundary and taken after it, for bins and counters
    straddle(0);
    straddle(1);
    straddle(0);

    // records: a lone beat at 0x020008 after a beat at 0x020000 found the queue empty
    record_reads_off = 1;
    hold_boundaries  = 1;
    while (records.size() > 0) record_bursts(W_RECORD0, 2);
    record_bursts(W_RECORD0, 1);
    hold_boundaries = 0;
    wait_boundaries(1);
    check_status("after one record");
    record_bursts(W_RECORD1, 1);
    check_status("after the lone beat");

    // a full queue drops the next record and sets record_lost
    while (records.size() > 0) record_bursts(W_RECORD0, 2);
    wait_boundaries(RECORDS + 2);
    check_status("after a full queue");
    if (record_lost) cover_record_lost++;
    while (records.size() > 0) record_bursts(W_RECORD0, 2 + $urandom_range(1));
    record_bursts(W_RECORD0, 2);
    check_status("after the full queue was read");

    // a reset in the middle of a burst, then traffic again
    wait_idle();
    plan.push_back(make_burst(W_HIST, 200));
    while (!burst_open) @(posedge clk);
    repeat (20 + $urandom_range(100)) @(posedge clk);
    core_reset(2 + $urandom_range(6));
    check_status("after the reset");
    record_reads_off = 0;
    wait_boundaries(BLOCKS);
`endif
    wait_idle();

    $display(
        "[histogram] %0d events, %0d boundaries, %0d closed sets read, %0d swept whole, %0d resets",
        n_events, boundaries, blocks_read, blocks_swept, resets);
    $display(
        "[histogram] %0d bursts, %0d beats: %0d bins, %0d packed, %0d counters, %0d records, %0d errors, %0d nonzero, %0d refused writes",
        bursts, beats, beats_hist, beats_packed, beats_counter, beats_record, beats_error,
        beats_nonzero, writes_checked);
    $display(
        "[histogram] cover: straddling bin beats %0d, counter beats %0d, random starts %0d, unmapped bins %0d, lone record beats after an empty one %0d, record_lost %0d",
        cover_straddle_hist, cover_straddle_counter, cover_random_start, cover_unmapped_bin,
        cover_lone_after_empty, cover_record_lost);
    $display(
        "[histogram] cover: bins over 16 bits %0d, packed channels saturated %0d, at 65,535 %0d",
        cover_wide_bin, cover_saturated, cover_at_limit);
    // a run that reached too little proves nothing
    $display("[histogram] %0d read addresses three cycles after the one before", overlap_pairs);
    if (setup_overlap && overlap_pairs == 0)
      fail("no read address came three cycles after another");
    if (blocks_swept < 2 || beats_hist < MIN_BIN_BEATS || beats_packed < MIN_BIN_BEATS / 2 ||
        beats_nonzero < MIN_BIN_BEATS || cover_random_start < MIN_STARTS || cover_unmapped_bin == 0)
      fail("too little of the closed sets was read");
`ifdef HIST_SMALL
    if (cover_saturated == 0 || cover_at_limit == 0 || cover_wide_bin == 0)
      fail("no bin above 65,535 or at 65,535 was read");
`else
    if (cover_straddle_hist == 0 || cover_straddle_counter == 0 || cover_lone_after_empty == 0 ||
        cover_record_lost == 0 || beats_counter < 100 || beats_record < 20 || writes_checked < 3)
      fail("a directed case was not reached");
`endif
    $display("[histogram] %0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
