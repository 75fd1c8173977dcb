// Veto unit test against a model of the veto rules written from the specification.
module tb;

`ifdef VETO_STANDALONE
  localparam int ITEMS = 256;
  localparam int PARTS = 1;
  localparam int BUSY = 8;
`elsif VETO_FORMAL
  localparam int ITEMS = 16;
  localparam int PARTS = 2;
  localparam int BUSY = 2;
`else
  localparam int ITEMS = 256;
  localparam int PARTS = 4;
  localparam int BUSY = 8;
`endif
  localparam int LANES = ITEMS / 8;
  localparam int SRCS = 7;
  localparam int RING = 64;
  localparam int LOG = 256;
  localparam int XLOCK = 3;  // first event crossing after the phase lock
  localparam int GRP_REGS = 0;
  localparam int GRP_ITEM = 3;
  localparam int NONE = -1_000_000_000;
  localparam int SRC_BUSY = 0;
  localparam int SRC_READOUT = 1;
  localparam int SRC_DEADTIME = 2;
  localparam int SRC_BUCKET = 3;
  localparam int SRC_ECR = 4;
  localparam int SRC_ONDEMAND = 5;
  localparam int SRC_ORBIT = 6;
  localparam logic [17:0] ITEM_OUTPUT_WORD = 18'h0CC00;

  typedef struct {
    bit readout_en;
    bit orbit_en;
    bit ecr_en;
    bit [3:0] bucket_mask;
    bit [BUSY-1:0] busy_mask;
    int deadtime;
    int limit[4];
    int window[4];
  } part_cfg_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n;

  // DUT PORTS
  logic [3:0] phase;
  logic phase_locked;
  logic [6:0] blk_swap;
  logic dec_valid;
  logic dec_blk_first;
  logic [PARTS-1:0] dec_ecr_guard;
  logic dec_orbit_busy;
  logic host_valid;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  logic tap_valid;
  logic [2:0] tap_slot;
  logic [LANES-1:0] tap_bits;
  logic tap_blk_first;
  logic [BUSY-1:0] busy_in;
  wire [BUSY-1:0] busy_sync;
  logic readout_busy;
  logic [PARTS-1:0] cfg_readout_busy_en;
  logic [PARTS-1:0] cfg_orbit_busy_en;
  logic [PARTS-1:0] cfg_ecr_guard_en;
  logic [4*PARTS-1:0] cfg_bucket_mask;
  logic [BUSY*PARTS-1:0] cfg_busy_mask;
  logic [16*PARTS-1:0] cfg_deadtime;
  logic [24*PARTS-1:0] cfg_bucket_limit;
  logic [64*PARTS-1:0] cfg_bucket_window;
  logic [PARTS-1:0] cfg_ondemand;
  wire [PARTS-1:0] res_l1a;
  wire [8*PARTS-1:0] res_ttype;
  wire [PARTS-1:0] res_tap_or;
  wire [PARTS-1:0] res_veto;
  wire [7*PARTS-1:0] res_veto_src;
  wire tav_valid;
  wire [2:0] tav_slot;
  wire [LANES-1:0] tav_bits;

  gctp_sync #(
      .WIDTH(BUSY)
  ) u_busy_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (busy_in),
      .q    (busy_sync)
  );

  gctp_veto #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .BUSY_INPUTS(BUSY)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .blk_swap(blk_swap),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .dec_ecr_guard(dec_ecr_guard),
      .dec_orbit_busy(dec_orbit_busy),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .busy_sync(busy_sync),
      .readout_busy(readout_busy),
      .cfg_readout_busy_en(cfg_readout_busy_en),
      .cfg_orbit_busy_en(cfg_orbit_busy_en),
      .cfg_ecr_guard_en(cfg_ecr_guard_en),
      .cfg_bucket_mask(cfg_bucket_mask),
      .cfg_busy_mask(cfg_busy_mask),
      .cfg_deadtime(cfg_deadtime),
      .cfg_bucket_limit(cfg_bucket_limit),
      .cfg_bucket_window(cfg_bucket_window),
      .cfg_ondemand(cfg_ondemand),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits)
  );

  // SHADOW CONFIGURATION DRIVEN ON THE PORTS
  part_cfg_t shadow[PARTS];

  always_comb begin
    for (int q = 0; q < PARTS; q++) begin
      cfg_readout_busy_en[q] = shadow[q].readout_en;
      cfg_orbit_busy_en[q] = shadow[q].orbit_en;
      cfg_ecr_guard_en[q] = shadow[q].ecr_en;
      cfg_bucket_mask[4*q+:4] = shadow[q].bucket_mask;
      cfg_busy_mask[BUSY*q+:BUSY] = shadow[q].busy_mask;
      cfg_deadtime[16*q+:16] = shadow[q].deadtime[15:0];
      for (int b = 0; b < 4; b++) begin
        cfg_bucket_limit[24*q+6*b+:6] = shadow[q].limit[b][5:0];
        cfg_bucket_window[64*q+16*b+:16] = shadow[q].window[b][15:0];
      end
    end
  end

  // TEST STATE
  int errors = 0;
  int checks = 0;
  longint cyc = 0;  // cycle count since the start
  bit locked = 0;
  longint lock_cyc = 0;
  int tap_first = 19;  // cycle of slot 0 after phase 0 of the event's crossing
  bit [6:0] boundary[int];  // swap groups of each boundary, by crossing

  // Stimulus knobs
  int density = 0;  // per mille, random TAP bits
  int force_pct[PARTS] = '{default: 0};  // percent of crossings with a forced TAP of q
  int force_at[int];  // crossing -> partition bit mask, forced regardless
  int busy_toggle = 0;  // per mille per cycle per input
  int readout_toggle = 0;
  int ondemand_toggle = 0;
  int ecr_pct = 0;
  int orbit_pct = 0;
  bit random_inputs = 0;

  // Per-crossing rings
  logic [LANES-1:0] tap_ring[RING][8];
  bit stream_bank[RING];
  bit [PARTS-1:0] ecr_ring[RING];
  bit orbit_ring[RING];
  bit gen_bank = 0;
  logic [LANES-1:0] exp_tav[RING][8];
  part_cfg_t cfg_log[RING][PARTS];

  // Per-cycle logs, by cycle since the lock
  bit [BUSY-1:0] busy_log[LOG];
  bit readout_log[LOG];
  bit [PARTS-1:0] ondemand_log[LOG];

  // Model item table and enabled items per bank and partition
  bit [1:0] tab_part[2][ITEMS];
  bit tab_en[2][ITEMS];
  bit [7:0] tab_tt[2][ITEMS];
  bit tab_known[2][ITEMS];  // partition and trigger type written since power-up
  int enabled_items[2][PARTS][$];

  // Model veto state
  part_cfg_t active[PARTS];
  int last_l1a[PARTS];
  int l1a_list[PARTS][$];

  // Outcomes seen by the model
  int n_events = 0;
  int n_l1a = 0;
  int n_src[SRCS] = '{default: 0};
  int n_tav = 0;

  // DUT results recorded for directed checks, by crossing of the event
  bit record_on = 0;
  bit [PARTS-1:0] got_l1a[int];
  bit [PARTS-1:0] got_tap[int];
  bit [SRCS-1:0] got_src[int][PARTS];

  function automatic longint rel_now();
    return cyc - lock_cyc;
  endfunction

  function automatic int crossing_now();
    return int'((cyc - lock_cyc) / 10);
  endfunction

  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("%s (cycle %0d)", what, cyc);
    if (errors >= 20) $fatal(1, "too many mismatches");
  endfunction

  function automatic void rebuild_enabled();
    for (int bank = 0; bank < 2; bank++) begin
      for (int q = 0; q < PARTS; q++) enabled_items[bank][q].delete();
      for (int i = 0; i < ITEMS; i++) begin
        if (tab_en[bank][i] && tab_part[bank][i] < PARTS) begin
          enabled_items[bank][tab_part[bank][i]].push_back(i);
        end
      end
    end
  endfunction

  function automatic part_cfg_t zero_cfg();
    part_cfg_t c;
    c.readout_en = 0;
    c.orbit_en = 0;
    c.ecr_en = 0;
    c.bucket_mask = 0;
    c.busy_mask = 0;
    c.deadtime = 0;
    for (int b = 0; b < 4; b++) begin
      c.limit[b]  = 0;
      c.window[b] = 0;
    end
    return c;
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < PARTS; q++) begin
      active[q]   = zero_cfg();
      last_l1a[q] = NONE;
      l1a_list[q].delete();
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < ITEMS; i++) tab_en[bank][i] = 0;
    end
    rebuild_enabled();
    gen_bank = 0;
    boundary.delete();
    force_at.delete();
  endfunction

  // STIMULUS OF ONE CROSSING, MADE AT ITS PHASE 0
  function automatic void make_crossing(int x);
    int k = x % RING;
    bit first = boundary.exists(x);
    bit [6:0] swap = first ? boundary[x] : 7'd0;
    int forced = force_at.exists(x) ? force_at[x] : 0;
    if (first && swap[GRP_ITEM]) gen_bank = ~gen_bank;
    stream_bank[k] = gen_bank;
    for (int s = 0; s < 8; s++) begin
      for (int l = 0; l < LANES; l++) tap_ring[k][s][l] = ($urandom_range(999) < density);
    end
    for (int q = 0; q < PARTS; q++) begin
      if ((pct(force_pct[q]) || forced[q]) && enabled_items[gen_bank][q].size() > 0) begin
        int i = enabled_items[gen_bank][q][$urandom_range(enabled_items[gen_bank][q].size()-1)];
        tap_ring[k][i/LANES][i%LANES] = 1'b1;
      end
    end
    for (int q = 0; q < PARTS; q++) ecr_ring[k][q] = pct(ecr_pct);
    orbit_ring[k] = pct(orbit_pct);
  endfunction

  // SPEC MODEL OF ONE EVENT, RUN AT PHASE 0 OF LOCAL CROSSING x+3
  function automatic void model_event(int x);
    int k = x % RING;
    bit valid = (x >= XLOCK);
    bit bank = stream_bank[k];
    longint rdec = 10 * (x + 2);  // phase 0 of the decision crossing
    bit [PARTS-1:0] tap;
    bit [7:0] ttype[PARTS];
    bit [SRCS-1:0] src[PARTS];
    bit [PARTS-1:0] l1a;
    bit [BUSY-1:0] busy;
    tap = 0;
    l1a = 0;
    for (int q = 0; q < PARTS; q++) begin
      ttype[q] = 0;
      src[q]   = 0;
    end
    if (valid && boundary.exists(x) && boundary[x][GRP_REGS]) begin
      for (int q = 0; q < PARTS; q++) active[q] = cfg_log[(x+2)%RING][q];
    end
    for (int i = 0; i < ITEMS; i++) begin
      if (tap_ring[k][i/LANES][i%LANES] && tab_en[bank][i] && tab_part[bank][i] < PARTS) begin
        tap[tab_part[bank][i]] = 1;
        ttype[tab_part[bank][i]] |= tab_tt[bank][i];
      end
    end
    busy = (rdec >= 2) ? busy_log[(rdec-2)%LOG] : '0;
    if (valid) begin
      n_events++;
      for (int q = 0; q < PARTS; q++) begin
        int live = 0;
        int limit;
        src[q][SRC_BUSY] = |(busy & active[q].busy_mask);
        src[q][SRC_READOUT] = readout_log[(rdec+9)%LOG] & active[q].readout_en;
        src[q][SRC_DEADTIME] = (x - last_l1a[q]) <= active[q].deadtime;
        for (int b = 0; b < 4; b++) begin
          limit = (active[q].limit[b] > 32) ? 32 : active[q].limit[b];
          live  = 0;
          for (int j = 0; j < l1a_list[q].size(); j++) begin
            if (x - l1a_list[q][j] < active[q].window[b]) live++;
          end
          if (active[q].bucket_mask[b] && limit != 0 && active[q].window[b] != 0 && live >= limit)
            src[q][SRC_BUCKET] = 1;
        end
        src[q][SRC_ECR] = ecr_ring[k][q] & active[q].ecr_en;
        src[q][SRC_ONDEMAND] = ondemand_log[rdec%LOG][q];
        src[q][SRC_ORBIT] = orbit_ring[k] & active[q].orbit_en;
        l1a[q] = tap[q] && (src[q] == 0);
        n_l1a += l1a[q];
        for (int j = 0; j < SRCS; j++) n_src[j] += (tap[q] && src[q][j]);
        if (l1a[q]) begin
          last_l1a[q] = x;
          l1a_list[q].push_front(x);
          while (l1a_list[q].size() > 0 && x - l1a_list[q][$] > 70000)
          void'(l1a_list[q].pop_back());
        end
      end
    end
    for (int s = 0; s < 8; s++) begin
      for (int l = 0; l < LANES; l++) begin
        int i = s * LANES + l;
        exp_tav[k][s][l] = tap_ring[k][s][l] && tab_en[bank][i] && tab_part[bank][i] < PARTS &&
            l1a[tab_part[bank][i]];
        n_tav += exp_tav[k][s][l];
      end
    end
    // Compare with the results held in this crossing
    for (int q = 0; q < PARTS; q++) begin
      bit [7:0] e_ttype = l1a[q] ? ttype[q] : 8'd0;
      bit [SRCS-1:0] got = res_veto_src[SRCS*q+:SRCS];
      checks++;
      if (res_l1a[q] !== l1a[q] || res_tap_or[q] !== (valid & tap[q]) ||
          res_veto[q] !== (src[q] != 0) || got !== src[q] || res_ttype[8*q+:8] !== e_ttype) begin
        fail($sformatf(
             "event %0d part %0d: l1a %b/%b tap %b/%b veto %b/%b src %b/%b ttype %h/%h",
             x,
             q,
             res_l1a[q],
             l1a[q],
             res_tap_or[q],
             valid & tap[q],
             res_veto[q],
             src[q] != 0,
             got,
             src[q],
             res_ttype[8*q+:8],
             e_ttype
             ));
      end
      if (record_on) got_src[x][q] = got;
    end
    if (record_on) begin
      got_l1a[x] = res_l1a;
      got_tap[x] = res_tap_or;
    end
  endfunction

  // CYCLE LOGS, AT THE END OF EACH CYCLE
  always @(posedge clk) begin
    longint r;
    if (locked && rel_now() >= 0) begin
      r = rel_now();
      busy_log[r%LOG] <= busy_in;
      readout_log[r%LOG] <= readout_busy;
      ondemand_log[r%LOG] <= cfg_ondemand;
      if (r % 10 == 0) begin
        for (int q = 0; q < PARTS; q++) cfg_log[(r/10)%RING][q] <= shadow[q];
      end
    end
    cyc <= cyc + 1;
  end

  // SCHEDULE, STREAM AND CHECKS, DRIVEN AT THE FALLING EDGE
  always @(negedge clk) begin
    longint r;
    int c;
    int ph;
    int xs;
    int s;
    logic [LANES-1:0] want;
    if (!rst_n || !locked || rel_now() < 0) begin
      phase_locked = 1'b0;
      phase = 4'($urandom_range(15));
      tap_valid = 1'b0;
      tap_slot = 3'($urandom);
      tap_bits = LANES'($urandom);
      tap_blk_first = 1'($urandom);
      dec_valid = 1'b0;
      dec_blk_first = 1'b0;
      dec_ecr_guard = '0;
      dec_orbit_busy = 1'b0;
      blk_swap = '0;
    end else begin
      r = rel_now();
      c = int'(r / 10);
      ph = int'(r % 10);
      phase_locked = 1'b1;
      phase = 4'(ph);
      if (ph == 0) make_crossing(c);

      // decision stage of event c-2
      dec_valid = (c - 2 >= XLOCK);
      dec_blk_first = dec_valid && boundary.exists(c - 2);
      dec_ecr_guard = (c >= 2) ? ecr_ring[(c-2)%RING] : '0;
      dec_orbit_busy = (c >= 2) ? orbit_ring[(c-2)%RING] : 1'b0;

      // groups latched from phase 1 of crossing x-3 to the end of crossing x+9
      blk_swap = '0;
      for (int x = c - 9; x <= c + 3; x++) begin
        if (boundary.exists(x) && r >= 10 * (x - 3) + 1 && r < 10 * (x + 10))
          blk_swap = boundary[x];
      end

      // TAP stream
      if (r >= tap_first && (r - tap_first) % 10 < 8) begin
        xs = int'((r - tap_first) / 10);
        s = int'((r - tap_first) % 10);
        tap_valid = 1'b1;
        tap_slot = 3'(s);
        tap_bits = tap_ring[xs%RING][s];
        tap_blk_first = boundary.exists(xs);
      end else begin
        tap_valid = 1'b0;
        tap_slot = 3'($urandom);
        tap_bits = LANES'($urandom);
        tap_blk_first = 1'($urandom);
      end

      // results of event c-3 and its TAV stream
      if (ph == 0 && c >= 3) model_event(c - 3);
      if (ph >= 1 && ph <= 8) begin
        want = (c >= 3) ? exp_tav[(c-3)%RING][ph-1] : '0;
        if (tav_valid !== 1'b1 || tav_slot !== 3'(ph - 1) || tav_bits !== want) begin
          fail($sformatf(
               "TAV crossing %0d slot %0d: valid %b bits %h, expected %h",
               c,
               ph - 1,
               tav_valid,
               tav_bits,
               want
               ));
        end
      end else if (tav_valid !== 1'b0) begin
        fail($sformatf("TAV beat at phase %0d", ph));
      end

      // random asynchronous inputs
      if (random_inputs) begin
        for (int i = 0; i < BUSY; i++)
        if ($urandom_range(999) < busy_toggle) busy_in[i] = ~busy_in[i];
        if ($urandom_range(999) < readout_toggle) readout_busy = ~readout_busy;
        for (int q = 0; q < PARTS; q++) begin
          if ($urandom_range(999) < ondemand_toggle) cfg_ondemand[q] = ~cfg_ondemand[q];
        end
      end
    end
  end

  // WATCHDOG
  initial begin
    longint limit;
    limit = $test$plusargs("long") ? 64'd2_000_000 : 64'd600_000;
    wait (cyc > limit);
    $fatal(1, "watchdog: test did not finish in %0d cycles", limit);
  end

  // HOST ACCESS
  task automatic host_access(input bit write, input int item, input bit [31:0] data,
                             output bit [31:0] rdata, output bit err);
    int waited = 0;
    int c = crossing_now();
    foreach (boundary[x]) begin
      if (locked && x > c - 12 && x < c + 12) $fatal(1, "host access next to a boundary");
    end
    @(negedge clk);
    host_valid = 1'b1;
    host_write = write;
    host_addr  = ITEM_OUTPUT_WORD + 18'(item);
    host_wdata = data;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 20) $fatal(1, "host access not answered");
    end while (host_ack !== 1'b1);
    rdata = host_rdata;
    err   = host_err;
    @(posedge clk);
    #1 host_valid = 1'b0;
    host_write = 1'($urandom);
    host_wdata = $urandom;
  endtask

  task automatic write_item(int item, bit [1:0] part, bit en, bit [7:0] tt, bit bank_check = 1);
    bit [31:0] rd;
    bit err;
    bit [31:0] data = {16'($urandom), tt, 5'($urandom), en, part};
    host_access(1, item, data, rd, err);
    if (err !== (item >= ITEMS)) fail($sformatf("write item %0d: err %b", item, err));
    if (item < ITEMS) begin
      tab_part[~gen_bank][item] = part;
      tab_en[~gen_bank][item]   = en;
      tab_tt[~gen_bank][item]   = tt;
      tab_known[~gen_bank][item] = 1;
    end
  endtask

  // Only the enable is reset, so the partition and trigger type of an entry never written since
  // power-up are not checked.
  function automatic bit [31:0] item_read_mask(bit bank, int item);
    return tab_known[bank][item] ? 32'hFFFF_FFFF : 32'hFFFF_00FC;
  endfunction

  task automatic read_item(int item);
    bit [31:0] rd;
    bit err;
    bit [31:0] want;
    bit [31:0] mask;
    host_access(0, item, $urandom, rd, err);
    if (item >= ITEMS) begin
      if (err !== 1'b1 || rd !== 32'd0) fail($sformatf("read item %0d beyond the build", item));
      return;
    end
    want = {
      16'd0, tab_tt[~gen_bank][item], 5'd0, tab_en[~gen_bank][item], tab_part[~gen_bank][item]
    };
    mask = item_read_mask(~gen_bank, item);
    if (err !== 1'b0 || (rd & mask) !== (want & mask)) begin
      fail($sformatf("read item %0d: %h err %b, expected %h", item, rd, err, want));
    end
  endtask

  // Programs the shadow bank: enabled items spread over the partitions given in part_use.
  task automatic program_table(int en_pct, bit [3:0] part_use);
    for (int i = 0; i < ITEMS; i++) begin
      bit [1:0] part;
      do part = 2'($urandom); while (!part_use[part]);
      write_item(i, part, pct(en_pct), 8'(1 << $urandom_range(7)) | 8'(pct(20) << $urandom_range(7
                 )));
    end
    for (int n = 0; n < 8; n++) read_item($urandom_range(ITEMS - 1));
    rebuild_enabled();
  endtask

  task automatic wait_crossings(int n);
    repeat (10 * n) @(negedge clk);
  endtask

  task automatic wait_until_crossing(int c, int ph = 0);
    while (!(locked && rel_now() == 10 * c + ph)) @(negedge clk);
  endtask

  // Schedules a boundary far enough ahead and returns its crossing.
  task automatic boundary_at(input bit [6:0] swap, output int x);
    x = crossing_now() + 6;
    boundary[x] = swap;
  endtask

  task automatic swap_now(input bit [6:0] swap, output int x);
    boundary_at(swap, x);
    wait_until_crossing(x + 13);
  endtask

  // Resets, with a table read waiting in the first cycle after the reset.
  task automatic do_reset(int cycles, int first_slot);
    int item = $urandom_range(ITEMS - 1);
    bit [31:0] want;
    int waited = 0;
    @(negedge clk);
    rst_n = 1'b0;
    locked = 0;
    host_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    tap_first = first_slot;
    rst_n = 1'b1;
    host_valid = 1'b1;
    host_write = 1'b0;
    host_addr = ITEM_OUTPUT_WORD + 18'(item);
    do begin
      @(negedge clk);
      waited++;
    end while (host_ack !== 1'b1 && waited < 10);
    want = {16'd0, tab_tt[1][item], 5'd0, 1'b0, tab_part[1][item]};
    checks++;
    if (host_ack !== 1'b1 || host_err !== 1'b0 ||
        (host_rdata & item_read_mask(1, item)) !== (want & item_read_mask(1, item))) begin
      fail($sformatf(
           "read in the first cycle after reset: ack %b err %b data %h, expected %h",
           host_ack,
           host_err,
           host_rdata,
           want
           ));
    end
    @(posedge clk);
    #1 host_valid = 1'b0;
    repeat (5 + $urandom_range(20)) @(negedge clk);
    lock_cyc = cyc + 1;
    locked   = 1;
    @(negedge clk);
  endtask

  function automatic int l1a_count(int q, int from, int to);
    int n = 0;
    for (int x = from; x <= to; x++) if (got_l1a.exists(x) && got_l1a[x][q]) n++;
    return n;
  endfunction

  function automatic void expect_l1a(int q, int x, bit want, string why);
    checks++;
    if (!got_l1a.exists(x)) fail($sformatf("%s: event %0d not recorded", why, x));
    else if (got_l1a[x][q] !== want) begin
      fail($sformatf(
           "%s: partition %0d event %0d L1A %b, expected %b", why, q, x, got_l1a[x][q], want));
    end
  endfunction

  function automatic void expect_src(int q, int x, int bit_index, bit want, string why);
    checks++;
    if (!got_src.exists(x)) fail($sformatf("%s: event %0d not recorded", why, x));
    else if (got_src[x][q][bit_index] !== want) begin
      fail($sformatf(
           "%s: partition %0d event %0d source %0d is %b, expected %b",
           why,
           q,
           x,
           bit_index,
           got_src[x][q][bit_index],
           want
           ));
    end
  endfunction

  function automatic void clear_records();
    got_l1a.delete();
    got_tap.delete();
    got_src.delete();
  endfunction

  // DIRECTED SECTIONS

  task automatic section_deadtime();
    int xb;
    int x0;
    $display("[veto] dead-time 0, 1, 2, 5 and a change at a boundary");
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    shadow[0].deadtime = 0;
    shadow[1].deadtime = 1;
    shadow[2].deadtime = 2;
    shadow[3].deadtime = 5;
    force_pct = '{default: 100};
    swap_now(7'b0000001, xb);
    record_on = 1;
    clear_records();
    x0 = crossing_now();
    wait_crossings(40);
    // every event has a TAP, so the L1As repeat every D+1 events
    for (int q = 0; q < PARTS; q++) begin
      int d = shadow[q].deadtime;
      int first = -1;
      for (int x = x0; x < x0 + 30 && first < 0; x++)
      if (got_l1a.exists(x) && got_l1a[x][q]) first = x;
      for (int x = first; x < first + 24; x++)
      expect_l1a(q, x, ((x - first) % (d + 1)) == 0, "dead-time");
    end

    // New values take effect on the first event of the block and count the L1As before it.
    shadow[0].deadtime = 3;
    shadow[1].deadtime = 0;
    shadow[2].deadtime = 2;
    shadow[3].deadtime = 1;
    boundary_at(7'b0000001, xb);
    wait_until_crossing(xb + 20);
    expect_l1a(0, xb - 1, 1, "D 0 before the boundary");
    expect_l1a(0, xb, 0, "D 3 counts the L1A of the previous block");
    expect_l1a(0, xb + 2, 0, "D 3 third event");
    expect_l1a(0, xb + 3, 1, "D 3 ends");
    for (int x = xb; x < xb + 10; x++) expect_l1a(1, x, 1, "D 0 after the boundary");
    record_on = 0;
  endtask

  task automatic section_items();
    int xb;
    $display("[veto] item table swap, partitions and enables");
    // new shadow bank without partition 3 and with partition 0 items disabled
    for (int i = 0; i < ITEMS; i++) begin
      bit [1:0] part = 2'($urandom_range(2));
      write_item(i, part, (part != 0) ? pct(70) : 1'b0, 8'(1 << $urandom_range(7)));
    end
    for (int n = 0; n < 8; n++) read_item($urandom_range(ITEMS - 1));
    read_item(ITEMS);
    read_item(1023);
    write_item(ITEMS + 3, 2'd1, 1'b1, 8'h55);
    rebuild_enabled();
    for (int q = 0; q < PARTS; q++) shadow[q].deadtime = 0;
    density   = 30;
    record_on = 1;
    clear_records();
    boundary_at(7'b0001001, xb);
    wait_until_crossing(xb + 20);
    for (int x = xb; x < xb + 15; x++) begin
      checks++;
      if (got_tap[x][3] !== 1'b0 || got_tap[x][0] !== 1'b0)
        fail("old bank still in use after the swap");
    end
    checks++;
    if (l1a_count(3, xb - 5, xb - 1) == 0) fail("no L1A of partition 3 before the swap");
    record_on = 0;
    density   = 0;
    // restore all four partitions in the next bank
    program_table(80, 4'b1111);
    swap_now(7'b0001000, xb);
  endtask

  task automatic section_busy();
    int xb;
    int x;
    $display("[veto] busy masks and sampling at the decision crossing");
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    shadow[0].busy_mask = 8'b0000_0001;
    shadow[1].busy_mask = 8'b0000_0000;
    shadow[2].busy_mask = 8'b0000_0010;
    shadow[3].busy_mask = 8'b1111_1111;
    force_pct = '{default: 100};
    busy_in = '0;
    swap_now(7'b0000001, xb);
    record_on = 1;
    clear_records();
    // A busy rising in the decision crossing of event x at phase 0 to 8 first vetoes x+1; at phase
    // 9 the level is seen only by the sample of the crossing after, so it first vetoes x+2.
    for (int n = 0; n < 5; n++) begin
      int rise_phase = (n == 0) ? 0 : (n == 1) ? 4 : (n == 2) ? 8 : (n == 3) ? 9 : 7;
      x = crossing_now() + 3;
      wait_until_crossing(x + 2, rise_phase);
      busy_in[0] = 1'b1;
      busy_in[1] = (n == 4);
      wait_until_crossing(x + 6, 5);
      busy_in = '0;
      wait_until_crossing(x + 12);
      expect_src(0, x, SRC_BUSY, 0, "busy rising on the decision crossing");
      expect_src(0, x + 1, SRC_BUSY, rise_phase <= 8, "busy seen by the next sample");
      expect_src(0, x + 2, SRC_BUSY, 1, "busy held");
      expect_l1a(0, x, 1, "event before the busy");
      expect_l1a(0, x + 1, rise_phase > 8, "event after the busy");
      for (int y = x; y < x + 8; y++) expect_src(1, y, SRC_BUSY, 0, "masked busy");
      for (int y = x; y < x + 8; y++) expect_l1a(1, y, 1, "masked busy never vetoes");
      expect_src(2, x + 2, SRC_BUSY, n == 4, "busy 1 only");
      expect_src(3, x + 2, SRC_BUSY, 1, "every busy");
    end
    // a one-cycle pulse is seen only when it falls on phase 8
    x = crossing_now() + 3;
    wait_until_crossing(x + 2, 8);
    busy_in[0] = 1'b1;
    @(negedge clk);
    busy_in[0] = 1'b0;
    wait_until_crossing(x + 4, 3);
    busy_in[0] = 1'b1;
    @(negedge clk);
    busy_in[0] = 1'b0;
    wait_until_crossing(x + 10);
    expect_src(0, x + 1, SRC_BUSY, 1, "pulse at phase 8");
    expect_src(0, x + 2, SRC_BUSY, 0, "pulse gone");
    for (int y = x + 2; y < x + 6; y++) expect_src(0, y, SRC_BUSY, 0, "pulse at phase 3 unseen");
    record_on = 0;
  endtask

  task automatic section_sources();
    int xb;
    int x;
    $display("[veto] ECR guard, orbit busy, readout busy and on-demand busy");
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    shadow[0].ecr_en = 1;
    shadow[1].orbit_en = 1;
    shadow[2].readout_en = 1;
    shadow[3].ecr_en = 0;
    force_pct = '{default: 100};
    ecr_pct = 30;
    orbit_pct = 30;
    swap_now(7'b0000001, xb);
    record_on = 1;
    clear_records();
    x = crossing_now();
    random_inputs = 1;
    readout_toggle = 100;
    wait_crossings(60);
    random_inputs = 0;
    ecr_pct = 0;
    orbit_pct = 0;
    readout_busy = 1'b0;
    for (int y = x; y < x + 50; y++) begin
      expect_src(3, y, SRC_ECR, 0, "ECR guard disabled");
      expect_src(3, y, SRC_ORBIT, 0, "orbit busy disabled");
      expect_src(3, y, SRC_READOUT, 0, "readout busy disabled");
      expect_src(1, y, SRC_ECR, 0, "ECR guard disabled");
    end
    // on-demand busy as it stands at phase 0 of the decision crossing
    wait_crossings(5);
    x = crossing_now() + 3;
    wait_until_crossing(x + 2, 1);
    cfg_ondemand[0] = 1'b1;
    wait_until_crossing(x + 5, 0);
    cfg_ondemand[0] = 1'b0;
    wait_until_crossing(x + 10);
    expect_src(0, x, SRC_ONDEMAND, 0, "on-demand set after phase 0");
    expect_src(0, x + 1, SRC_ONDEMAND, 1, "on-demand seen");
    expect_src(0, x + 2, SRC_ONDEMAND, 1, "on-demand held");
    expect_src(0, x + 3, SRC_ONDEMAND, 0, "on-demand cleared at phase 0");
    expect_src(1, x + 1, SRC_ONDEMAND, 0, "on-demand of another partition");
    expect_l1a(0, x + 1, 0, "on-demand vetoes");
    record_on = 0;
  endtask

  task automatic section_buckets();
    int xb;
    int x0;
    $display("[veto] leaky buckets N = 1, 2, 32 at W = 4,000 and small windows");
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    shadow[0].limit = '{1, 0, 0, 0};
    shadow[0].window = '{4000, 0, 0, 0};
    shadow[0].bucket_mask = 4'b0001;
    shadow[1].limit = '{0, 2, 0, 0};
    shadow[1].window = '{0, 4000, 0, 0};
    shadow[1].bucket_mask = 4'b0010;
    shadow[2].limit = '{0, 0, 32, 1};
    shadow[2].window = '{0, 0, 4000, 9};
    shadow[2].bucket_mask = 4'b0100;
    // a masked full bucket never vetoes; the selected pair allows 2 in 7 and 5 in 40
    shadow[3].limit = '{1, 2, 5, 40};
    shadow[3].window = '{100, 7, 40, 64};
    shadow[3].bucket_mask = 4'b1110;
    // no TAP until every earlier token has leaked, then a TAP on every event
    force_pct = '{default: 0};
    force_at.delete();
    swap_now(7'b0000001, xb);
    wait_crossings(4000);
    x0 = crossing_now() + 2;
    force_pct = '{default: 100};
    record_on = 1;
    clear_records();
    wait_until_crossing(x0 + 8050);
    for (int q = 0; q < 3; q++) begin
      int first = -1;
      for (int x = x0 - 5; x < x0 + 4000 && first < 0; x++) begin
        if (got_l1a.exists(x) && got_l1a[x][q]) first = x;
      end
      checks++;
      if (first < 0) fail($sformatf("bucket partition %0d never fired", q));
      else begin
        int n = (q == 0) ? 1 : (q == 1) ? 2 : 32;
        checks++;
        if (l1a_count(q, first, first + 3999) != n) begin
          fail($sformatf(
               "bucket partition %0d: %0d L1As in 4,000, expected %0d",
               q,
               l1a_count(
                   q, first, first + 3999
               ),
               n
               ));
        end
        for (int x = first; x < first + n; x++) expect_l1a(q, x, 1, "bucket filling");
        expect_l1a(q, first + n, 0, "bucket full");
        expect_l1a(q, first + 4000, 1, "first token leaked");
        expect_l1a(q, first + 3999, 0, "token still live one event before");
      end
    end
    // pairs 7 apart until five are live in 40, then the same pattern 40 events later
    begin
      int first = -1;
      for (int x = x0 - 5; x < x0 + 10 && first < 0; x++) begin
        if (got_l1a.exists(x) && got_l1a[x][3]) first = x;
      end
      for (int x = first; x < first + 120; x++) begin
        int t = (x - first) % 40;
        expect_l1a(3, x, t == 0 || t == 1 || t == 7 || t == 8 || t == 14, "2 in 7 and 5 in 40");
      end
      checks++;
      if (l1a_count(3, x0 + 100, x0 + 139) != 5) begin
        fail($sformatf(
             "buckets 2 in 7 and 5 in 40: %0d L1As in 40 events", l1a_count(3, x0 + 100, x0 + 139)
             ));
      end
    end
    record_on = 0;
  endtask

  task automatic section_bucket_change();
    int xb;
    int x0;
    int first[PARTS];
    $display("[veto] bucket settings changed at boundaries with tokens kept, and W = 1");
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    shadow[0].limit = '{4, 0, 0, 0};
    shadow[0].window = '{1000, 0, 0, 0};
    shadow[0].bucket_mask = 4'b0001;
    shadow[1].limit = '{0, 1, 0, 0};
    shadow[1].window = '{0, 1, 0, 0};
    shadow[1].bucket_mask = 4'b0010;
    shadow[2].limit = '{0, 0, 3, 0};
    shadow[2].window = '{0, 0, 50, 0};
    shadow[2].bucket_mask = 4'b0100;
    // tokens counted while the bucket is masked out
    shadow[3].limit = '{2, 0, 0, 0};
    shadow[3].window = '{20, 0, 0, 0};
    shadow[3].bucket_mask = 4'b0000;
    force_pct = '{default: 0};
    swap_now(7'b0000001, xb);
    wait_crossings(1100);
    x0 = crossing_now() + 2;
    force_pct = '{default: 100};
    record_on = 1;
    clear_records();
    wait_until_crossing(x0 + 30);
    for (int q = 0; q < PARTS; q++) begin
      first[q] = -1;
      for (int x = x0 - 2; x < x0 + 3 && first[q] < 0; x++) begin
        if (got_l1a.exists(x) && got_l1a[x][q]) first[q] = x;
      end
      checks++;
      if (first[q] < 0) fail($sformatf("bucket change: partition %0d never fired", q));
    end
    for (int x = first[0]; x < first[0] + 25; x++) expect_l1a(0, x, x < first[0] + 4, "N 4");
    for (int x = first[1]; x < first[1] + 25; x++) expect_l1a(1, x, 1, "W 1 is never full");
    for (int x = first[2]; x < first[2] + 25; x++) expect_l1a(2, x, x < first[2] + 3, "N 3");
    for (int x = first[3]; x < first[3] + 25; x++) expect_l1a(3, x, 1, "masked bucket");

    // limit lowered below the live tokens, window shortened, full bucket selected
    shadow[0].limit[0] = 2;
    shadow[2].window[2] = 2;
    shadow[3].bucket_mask = 4'b0001;
    boundary_at(7'b0000001, xb);
    wait_until_crossing(xb + 25);
    for (int x = xb; x < xb + 21; x++) begin
      expect_l1a(0, x, 0, "N 4 lowered to 2 with four live tokens");
      expect_l1a(1, x, 1, "W 1 after the boundary");
      expect_l1a(2, x, 1, "W 50 shortened to 2");
    end
    for (int x = xb; x < xb + 18; x++) expect_l1a(3, x, 0, "selected bucket already full");
    expect_l1a(3, xb + 18, 1, "second newest token leaked");
    expect_l1a(3, xb + 19, 1, "newest old token leaked");
    expect_l1a(3, xb + 20, 0, "full again");

    // limit raised above the live tokens
    shadow[0].limit[0] = 32;
    boundary_at(7'b0000001, xb);
    wait_until_crossing(xb + 35);
    checks++;
    if (xb + 28 >= first[0] + 1000) fail("bucket change: the first tokens leaked too early");
    for (int x = xb; x < xb + 28; x++) expect_l1a(0, x, 1, "N 32 with four tokens kept");
    expect_l1a(0, xb + 28, 0, "N 32 full");
    record_on = 0;
  endtask

  task automatic section_long();
    int xb;
    int x0;
    int gap;
    $display("[veto] dead-time 65,535, buckets at W = 65,535 and stamps older than the tick range");
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    shadow[0].deadtime = 65535;
    shadow[1].limit = '{0, 0, 0, 1};
    shadow[1].window = '{0, 0, 0, 65535};
    shadow[1].bucket_mask = 4'b1000;
    shadow[2].limit = '{2, 0, 0, 0};
    shadow[2].window = '{65535, 0, 0, 0};
    shadow[2].bucket_mask = 4'b0001;
    shadow[3].limit = '{2, 0, 0, 0};
    shadow[3].window = '{65535, 0, 0, 0};
    shadow[3].bucket_mask = 4'b0001;
    force_pct = '{default: 0};
    swap_now(7'b0000001, xb);
    record_on = 1;
    clear_records();
    x0 = crossing_now() + 2;
    gap = 131072 + 10;
    force_at[x0] = 4'b1000;
    force_at[x0+gap] = 4'b1000;
    force_at[x0+gap+1] = 4'b1000;
    force_at[x0+gap+2] = 4'b1000;
    force_pct = '{default: 100};
    force_pct[PARTS-1] = 0;
    wait_until_crossing(x0 + gap + 12);
    for (int q = 0; q < 3; q++) begin
      int first = -1;
      for (int x = x0 - 5; x < x0 + 10 && first < 0; x++) begin
        if (got_l1a.exists(x) && got_l1a[x][q]) first = x;
      end
      if (q == 0) begin
        checks++;
        if (l1a_count(0, first, first + 131072) != 3) fail("dead-time 65,535: wrong L1A count");
        expect_l1a(0, first + 65535, 0, "dead-time 65,535 last vetoed event");
        expect_l1a(0, first + 65536, 1, "dead-time 65,535 ends");
        expect_l1a(0, first + 131072, 1, "dead-time 65,535 again");
      end else if (q == 1) begin
        checks++;
        if (l1a_count(1, first, first + 131070) != 3) fail("N 1 W 65,535: wrong L1A count");
        expect_l1a(1, first + 65534, 0, "N 1 W 65,535 still full");
        expect_l1a(1, first + 65535, 1, "N 1 W 65,535 leaked");
        expect_l1a(1, first + 131070, 1, "N 1 W 65,535 leaked again");
      end else begin
        expect_l1a(2, first + 1, 1, "N 2 second token");
        expect_l1a(2, first + 2, 0, "N 2 full");
        expect_l1a(2, first + 65534, 0, "N 2 still full");
        expect_l1a(2, first + 65535, 1, "N 2 first token leaked");
        expect_l1a(2, first + 65536, 1, "N 2 second token leaked");
        expect_l1a(2, first + 65537, 0, "N 2 full again");
      end
    end
    // The stamp of x0 is one tick range old at x0+gap, where it must not count again.
    expect_l1a(3, x0, 1, "single L1A");
    expect_l1a(3, x0 + gap, 1, "after the tick range");
    expect_l1a(3, x0 + gap + 1, 1, "old stamp does not count");
    expect_l1a(3, x0 + gap + 2, 0, "two live tokens");
    checks++;
    if (l1a_count(3, x0 + 1, x0 + gap - 1) != 0) fail("partition 3 fired without a TAP");
    record_on = 0;
    force_at.delete();
  endtask

  // RANDOM REGRESSION
  function automatic part_cfg_t random_cfg();
    part_cfg_t c = zero_cfg();
    c.readout_en = pct(30);
    c.orbit_en = pct(30);
    c.ecr_en = pct(30);
    c.bucket_mask = 4'($urandom);
    c.busy_mask = BUSY'($urandom) & BUSY'($urandom);
    c.deadtime = pct(10) ? $urandom_range(65535) : pct(50) ? 0 : $urandom_range(12);
    for (int b = 0; b < 4; b++) begin
      c.limit[b]  = pct(10) ? $urandom_range(63) : $urandom_range(8);
      c.window[b] = pct(10) ? $urandom_range(65535) : $urandom_range(80);
    end
    return c;
  endfunction

  task automatic section_random(int crossings);
    int end_x = crossing_now() + crossings;
    $display("[veto] random regression over %0d crossings", crossings);
    random_inputs = 1;
    busy_toggle = 15;
    readout_toggle = 20;
    ondemand_toggle = 10;
    while (crossing_now() < end_x) begin
      int xb;
      bit [6:0] swap = 7'($urandom) | 7'(pct(50));
      if (pct(60)) begin
        for (int n = 0; n < 1 + $urandom_range(12); n++) begin
          write_item($urandom_range(ITEMS - 1), 2'($urandom), pct(70), 8'($urandom));
        end
        read_item($urandom_range(ITEMS - 1));
        rebuild_enabled();
      end
      for (int q = 0; q < PARTS; q++) begin
        if (pct(50)) shadow[q] = random_cfg();
        force_pct[q] = $urandom_range(100);
      end
      density   = pct(30) ? $urandom_range(20) : 0;
      ecr_pct   = $urandom_range(20);
      orbit_pct = $urandom_range(20);
      boundary_at(swap, xb);
      wait_until_crossing(xb + 13 + $urandom_range(30));
    end
    random_inputs = 0;
    busy_in = '0;
    readout_busy = 1'b0;
    cfg_ondemand = '0;
  endtask

  // Resets at a random cycle of a random regression.
  task automatic section_reset(int first_slot);
    int when = 200 + $urandom_range(400);
    $display("[veto] reset in traffic, TAP slot 7 at cycle %0d", first_slot + 7);
    random_inputs = 1;
    busy_toggle   = 20;
    for (int q = 0; q < PARTS; q++) force_pct[q] = 60;
    density = 5;
    repeat (when) @(negedge clk);
    do_reset(3 + $urandom_range(10), first_slot);
    random_inputs = 0;
  endtask

  // MAIN
  initial begin
    bit [31:0] rd;
    bit err;
    bit long_run;
    long_run = $test$plusargs("long");
    rst_n = 1'b0;
    host_valid = 1'b0;
    host_write = 1'b0;
    host_addr = '0;
    host_wdata = '0;
    busy_in = '0;
    readout_busy = 1'b0;
    cfg_ondemand = '0;
    for (int q = 0; q < PARTS; q++) shadow[q] = zero_cfg();
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < ITEMS; i++) begin
        tab_part[bank][i] = 0;
        tab_tt[bank][i]   = 0;
      end
    end
    model_reset();
    tap_first = 19;  // slot 7 at cycle 26, the latest
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    lock_cyc = cyc + 1;
    locked   = 1;
    @(negedge clk);

    program_table(80, 4'b1111);
    begin
      int xb;
      swap_now(7'b0001001, xb);
    end

    if (long_run) begin
      if (PARTS != 4) $fatal(1, "the long sections need four partitions");
      section_long();
    end else begin
      // the directed sections use four partitions; other builds run the random sections only
      if (PARTS == 4) begin
        section_deadtime();
        section_items();
        section_busy();
        section_sources();
        section_buckets();
        section_bucket_change();
      end
      section_random(3000);
      section_reset(10);  // slot 7 at cycle 17, the earliest
      program_table(80, 4'b1111);
      begin
        int xb;
        swap_now(7'b0001001, xb);
      end
      section_random(3000);
      section_reset(10 + $urandom_range(9));
      program_table(70, 4'b1111);
      begin
        int xb;
        swap_now(7'b0001001, xb);
      end
      section_random(3000);
    end
    wait_crossings(5);
    $display("[veto] %0d events, %0d L1As, %0d TAV bits", n_events, n_l1a, n_tav);
    foreach (n_src[j]) $display("[veto] TAPs vetoed by source %0d: %0d", j, n_src[j]);
    // every source must have vetoed a TAP, or the run proves little
    if (!long_run) begin
      foreach (n_src[j]) if (n_src[j] == 0) fail($sformatf("veto source %0d never exercised", j));
    end
    if (n_l1a == 0 || n_tav == 0) fail("no L1A or TAV in the run");
    $display("[veto] %0d checks, %0d mismatches", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
