// Aligner unit test at a short and at the full orbit, against a model of the specification.
module aln_env #(
    parameter int IN_PORTS = 5,
    parameter int ORBIT = 20,
    parameter int ORBITS = 40,
    parameter int RESET_ORBIT = -1,
    parameter int RELOCK_ORBIT = -1,
    parameter bit STRESS = 0,
    parameter string NAME = "short"
) (
    input  logic clk,
    output bit   done
);

  // Port roles: normal traffic, or with STRESS the last three ports saturate their counters
  localparam int ROLE_NORMAL = 0;
  localparam int ROLE_SILENT = 1;
  localparam int ROLE_FLOOD = 2;
  localparam int ROLE_BAD_PARITY = 3;

  // Offsets up to 2 ORBIT - 1 are defined, which is every 12-bit value at the full orbit.
  localparam int OFFSET_MAX = (2 * ORBIT - 1 < 4095) ? 2 * ORBIT - 1 : 4095;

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

  logic [IN_PORTS-1:0] s_in_valid;
  logic [32*IN_PORTS-1:0] s_in_data;
  logic [12*IN_PORTS-1:0] s_in_tag;
  logic [IN_PORTS-1:0] s_in_parity;
  logic [6*IN_PORTS-1:0] cfg_delay;
  logic [12*IN_PORTS-1:0] cfg_tag_offset;
  logic [IN_PORTS-1:0] cfg_error_mask;
  logic [32*IN_PORTS-1:0] cfg_bit_mask;
  logic [383:0] align_bits;
  logic [16*IN_PORTS-1:0] st_tag_errors;
  logic [16*IN_PORTS-1:0] st_parity_errors;
  logic [16*IN_PORTS-1:0] st_missing_words;
  logic [16*IN_PORTS-1:0] st_overruns;
  logic [IN_PORTS-1:0] ev_port_error;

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

  gctp_aligner #(
      .IN_PORTS(IN_PORTS),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next(xing_bcid_next),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .s_in_valid(s_in_valid),
      .s_in_data(s_in_data),
      .s_in_tag(s_in_tag),
      .s_in_parity(s_in_parity),
      .cfg_delay(cfg_delay),
      .cfg_tag_offset(cfg_tag_offset),
      .cfg_error_mask(cfg_error_mask),
      .cfg_bit_mask(cfg_bit_mask),
      .align_bits(align_bits),
      .st_tag_errors(st_tag_errors),
      .st_parity_errors(st_parity_errors),
      .st_missing_words(st_missing_words),
      .st_overruns(st_overruns),
      .ev_port_error(ev_port_error)
  );

  function automatic int role(int p);
    if (!STRESS || p < IN_PORTS - 3) return ROLE_NORMAL;
    return ROLE_SILENT + (p - (IN_PORTS - 3));
  endfunction

  // CAPTURED WORDS, keyed by crossing index and port
  typedef struct {
    bit [31:0] data;
    bit [11:0] tag;
    bit parity;
    int phase;
    bit dropped_in_9;  // a second word in phase 9
  } word_t;
  word_t cap[int];

  function automatic int key(int c, int p);
    return c * IN_PORTS + p;
  endfunction

  // MODEL STATE
  int m_delay[IN_PORTS];
  int m_offset[IN_PORTS];
  bit m_emask[IN_PORTS];
  bit [31:0] m_bmask[IN_PORTS];
  int m_tag[IN_PORTS];
  int m_parity[IN_PORTS];
  int m_missing[IN_PORTS];
  int m_overrun[IN_PORTS];
  bit [IN_PORTS-1:0] exp_ev;
  bit [IN_PORTS-1:0] overrun_now;

  // Event of the current crossing, from phase 0
  int ev_number;
  bit [31:0] ev_bits[IN_PORTS];
  bit [383:0] ev_inputs;
  bit ev_missing[IN_PORTS];
  bit ev_tag_bad[IN_PORTS];
  bit ev_parity_bad[IN_PORTS];

  // Cycles before this one, for the reset and lock edges
  bit last_rst_n = 0;
  bit last_locked = 0;
  bit [IN_PORTS-1:0] last_valid = 0;
  int strobe_xc = -1;
  bit [IN_PORTS-1:0] strobe_words = 0;
  bit [IN_PORTS-1:0] after_strobe_words = 0;

  // COVERAGE
  int errors = 0;
  int events = 0;
  int cov_missing = 0;
  int cov_tag = 0;
  int cov_parity = 0;
  int cov_masked = 0;
  int cov_overrun = 0;
  int cov_delay0_phase9 = 0;
  int cov_delay0_phase0 = 0;
  int cov_delay1 = 0;
  int cov_delay63 = 0;
  int cov_first_event = 0;
  int cov_lock_at_once = 0;
  int cov_bit_mask = 0;
  int cov_delay_change = 0;
  int cov_large_offset = 0;
  int cov_overrun_8_9[2] = '{0, 0};  // at delay 0, at a delay of 1 or more
  int cov_9_then_0[2] = '{0, 0};  // at delay 0, at a delay of 1 or more
  int cov_boundary_from_0 = 0;
  int cov_boundary_to_0 = 0;
  int cov_strobe_word = 0;
  int cov_after_strobe_word = 0;
  int cov_reset_last_word = 0;
  int cov_reset_first_word = 0;
  int cov_reset_phase0 = 0;
  int cov_reset_phase9 = 0;

  function automatic int sat(int count);
    return (count < 65535) ? count + 1 : 65535;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < IN_PORTS; p++) begin
      m_delay[p] = 0;
      m_offset[p] = 0;
      m_emask[p] = 0;
      m_bmask[p] = '1;
      m_tag[p] = 0;
      m_parity[p] = 0;
      m_missing[p] = 0;
      m_overrun[p] = 0;
    end
    exp_ev = 0;
    overrun_now = 0;
  endtask

  function automatic bit first_word_in(int c, int p, int in_phase);
    return c >= u_sched.lock_xc && cap.exists(key(c, p)) && cap[key(c, p)].phase == in_phase;
  endfunction

  // Event n, in the last cycle of its phase 0, where the closing presents it
  task automatic model_event(int n);
    int src;
    int expected_tag;
    bit captured;
    bit delayed;
    word_t w;
    if (u_sched.h_first[n] && u_sched.h_swap[n][0]) begin
      for (int p = 0; p < IN_PORTS; p++) begin
        if (m_delay[p] != cfg_delay[6*p+:6]) begin
          cov_delay_change++;
          // phase-9 words closed in the cycle that loads the new delay and in the next closing
          if (first_word_in(n - 2, p, 9) && first_word_in(n - 1, p, 9)) begin
            if (m_delay[p] == 0) cov_boundary_from_0++;
            if (cfg_delay[6*p+:6] == 0) cov_boundary_to_0++;
          end
        end
        m_delay[p]  = cfg_delay[6*p+:6];
        m_offset[p] = cfg_tag_offset[12*p+:12];
        // an offset of ORBIT or more has ORBIT subtracted once
        if (m_offset[p] >= ORBIT) m_offset[p] -= ORBIT;
        m_emask[p] = cfg_error_mask[p];
        m_bmask[p] = cfg_bit_mask[32*p+:32];
      end
    end
    if (n > u_sched.lock_xc && u_sched.h_valid[n-1]) begin
      ev_number = u_sched.h_next[n-1];
    end else begin
      ev_number = u_sched.h_bcid[n];
      cov_first_event++;
      if (n == u_sched.lock_xc + 1) cov_lock_at_once++;
    end
    events++;
    ev_inputs = 0;
    for (int p = 0; p < IN_PORTS; p++) begin
      src = n - 1 - m_delay[p];
      delayed = (m_delay[p] != 0);
      captured = (src >= u_sched.lock_xc) && cap.exists(key(src, p));
      if (captured) w = cap[key(src, p)];
      expected_tag = (ev_number + m_offset[p]) % ORBIT;
      ev_missing[p] = !captured;
      ev_tag_bad[p] = captured && (w.tag != expected_tag);
      ev_parity_bad[p] = captured && (^{w.data, w.tag, w.parity});
      ev_bits[p] = (captured && !(m_emask[p] && (ev_tag_bad[p] || ev_parity_bad[p]))) ?
          (w.data & m_bmask[p]) : 0;
      ev_inputs[32*p+:32] = ev_bits[p];
      if (captured && m_emask[p] && (ev_tag_bad[p] || ev_parity_bad[p]) && w.data != 0) begin
        cov_masked++;
      end
      if (captured && m_delay[p] == 0 && w.phase == 9) cov_delay0_phase9++;
      if (captured && m_delay[p] == 0 && w.phase == 0) cov_delay0_phase0++;
      if (captured && m_delay[p] == 1) cov_delay1++;
      if (captured && m_delay[p] == 63) cov_delay63++;
      if (captured && m_bmask[p] != '1 && (w.data & ~m_bmask[p]) != 0) cov_bit_mask++;
      if (captured && w.phase == 8 && w.dropped_in_9 && u_sched.h_valid[src]) begin
        cov_overrun_8_9[delayed]++;
      end
      if (captured && w.phase == 0 && first_word_in(src - 1, p, 9) && u_sched.h_valid[src-1]) begin
        cov_9_then_0[delayed]++;
      end
      if (src == strobe_xc && strobe_words[p]) cov_strobe_word++;
      if (src == strobe_xc && after_strobe_words[p]) cov_after_strobe_word++;
    end
    check_bits(n);
  endtask

  // The bits come from the closing logic in phase 0 and from a register after it.
  task automatic check_bits(int n);
    if (align_bits === ev_inputs) return;
    for (int p = 0; p < IN_PORTS; p++) begin
      if (align_bits[32*p+:32] !== ev_bits[p]) begin
        errors++;
        $error("%s: event %0d (number %0d) phase %0d port %0d bits %h, expected %h (delay %0d, %s)",
               NAME, n, ev_number, phase, p, align_bits[32*p+:32], ev_bits[p], m_delay[p],
               ev_missing[p] ? "missing" : "captured");
      end
    end
    if ((align_bits >> (32 * IN_PORTS)) !== '0) begin
      errors++;
      $error("%s: inputs beyond the ports are not zero", NAME);
    end
  endtask

  // Errors of event n, counted in phase 1
  task automatic count_event(int n);
    check_bits(n);
    for (int p = 0; p < IN_PORTS; p++) begin
      if (ev_missing[p]) begin
        m_missing[p] = sat(m_missing[p]);
        cov_missing++;
      end
      if (ev_tag_bad[p]) begin
        m_tag[p] = sat(m_tag[p]);
        cov_tag++;
      end
      if (ev_parity_bad[p]) begin
        m_parity[p] = sat(m_parity[p]);
        cov_parity++;
      end
      if (ev_missing[p] || ev_tag_bad[p] || ev_parity_bad[p]) exp_ev[p] = 1;
    end
  endtask

  task automatic check_counters();
    for (int p = 0; p < IN_PORTS; p++) begin
      if (st_tag_errors[16*p+:16] !== 16'(m_tag[p]) ||
          st_parity_errors[16*p+:16] !== 16'(m_parity[p]) ||
          st_missing_words[16*p+:16] !== 16'(m_missing[p]) ||
          st_overruns[16*p+:16] !== 16'(m_overrun[p])) begin
        errors++;
        $error(
            "%s: crossing %0d port %0d counters tag %0d parity %0d missing %0d overrun %0d, expected %0d %0d %0d %0d",
            NAME, u_sched.xc, p, st_tag_errors[16*p+:16], st_parity_errors[16*p+:16],
            st_missing_words[16*p+:16], st_overruns[16*p+:16], m_tag[p], m_parity[p], m_missing[p],
            m_overrun[p]);
      end
    end
  endtask

  // RESET AND LOCK EDGES
  task automatic sample_edges();
    if (!rst_n && last_rst_n && phase_locked && (s_in_valid != 0 || last_valid != 0)) begin
      if (phase == 4'd0) cov_reset_phase0++;
      if (phase == 4'd9) cov_reset_phase9++;
    end
    if (rst_n && !last_rst_n) begin
      if (last_valid != 0) cov_reset_last_word++;
      if (s_in_valid != 0) cov_reset_first_word++;
    end
    // The first locked cycle is phase 1 of the lock crossing, one cycle after the first strobe.
    if (rst_n && phase_locked && !last_locked) begin
      strobe_xc = u_sched.xc;
      strobe_words = last_valid;
      after_strobe_words = s_in_valid;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_ev = 0;
    end else begin
      if (ev_port_error !== exp_ev) begin
        errors++;
        $error("%s: crossing %0d phase %0d error pulses %b, expected %b", NAME, u_sched.xc, phase,
               ev_port_error, exp_ev);
      end
      exp_ev = 0;
      if (phase_locked && phase == 4'd0 && u_sched.h_valid[u_sched.xc]) model_event(u_sched.xc);
      if (phase_locked && phase == 4'd1 && u_sched.h_valid[u_sched.xc]) count_event(u_sched.xc);
      if (phase_locked && phase == 4'd5) check_counters();
      for (int p = 0; p < IN_PORTS; p++) begin
        if (overrun_now[p]) begin
          m_overrun[p] = sat(m_overrun[p]);
          exp_ev[p] = 1;
          cov_overrun++;
        end
      end
    end

    if (!(rst_n && phase_locked && last_rst_n && last_locked)) sample_edges();
    last_rst_n  = rst_n;
    last_locked = phase_locked;
    last_valid  = s_in_valid;
  end

  // STIMULUS
  bit [9:0] plan[IN_PORTS];

  task automatic plan_crossing();
    int r;
    for (int p = 0; p < IN_PORTS; p++) begin
      plan[p] = 0;
      r = $urandom_range(0, 99);
      case (role(
          p
      ))
        ROLE_SILENT: if (r == 0) plan[p][$urandom_range(0, 9)] = 1;
        ROLE_FLOOD: plan[p] = '1;
        ROLE_BAD_PARITY: plan[p][$urandom_range(0, 9)] = 1;
        default: begin
          if (r < 6) begin
          end else if (r < 26) plan[p][9] = 1;
          else if (r < 36) plan[p][0] = 1;
          else if (r < 88) plan[p][$urandom_range(0, 9)] = 1;
          else if (r < 92) plan[p][9:8] = 2'b11;
          else begin
            plan[p][$urandom_range(0, 9)] = 1;
            plan[p][$urandom_range(0, 9)] = 1;
            plan[p][$urandom_range(0, 9)] = 1;
          end
          // phase-9 words into the closings around a block boundary
          if (blk_decided && xing_valid && xing_bcid >= ORBIT - 2 && r < 90) begin
            plan[p] = 0;
            plan[p][9] = 1;
          end
        end
      endcase
    end
  endtask

  task automatic drive_word(int p, bit locked);
    bit [31:0] data;
    bit [11:0] tag;
    bit parity;
    int r;
    data = $urandom();
    r = $urandom_range(0, 99);
    if (locked && xing_valid) tag = 12'((xing_bcid + 1 + m_delay[p] + m_offset[p]) % ORBIT);
    else if (r < 50) tag = 12'(m_offset[p] % ORBIT);
    else tag = $urandom_range(0, 4095);
    if (role(p) == ROLE_NORMAL && r < 5) tag = tag ^ 12'h001;
    if (role(p) == ROLE_FLOOD) tag = tag | 12'h800;
    parity = ^{data, tag};
    if (role(p) == ROLE_BAD_PARITY || (role(p) == ROLE_NORMAL && r >= 95)) parity = !parity;
    s_in_valid[p] = 1;
    s_in_data[32*p+:32] = data;
    s_in_tag[12*p+:12] = tag;
    s_in_parity[p] = parity;
    if (locked) begin
      if (!cap.exists(key(u_sched.xc, p))) begin
        cap[key(u_sched.xc, p)] = '{data: data, tag: tag, parity: parity, phase: phase,
                                    dropped_in_9: 0};
      end else begin
        if (phase == 4'd9) cap[key(u_sched.xc, p)].dropped_in_9 = 1;
        if (xing_valid) overrun_now[p] = 1;
      end
    end
  endtask

  always @(negedge clk) begin
    overrun_now = 0;
    s_in_valid  = 0;
    s_in_data   = $urandom();
    s_in_tag    = $urandom();
    s_in_parity = $urandom();
    if (phase_locked && rst_n) begin
      if (phase == 4'd0) plan_crossing();
      // every port sends right after the first strobe
      if (phase == 4'd1 && u_sched.xc == u_sched.lock_xc) begin
        plan_crossing();
        for (int p = 0; p < IN_PORTS; p++) plan[p][1] = 1;
      end
      for (int p = 0; p < IN_PORTS; p++) begin
        if (plan[p][phase]) drive_word(p, 1);
      end
    end else begin
      // Every port sends in every cycle before the lock and in reset, because the test decides at
      // this same edge which cycle ends a reset or holds the first strobe.
      for (int p = 0; p < IN_PORTS; p++) drive_word(p, 0);
    end
  end

  task automatic wait_number(int number);
    do
      @(negedge clk);
    while (!(phase_locked && phase == 4'd1 && xing_valid && xing_bcid == number));
  endtask

  task automatic shadow_reset();
    cfg_delay = '0;
    cfg_tag_offset = '0;
    cfg_error_mask = '0;
    cfg_bit_mask = '1;
  endtask

  task automatic lock_up(bit at_once);
    // at once: phase and crossing lock in the first cycle after reset
    if (!at_once) repeat ($urandom_range(1, 40)) @(negedge clk);
    u_sched.want_phase_lock = 1;
    if (!at_once) repeat ($urandom_range(1, 5) * 10) @(negedge clk);
    u_sched.want_xing_lock = 1;
    wait_number(0);
  endtask

  task automatic choose_config(int k);
    int d;
    int r;
    for (int p = 0; p < IN_PORTS; p++) begin
      r = $urandom_range(0, 99);
      case (k)
        0: d = 0;
        1: d = 63;
        2: d = (p % 2 == 0) ? 0 : 1;
        3: d = (p % 4 == 0) ? 0 : (p % 4 == 1) ? 63 : (p % 4 == 2) ? 1 : $urandom_range(2, 62);
        default: d = (r < 25) ? 0 : (r < 40) ? 63 : (r < 50) ? 1 : $urandom_range(2, 62);
      endcase
      cfg_delay[6*p+:6] = 6'(d);
      r = $urandom_range(0, 9);
      case (r)
        0: cfg_tag_offset[12*p+:12] = 12'd0;
        1: cfg_tag_offset[12*p+:12] = 12'(ORBIT - 1);
        2: cfg_tag_offset[12*p+:12] = 12'($urandom_range(ORBIT, OFFSET_MAX));
        3: cfg_tag_offset[12*p+:12] = 12'(OFFSET_MAX);
        default: cfg_tag_offset[12*p+:12] = 12'($urandom_range(0, ORBIT - 1));
      endcase
      if (cfg_tag_offset[12*p+:12] >= ORBIT) cov_large_offset++;
      cfg_error_mask[p] = $urandom_range(0, 1);
      cfg_bit_mask[32*p+:32] = ($urandom_range(0, 9) < 7) ? 32'hFFFFFFFF : $urandom();
    end
  endtask

  // A reset under traffic that starts in the given phase, then a lock at once
  task automatic reset_in_phase(int first_phase);
    wait_number(ORBIT / 2 + 1);
    for (int p = 0; p < IN_PORTS; p++) plan[p][9:8] = 2'b11;
    repeat ((first_phase + 9) % 10) @(negedge clk);
    rst_n = 0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    shadow_reset();
    model_reset();
    rst_n = 1;
    lock_up(1);
  endtask

  initial begin
    int k;
    bit [6:0] swap;
    rst_n = 0;
    u_sched.verbose = (ORBIT > 1000);
    shadow_reset();
    model_reset();
    repeat (7) @(negedge clk);
    rst_n = 1;
    lock_up(0);
    for (k = 0; k < ORBITS; k++) begin
      wait_number(6);
      if ((k % 3 != 2 || k < 4) && k != RELOCK_ORBIT) begin
        choose_config(k);
        swap = 7'($urandom_range(0, 127));
        swap[0] = (k % 7 != 5);
        u_sched.want_swap = swap;
        u_sched.want_boundary = 1;
      end
      if (k == RELOCK_ORBIT) begin
        wait_number(ORBIT / 2);
        u_sched.want_relock = 1;
      end
      if (k == RESET_ORBIT) begin
        // phase 0 is the closing cycle of the crossing before
        reset_in_phase($urandom_range(0, 9));
        reset_in_phase(9);
        reset_in_phase(0);
      end
    end
    wait_number(0);
    wait_number(ORBIT / 2);
    $display("%s: %0d events, %0d boundaries, %0d re-locks", NAME, events, u_sched.boundary_count,
             u_sched.relock_count);
    $display("%s: missing %0d, tag %0d, parity %0d, overrun %0d, masked %0d, bit-masked %0d", NAME,
             cov_missing, cov_tag, cov_parity, cov_overrun, cov_masked, cov_bit_mask);
    $display("%s: delay 0 phase 9 %0d, delay 0 phase 0 %0d, delay 1 %0d, delay 63 %0d", NAME,
             cov_delay0_phase9, cov_delay0_phase0, cov_delay1, cov_delay63);
    $display("%s: first events after a lock %0d (%0d with the phase lock), delay changes %0d",
             NAME, cov_first_event, cov_lock_at_once, cov_delay_change);
    $display("%s: tag offsets of ORBIT or more %0d", NAME, cov_large_offset);
    $display("%s: overruns in phases 8 and 9 %0d at delay 0, %0d delayed", NAME,
             cov_overrun_8_9[0], cov_overrun_8_9[1]);
    $display("%s: phase 9 then phase 0 of the next crossing %0d at delay 0, %0d delayed", NAME,
             cov_9_then_0[0], cov_9_then_0[1]);
    $display("%s: phase-9 words at a delay change from 0 %0d, to 0 %0d", NAME, cov_boundary_from_0,
             cov_boundary_to_0);
    $display("%s: words at the first strobe %0d, after it %0d", NAME, cov_strobe_word,
             cov_after_strobe_word);
    $display("%s: words in the last reset cycle %0d, after it %0d", NAME, cov_reset_last_word,
             cov_reset_first_word);
    $display("%s: resets under traffic in phase 0 %0d, in phase 9 %0d", NAME, cov_reset_phase0,
             cov_reset_phase9);
    if (cov_missing == 0 || cov_tag == 0 || cov_parity == 0 || cov_overrun == 0 || cov_masked == 0 ||
        cov_bit_mask == 0 || cov_delay0_phase9 == 0 || cov_delay0_phase0 == 0 || cov_delay1 == 0 ||
        cov_delay63 == 0 || cov_first_event == 0 || cov_delay_change == 0 || cov_large_offset == 0 ||
        (RESET_ORBIT >= 0 && cov_lock_at_once == 0) || cov_overrun_8_9[0] == 0 ||
        cov_overrun_8_9[1] == 0 || cov_9_then_0[0] == 0 || cov_9_then_0[1] == 0 ||
        cov_boundary_from_0 == 0 || cov_boundary_to_0 == 0 || cov_reset_last_word == 0 ||
        cov_reset_first_word == 0 || (RESET_ORBIT >= 0 && (cov_strobe_word == 0 ||
        cov_after_strobe_word == 0 || cov_reset_phase0 == 0 || cov_reset_phase9 == 0))) begin
      errors++;
      $error("%s: a case was not exercised", NAME);
    end
    if (STRESS) begin
      if (m_missing[IN_PORTS-3] != 65535 || m_tag[IN_PORTS-2] != 65535 ||
          m_overrun[IN_PORTS-2] != 65535 || m_parity[IN_PORTS-1] != 65535) begin
        errors++;
        $error("%s: counters did not saturate: missing %0d, tag %0d, overrun %0d, parity %0d",
               NAME, m_missing[IN_PORTS-3], m_tag[IN_PORTS-2], m_overrun[IN_PORTS-2],
               m_parity[IN_PORTS-1]);
      end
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

  aln_env #(
      .IN_PORTS(5),
      .ORBIT(20),
      .ORBITS(3500),
      .RESET_ORBIT(60),
      .RELOCK_ORBIT(1000),
      .STRESS(1),
      .NAME("short")
  ) u_short (
      .clk (clk),
      .done(done_short)
  );

  aln_env #(
      .IN_PORTS(12),
      .ORBIT(3564),
      .ORBITS(6),
      .RESET_ORBIT(3),
      .RELOCK_ORBIT(4),
      .STRESS(0),
      .NAME("full")
  ) u_full (
      .clk (clk),
      .done(done_full)
  );

  // formal build: one port, 12-crossing orbit
  aln_env #(
      .IN_PORTS(1),
      .ORBIT(12),
      .ORBITS(2000),
      .RESET_ORBIT(50),
      .RELOCK_ORBIT(700),
      .STRESS(0),
      .NAME("formal")
  ) u_formal (
      .clk (clk),
      .done(done_formal)
  );

  initial begin
    fork
      wait (done_short && done_full && done_formal);
      begin
        repeat (1200000) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_any
    if (u_short.errors == 0 && u_full.errors == 0 && u_formal.errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", u_short.errors + u_full.errors + u_formal.errors);
    $finish;
  end

endmodule
