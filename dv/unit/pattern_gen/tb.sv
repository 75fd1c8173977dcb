// Pattern generator test against a model of the stand-alone specification.
module tb;

  localparam int ORBIT = 40;
  localparam int PORTS = 8;
  localparam int ENTRIES = 256;
  localparam int GRP_REGS = 0;
  localparam bit [17:0] TABLE_BASE = 18'h14000;  // 0x50000
  localparam bit [17:0] CTRL_WORD = 18'h00308;  // 0x00C20
  localparam bit [17:0] RANGE_WORD = 18'h00309;  // 0x00C24

  logic clk = 0;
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
  logic host_valid = 0;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  logic host_ack;
  logic host_err;
  logic [31:0] host_rdata;
  logic [32*PORTS-1:0] align_bits;
  logic [32*PORTS-1:0] pattern_bits;

  always #5 clk = !clk;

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

  gctp_pattern_gen #(
      .PORTS(PORTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next(xing_bcid_next),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .align_bits(align_bits),
      .pattern_bits(pattern_bits)
  );

  // MODEL STATE
  bit [31:0] m_table[2][ENTRIES][PORTS];
  bit m_known[2][ENTRIES][PORTS];
  bit m_bank;
  // shadow and active settings: enable, loop, ports, start, length
  bit s_enable, s_loop;
  bit [7:0] s_ports;
  bit [11:0] s_start;
  bit [8:0] s_length;
  bit a_enable, a_loop;
  bit [7:0] a_ports;
  bit [11:0] a_start;
  bit [8:0] a_length;
  bit m_running;
  int m_next;

  int errors = 0;
  int checked_ports = 0;
  int pattern_ports = 0;
  int idle_ports = 0;
  int starts = 0;
  int wraps = 0;
  int swaps = 0;
  int host_ops = 0;
  int host_compared = 0;
  int unknown_ports = 0;

  function automatic int last_entry(bit [8:0] length);
    if (length == 0) return 0;
    if (length > 256) return 255;
    return int'(length) - 1;
  endfunction

  task automatic model_reset();
    m_bank = 0;
    s_enable = 0;
    s_loop = 0;
    s_ports = 0;
    s_start = 0;
    s_length = 0;
    a_enable = 0;
    a_loop = 0;
    a_ports = 0;
    a_start = 0;
    a_length = 0;
    m_running = 0;
    m_next = 0;
  endtask

  // EXPECTED BITS OF EVENT xc, EVALUATED ONCE IN ITS CROSSING
  task automatic check_event(int xc);
    bit valid;
    int x;
    bit show;
    int entry;
    bit [31:0] want;
    bit known;
    valid = (xc - 1 >= u_sched.lock_xc) && u_sched.h_valid.exists(xc - 1) && u_sched.h_valid[xc-1];
    if (valid && u_sched.h_first[xc] && u_sched.h_swap[xc][GRP_REGS]) begin
      m_bank = !m_bank;
      {a_enable, a_loop, a_ports, a_start, a_length} = {s_enable, s_loop, s_ports, s_start, s_length};
      m_running = 0;
      swaps++;
    end
    show = 0;
    entry = 0;
    if (valid) begin
      x = u_sched.h_next[xc-1];
      if (a_enable && x == a_start) begin
        show = 1;
        entry = 0;
        starts++;
      end else if (a_enable && m_running) begin
        show  = 1;
        entry = m_next;
      end
      if (show) begin
        if (entry == last_entry(a_length)) begin
          m_running = a_loop;
          m_next = 0;
          if (a_loop) wraps++;
        end else begin
          m_running = 1;
          m_next = entry + 1;
        end
      end else begin
        m_running = 0;
      end
    end else begin
      m_running = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      known = 1;
      if (valid && a_enable && a_ports[p]) begin
        if (show) begin
          want  = m_table[m_bank][entry][p];
          known = m_known[m_bank][entry][p];
          pattern_ports++;
        end else begin
          want = 0;
          idle_ports++;
        end
      end else begin
        want = align_bits[32*p+:32];
      end
      if (!known) begin
        unknown_ports++;
      end else begin
        checked_ports++;
        if (pattern_bits[32*p+:32] !== want) begin
          errors++;
          $error("event %0d port %0d: bits %h, expected %h (show %b entry %0d bank %0d)", xc, p,
                 pattern_bits[32*p+:32], want, show, entry, m_bank);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && phase_locked && phase == 4'd5 && u_sched.xc > u_sched.lock_xc) begin
      check_event(u_sched.xc);
    end
  end

  // ALIGNER BITS CHANGE AT PHASE 0
  always @(posedge clk) begin
    if (!phase_locked || phase == 4'd9) begin
      for (int p = 0; p < PORTS; p++) align_bits[32*p+:32] <= $urandom();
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
    host_ops++;
  endtask

  // Waits until an access may start, as the control port does outside the hold window.
  task automatic wait_host_slot();
    @(negedge clk);
    while (u_sched.host_hold() || (phase_locked && xing_valid && xing_bcid == ORBIT - 5))
      @(negedge clk);
  endtask

  task automatic table_write(int entry, int port, bit [31:0] value);
    bit ok, err;
    bit [31:0] rdata;
    bit bank;
    wait_host_slot();
    bank = !m_bank;
    host_op(1, TABLE_BASE + 18'(8 * entry + port), value, ok, err, rdata);
    if (!ok) begin
      m_known[bank][entry][port] = 0;
      return;
    end
    if (err) begin
      errors++;
      $error("table write entry %0d port %0d answered an error", entry, port);
    end
    m_table[bank][entry][port] = value;
    m_known[bank][entry][port] = 1;
  endtask

  task automatic table_read(int entry, int port);
    bit ok, err;
    bit [31:0] rdata;
    bit bank;
    wait_host_slot();
    bank = !m_bank;
    host_op(0, TABLE_BASE + 18'(8 * entry + port), 0, ok, err, rdata);
    if (!ok || !m_known[bank][entry][port]) return;
    host_compared++;
    if (err || rdata !== m_table[bank][entry][port]) begin
      errors++;
      $error("table read entry %0d port %0d: %h error %b, expected %h", entry, port, rdata, err,
             m_table[bank][entry][port]);
    end
  endtask

  task automatic register_access(bit write, bit [17:0] addr, bit [31:0] value, bit expect_err,
                                 bit [31:0] expect_rdata);
    bit ok, err;
    bit [31:0] rdata;
    wait_host_slot();
    host_op(write, addr, value, ok, err, rdata);
    if (!ok) return;
    host_compared++;
    if (err !== expect_err || (!write && rdata !== expect_rdata)) begin
      errors++;
      $error("access %b at %h: data %h error %b, expected %h error %b", write, addr, rdata, err,
             expect_rdata, expect_err);
    end
  endtask

  task automatic set_pattern(bit enable, bit loop, bit [7:0] ports, bit [11:0] start,
                             bit [8:0] length);
    register_access(1, CTRL_WORD, {16'd0, ports, 6'd0, loop, enable}, 0, 0);
    {s_enable, s_loop, s_ports} = {enable, loop, ports};
    register_access(1, RANGE_WORD, {7'd0, length, 4'd0, start}, 0, 0);
    {s_start, s_length} = {start, length};
    register_access(0, CTRL_WORD, 0, 0, {16'd0, ports, 6'd0, loop, enable});
    register_access(0, RANGE_WORD, 0, 0, {7'd0, length, 4'd0, start});
  endtask

  task automatic boundary();
    int target;
    wait_host_slot();
    target = u_sched.boundary_count + 1;
    u_sched.want_swap = 7'b0000001;
    u_sched.want_boundary = 1;
    while (u_sched.boundary_count < target) @(negedge clk);
  endtask

  task automatic run_orbits(int orbits);
    repeat (orbits * ORBIT * 10) @(negedge clk);
  endtask

  task automatic fill_shadow(int entries);
    for (int k = 0; k < entries; k++)
    for (int p = 0; p < PORTS; p++) table_write(k, p, $urandom());
  endtask

  task automatic lock_up();
    repeat (5) @(negedge clk);
    u_sched.want_phase_lock = 1;
    repeat (37) @(negedge clk);
    u_sched.want_xing_lock = 1;
    while (!xing_valid) @(negedge clk);
  endtask

  // TEST SEQUENCE
  initial begin
    bit ok, err;
    bit [31:0] rdata;
    model_reset();
    rst_n = 0;
    repeat (10) @(negedge clk);
    rst_n = 1;

    // before the phase lock the host is served at once
    for (int p = 0; p < PORTS; p++) table_write(0, p, 32'hA0A0_0000 + p);
    table_read(0, 3);
    lock_up();

    // unmapped addresses
    register_access(0, TABLE_BASE + 18'h800, 0, 1, 0);
    register_access(1, 18'h0030A, 32'h1, 1, 0);
    register_access(0, 18'h0030B, 0, 1, 0);

    // one-shot pattern of 5 entries at crossing 7, ports 0, 3 and 7
    fill_shadow(40);
    for (int k = 0; k < 8; k++) table_read(k, k % PORTS);
    set_pattern(1, 0, 8'b1000_1001, 12'd7, 9'd5);
    boundary();
    run_orbits(3);

    // looping pattern of 12 entries from crossing 30, every port; cut at crossing 30
    fill_shadow(40);
    set_pattern(1, 1, 8'hFF, 12'd30, 9'd12);
    boundary();
    run_orbits(3);

    // length 0 acts as 1, a start beyond the orbit never starts
    set_pattern(1, 0, 8'h0F, 12'd0, 9'd0);
    boundary();
    run_orbits(2);
    set_pattern(1, 1, 8'hF0, 12'd4000, 9'd3);
    boundary();
    run_orbits(2);

    // long loop that wraps within the orbit, length above 256 acts as 256
    fill_shadow(40);
    set_pattern(1, 1, 8'h55, 12'd2, 9'd300);
    boundary();
    run_orbits(2);
    set_pattern(1, 1, 8'hAA, 12'd35, 9'd17);
    boundary();
    run_orbits(2);

    // re-lock while a loop runs
    u_sched.want_relock = 1;
    run_orbits(3);

    // disable
    set_pattern(0, 1, 8'hFF, 12'd5, 9'd10);
    boundary();
    run_orbits(2);

    // reset in mid-traffic, an access in the first cycle after it, and the contents kept
    set_pattern(1, 1, 8'h3C, 12'd10, 9'd8);
    boundary();
    repeat (ORBIT * 10 + 13) @(negedge clk);
    fork
      begin
        host_write = 1;
        host_addr = TABLE_BASE + 18'd9;
        host_wdata = 32'h1234_5678;
        host_valid = 1;
        repeat (3) @(negedge clk);
        rst_n = 0;
        host_valid = 0;
      end
    join
    m_known[!m_bank][1][1] = 0;
    model_reset();
    repeat (7) @(negedge clk);
    rst_n = 1;
    host_op(0, CTRL_WORD, 0, ok, err, rdata);
    host_compared++;
    if (!ok || err || rdata !== 0) begin
      errors++;
      $error("SA_PATTERN_CTRL after reset: %h error %b", rdata, err);
    end
    for (int k = 0; k < 4; k++) table_read(k, 2);  // bank 1 is the shadow bank after reset
    lock_up();
    set_pattern(1, 0, 8'hFF, 12'd3, 9'd6);
    boundary();  // bank 1 becomes active
    run_orbits(2);
    fill_shadow(6);
    set_pattern(1, 1, 8'h81, 12'd20, 9'd6);
    boundary();
    run_orbits(3);

    if (starts < 20 || wraps < 20 || swaps < 10 || pattern_ports < 1000 || idle_ports < 1000 ||
        host_compared < 40)
      begin
      errors++;
      $error("coverage too low: starts %0d wraps %0d swaps %0d pattern %0d idle %0d host %0d",
             starts, wraps, swaps, pattern_ports, idle_ports, host_compared);
    end
    $display("checked %0d ports (%0d pattern, %0d idle, %0d unknown), %0d starts, %0d wraps",
             checked_ports, pattern_ports, idle_ports, unknown_ports, starts, wraps);
    $display("%0d swaps, %0d host accesses, %0d compared", swaps, host_ops, host_compared);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", errors);
    $finish;
  end

  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
