// Slave interface test against a model of the stand-alone specification.
module tb;

  localparam int ORBIT = 30;
  localparam int GRP_REGS = 0;
  localparam bit [17:0] R_CTRL = 18'h00300;  // 0x00C00
  localparam bit [17:0] R_UPSTREAM = 18'h00301;
  localparam bit [17:0] R_THRESH = 18'h00302;
  localparam bit [17:0] R_STATUS = 18'h00303;
  localparam bit [17:0] R_ERRORS = 18'h00304;
  localparam bit [17:0] R_DROPPED = 18'h00305;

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
  logic orbit_pulse = 0;
  logic orbit_pulse_sel;
  logic s_tw_in_valid = 0;
  logic [15:0] s_tw_in_data = 0;
  logic slave_dec_active;
  logic slave_dec_l1a;
  logic [7:0] slave_dec_ttype;
  logic slave_res_active;
  logic slave_res_bcr;
  logic slave_res_ecr;
  logic [0:0] res_veto = 0;
  logic [4:0] ro_free_records = 16;
  logic [6:0] ro_free_slots = 80;
  logic busy_out;
  logic host_valid = 0;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  logic host_ack;
  logic host_err;
  logic [31:0] host_rdata;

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

  gctp_slave_if #(
      .PARTS(1),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .orbit_pulse(orbit_pulse),
      .orbit_pulse_sel(orbit_pulse_sel),
      .s_tw_in_valid(s_tw_in_valid),
      .s_tw_in_data(s_tw_in_data),
      .slave_dec_active(slave_dec_active),
      .slave_dec_l1a(slave_dec_l1a),
      .slave_dec_ttype(slave_dec_ttype),
      .slave_res_active(slave_res_active),
      .slave_res_bcr(slave_res_bcr),
      .slave_res_ecr(slave_res_ecr),
      .res_veto(res_veto),
      .ro_free_records(ro_free_records),
      .ro_free_slots(ro_free_slots),
      .busy_out(busy_out),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata)
  );

  // UPSTREAM SOURCE SETTINGS
  int bcr_at = 0;  // upstream crossing number that carries BCR
  int stray_at = -1;  // upstream crossing number of an extra BCR
  int stray_left = 0;  // extra BCRs still to send
  int number_offset = 0;  // upstream numbering minus local numbering
  int miss_rate = 0;  // per mille
  int overrun_rate = 0;
  int bad_rate = 0;
  int l1a_rate = 300;
  bit sending = 0;

  // ARRIVALS BY LOCAL CROSSING INDEX
  bit a_valid[int];
  bit [15:0] a_data[int];
  bit a_overrun[int];

  // MODEL STATE
  bit s_slave;
  int s_bcr;
  int s_records;
  int s_slots;
  bit m_active;
  bit m_mode[int];  // mode of event xc
  bit m_lock;
  int m_pulses[int];  // BCR words whose pulse falls in crossing xc
  int bcr_phase0;  // B held in phase 0, which sets the distance of a word presented in phase 1
  bit [3:0] m_status;
  int m_missing;
  int m_malformed;
  int m_dropped;
  bit exp_dec_active, exp_dec_l1a, exp_dec_bcr, exp_dec_ecr;
  bit [7:0] exp_dec_ttype;
  bit exp_res_active, exp_res_bcr, exp_res_ecr;

  int errors = 0;
  int decisions = 0;
  int l1a_used = 0;
  int ecr_used = 0;
  int bcr_used = 0;
  int pulses = 0;
  int pulses_overlapped = 0;  // with another pulse still pending
  int pulses_merged = 0;
  int locks = 0;
  int busy_checks = 0;
  int busy_high = 0;
  int host_compared = 0;

  function automatic int eff_bcr();
    return (s_bcr >= ORBIT) ? 0 : s_bcr;
  endfunction

  function automatic int distance(int bcr);
    int d;
    d = ((ORBIT - 2 - bcr) % ORBIT + ORBIT) % ORBIT;
    return (d == 0) ? ORBIT : d;
  endfunction

  task automatic model_reset();
    s_slave = 0;
    s_bcr = 0;
    s_records = 16;
    s_slots = 80;
    m_active = 0;
    m_lock = 0;
    m_pulses.delete();
    m_status = 0;
    m_missing = 0;
    m_malformed = 0;
    m_dropped = 0;
    {exp_dec_active, exp_dec_l1a, exp_dec_bcr, exp_dec_ecr, exp_dec_ttype} = 0;
    {exp_res_active, exp_res_bcr, exp_res_ecr} = 0;
  endtask

  function automatic bit event_valid(int n);
    return n >= u_sched.lock_xc && u_sched.h_valid.exists(n) && u_sched.h_valid[n];
  endfunction

  // UPSTREAM WORDS: event n's word arrives during local crossing n+1
  always @(negedge clk) begin
    int n;
    int number;
    bit [15:0] word;
    s_tw_in_valid = 0;
    s_tw_in_data = $urandom();
    if (rst_n && phase_locked && sending) begin
      n = u_sched.xc - 1;
      if (phase == 3'd3 + (n % 5) && $urandom_range(0, 999) >= miss_rate) begin
        number = event_valid(n) ? (u_sched.h_bcid[n] + number_offset) % ORBIT : -1;
        word = 0;
        if ($urandom_range(0, 999) < l1a_rate) begin
          word[0] = 1;
          word[10:3] = $urandom_range(1, 255);
        end
        word[2:1] = $urandom();
        word[15:13] = $urandom();
        word[11] = (number == bcr_at);
        if (stray_left > 0 && number == stray_at) begin
          word[11] = 1;
          stray_left--;
        end
        word[12] = ($urandom_range(0, 9) == 0);
        if ($urandom_range(0, 999) < bad_rate) begin
          word[0] = 0;
          word[10:3] = $urandom_range(1, 255);
        end
        s_tw_in_valid = 1;
        s_tw_in_data = word;
        a_valid[u_sched.xc] = 1;
        a_data[u_sched.xc] = word;
      end
      if (phase == 4'd8 && a_valid.exists(u_sched.xc) && $urandom_range(0, 999) < overrun_rate) begin
        s_tw_in_valid = 1;
        s_tw_in_data = $urandom();
        a_overrun[u_sched.xc] = 1;
      end
    end
  end

  // MODEL AND CHECKS, EVALUATED AT THE CLOCK EDGE WITH THE VALUES OF THE ENDING CYCLE
  bit prev_busy_valid = 0;
  bit exp_busy;

  always @(posedge clk) begin
    int c;
    int n;
    bit valid_word, ok, missing, bad, bcr_word, match, lock_next, used, mode_n;
    bit [15:0] w;
    bit slave_now;
    bit pulse_due;
    int last_due;
    int due;
    if (!rst_n) begin
      prev_busy_valid = 0;
    end else begin
      c = u_sched.xc;
      slave_now = xing_valid ? m_active : s_slave;

      // busy_out follows its causes one cycle later
      if (prev_busy_valid) begin
        busy_checks++;
        if (busy_out) busy_high++;
        if (busy_out !== exp_busy) begin
          errors++;
          $error("crossing %0d phase %0d: busy_out %b, expected %b", c, phase, busy_out, exp_busy);
        end
      end
      exp_busy = !phase_locked || res_veto[0] || (ro_free_records < s_records) ||
          (ro_free_slots < s_slots) || (slave_now && !m_lock);
      prev_busy_valid = 1;

      if (phase_locked && phase == 4'd0) begin
        // orbit pulse of this crossing, one for every BCR word that asked for it
        pulse_due = m_pulses.exists(c);
        if (orbit_pulse_sel !== (slave_now ? pulse_due : orbit_pulse)) begin
          errors++;
          $error("crossing %0d: orbit pulse %b, slave %b, upstream pulse due %b", c,
                 orbit_pulse_sel, slave_now, pulse_due);
        end
        if (slave_now && pulse_due) begin
          pulses++;
          if (m_pulses[c] > 1) pulses_merged++;
          if (m_pulses.last(last_due) && last_due > c) pulses_overlapped++;
        end
        m_pulses.delete(c);
        bcr_phase0 = eff_bcr();
      end

      if (!xing_valid) m_active = s_slave;

      if (phase_locked && phase == 4'd1) begin
        // mode of event c
        mode_n = (!xing_valid || (blk_first && blk_swap[GRP_REGS])) ? s_slave : m_active;
        m_active = mode_n;
        m_mode[c] = mode_n;

        // word of event n = c - 2, which arrived in crossing c - 1
        n = c - 2;
        valid_word = a_valid.exists(c - 1);
        w = valid_word ? a_data[c-1] : 16'd0;
        bad = valid_word && !w[0] && w[10:3] != 0;
        ok = valid_word && !bad;
        missing = !valid_word;
        bcr_word = ok && w[11];
        match = event_valid(n) && u_sched.h_bcid[n] == eff_bcr();
        lock_next = missing ? 0 : (bcr_word ? match : m_lock);
        mode_n = m_mode.exists(n) ? m_mode[n] : 0;
        used = event_valid(n) && mode_n && lock_next && ok;
        if (m_lock && !lock_next) m_status[2] = 1;
        if (!m_lock && lock_next) locks++;
        if (event_valid(n) && mode_n && missing) begin
          m_status[0] = 1;
          if (m_missing < 65535) m_missing++;
        end
        if (event_valid(n) && mode_n && (bad || (a_overrun.exists(c - 1)))) begin
          m_status[1] = 1;
          if (m_malformed < 65535) m_malformed++;
        end
        if (mode_n && ok && w[0] && !(event_valid(n) && lock_next)) begin
          m_status[3] = 1;
          m_dropped++;
        end
        m_lock = lock_next;
        if (bcr_word) begin
          due = c + distance(bcr_phase0);
          m_pulses[due] = m_pulses.exists(due) ? m_pulses[due] + 1 : 1;
        end
        exp_dec_active = mode_n;
        exp_dec_l1a = used && w[0];
        exp_dec_ttype = (used && w[0]) ? w[10:3] : 0;
        exp_dec_bcr = used && w[11];
        exp_dec_ecr = used && w[12];
        if (exp_dec_l1a) l1a_used++;
        if (exp_dec_ecr) ecr_used++;
        if (exp_dec_bcr) bcr_used++;
      end

      if (phase_locked && phase == 4'd5) begin
        decisions++;
        if (slave_dec_active !== exp_dec_active || slave_dec_l1a !== exp_dec_l1a ||
            slave_dec_ttype !== exp_dec_ttype) begin
          errors++;
          $error("crossing %0d: decision active %b L1A %b type %h, expected %b %b %h", c,
                 slave_dec_active, slave_dec_l1a, slave_dec_ttype, exp_dec_active, exp_dec_l1a,
                 exp_dec_ttype);
        end
        if (slave_res_active !== exp_res_active || slave_res_bcr !== exp_res_bcr ||
            slave_res_ecr !== exp_res_ecr) begin
          errors++;
          $error("crossing %0d: fields active %b BCR %b ECR %b, expected %b %b %b", c,
                 slave_res_active, slave_res_bcr, slave_res_ecr, exp_res_active, exp_res_bcr,
                 exp_res_ecr);
        end
      end

      if (phase_locked && phase == 4'd9) begin
        {exp_res_active, exp_res_bcr, exp_res_ecr} = {exp_dec_active, exp_dec_bcr, exp_dec_ecr};
      end
    end
  end

  // STIMULUS OF THE OTHER INPUTS
  always @(negedge clk) begin
    orbit_pulse = phase_locked && phase == 0 && ($urandom_range(0, 9) == 0);
    if ($urandom_range(0, 19) == 0) res_veto = $urandom();
    if ($urandom_range(0, 29) == 0) ro_free_records = $urandom_range(0, 16);
    if ($urandom_range(0, 29) == 0) ro_free_slots = $urandom_range(0, 80);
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

  task automatic wait_host_slot();
    @(negedge clk);
    while (u_sched.host_hold()) @(negedge clk);
  endtask

  task automatic expect_read(bit [17:0] addr, bit [31:0] value, bit [31:0] mask);
    bit ok, err;
    bit [31:0] rdata;
    wait_host_slot();
    host_op(0, addr, 0, ok, err, rdata);
    if (!ok) return;
    host_compared++;
    if (err || ((rdata ^ value) & mask) != 0) begin
      errors++;
      $error("read %h: %h error %b, expected %h", addr, rdata, err, value);
    end
  endtask

  // A write lands at the edge that ends the ack cycle. A STATUS clear is applied to the model one
  // edge earlier, because an event of the ack cycle must still set its bit.
  task automatic reg_write(bit [17:0] addr, bit [31:0] value, bit expect_err);
    bit ok, err;
    bit [31:0] rdata;
    wait_host_slot();
    host_write = 1;
    host_addr = addr;
    host_wdata = value;
    host_valid = 1;
    @(posedge clk);
    #1;
    if (!expect_err && addr == R_STATUS) m_status = m_status & ~value[3:0];
    @(negedge clk);
    err = host_err;
    if (!host_ack) begin
      errors++;
      $error("write %h: no ack in the next cycle", addr);
    end
    @(posedge clk);
    #1;
    if (!expect_err) begin
      case (addr)
        R_CTRL: s_slave = value[0];
        R_UPSTREAM: s_bcr = value[11:0];
        R_THRESH: begin
          s_records = value[4:0];
          s_slots = value[14:8];
        end
        default: ;
      endcase
    end
    @(negedge clk);
    host_valid = 0;
    host_compared++;
    if (err !== expect_err) begin
      errors++;
      $error("write %h: error %b, expected %b", addr, err, expect_err);
    end
  endtask

  // Each read starts in phase 2 and is compared with the model as it stands then.
  task automatic check_status();
    bit ok, err;
    bit [31:0] rdata;
    bit [31:0] want;
    for (int r = 0; r < 3; r++) begin
      @(negedge clk);
      while (u_sched.host_hold() || (phase_locked && phase != 4'd2)) @(negedge clk);
      case (r)
        0: want = {28'd0, m_status};
        1: want = {m_malformed[15:0], m_missing[15:0]};
        default: want = m_dropped;
      endcase
      host_op(0, R_STATUS + 18'(r), 0, ok, err, rdata);
      if (!ok) continue;
      host_compared++;
      if (err || (r == 0 ? rdata[3:0] !== want[3:0] : rdata !== want)) begin
        errors++;
        $error("read %h: %h error %b, expected %h", R_STATUS + 18'(r), rdata, err, want);
      end
    end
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

  // The upstream sends BCR on crossing number `first` and `gap` crossings later on the new B.
  // SA_UPSTREAM is written after the first word is presented and before the second. The write
  // waits out the host hold window, so `gap` must leave room for it.
  task automatic merge_pulses(int first, int gap);
    reg_write(R_UPSTREAM, first, 0);
    bcr_at = first;
    run_orbits(2);
    @(negedge clk);
    while (!(xing_valid && xing_bcid == (first + 3) % ORBIT && phase == 4'd2)) @(negedge clk);
    stray_at = (first + gap) % ORBIT;
    stray_left = 1;
    reg_write(R_UPSTREAM, (first + gap) % ORBIT, 0);
    bcr_at = (first + gap) % ORBIT;
    run_orbits(2);
  endtask

  task automatic lock_up();
    repeat (5) @(negedge clk);
    u_sched.want_phase_lock = 1;
    repeat (53) @(negedge clk);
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

    // reset values, read-only registers and unmapped offsets
    expect_read(R_CTRL, 0, 32'hFFFF_FFFF);
    expect_read(R_THRESH, 32'h0000_5010, 32'hFFFF_FFFF);
    reg_write(R_ERRORS, 32'h1, 1);
    reg_write(R_DROPPED, 32'h1, 1);
    reg_write(18'h00306, 32'h1, 1);
    reg_write(18'h00307, 32'h1, 1);

    // slave mode before the crossing lock takes effect at once
    reg_write(R_UPSTREAM, 5, 0);
    reg_write(R_CTRL, 1, 0);
    reg_write(R_THRESH, 32'h0000_2008, 0);
    sending = 1;
    bcr_at = 5;
    lock_up();
    run_orbits(4);
    check_status();

    // matching numbering with missing, overrun and ignored words
    miss_rate = 20;
    overrun_rate = 20;
    bad_rate = 30;
    run_orbits(6);
    check_status();
    reg_write(R_STATUS, 32'hF, 0);
    check_status();
    miss_rate = 0;
    overrun_rate = 0;
    bad_rate = 0;
    run_orbits(2);

    // the upstream numbers differ from the local ones: lock lost, and an L1A on every word is
    // dropped until the count passes 255
    number_offset = 7;
    run_orbits(3);
    check_status();
    l1a_rate = 1000;
    run_orbits(10);
    check_status();
    if (m_dropped < 256) $error("coverage: %0d L1As dropped, short of 256", m_dropped);
    l1a_rate = 300;
    number_offset = 0;
    run_orbits(3);

    // an extra BCR while the pulse of the good one is pending, then one every orbit, after the good
    // one and before it
    stray_at = bcr_at + 12;
    stray_left = 1;
    run_orbits(3);
    stray_left = 5;
    run_orbits(6);
    stray_at = bcr_at - 3;
    stray_left = 5;
    run_orbits(6);
    stray_left = 0;
    run_orbits(2);

    // SA_UPSTREAM moves between two BCR words, so both pulses fall in one crossing
    merge_pulses(8, 6);
    merge_pulses(ORBIT - 2, 8);
    reg_write(R_UPSTREAM, 5, 0);
    bcr_at = 5;
    run_orbits(3);

    // BCR crossings near the end of the orbit
    reg_write(R_UPSTREAM, ORBIT - 2, 0);
    bcr_at = ORBIT - 2;
    run_orbits(3);
    reg_write(R_UPSTREAM, ORBIT - 1, 0);
    bcr_at = ORBIT - 1;
    run_orbits(3);
    reg_write(R_UPSTREAM, 4000, 0);
    bcr_at = 0;
    run_orbits(3);

    // back to local mode at a boundary, and slave again
    reg_write(R_CTRL, 0, 0);
    run_orbits(1);
    boundary();
    run_orbits(3);
    reg_write(R_CTRL, 1, 0);
    boundary();
    run_orbits(3);

    // the upstream stops sending, then sends only malformed words, until both counts pass 255
    sending = 0;
    run_orbits(2);
    check_status();
    run_orbits(8);
    check_status();
    sending = 1;
    bad_rate = 1000;
    run_orbits(10);
    check_status();
    bad_rate = 0;
    if (m_missing < 256 || m_malformed < 256)
      $error("coverage: %0d missing and %0d malformed, short of 256", m_missing, m_malformed);
    run_orbits(3);

    // reset in mid-traffic and an access in the first cycle after it
    repeat (137) @(negedge clk);
    rst_n = 0;
    model_reset();
    m_mode.delete();
    a_valid.delete();
    a_data.delete();
    a_overrun.delete();
    repeat (5) @(negedge clk);
    rst_n = 1;
    host_op(0, R_THRESH, 0, ok, err, rdata);
    host_compared++;
    if (!ok || err || rdata !== 32'h0000_5010) begin
      errors++;
      $error("SA_BUSY_THRESH after reset: %h error %b", rdata, err);
    end
    reg_write(R_CTRL, 1, 0);
    lock_up();
    run_orbits(4);
    check_status();

    if (l1a_used < 100 || ecr_used < 20 || bcr_used < 10 || pulses < 10 || locks < 4 ||
        pulses_overlapped < 10 || pulses_merged < 2 ||
        busy_high < 1000 || busy_high > busy_checks - 1000 || host_compared < 30)
      begin
      errors++;
      $error("coverage too low: L1A %0d ECR %0d BCR %0d pulses %0d (%0d overlapped, %0d merged)",
             l1a_used, ecr_used, bcr_used, pulses, pulses_overlapped, pulses_merged);
      $error("coverage too low: locks %0d busy %0d/%0d host %0d", locks, busy_high, busy_checks,
             host_compared);
    end
    $display("%0d decisions, %0d L1As, %0d ECRs, %0d BCRs, %0d pulses, %0d locks", decisions,
             l1a_used, ecr_used, bcr_used, pulses, locks);
    $display("%0d pulses with another pending, %0d pulses of two words", pulses_overlapped,
             pulses_merged);
    $display("busy_out high in %0d of %0d cycles, %0d host checks, %0d missing, %0d malformed",
             busy_high, busy_checks, host_compared, m_missing, m_malformed);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
