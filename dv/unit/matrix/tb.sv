// Term and item matrix against a model of the terms and items written from the specification.
`timescale 1ns / 1ps
module tb;

`ifdef MATRIX_SMALL
  localparam int ITEMS = 16;
  localparam int TERMS = 8;
  localparam int RANDOM_XINGS = 20000;
  localparam int RESETS = 4;
`else
  localparam int ITEMS = 1024;
  localparam int TERMS = 256;
  localparam int RANDOM_XINGS = 3000;
  localparam int RESETS = 2;
`endif

  localparam int M = TERMS / 8;
  localparam int L = ITEMS / 8;
  localparam int SOURCES = 400;
  localparam int BUDGET = 15;  // latest beat of slot s: cycle 10 + s + 5 from phase 0 of the event
  localparam int ACK_LIMIT = 24;
  localparam int WATCHDOG = 600_000;
  localparam int ERROR_LIMIT = 50;

  // table regions, word addresses
  localparam int W_SELECT = 'h10000 / 4;
  localparam int W_TABLE = 'h20000 / 4;
  localparam int W_TERMS = 'h30000 / 4;
  localparam int W_ENABLE = 'h31000 / 4;

  localparam int G_SELECT = 1;
  localparam int G_TABLE = 2;
  localparam int G_ITEM = 3;

  // DUT
  logic clk = 0;
  logic rst_n = 0;
  logic [3:0] phase = 0;
  logic phase_locked = 0;
  logic blk_first = 0;
  logic [6:0] blk_swap = 0;
  logic [399:0] in_bits = 0;
  logic host_valid = 0;
  logic host_write = 0;
  logic [17:0] host_addr = 0;
  logic [31:0] host_wdata = 0;
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  wire item_valid;
  wire [2:0] item_slot;
  wire [L-1:0] item_bits;
  wire item_blk_first;

  always #1.25 clk = ~clk;

  gctp_matrix #(
      .ITEMS(ITEMS),
      .TERMS(TERMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .in_bits(in_bits),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .item_valid(item_valid),
      .item_slot(item_slot),
      .item_bits(item_bits),
      .item_blk_first(item_blk_first)
  );

  // POWER-UP CONTENTS
  // The select tables have no reset, so they start at arbitrary values as in silicon. Left at X,
  // they would give X term RAM addresses before software has written both banks. The model treats
  // every unwritten entry as unknown either way.
  localparam int SELECT_W = M * 72;

  for (genvar p = 0; p < 16; p++) begin : g_power_up
    initial begin
      logic [SELECT_W+31:0] start;
      for (int b = 0; b < SELECT_W; b += 32) start[b+:32] = $urandom();
      dut.u_select_table.g_page[p].entry_reg = start[SELECT_W-1:0];
    end
  end

  // MODEL STATE, BOTH BANKS OF EVERY TABLE
  // *_k marks entries whose content is known: written by the host, or reset for the enables.
  bit [8:0] sel_m[2][TERMS][8];
  bit sel_k[2][TERMS][8];
  bit [7:0] tab_m[2][TERMS][32];
  bit tab_k[2][TERMS][32];
  bit [31:0] refs_m[2][ITEMS];
  bit refs_k[2][ITEMS];
  bit [3:0] en_m[2][ITEMS];
  bit act[7];  // active bank per group

  typedef struct {
    int cycle0;
    int xing;
    bit first;
    bit [ITEMS-1:0] value;
    bit [ITEMS-1:0] known;
  } event_t;
  event_t events[$];

  // term t of the active banks for the sources src; k = 0 when the tables leave it undefined
  function automatic void term_of(input int t, input bit [399:0] src, output bit v, output bit k);
    bit [7:0] a;
    int s;
    int bs;
    int bt;
    bs = act[G_SELECT];
    bt = act[G_TABLE];
    k  = 1;
    for (int j = 0; j < 8; j++) begin
      s = sel_m[bs][t][j];
      k &= sel_k[bs][t][j];
      a[j] = (s < SOURCES) ? src[s] : 1'b0;
    end
    k &= tab_k[bt][t][a[7:3]];
    v = tab_m[bt][t][a[7:3]][a[2:0]];
  endfunction

  function automatic void event_of(input bit [399:0] src, output bit [ITEMS-1:0] value,
                                   output bit [ITEMS-1:0] known);
    bit tv[TERMS];
    bit tk[TERMS];
    int bi;
    bit zero;
    bit all_known;
    int e;
    for (int t = 0; t < TERMS; t++) term_of(t, src, tv[t], tk[t]);
    bi = act[G_ITEM];
    for (int i = 0; i < ITEMS; i++) begin
      zero = 0;
      all_known = refs_k[bi][i];
      if (en_m[bi][i] == 0) begin
        zero = 1;
      end else if (refs_k[bi][i]) begin
        for (int j = 0; j < 4; j++) begin
          if (en_m[bi][i][j]) begin
            e = refs_m[bi][i][8*j+:8];
            if (e >= TERMS) zero = 1;
            else if (tk[e] && !tv[e]) zero = 1;
            else if (!tk[e]) all_known = 0;
          end
        end
      end
      value[i] = !zero;
      known[i] = zero || all_known;
    end
  endfunction

  // HOST OPERATIONS
  typedef struct {
    bit write;
    bit [17:0] addr;
    bit [31:0] data;
  } op_t;
  op_t ops[$];

  function automatic op_t op_select(bit write, int t, int k, bit [31:0] data);
    op_t op;
    op.write = write;
    op.addr  = W_SELECT + 8 * t + k;
    op.data  = data;
    return op;
  endfunction

  function automatic op_t op_table(bit write, int t, int w, bit [31:0] data);
    op_t op;
    op.write = write;
    op.addr  = W_TABLE + 32 * t + w;
    op.data  = data;
    return op;
  endfunction

  function automatic op_t op_item(bit write, bit enable, int i, bit [31:0] data);
    op_t op;
    op.write = write;
    op.addr  = (enable ? W_ENABLE : W_TERMS) + i;
    op.data  = data;
    return op;
  endfunction

  function automatic bit [31:0] random_select();
    int r = $urandom_range(0, 99);
    bit [31:0] upper = $urandom() & 32'hFFFF_FE00;
    if (r < 60) return upper | $urandom_range(0, 383);
    if (r < 80) return upper | $urandom_range(384, 399);
    return upper | $urandom_range(400, 511);
  endfunction

  function automatic bit [31:0] random_refs();
    bit [31:0] data;
    for (int j = 0; j < 4; j++) begin
      data[8*j+:8] = ($urandom_range(0, 9) < 8) ? $urandom_range(0, TERMS - 1) :
          $urandom_range(0, 255);
    end
    return data;
  endfunction

  function automatic bit [31:0] random_enable();
    bit [31:0] data = $urandom() & 32'hFFFF_FFF0;
    if ($urandom_range(0, 3) != 0) data[3:0] = $urandom_range(1, 15);
    return data;
  endfunction

  // an address inside the unit's ranges that the build does not have
  function automatic op_t op_outside(bit write);
    op_t op;
    int  r = $urandom_range(0, 2);
    bit  first_out = $urandom_range(0, 1);  // the first index past the build
    op.write = write;
    op.data  = $urandom();
    if (r == 0)
      op.addr = W_SELECT + (first_out ? 8 * TERMS + $urandom_range(
          0, 7
      ) : $urandom_range(
          8 * TERMS, 'h3FFF
      ));
    else if (r == 1 || ITEMS == 1024)
      op.addr = W_TABLE + (first_out ? 32 * TERMS + $urandom_range(
          0, 31
      ) : $urandom_range(
          32 * TERMS, 'h3FFF
      ));
    else
      op.addr = (($urandom_range(
          0, 1
      ) != 0) ? W_ENABLE : W_TERMS) + (first_out ? ITEMS : $urandom_range(
          ITEMS, 1023
      ));
    return op;
  endfunction

  function automatic op_t op_random();
    int r = $urandom_range(0, 99);
    bit write = $urandom_range(0, 99) < 75;
    if (r < 4) return op_outside(write);
    if (r < 34)
      return op_select(write, $urandom_range(0, TERMS - 1), $urandom_range(0, 7), random_select());
    if (r < 64)
      return op_table(write, $urandom_range(0, TERMS - 1), $urandom_range(0, 31), $urandom());
    if (r < 82) return op_item(write, 0, $urandom_range(0, ITEMS - 1), random_refs());
    return op_item(write, 1, $urandom_range(0, ITEMS - 1), random_enable());
  endfunction

  // every shadow entry of every table, each written once in random order
  task automatic queue_full_set();
    op_t set[$];
    for (int t = 0; t < TERMS; t++) begin
      for (int k = 0; k < 8; k++) set.push_back(op_select(1, t, k, random_select()));
      for (int w = 0; w < 32; w++) set.push_back(op_table(1, t, w, $urandom()));
    end
    for (int i = 0; i < ITEMS; i++) begin
      set.push_back(op_item(1, 0, i, random_refs()));
      set.push_back(op_item(1, 1, i, random_enable()));
    end
    set.shuffle();
    foreach (set[n]) begin
      ops.push_back(set[n]);
      if ($urandom_range(0, 15) == 0) begin
        op_t rd = op_random();
        rd.write = 0;
        ops.push_back(rd);
      end
    end
  endtask

  // expected answer to op from the shadow banks; applies a write to the model
  task automatic host_model(input op_t op, output bit err, output bit [31:0] data,
                            output bit known);
    int w;
    int t;
    int b;
    err = 1;
    data = 0;
    known = 1;
    w = op.addr;
    if (w >= W_SELECT && w < W_SELECT + 8 * TERMS) begin
      t   = (w - W_SELECT) / 8;
      b   = !act[G_SELECT];
      err = 0;
      if (op.write) begin
        sel_m[b][t][w%8] = op.data[8:0];
        sel_k[b][t][w%8] = 1;
      end else begin
        data  = sel_m[b][t][w%8];
        known = sel_k[b][t][w%8];
      end
    end else if (w >= W_TABLE && w < W_TABLE + 32 * TERMS) begin
      t   = (w - W_TABLE) / 32;
      b   = !act[G_TABLE];
      err = 0;
      if (op.write) begin
        tab_m[b][t][w%32] = op.data[7:0];
        tab_k[b][t][w%32] = 1;
      end else begin
        data  = tab_m[b][t][w%32];
        known = tab_k[b][t][w%32];
      end
    end else if (w >= W_TERMS && w < W_TERMS + ITEMS) begin
      b   = !act[G_ITEM];
      err = 0;
      if (op.write) begin
        refs_m[b][w-W_TERMS] = op.data;
        refs_k[b][w-W_TERMS] = 1;
      end else begin
        data  = refs_m[b][w-W_TERMS];
        known = refs_k[b][w-W_TERMS];
      end
    end else if (w >= W_ENABLE && w < W_ENABLE + ITEMS) begin
      b   = !act[G_ITEM];
      err = 0;
      if (op.write) en_m[b][w-W_ENABLE] = op.data[3:0];
      else data = en_m[b][w-W_ENABLE];
    end
  endtask

  // ENVIRONMENT
  // One clocked process plays the timing generator, the register block and the test sequence,
  // so every decision is taken in a fixed order at each edge.
  typedef enum {
    S_RESET,
    S_PRELOCK,
    S_SWAP_ALL,
    S_FILL,
    S_RANDOM,
    S_DRAIN
  } stage_t;
  stage_t stage = S_RESET;

  int cyc = 0;
  int reset_left = 4;
  int lock_delay = 0;
  int lock_late = 0;  // lock raised at phase 1, so the first event is the next crossing
  int xing = -1;  // crossing index since the lock
  int boundary = -1;  // crossing of the next block start
  bit [6:0] boundary_swap;
  int stage_xing = 0;
  int random_left = 0;
  int reset_at = -1;
  bit first_access = 0;

  // host driver
  bit busy = 0;
  op_t cur_op;
  int op_start;

  // stream monitor
  int beat = 8;
  event_t cur_ev;
  int latency = -1;

  // counts
  int n_events = 0;
  int n_items_on = 0;
  int n_items_off = 0;
  int n_unknown = 0;
  int n_unknown_late = 0;
  int n_writes = 0;
  int n_reads = 0;
  int n_reads_checked = 0;
  int n_errs = 0;
  int n_swaps[7];
  int n_resets = 0;
  int n_first_events = 0;
  int n_prelock_ops = 0;
  int n_first_access = 0;
  int errors = 0;
  bit both_banks_known = 0;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cyc, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "stopped after %0d errors", errors);
  endtask

  function automatic bit in_hold(int x);
    return boundary >= 0 && x >= boundary - 4 && x <= boundary + 5;
  endfunction

  function automatic bit in_swap_window(int x, int ph);
    if (boundary < 0) return 0;
    if (x == boundary - 3) return ph >= 1;
    return x > boundary - 3 && x <= boundary + 5;
  endfunction

  task automatic schedule_boundary(int at, bit [6:0] swap);
    boundary = at;
    boundary_swap = swap;
  endtask

  task automatic start_event();
    bit [399:0] src;
    event_t ev;
    bit first;
    for (int w = 0; w < 400; w += 32) src[w+:32] = $urandom();
    first = (xing == boundary);
    if (first) begin
      for (int g = 0; g < 7; g++) begin
        if (boundary_swap[g]) begin
          act[g] = !act[g];
          n_swaps[g]++;
        end
      end
    end
    if (xing == 0 && boundary < 0 && $urandom_range(0, 1) != 0) begin
      first = 1;  // block 0 starts with the lock, nothing to swap
    end
    in_bits   <= src;
    blk_first <= first;
    ev.cycle0 = cyc;
    ev.xing   = xing;
    ev.first  = first;
    event_of(src, ev.value, ev.known);
    events.push_back(ev);
    n_events++;
    if (first) n_first_events++;
  endtask

  task automatic do_reset_model();
    for (int b = 0; b < 2; b++) for (int i = 0; i < ITEMS; i++) en_m[b][i] = 0;
    for (int g = 0; g < 7; g++) act[g] = 0;
    events.delete();
    beat = 8;
    latency = -1;
    boundary = -1;
    xing = -1;
  endtask

  // STREAM MONITOR, sampled values belong to cycle cyc - 1
  task automatic monitor();
    int now = cyc - 1;
    if (item_valid) begin
      if (item_slot == 0) begin
        if (beat != 8) fail($sformatf("new event at beat %0d of the previous one", beat));
        if (events.size() == 0) begin
          fail("item beat without an event");
          return;
        end
        cur_ev = events.pop_front();
        beat   = 0;
      end
      if (beat >= 8) begin
        fail("item beat outside an event");
        return;
      end
      if (item_slot != beat) fail($sformatf("slot %0d where %0d was due", item_slot, beat));
      if (now - cur_ev.cycle0 > BUDGET + beat)
        fail($sformatf(
             "slot %0d of crossing %0d late: %0d cycles", beat, cur_ev.xing, now - cur_ev.cycle0));
      if (beat == 0) begin
        if (latency < 0) latency = now - cur_ev.cycle0;
        else if (latency != now - cur_ev.cycle0) fail("item latency changed");
      end
      if (item_blk_first !== cur_ev.first)
        fail($sformatf(
             "blk_first %b, crossing %0d expects %b", item_blk_first, cur_ev.xing, cur_ev.first));
      for (int l = 0; l < L; l++) begin
        int i = beat * L + l;
        if (!cur_ev.known[i]) begin
          n_unknown++;
          if (both_banks_known) n_unknown_late++;
        end else if (item_bits[l] !== cur_ev.value[i]) begin
          fail($sformatf(
               "crossing %0d item %0d is %b, expected %b",
               cur_ev.xing,
               i,
               item_bits[l],
               cur_ev.value[i]
               ));
        end else if (cur_ev.value[i]) begin
          n_items_on++;
        end else begin
          n_items_off++;
        end
      end
      beat++;
    end else if (beat > 0 && beat < 8) begin
      fail($sformatf("item stream stopped at beat %0d", beat));
      beat = 8;
    end
    if (events.size() > 0 && beat == 8 && now - events[0].cycle0 > BUDGET)
      fail($sformatf("no items for crossing %0d", events[0].xing));
  endtask

  function automatic bit [31:0] field_mask(int w);
    if (w < W_TABLE) return 32'h1FF;
    if (w < W_TERMS) return 32'hFF;
    return 32'hFFFF_FFFF;
  endfunction

  // HOST DRIVER
  task automatic host_step(bit hold);
    bit err;
    bit [31:0] data;
    bit known;
    if (busy) begin
      if (host_ack) begin
        host_model(cur_op, err, data, known);
        if (host_err !== err)
          fail($sformatf("addr %05h: err %b, expected %b", cur_op.addr * 4, host_err, err));
        if (err) n_errs++;
        else if (cur_op.write) n_writes++;
        else n_reads++;
        if (!cur_op.write) begin
          if (known && host_rdata !== data)
            fail($sformatf("read %05h gave %08h, expected %08h", cur_op.addr * 4, host_rdata, data
                 ));
          if (!known && (host_rdata & ~field_mask(cur_op.addr)) !== 0)
            fail($sformatf(
                 "read %05h of an unwritten entry set bits outside its field", cur_op.addr * 4));
          if (known && !err) n_reads_checked++;
        end
        if (!phase_locked) n_prelock_ops++;
        busy = 0;
        host_valid <= 0;
        return;
      end
      if (cyc - op_start > ACK_LIMIT + 1) fail($sformatf("no ack for %05h", cur_op.addr * 4));
      return;
    end
    if (host_ack) fail("ack without a request");
    host_valid <= 0;
    if (hold) return;
    if (ops.size() == 0) begin
      if (stage == S_RANDOM || first_access) ops.push_back(op_random());
      else return;
    end
    if (first_access) n_first_access++;
    first_access = 0;
    cur_op = ops.pop_front();
    busy = 1;
    op_start = cyc;
    host_valid <= 1;
    host_write <= cur_op.write;
    host_addr  <= cur_op.addr;
    host_wdata <= cur_op.data;
  endtask

  // SEQUENCE
  always @(posedge clk) step();

  task automatic step();
    int ph;
    cyc++;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: stage %s after %0d cycles", stage.name(), cyc);

    if (rst_n) monitor();

    // reset: the DUT sees rst_n low from this cycle; a read in flight is abandoned with it
    if (stage != S_RESET && cyc == reset_at && busy && cur_op.write) begin
      reset_at = cyc + 1;
    end
    if (stage != S_RESET && cyc == reset_at) begin
      reset_at = -1;
      rst_n <= 0;
      reset_left = $urandom_range(1, 4);
      stage = S_RESET;
      host_valid <= 0;
      busy = 0;
      phase_locked <= 0;
      blk_first <= 0;
      blk_swap <= 0;
      n_resets++;
      do_reset_model();
      return;
    end
    if (stage == S_RESET) begin
      host_valid <= 0;
      phase <= $urandom_range(0, 15);
      if (reset_left > 0) begin
        reset_left--;
        return;
      end
      rst_n <= 1;
      busy = 0;
      first_access = 1;  // an access in the first cycle after reset
      if (n_resets == 0) begin
        stage = S_PRELOCK;
        queue_full_set();
        lock_delay = -1;
      end else begin
        stage = S_RANDOM;
        lock_delay = $urandom_range(0, 40);
        if (n_resets < RESETS)
          reset_at = cyc + $urandom_range(100, 10 * RANDOM_XINGS / (RESETS + 1));
      end
      host_step(0);
      return;
    end

    // TIMING GENERATOR
    if (!phase_locked) begin
      if (stage == S_PRELOCK && ops.size() == 0 && !busy) lock_delay = 0;
      if (lock_delay == 0) begin
        phase_locked <= 1;
        lock_late = $urandom_range(0, 2) == 0;
        phase <= lock_late ? 4'd1 : 4'd0;
        ph   = lock_late ? 1 : 0;
        xing = lock_late ? -1 : 0;
        if (stage == S_PRELOCK) begin
          stage = S_SWAP_ALL;
          stage_xing = 0;
        end
        if (!lock_late) start_event();
        blk_swap <= 0;
      end else begin
        if (lock_delay > 0) lock_delay--;
        phase <= $urandom_range(0, 15);
        ph = -1;
      end
    end else begin
      ph = (phase == 9) ? 0 : phase + 1;
      phase <= ph;
      if (ph == 0) begin
        xing++;
        start_event();
      end
      blk_swap <= in_swap_window(xing, ph) ? boundary_swap : 7'd0;
    end

    // TEST SEQUENCE, one decision per crossing
    if (phase_locked && ph == 0) begin
      if (boundary >= 0 && xing > boundary + 9) boundary = -1;
      case (stage)
        S_SWAP_ALL: begin
          // bring the set written before the lock into use, then fill the other bank
          if (boundary < 0 && xing >= 2 && stage_xing == 0) begin
            schedule_boundary(xing + 5, 7'b000_1110 | 7'($urandom()));
            stage_xing = xing + 5;
          end else if (boundary < 0 && stage_xing > 0) begin
            stage = S_FILL;
            queue_full_set();
          end
        end
        S_FILL: begin
          if (ops.size() == 0 && !busy) begin
            both_banks_known = 1;
            stage = S_RANDOM;
            random_left = RANDOM_XINGS;
            reset_at = cyc + $urandom_range(100, 10 * RANDOM_XINGS / (RESETS + 1));
          end
        end
        S_RANDOM: begin
          if (boundary < 0 && xing >= 6 && $urandom_range(0, 9) == 0)
            schedule_boundary(xing + 4, 7'($urandom()));
          if (random_left > 0) random_left--;
          if (random_left == 0 && reset_at < 0) stage = S_DRAIN;
        end
        S_DRAIN: begin
          if (!busy) ops.delete();
          random_left--;
          if (random_left < -3 && !busy) finish_test();
        end
        default: ;
      endcase
    end

    host_step(phase_locked && in_hold(xing));
  endtask

  task automatic finish_test();
    $display("events %0d (first of block %0d), items on %0d off %0d unknown %0d", n_events,
             n_first_events, n_items_on, n_items_off, n_unknown);
    $display("host writes %0d, reads %0d (checked %0d), errors %0d, before lock %0d", n_writes,
             n_reads, n_reads_checked, n_errs, n_prelock_ops);
    $display("swaps select %0d table %0d item %0d, resets %0d, first accesses %0d, latency %0d",
             n_swaps[G_SELECT], n_swaps[G_TABLE], n_swaps[G_ITEM], n_resets, n_first_access,
             latency);
    if (n_unknown_late != 0)
      fail($sformatf("%0d item bits unknown with both banks written", n_unknown_late));
    if (n_items_on < 100 || n_items_off < 100) fail("items did not both fire and stay low");
    if (n_swaps[G_SELECT] < 2 || n_swaps[G_TABLE] < 2 || n_swaps[G_ITEM] < 2) fail("too few swaps");
    if (n_resets < RESETS || n_first_access < RESETS + 1) fail("reset in traffic not reached");
    if (n_errs < 5 || n_reads_checked < 50) fail("too few host reads or errors");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  initial begin
    $display("matrix testbench: %0d items, %0d terms, first draw %08h", ITEMS, TERMS, $urandom());
  end

endmodule
