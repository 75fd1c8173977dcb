// Bunch-group unit test at a short and at the full orbit, against a model of the specification.
module bg_env #(
    parameter int ITEMS = 64,
    parameter int ORBIT = 20,
    parameter int ORBITS = 40,
    parameter int RESET_ORBIT = -1,
    parameter int RELOCK_ORBIT = -1,
    parameter bit PHASE_STUCK = 0,
    parameter string NAME = "short"
) (
    input  logic clk,
    output bit   done
);

  localparam int LANES = ITEMS / 8;
  localparam int GRP_ITEM = 3;
  localparam int GRP_BUNCH_GROUP = 5;
  localparam bit [17:0] MAP_BASE = 18'h10000;
  localparam bit [17:0] MASK_BASE = 18'h0C800;

  logic rst_n;
  logic [3:0] phase;
  logic phase_locked;
  logic xing_valid;
  logic [11:0] xing_bcid;
  logic [11:0] xing_bcid_next;
  logic [11:0] xing_bcid_next2;
  logic blk_first;
  logic blk_decided;
  logic [6:0] blk_swap;

  logic host_valid;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  logic host_ack;
  logic host_err;
  logic [31:0] host_rdata;
  logic item_valid;
  logic [2:0] item_slot;
  logic [LANES-1:0] item_bits;
  logic item_blk_first;
  logic tbp_valid;
  logic [2:0] tbp_slot;
  logic [LANES-1:0] tbp_bits;
  logic tbp_blk_first;
  logic [15:0] bg_bits_next;

  sched_driver #(
      .ORBIT(ORBIT)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .xing_bcid_next(xing_bcid_next),
      .xing_bcid_next2(xing_bcid_next2),
      .blk_first(blk_first),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap)
  );

  gctp_bunch_group #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next2(xing_bcid_next2),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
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
      .item_blk_first(item_blk_first),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .bg_bits_next(bg_bits_next)
  );

  // MODEL: TABLE CONTENTS PER BANK, KEPT ACROSS RESET
  bit [15:0] m_map[2][ORBIT];
  bit m_map_known[2][ORBIT];
  bit [15:0] m_mask[2][ITEMS];
  bit m_mask_known[2][ITEMS];
  bit m_map_bank;
  bit m_item_bank;

  // per event: group word, its known flag, item bank
  bit [15:0] ev_word[int];
  bit ev_known[int];
  bit ev_item_bank[int];

  int errors = 0;
  int beats = 0;
  int lanes_checked = 0;
  int lanes_set = 0;
  int lanes_unknown = 0;
  int words_checked = 0;
  int renumbered_reads = 0;  // words read in a lock or re-lock crossing
  int host_writes = 0;
  int host_reads = 0;
  int reads_compared = 0;
  int host_errors = 0;
  int swaps_map = 0;
  int swaps_item = 0;
  int boundary_hits = 0;
  int early_starts = 0;
  int late_starts = 0;
  int gaps = 0;

  // Event n, in the last cycle of phase 0 of crossing n
  task automatic model_event(int n);
    int number;
    if (u_sched.h_valid[n] && u_sched.h_first[n]) begin
      if (u_sched.h_swap[n][GRP_BUNCH_GROUP]) begin
        m_map_bank = !m_map_bank;
        swaps_map++;
      end
      if (u_sched.h_swap[n][GRP_ITEM]) begin
        m_item_bank = !m_item_bank;
        swaps_item++;
      end
    end
    ev_item_bank[n] = m_item_bank;
    // a word read before the crossing lock gives no groups
    if (n - 2 >= u_sched.lock_xc && u_sched.h_valid[n-2]) begin
      number = u_sched.h_next2[n-2];
      ev_word[n] = m_map[m_map_bank][number];
      ev_known[n] = m_map_known[m_map_bank][number];
    end else begin
      ev_word[n]  = 0;
      ev_known[n] = 1;
    end
  endtask

  // GROUP WORD AHEAD
  int next_sample_xc = -1;
  bit [15:0] next_sample;

  always @(posedge clk) begin
    if (rst_n && phase_locked && phase == 4'd0 && u_sched.xc >= u_sched.lock_xc) begin
      model_event(u_sched.xc);
      if (next_sample_xc == u_sched.xc - 1 && ev_known[u_sched.xc]) begin
        words_checked++;
        if (u_sched.h_renumbered.exists(u_sched.xc - 2) && u_sched.h_renumbered[u_sched.xc-2])
          renumbered_reads++;
        if (next_sample !== ev_word[u_sched.xc]) begin
          errors++;
          $error("%s: crossing %0d held group bits %h for the next event, expected %h", NAME,
                 next_sample_xc, next_sample, ev_word[u_sched.xc]);
        end
      end
    end
    if (rst_n && phase_locked && phase == 4'd5) begin
      next_sample_xc = u_sched.xc;
      next_sample = bg_bits_next;
    end
    if (!rst_n) next_sample_xc = -1;
  end

  // ITEM STREAM AND EXPECTED TBP
  typedef struct {
    bit [2:0] slot;
    bit [LANES-1:0] bits;
    bit [LANES-1:0] care;
    bit first;
    int event_xc;
  } beat_t;
  beat_t expect_q[$];

  int stream_start = 6;  // cycle of slot 0 counted from phase 0 of the event's crossing
  int stream_event;
  int stream_slot = -1;
  int stream_gap_after;

  task automatic drive_beat();
    beat_t b;
    int i;
    bit [LANES-1:0] bits;
    bit bank;
    bits = 0;
    for (int l = 0; l < LANES; l++) bits[l] = ($urandom_range(0, 2) != 0);
    bank = ev_item_bank[stream_event];
    b.slot = 3'(stream_slot);
    b.bits = 0;
    b.care = 0;
    b.first = u_sched.h_valid[stream_event] && u_sched.h_first[stream_event];
    b.event_xc = stream_event;
    for (int l = 0; l < LANES; l++) begin
      i = stream_slot * LANES + l;
      if (!bits[l]) begin
        b.care[l] = 1;
      end else if (ev_known[stream_event] && (ev_word[stream_event] == 0 || m_mask_known[bank][i])) begin
        b.care[l] = 1;
        b.bits[l] = |(ev_word[stream_event] & m_mask[bank][i]);
      end
    end
    item_valid = 1;
    item_slot = 3'(stream_slot);
    item_bits = bits;
    item_blk_first = b.first;
    expect_q.push_back(b);
  endtask

  always @(negedge clk) begin
    beat_t b;
    // the TBP beat of the item beat one cycle earlier
    if (tbp_valid) begin
      if (expect_q.size() == 0) begin
        errors++;
        $error("%s: TBP beat without an item beat", NAME);
      end else begin
        b = expect_q.pop_front();
        beats++;
        if (tbp_slot !== b.slot || tbp_blk_first !== b.first || ((tbp_bits ^ b.bits) & b.care) != 0) begin
          errors++;
          $error("%s: event %0d slot %0d TBP %h first %b, expected slot %0d %h first %b (care %h)",
                 NAME, b.event_xc, tbp_slot, tbp_bits, tbp_blk_first, b.slot, b.bits, b.first,
                 b.care);
        end
        for (int l = 0; l < LANES; l++) begin
          if (b.care[l]) lanes_checked++;
          else lanes_unknown++;
          if (b.care[l] && b.bits[l]) lanes_set++;
        end
        if (u_sched.h_first[b.event_xc] && (b.bits & b.care) != 0) boundary_hits++;
      end
    end else if (expect_q.size() != 0 && rst_n) begin
      errors++;
      $error("%s: item beat without a TBP beat", NAME);
      expect_q.delete();
    end
    if (!rst_n) expect_q.delete();

    item_valid = 0;
    item_slot = $urandom();
    item_bits = $urandom();
    item_blk_first = $urandom();
    if (!rst_n || !phase_locked) begin
      stream_slot = -1;
    end else begin
      if (stream_slot < 0) begin
        if (stream_start <= 9 && phase == stream_start) begin
          stream_event = u_sched.xc;
          stream_slot  = 0;
          early_starts++;
        end else if (stream_start >= 10 && phase == stream_start - 10 &&
                     u_sched.xc - 1 >= u_sched.lock_xc) begin
          stream_event = u_sched.xc - 1;
          stream_slot  = 0;
          late_starts++;
        end
        stream_gap_after = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 6) : -1;
      end
      if (stream_slot >= 0) begin
        if (stream_gap_after == stream_slot - 1 && stream_gap_after >= 0) begin
          stream_gap_after = -1;
          gaps++;
        end else begin
          drive_beat();
          stream_slot = (stream_slot == 7) ? -1 : stream_slot + 1;
        end
      end
    end
  end

  // HOST
  task automatic host_op(bit write, bit [17:0] addr, bit [31:0] wdata, output bit ok,
                         output bit err, output bit [31:0] rdata);
    ok = 0;
    host_write = write;
    host_addr = addr;
    host_wdata = wdata;
    host_valid = 1;
    do @(negedge clk); while (!host_ack && rst_n);
    if (!rst_n) begin
      host_valid = 0;
      return;
    end
    ok = 1;
    err = host_err;
    rdata = host_rdata;
    @(negedge clk);
    host_valid = 0;
  endtask

  // One access: 0 map write, 1 map read, 2 mask write, 3 mask read, 4 out of range
  task automatic host_random(int kind);
    bit ok;
    bit err;
    bit [31:0] rdata;
    bit [31:0] wdata;
    int index;
    bit [17:0] addr;
    bit expect_err;
    bit shadow_map;
    bit shadow_item;
    wdata = $urandom();
    expect_err = 0;
    case (kind)
      0, 1: begin
        index = $urandom_range(0, ORBIT - 1);
        addr  = MAP_BASE + 18'(index);
      end
      2, 3: begin
        index = $urandom_range(0, ITEMS - 1);
        addr  = MASK_BASE + 18'(index);
      end
      default: begin
        expect_err = 1;
        if (ITEMS < 1024 && $urandom_range(0, 1)) begin
          index = $urandom_range(ITEMS, 1023);
          addr  = MASK_BASE + 18'(index);
        end else begin
          index = ($urandom_range(0, 1)) ? ORBIT : $urandom_range(ORBIT, 16383);
          addr  = MAP_BASE + 18'(index);
        end
      end
    endcase
    shadow_map  = !m_map_bank;
    shadow_item = !m_item_bank;
    host_op(kind == 0 || kind == 2 || (kind == 4 && $urandom_range(0, 1)), addr, wdata, ok, err,
            rdata);
    // a write cut off by reset may or may not have landed
    if (!ok) begin
      if (kind == 0) m_map_known[shadow_map][index] = 0;
      if (kind == 2) m_mask_known[shadow_item][index] = 0;
      return;
    end
    if (err !== expect_err || (err && rdata !== 0)) begin
      errors++;
      $error("%s: access at %h answered error %b data %h, expected error %b", NAME, addr, err,
             rdata, expect_err);
    end
    if (expect_err) begin
      host_errors++;
      return;
    end
    case (kind)
      0: begin
        m_map[shadow_map][index] = wdata[15:0];
        m_map_known[shadow_map][index] = 1;
        host_writes++;
      end
      2: begin
        m_mask[shadow_item][index] = wdata[15:0];
        m_mask_known[shadow_item][index] = 1;
        host_writes++;
      end
      1: begin
        host_reads++;
        if (m_map_known[shadow_map][index]) reads_compared++;
        if (m_map_known[shadow_map][index] && rdata !== {16'd0, m_map[shadow_map][index]}) begin
          errors++;
          $error("%s: map %0d of bank %0d read %h, expected %h", NAME, index, shadow_map, rdata,
                 m_map[shadow_map][index]);
        end
      end
      default: begin
        host_reads++;
        if (m_mask_known[shadow_item][index]) reads_compared++;
        if (m_mask_known[shadow_item][index] && rdata !== {16'd0, m_mask[shadow_item][index]}) begin
          errors++;
          $error("%s: mask %0d of bank %0d read %h, expected %h", NAME, index, shadow_item, rdata,
                 m_mask[shadow_item][index]);
        end
      end
    endcase
  endtask

  task automatic host_fill();
    bit ok;
    bit err;
    bit [31:0] rdata;
    bit [31:0] wdata;
    bit bank;
    bank = !m_map_bank;
    for (int n = 0; n < ORBIT; n++) begin
      wdata = $urandom();
      host_op(1, MAP_BASE + 18'(n), wdata, ok, err, rdata);
      m_map[bank][n] = wdata[15:0];
      m_map_known[bank][n] = ok && !err;
      if (ok && err) begin
        errors++;
        $error("%s: map write %0d refused", NAME, n);
      end
    end
    bank = !m_item_bank;
    for (int i = 0; i < ITEMS; i++) begin
      wdata = $urandom();
      host_op(1, MASK_BASE + 18'(i), wdata, ok, err, rdata);
      m_mask[bank][i] = wdata[15:0];
      m_mask_known[bank][i] = ok && !err;
      if (ok && err) begin
        errors++;
        $error("%s: mask write %0d refused", NAME, i);
      end
    end
    // read back a few, which also leaves map data on the RAM output
    for (int r = 0; r < 8; r++) host_random(1 + 2 * (r % 2));
  endtask

  bit host_run = 0;

  // Table traffic at full rate outside the hold window
  initial begin
    int r;
    host_valid = 0;
    host_write = 0;
    host_addr  = 0;
    host_wdata = 0;
    forever begin
      @(negedge clk);
      while (host_run && rst_n && !u_sched.host_hold()) begin
        r = $urandom_range(0, 99);
        host_random((r < 40) ? 0 : (r < 55) ? 1 : (r < 80) ? 2 : (r < 92) ? 3 : 4);
      end
    end
  end

  // STIMULUS
  task automatic wait_number(int number);
    do
      @(negedge clk);
    while (!(phase_locked && phase == 4'd1 && xing_valid && xing_bcid == number));
  endtask

  task automatic lock_up(bit at_once);
    // at once: phase and crossing lock in the first cycle after reset
    if (!at_once) repeat ($urandom_range(1, 40)) @(negedge clk);
    u_sched.want_phase_lock = 1;
    if (!at_once) repeat ($urandom_range(1, 5) * 10) @(negedge clk);
    u_sched.want_xing_lock = 1;
    wait_number(0);
  endtask

  initial begin
    int k;
    bit [6:0] swap;
    rst_n = 0;
    m_map_bank = 0;
    m_item_bank = 0;
    u_sched.verbose = (ORBIT > 1000);
    u_sched.unlocked_phase_stuck = PHASE_STUCK;
    repeat (7) @(negedge clk);
    rst_n = 1;
    // the first access goes in the first cycle after reset, before the phase lock
    host_fill();
    lock_up(0);
    host_run = 1;
    for (k = 0; k < ORBITS; k++) begin
      wait_number(6);
      stream_start = 6 + (k * 3) % 10;
      if (k != RELOCK_ORBIT && (k < 2 || k % 5 != 4)) begin
        swap = 7'($urandom_range(0, 127));
        if (k < 2) swap = swap | 7'b0101000;
        u_sched.want_swap = swap;
        u_sched.want_boundary = 1;
      end
      if (k == RELOCK_ORBIT) begin
        wait_number(ORBIT / 2);
        u_sched.want_relock = 1;
      end
      if (k == RESET_ORBIT) begin
        wait_number(ORBIT / 2 + 1);
        repeat ($urandom_range(0, 9)) @(negedge clk);
        rst_n = 0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        m_map_bank = 0;
        m_item_bank = 0;
        rst_n = 1;
        lock_up(1);
      end
    end
    wait_number(0);
    wait_number(ORBIT / 2);
    host_run = 0;
    $display("%s: %0d TBP beats, %0d lanes checked (%0d set, %0d unknown), %0d group words", NAME,
             beats, lanes_checked, lanes_set, lanes_unknown, words_checked);
    $display("%s: %0d boundaries (%0d map swaps, %0d item swaps), %0d boundary events with TBP",
             NAME, u_sched.boundary_count, swaps_map, swaps_item, boundary_hits);
    $display("%s: host %0d writes, %0d reads (%0d compared), %0d errors", NAME, host_writes,
             host_reads, reads_compared, host_errors);
    $display("%s: streams %0d early, %0d late, %0d gaps", NAME, early_starts, late_starts, gaps);
    $display("%s: %0d group words read in a lock or re-lock crossing", NAME, renumbered_reads);
    if (lanes_set == 0 || words_checked == 0 || renumbered_reads == 0 || swaps_map == 0 ||
        swaps_item == 0 ||
        boundary_hits == 0 || host_writes == 0 || reads_compared == 0 || host_errors == 0 ||
        early_starts == 0 || late_starts == 0 || gaps == 0) begin
      errors++;
      $error("%s: a case was not exercised", NAME);
    end
    done = 1;
  end

endmodule

module tb;
  logic clk = 0;
  bit   done_short;
  bit   done_full;
  bit   done_formal;

  always #5 clk = !clk;

  bg_env #(
      .ITEMS(64),
      .ORBIT(20),
      .ORBITS(400),
      .RESET_ORBIT(150),
      .RELOCK_ORBIT(250),
      .PHASE_STUCK(1),
      .NAME("short")
  ) u_short (
      .clk (clk),
      .done(done_short)
  );

  bg_env #(
      .ITEMS(1024),
      .ORBIT(3564),
      .ORBITS(6),
      .RESET_ORBIT(4),
      .RELOCK_ORBIT(2),
      .NAME("full")
  ) u_full (
      .clk (clk),
      .done(done_full)
  );

  // formal build: 16 items, 12-crossing orbit
  bg_env #(
      .ITEMS(16),
      .ORBIT(12),
      .ORBITS(300),
      .RESET_ORBIT(100),
      .RELOCK_ORBIT(200),
      .NAME("formal")
  ) u_formal (
      .clk (clk),
      .done(done_formal)
  );

  initial begin
    fork
      wait (done_short && done_full && done_formal);
      begin
        repeat (600000) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_any
    if (u_short.errors == 0 && u_full.errors == 0 && u_formal.errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", u_short.errors + u_full.errors + u_formal.errors);
    $finish;
  end

endmodule
