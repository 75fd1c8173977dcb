// Hot-item unit test against a model of the specification's rule.

// One build of the unit with its own schedule, stimulus, model and checks.
module hot_env #(
    parameter int ITEMS = 64,
    parameter int ORBIT = 40,
    parameter longint unsigned SEED = 1,
    parameter bit SATURATION = 0,  // long windows that reach 65,535 instead of the mixed run
    parameter int RANDOM_ORBITS = 60,
    // Cycle of the slot-0 item beat of event n counted from phase 0 of local crossing n, 6 to 15.
    // Slot s follows s cycles later.
    parameter int ITEM_BEAT0 = 15,
    parameter string NAME = "small"
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  localparam int LANES = ITEMS / 8;
  localparam int WORDS = (ITEMS + 31) / 32;
  localparam int COUNT_MAX = 65535;
  localparam int GRP_REGS = 0;
  localparam int GRP_PRESCALE = 4;
  localparam int GRP_HISTOGRAM = 6;
  localparam bit [6:0] MENU_GROUPS = 7'b0111110;
  localparam bit [17:0] WORD_FLAG = 18'h00360;
  localparam bit [17:0] WORD_MASK = 18'h00380;
  localparam bit [17:0] WORD_THRESH = 18'h0DC00;
  // Cycles from the first cycle of host_valid to host_ack, HOT_FLAG and HOT_MASK accesses
  localparam int READ_ANSWER_MAX = 3;
  localparam int WRITE_ANSWER_MAX = 4;

  // DUT
  logic rst_n;
  logic [3:0] phase;
  logic phase_locked;
  logic xing_valid;
  logic [11:0] xing_bcid;
  logic [31:0] orbit_number;
  logic blk_first;
  logic blk_decided;
  logic [6:0] blk_swap;
  logic dec_orbit_busy;
  logic item_valid;
  logic [2:0] item_slot;
  logic [LANES-1:0] item_bits;
  logic item_blk_first;
  logic [15:0] item_bg_bits;
  logic cfg_hot_enable;
  logic [3:0] cfg_hot_group;
  logic [3:0] cfg_hot_window;
  logic host_valid;
  logic host_write;
  logic [17:0] host_addr;
  logic [31:0] host_wdata;
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  wire [ITEMS-1:0] hot_mask_next;
  wire [ITEMS-1:0] hot_mask_closed;
  wire st_lb_closed_raised;
  wire ev_hot_item;

  gctp_hot_items #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .orbit_number(orbit_number),
      .blk_first(blk_first),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .dec_orbit_busy(dec_orbit_busy),
      .cfg_hot_enable(cfg_hot_enable),
      .cfg_hot_group(cfg_hot_group),
      .cfg_hot_window(cfg_hot_window),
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
      .item_bg_bits(item_bg_bits),
      .hot_mask_next(hot_mask_next),
      .hot_mask_closed(hot_mask_closed),
      .st_lb_closed_raised(st_lb_closed_raised),
      .ev_hot_item(ev_hot_item)
  );

  // RANDOM SOURCE (splitmix64, independent of the simulator)
  longint unsigned rng_state = SEED;

  function automatic longint unsigned rnd64();
    longint unsigned z;
    rng_state = rng_state + 64'h9E3779B97F4A7C15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    return int'(rnd64() % n);
  endfunction

  // CROSSINGS BY LOCAL INDEX
  // xc counts phase-locked crossings and is never reset, so an index stays unique across resets.
  typedef struct {
    bit valid;  // an event (crossing counter locked)
    bit renumbered;  // lock or re-lock crossing: numbering shows from phase 1
    int bcid;
    bit [31:0] orbit;
    bit err;  // orbit error of this event
    bit busy;  // orbit-error busy of this event
    bit first;  // first event of a new block
    bit [6:0] swap;
    bit [ITEMS-1:0] items;
    bit [15:0] bg;
  } xing_t;
  xing_t h[int];
  int xc = -1;  // local crossing of the current cycle
  int cyc = 0;  // current cycle, counted from the start
  int xc_start[int];  // cycle of phase 0 of each local crossing
  int lock_xc = -1;

  // KNOBS SET BY THE SCENARIO
  bit want_phase_lock = 0;
  bit want_xing_lock = 0;
  bit [31:0] lock_orbit = 0;
  int early_bcid = -1;  // one early pulse at this flywheel number
  bit missing_next = 0;  // the next crossing 0 is a missing-orbit error
  int relock_bcid = -1;  // re-lock at this flywheel number
  bit want_boundary = 0;
  bit [6:0] want_swap = 0;
  int density = 30;  // percent of item bits set
  int bg_density = 50;  // percent of group bits set
  int noisy[$];  // items that fire on every crossing
  int quiet_from = -1;  // from this flywheel number to ORBIT-2, group G is clear
  bit last_pattern_on = 0;  // crossing ORBIT-1 takes last_pattern with G set
  bit [ITEMS-1:0] last_pattern;
  bit force_group = 0;  // every event has group G set
  bit sat_tail = 0;  // item i of 1 to 3 misses the first i of crossings ORBIT-8 to ORBIT-1

  // SCHEDULE STATE
  int phase_q = 0;
  bit phase_locked_q = 0;
  bit xing_locked = 0;
  int bcid = 0;
  bit [31:0] orbit = 0;
  bit decided = 0;
  int swap_hold = 0;
  bit busy_state = 0;
  bit [6:0] latched_swap = 0;
  int decision_cycle = -1;
  int boundaries = 0;
  int relocks = 0;

  // MODEL: SETTINGS, COUNTS, WINDOWS
  bit m_enable;
  int m_group;
  int m_window;
  bit [15:0] m_thresh[ITEMS];
  int m_count[ITEMS];
  bit m_win_open;
  bit m_win_judged;  // the open window may be judged (holds no events of two menus)
  bit m_win_err;
  typedef struct {
    bit [ITEMS-1:0] cand;
    bit err;
    bit [2:0] window_cause;
    bit [2:0] f_cause;
    int judged_at;  // first event of the orbit after the window
  } pending_t;
  bit m_pend_f;  // a judged window waits for the end of its following orbit
  pending_t m_pend;
  int m_windows_judged = 0;

  // MODEL: CYCLE STATE
  bit [ITEMS-1:0] m_flag;
  bit [ITEMS-1:0] m_mask_next;
  bit [ITEMS-1:0] m_mask;
  bit [ITEMS-1:0] m_mask_closed;
  bit m_mask_next_valid;  // checked from the decision to the first event of the block
  typedef struct {
    int cycle;  // phase 0 of c + 2
    bit menu;  // a menu clear instead of a commit
    bit [ITEMS-1:0] cand;
    bit [ITEMS-1:0] mask;  // with menu or a mask switch
    bit switch_mask;
  } action_t;
  action_t actions[$];
  bit [ITEMS-1:0] w1c_clear;  // clear taking effect in the next cycle
  bit pulse_expected;
  int mask_check_from = -1;
  int mask_check_to = -1;
  int closed_check_cycle = -1;  // phase 0 of c0, with ev_block_closed
  bit closed_raised_expected;

  // COVERAGE
  int cover_commits = 0;
  int cover_pulses = 0;
  int cover_drop[2][3];  // by an error of the window or of the orbit after it; early, missing, re-lock
  int cover_relock_after_f = 0;
  int cover_commit_at_transfer = 0;  // the orbit after the window is one event long
  int cover_read_at_bound = 0;
  int cover_write_at_bound = 0;
  int cover_menu_with_flags = 0;
  int cover_menu_commit_dropped = 0;
  int cover_w1c_meets_commit = 0;
  int cover_saturated = 0;
  int cover_top_threshold = 0;
  int cover_wrap = 0;
  int cover_trip_slot[8];
  int cover_mask_checks = 0;
  int cover_flag_reads = 0;
  int cover_disabled_commits = 0;
  int cover_resets = 0;
  bit [2:0] drop_cause;  // errors of the open window: early, missing, re-lock

  function automatic void model_reset();
    m_enable = 0;
    m_group  = 0;
    m_window = 0;
    for (int i = 0; i < ITEMS; i++) begin
      m_thresh[i] = 0;
      m_count[i]  = 0;
    end
    m_win_open = 0;
    m_win_judged = 0;
    m_win_err = 0;
    m_pend_f = 0;
    m_flag = '0;
    m_mask_next = '0;
    m_mask = '0;
    m_mask_closed = '0;
    m_mask_next_valid = 0;
    actions.delete();
    w1c_clear = '0;
    mask_check_from = -1;
    mask_check_to = -1;
  endfunction

  // Window judgment: the candidates of the window that has just ended.
  function automatic bit [ITEMS-1:0] judge();
    bit [ITEMS-1:0] cand = '0;
    for (int i = 0; i < ITEMS; i++) begin
      if (m_thresh[i] != 0 && m_count[i] >= m_thresh[i]) cand[i] = 1;
      if (cand[i] && m_thresh[i] == COUNT_MAX) cover_top_threshold++;
    end
    m_windows_judged++;
    return cand;
  endfunction

  // One event of the rule, in event order, with the cfg shadow as it stands.
  function automatic void model_event(int n);
    xing_t e = h[n];
    bit orbit_start = e.bcid == 0;
    bit starts;
    if (!e.valid) return;

    // settings and menu clear of a new block
    if (e.first) begin
      if (e.swap[GRP_PRESCALE]) begin
        m_enable = cfg_hot_enable;
        m_group  = cfg_hot_group;
        m_window = cfg_hot_window;
      end
      if ((e.swap & MENU_GROUPS) != 0) begin
        if (m_flag != 0) cover_menu_with_flags++;
        if (m_pend_f && !m_pend.err && m_pend.cand != 0) cover_menu_commit_dropped++;
        m_pend_f = 0;
        m_win_judged = 0;
      end
    end

    // The orbit after a judged window ends before this orbit start.
    if (orbit_start && m_pend_f) begin
      m_pend_f = 0;
      if (!m_pend.err) begin
        actions.push_back('{xc_start[n] + 20, 0, m_pend.cand, '0, 0});
        cover_commits++;
        // a re-lock that ends F is an error of the orbit after F
        if (e.renumbered && n != lock_xc) cover_relock_after_f++;
        if (n == m_pend.judged_at + 1 && m_pend.cand != 0) cover_commit_at_transfer++;
      end else begin
        for (int k = 0; k < 3; k++) begin
          if (m_pend.window_cause[k]) cover_drop[0][k]++;
          if (m_pend.f_cause[k]) cover_drop[1][k]++;
        end
      end
    end

    // window start, judgment of the window before
    starts = orbit_start && (n == lock_xc || (e.orbit & ((32'd1 << m_window) - 1)) == 0);
    if (starts) begin
      if (m_win_open && m_win_judged) begin
        m_pend.cand = judge();
        m_pend.err = m_win_err;
        m_pend.window_cause = drop_cause;
        m_pend.f_cause = 0;
        m_pend.judged_at = n;
        m_pend_f = 1;
      end
      m_win_open = 1;
      m_win_judged = 1;
      m_win_err = 0;
      drop_cause = 0;
      if (e.orbit == 0 && n != lock_xc) cover_wrap++;
    end

    // count
    for (int i = 0; i < ITEMS; i++) begin
      int source = e.items[i] && e.bg[m_group];
      if (starts) m_count[i] = source;
      else if (m_count[i] + source > COUNT_MAX) begin
        m_count[i] = COUNT_MAX;
        cover_saturated++;
      end else m_count[i] = m_count[i] + source;
    end

    // orbit errors of the window and of its following orbit
    if (e.err) begin
      int cause = (e.bcid != 0) ? 0 : e.renumbered ? 2 : 1;
      m_win_err = 1;
      drop_cause[cause] = 1;
      if (m_pend_f) begin
        m_pend.err = 1;
        m_pend.f_cause[cause] = 1;
      end
    end
  endfunction

  // HOST ACCESSES
  typedef struct {
    bit write;
    bit [17:0] addr;
    bit [31:0] data;
    int ack_at;  // wanted ack cycle, or -1
    bit exact;  // the ack must come in that cycle
  } op_t;
  op_t ops[$];
  bit op_busy = 0;
  op_t op;
  int op_start;
  bit op_late;
  int flag_latency = -1;  // shortest cycles from host_valid to host_ack, HOT_FLAG writes
  int read_latency = -1;  // and HOT_FLAG or HOT_MASK reads
  int host_checks = 0;
  int thresh_writes = 0;

  function automatic bit in_hold();
    if (!xing_locked) return 0;
    return bcid >= ORBIT - 5 || bcid < 7;
  endfunction

  function automatic bit is_table(bit [17:0] addr);
    return addr >= WORD_THRESH;
  endfunction

  // Expected answer of an access acked in the current cycle; applies writes to the model.
  function automatic void finish_op(bit err, bit [31:0] rdata);
    bit bad;
    bit [31:0] want = 0;
    int index;
    host_checks++;
    if (is_table(op.addr)) begin
      index = op.addr - WORD_THRESH;
      bad   = index >= ITEMS;
      if (!bad && op.write) begin
        m_thresh[index] = op.data[15:0];
        thresh_writes++;
      end
      if (!bad) want = {16'd0, m_thresh[index]};
    end else if (op.addr < WORD_MASK) begin
      index = op.addr - WORD_FLAG;
      bad   = index >= WORDS;
      if (!bad) begin
        for (int j = 0; j < 32; j++) begin
          if (32 * index + j < ITEMS) begin
            want[j] = m_flag[32*index+j];
            if (op.write && op.data[j]) w1c_clear[32*index+j] = 1;
          end
        end
        if (!op.write) cover_flag_reads++;
      end
    end else begin
      index = op.addr - WORD_MASK;
      bad   = index >= WORDS || op.write;
      if (!bad) begin
        for (int j = 0; j < 32; j++) if (32 * index + j < ITEMS) want[j] = m_mask[32*index+j];
      end
    end
    if (err != bad) begin
      $error("%s: host %s at word %h: err %0d, expected %0d", NAME, op.write ? "write" : "read",
             op.addr, err, bad);
      errors++;
    end else if (!op.write && !bad && rdata !== want) begin
      $error("%s: host read at word %h in crossing %0d phase %0d returned %h, expected %h", NAME,
             op.addr, xc, phase, rdata, want);
      errors++;
    end else if (bad && rdata !== 0) begin
      $error("%s: refused access at word %h returned data %h", NAME, op.addr, rdata);
      errors++;
    end
  endfunction

  // CHECKS OF THE CYCLE JUST ENDED
  function automatic void observe();
    if (!rst_n) return;
    if (ev_hot_item !== pulse_expected) begin
      $error("%s: ev_hot_item %b in crossing %0d phase %0d, expected %b", NAME, ev_hot_item, xc,
             phase, pulse_expected);
      errors++;
    end
    if (hot_mask_closed !== m_mask_closed) begin
      $error("%s: closed mask %h in crossing %0d phase %0d, expected %h", NAME, hot_mask_closed,
             xc, phase, m_mask_closed);
      errors++;
    end
    if (cyc == closed_check_cycle && st_lb_closed_raised !== closed_raised_expected) begin
      $error("%s: st_lb_closed_raised %b in crossing %0d phase %0d, expected %b", NAME,
             st_lb_closed_raised, xc, phase, closed_raised_expected);
      errors++;
    end
    if (m_mask_next_valid && cyc >= mask_check_from && cyc <= mask_check_to) begin
      cover_mask_checks++;
      if (hot_mask_next !== m_mask_next) begin
        $error("%s: hot_mask_next %h in crossing %0d phase %0d, expected %h", NAME, hot_mask_next,
               xc, phase, m_mask_next);
        errors++;
      end
    end
    if (host_ack) begin
      if (!op_busy || !host_valid) begin
        $error("%s: host ack without an access", NAME);
        errors++;
      end else begin
        if (!is_table(op.addr)) begin
          // HOT_FLAG and HOT_MASK are answered within a bound, one cycle later in phase 0 and
          // two cycles later next to the decision.
          int latency = cyc - op_start;
          if (op.write && (flag_latency < 0 || latency < flag_latency)) flag_latency = latency;
          if (!op.write && (read_latency < 0 || latency < read_latency)) read_latency = latency;
          if (latency > (op.write ? WRITE_ANSWER_MAX : READ_ANSWER_MAX)) begin
            $error("%s: register access acked after %0d cycles", NAME, latency);
            errors++;
          end
          if (!op.write && latency == READ_ANSWER_MAX) cover_read_at_bound++;
          if (op.write && latency == WRITE_ANSWER_MAX) cover_write_at_bound++;
          // BVALID of a HOT_FLAG write never rises in the decision cycle or the cycle after it
          if (op.write && op.addr < WORD_MASK && xing_locked &&
              (phase_q == 9 && bcid == ORBIT - 4 || phase_q == 0 && bcid == ORBIT - 3)) begin
            $error("%s: HOT_FLAG write answered in crossing %0d phase %0d, next to the decision",
                   NAME, xc, phase);
            errors++;
          end
          if (op.ack_at >= 0 && op.exact && op.ack_at != cyc) begin
            $error("%s: timed access acked in cycle %0d, wanted %0d", NAME, cyc, op.ack_at);
            errors++;
          end
        end
        finish_op(host_err, host_rdata);
        op_busy = 0;
      end
    end else if (op_busy && !op_late && !is_table(op.addr)) begin
      if (cyc - op_start >= (op.write ? WRITE_ANSWER_MAX : READ_ANSWER_MAX)) begin
        $error("%s: register %s at word %h not answered %0d cycles after it started", NAME,
               op.write ? "write" : "read", op.addr, cyc - op_start);
        errors++;
        op_late = 1;
      end
    end
  endfunction

  // MODEL STEP INTO THE NEXT CYCLE
  // Flags and masks as they hold in cycle cyc, just begun. A commit, a menu clear and a mask
  // switch are held from phase 0 of crossing c + 2 (c0 + 2) on, and a clear from the cycle after
  // its ack. A commit wins over a clear that takes effect in the same cycle.
  function automatic void model_cycle();
    bit [ITEMS-1:0] set = '0;
    bit [ITEMS-1:0] clear = w1c_clear;
    bit menu = 0;
    bit commit = 0;
    w1c_clear = '0;
    pulse_expected = 0;
    while (actions.size() != 0 && actions[0].cycle <= cyc) begin
      action_t a = actions.pop_front();
      if (a.cycle != cyc) begin
        $error("%s: model action out of order", NAME);
        errors++;
      end
      if (a.menu) menu = 1;
      else if (!a.switch_mask) begin
        commit = 1;
        set |= a.cand;
      end
      if (a.switch_mask) begin
        m_mask_closed = m_mask;
        m_mask = a.mask;
      end
    end
    if (menu) begin
      set   = '0;
      clear = '1;
    end else if (commit) begin
      if (clear != 0) cover_w1c_meets_commit++;
      // a commit that sets a flag that read 0 before it
      if ((set & ~m_flag) != 0) begin
        pulse_expected = 1;
        cover_pulses++;
      end
      for (int i = 0; i < ITEMS; i++) if (set[i]) cover_trip_slot[i/LANES]++;
      if (set != 0 && !m_enable) cover_disabled_commits++;
    end
    m_flag = (m_flag & ~clear) | set;
  endfunction

  // SCHEDULE: START OF A LOCAL CROSSING
  function automatic void new_crossing();
    xing_t e;
    bit relocking = 0;
    bit locking = 0;
    xc++;
    xc_start[xc] = cyc;
    e = '{default: 0};
    if (xing_locked) begin
      bcid = (bcid + 1) % ORBIT;
      if (relock_bcid >= 0 && bcid == relock_bcid && !decided && bcid != 0 &&
          !(want_boundary && bcid == ORBIT - 3)) begin
        relock_bcid = -1;
        relocking   = 1;
        relocks++;
      end
      e.valid = 1;
      e.err   = 0;
      if (relocking) begin
        bcid  = 0;
        e.err = 1;
      end else if (early_bcid >= 0 && bcid == early_bcid && bcid != 0) begin
        early_bcid = -1;
        e.err = 1;
      end else if (bcid == 0 && missing_next) begin
        missing_next = 0;
        e.err = 1;
      end
      if (bcid == 0) orbit = orbit + 1;
    end else if (want_xing_lock) begin
      want_xing_lock = 0;
      xing_locked = 1;
      locking = 1;
      lock_xc = xc;
      bcid = 0;
      orbit = lock_orbit;
      e.valid = 1;
      busy_state = 0;
    end
    e.renumbered = locking || relocking;
    e.bcid = bcid;
    e.orbit = orbit;
    if (e.valid && bcid == 0 && decided) begin
      e.first = 1;
      e.swap  = latched_swap;
      boundaries++;
      decided   = 0;
      swap_hold = 6;
    end
    busy_state = e.err || (busy_state && !(bcid == 0 && !e.err));
    e.busy = e.valid && busy_state;

    // items and groups of the event
    for (int i = 0; i < ITEMS; i++) e.items[i] = rnd(100) < density;
    foreach (noisy[k]) e.items[noisy[k]] = 1;
    for (int g = 0; g < 16; g++) e.bg[g] = rnd(100) < bg_density;
    if (force_group) e.bg[cfg_hot_group] = 1;
    if (sat_tail && bcid >= ORBIT - 8)
      for (int i = 1; i < 4 && i < ITEMS; i++) e.items[i] = bcid - (ORBIT - 8) >= i;
    if (quiet_from >= 0 && bcid >= quiet_from && bcid <= ORBIT - 2) e.bg[m_group] = 0;
    if (last_pattern_on && bcid == ORBIT - 1) begin
      e.items = last_pattern;
      e.bg[m_group] = 1;
    end
    h[xc] = e;
    model_event(xc);

    // the unit's history beyond a few crossings is not needed
    if (h.exists(xc - 8)) begin
      h.delete(xc - 8);
      xc_start.delete(xc - 8);
    end
  endfunction

  // INPUTS FOR THE CYCLE THAT BEGINS
  task automatic drive();
    int event_n;
    int offset;

    // PHASE AND CROSSING
    if (!phase_locked_q) begin
      if (want_phase_lock) begin
        want_phase_lock = 0;
        phase_locked_q = 1;
        phase_q = 0;
        new_crossing();
      end
    end else if (phase_q == 9) begin
      phase_q = 0;
      new_crossing();
    end else begin
      phase_q++;
    end
    phase <= phase_locked_q ? 4'(phase_q) : 4'(rnd(16));
    phase_locked <= phase_locked_q;
    if (!phase_locked_q) begin
      xing_valid <= 0;
      dec_orbit_busy <= rnd(2);
      item_valid <= 0;
      return;
    end

    // numbering, shown from phase 1 in a lock or re-lock crossing
    if (phase_q == 0 && h[xc].renumbered) begin
      xing_valid <= h.exists(xc - 1) && h[xc-1].valid;
      xing_bcid  <= h.exists(xc - 1) ? 12'((h[xc-1].bcid + 1) % ORBIT) : 12'(rnd(4096));
    end else if (phase_q <= 1) begin
      xing_valid <= h[xc].valid;
      xing_bcid <= h[xc].valid ? 12'(h[xc].bcid) : 12'(rnd(4096));
      orbit_number <= h[xc].valid ? h[xc].orbit : 32'(rnd64());
    end
    if (phase_q == 0) begin
      blk_first <= h[xc].first;
      dec_orbit_busy <= h.exists(xc - 2) && h[xc-2].busy;
      if (h[xc].valid && h[xc].bcid == 0) blk_decided <= 0;
      if (swap_hold > 0) swap_hold--;
      else if (!decided) blk_swap <= 0;
    end

    // boundary decision at phase 0 of crossing ORBIT-3, shown from phase 1
    if (phase_q == 0 && h[xc].valid && h[xc].bcid == ORBIT - 3 && want_boundary) begin
      bit [ITEMS-1:0] flags_before;
      want_boundary = 0;
      decided = 1;
      latched_swap = want_swap;
      decision_cycle = cyc;
      flags_before = m_flag;
      m_mask_next = ((want_swap & MENU_GROUPS) != 0 || !m_enable) ? '0 : flags_before;
      m_mask_next_valid = 1;
      mask_check_from = cyc + 2;
      mask_check_to = cyc + 10 * 3 + ITEM_BEAT0 + 8;
    end
    if (phase_q == 1 && decided) begin
      blk_decided <= 1;
      blk_swap <= latched_swap;
    end

    // first event of a block: mask switch and menu clear at phase 0 of c0 + 2
    if (phase_q == 0 && h[xc].first) begin
      actions.push_back('{cyc + 20, (h[xc].swap & MENU_GROUPS) != 0, '0, m_mask_next, 1});
      closed_check_cycle = cyc;
      closed_raised_expected = m_mask != 0;
    end

    // ITEM STREAM AND GROUP WORD OF EVENT n
    offset  = cyc - ITEM_BEAT0;
    event_n = -1;
    foreach (xc_start[k]) if (offset >= xc_start[k] && offset < xc_start[k] + 10) event_n = k;
    item_valid <= 0;
    if (event_n >= 0) begin
      int slot = offset - xc_start[event_n];
      item_bg_bits <= (slot < 8) ? h[event_n].bg : 16'(rnd(65536));
      if (slot < 8) begin
        item_valid <= 1;
        item_slot <= 3'(slot);
        item_blk_first <= h[event_n].first;
        for (int l = 0; l < LANES; l++) item_bits[l] <= h[event_n].items[slot*LANES+l];
      end else begin
        item_slot <= 3'(rnd(8));
        item_bits <= LANES'(rnd64());
        item_blk_first <= rnd(2);
      end
    end
  endtask


  // HOST BUS
  task automatic drive_host();
    if (op_busy) return;
    host_valid <= 0;
    if (host_ack || ops.size() == 0) return;
    if (is_table(ops[0].addr) && (in_hold() || bcid > ORBIT - 8)) return;
    if (ops[0].ack_at >= 0) begin
      if (flag_latency < 0) $fatal(1, "%s: timed access before the latency is known", NAME);
      if (cyc < ops[0].ack_at - flag_latency) return;
      if (cyc > ops[0].ack_at - flag_latency) begin
        $error("%s: timed access could not start in time", NAME);
        errors++;
      end
    end
    op = ops.pop_front();
    op_busy = 1;
    op_late = 0;
    op_start = cyc;
    host_valid <= 1;
    host_write <= op.write;
    host_addr  <= op.addr;
    host_wdata <= op.data;
  endtask

  // MAIN LOOP
  bit in_reset = 1;
  int reset_cycles = 0;

  task automatic core_reset(int cycles);
    cover_resets++;
    reset_cycles = cycles;
    wait (reset_cycles == 0);
  endtask

  always @(posedge clk) begin
    if (!done) begin
      observe();
      cyc++;
      if (reset_cycles > 0) begin
        reset_cycles--;
        rst_n <= 0;
        in_reset = 1;
        phase_locked_q = 0;
        xing_locked = 0;
        decided = 0;
        want_boundary = 0;
        swap_hold = 0;
        busy_state = 0;
        op_busy = 0;
        ops.delete();
        host_valid <= 0;
        blk_decided <= 0;
        blk_swap <= 0;
        blk_first <= 0;
        item_valid <= 0;
        cfg_hot_enable <= 0;
        cfg_hot_group <= 0;
        cfg_hot_window <= 0;
        h.delete();
        xc_start.delete();
        model_reset();
        pulse_expected = 0;
      end else begin
        rst_n <= 1;
        in_reset = 0;
        model_cycle();
        drive();
        drive_host();
      end
    end
  end

  // SCENARIO HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until the start of the crossing with flywheel number x.
  task automatic wait_crossing(int x);
    do @(posedge clk); while (!(xing_locked && bcid == x && phase_q == 1));
  endtask

  task automatic wait_orbits(int n);
    repeat (n) wait_crossing(1);
  endtask

  function automatic bit window_last_orbit();
    return ((orbit + 1) & ((32'd1 << m_window) - 1)) == 0;
  endfunction

  task automatic host(bit write, bit [17:0] addr, bit [31:0] data, int ack_at = -1, bit exact = 1);
    ops.push_back('{write, addr, data, ack_at, exact});
  endtask

  task automatic host_idle();
    wait (ops.size() == 0 && !op_busy);
  endtask

  task automatic read_all();
    for (int w = 0; w < WORDS; w++) host(0, WORD_FLAG + 18'(w), 0);
    for (int w = 0; w < WORDS; w++) host(0, WORD_MASK + 18'(w), 0);
  endtask

  // Shadow HOT_CTRL, written outside the hold window
  task automatic set_ctrl(bit enable, int group, int window);
    while (in_hold()) @(posedge clk);
    cfg_hot_enable <= enable;
    cfg_hot_group  <= 4'(group);
    cfg_hot_window <= 4'(window);
    @(posedge clk);
  endtask

  // A boundary at the next orbit end that the decision can still take
  task automatic boundary(bit [6:0] groups);
    while (xing_locked && bcid >= ORBIT - 4) @(posedge clk);
    want_swap = groups;
    want_boundary = 1;
    wait (!want_boundary);
    wait_crossing(3);
  endtask

  function automatic bit [17:0] thresh_word(int i);
    return WORD_THRESH + 18'(i);
  endfunction

  task automatic write_thresholds_random(int max);
    for (int i = 0; i < ITEMS; i++) begin
      if (ITEMS <= 64 || rnd(8) == 0)
        host(1, thresh_word(i), (rnd(4) == 0) ? 0 : 32'(1 + rnd(max)) | 32'(rnd(2)) << 20);
    end
    host_idle();
  endtask

  // Items of every slot and lane reach their threshold on the window's last event or just miss
  // it: group G is clear from crossing 4 of the window's last orbit to crossing ORBIT-2, and
  // crossing ORBIT-1 carries a random pattern with G set.
  task automatic last_event_trips();
    int picked[$];
    bit [31:0] last_orbit;
    for (int l = 0; l < LANES; l++) begin
      if (ITEMS <= 64) for (int s = 0; s < 8; s++) picked.push_back(s * LANES + l);
      else picked.push_back(rnd(8) * LANES + l);
    end
    for (int i = 0; i < ITEMS; i++) last_pattern[i] = rnd(2);
    do wait_crossing(2); while (!window_last_orbit());
    quiet_from = 4;
    wait_crossing(6);
    last_orbit = orbit;
    foreach (picked[k]) begin
      int i = picked[k];
      int t = (m_count[i] >= COUNT_MAX) ? COUNT_MAX : m_count[i] + 1;
      if (rnd(6) == 0) t = m_count[i];
      host(1, thresh_word(i), 32'(t));
    end
    host_idle();
    if (orbit != last_orbit || bcid > ORBIT - 8)
      $fatal(1, "%s: the orbit is too short for the threshold writes", NAME);
    last_pattern_on = 1;
    wait_crossing(1);
    quiet_from = -1;
    last_pattern_on = 0;
  endtask

  // The commit due in this orbit's crossing 2, met by a clear of one word that takes effect
  // `delta` cycles after the commit cycle.
  task automatic w1c_at_commit(int delta);
    int k = -1;
    int word = 0;
    wait_crossing(1);
    foreach (actions[a]) begin
      if (!actions[a].menu && !actions[a].switch_mask && actions[a].cycle > cyc) begin
        k = actions[a].cycle;
        for (int i = 0; i < ITEMS; i++) if (actions[a].cand[i]) word = i / 32;
      end
    end
    if (k < 0) return;
    host(1, WORD_FLAG + 18'(word), 32'hFFFF_FFFF, k + delta - 1);
    host_idle();
  endtask

  // A clear of one word started so that it would be answered just before the decision, or in
  // the two cycles where HOT_FLAG writes wait.
  task automatic w1c_near_decision();
    int target;
    wait_crossing(ORBIT - 5);
    target = xc_start[xc] + 20 - 2 + rnd(3);
    host(1, WORD_FLAG + 18'(rnd(WORDS)), 32'(rnd64()), target, target == xc_start[xc] + 18);
    host_idle();
  endtask

  task automatic random_traffic(int orbits);
    for (int o = 0; o < orbits; o++) begin
      wait_crossing(7);
      density = rnd(4) == 0 ? 90 : rnd(40);
      bg_density = rnd(100);
      case (rnd(
          10
      ))
        0: early_bcid = 1 + rnd(ORBIT - 1);
        1: missing_next = 1;
        2: relock_bcid = 1 + rnd(ORBIT - 1);
        default: ;
      endcase
      case (rnd(
          8
      ))
        0: write_thresholds_random(rnd(2) ? 4 : 3 * ORBIT);
        1: begin
          for (int w = 0; w < WORDS; w++) if (rnd(2)) host(1, WORD_FLAG + 18'(w), 32'(rnd64()));
        end
        2: read_all();
        3: host(rnd(2), WORD_FLAG + 18'(WORDS + rnd(32 - WORDS + 1)), 32'(rnd64()));
        4: host(1, WORD_MASK + 18'(rnd(WORDS)), 32'(rnd64()));
        5: w1c_at_commit(rnd(4) - 1);
        6: w1c_near_decision();
        default: host(0, thresh_word(rnd((ITEMS + 4 < 1024) ? ITEMS + 4 : 1024)), 0);
      endcase
      if (rnd(4) == 0) begin
        set_ctrl(rnd(4) != 0, rnd(16), rnd(3));
        boundary(rnd(2) ? 7'(1 << GRP_PRESCALE) | 7'(rnd(128)) : 7'(rnd(128)));
      end else if (rnd(5) == 0) begin
        boundary(rnd(2) ? 7'(1 << GRP_REGS) : 7'(1 << GRP_HISTOGRAM));
      end
      host_idle();
    end
  endtask

  task automatic bring_up(bit [31:0] first_orbit);
    core_reset(3 + rnd(4));
    // accesses in the first cycle after the reset, which also give the latencies
    host(0, WORD_FLAG, 0);
    host(1, WORD_FLAG, 0);
    host(0, WORD_MASK, 0);
    wait_cycles(3 + rnd(5));
    want_phase_lock = 1;
    wait_cycles(12 + rnd(20));
    lock_orbit = first_orbit;
    want_xing_lock = 1;
    wait_crossing(2);
    host_idle();
  endtask

  // SCENARIOS
  task automatic mixed_run();
    bring_up(32'hFFFF_FFF8 - 32'(rnd(3)));
    read_all();
    write_thresholds_random(3);
    density = 40;
    random_traffic(4);

    // enabled rule, one-orbit windows, trips in every slot on the last event
    set_ctrl(1, rnd(16), 0);
    boundary(7'(1 << GRP_PRESCALE));
    for (int n = 0; n < 3; n++) last_event_trips();
    wait_orbits(2);
    read_all();
    boundary(7'(1 << GRP_REGS));
    read_all();
    boundary(7'(1 << GRP_HISTOGRAM));
    for (int n = 0; n < 3; n++) begin
      want_swap = 7'(1 << GRP_REGS);
      want_boundary = 1;
      w1c_near_decision();
      wait_crossing(3);
      read_all();
    end

    // commits met by clears that take effect one cycle before, at and after the commit
    for (int d = -1; d <= 2; d++) begin
      write_thresholds_random(3);
      w1c_at_commit(d);
      read_all();
    end

    // drops by each orbit error in the window and in the following orbit
    for (int cause = 0; cause < 3; cause++) begin
      for (int where = 0; where < 2; where++) begin
        write_thresholds_random(2);
        wait_crossing(8);
        if (where == 1) wait_orbits(1);
        case (cause)
          0: early_bcid = 10 + rnd(ORBIT - 12);
          1: missing_next = 1;
          default: relock_bcid = 10 + rnd(ORBIT - 12);
        endcase
        wait_orbits(3);
        read_all();
      end
    end

    // A re-lock at crossing 1 of the orbit after a window leaves that orbit one event long, so
    // the window commits in the cycle of its transfer. The flags are cleared before, and the next
    // decision takes the committed flags.
    for (int n = 0; n < 2; n++) begin
      write_thresholds_random(2);
      do wait_crossing(2); while (!window_last_orbit());
      for (int w = 0; w < WORDS; w++) host(1, WORD_FLAG + 18'(w), 32'hFFFF_FFFF);
      host_idle();
      relock_bcid = 1;
      wait (relock_bcid < 0);
      wait_crossing(3);
      read_all();
      boundary(7'(1 << GRP_REGS));
      read_all();
    end

    // windows of two and four orbits, then a menu boundary with a commit due in c0 + 2
    set_ctrl(1, rnd(16), 1 + rnd(2));
    boundary(7'(1 << GRP_PRESCALE));
    for (int n = 0; n < 2; n++) last_event_trips();
    set_ctrl(1, m_group, 0);
    boundary(7'(1 << GRP_PRESCALE));
    write_thresholds_random(2);
    wait_orbits(2);
    boundary(7'(1 << GRP_REGS));
    write_thresholds_random(2);
    wait_orbits(1);
    boundary(7'(1 << (1 + rnd(5))));
    read_all();

    // the rule disabled: flags still commit, the mask stays empty
    set_ctrl(0, rnd(16), 0);
    boundary(7'(1 << GRP_PRESCALE));
    write_thresholds_random(2);
    wait_orbits(3);
    boundary(7'(1 << GRP_REGS));
    read_all();

    random_traffic(RANDOM_ORBITS);

    // a core reset in mid-window, then the rule from its reset state
    set_ctrl(1, rnd(16), 1);
    boundary(7'(1 << GRP_PRESCALE));
    write_thresholds_random(2);
    wait_crossing(ORBIT / 2);
    bring_up(0);
    read_all();
    for (int i = 0; i < ITEMS && i < 8; i++) host(0, thresh_word(i), 0);
    write_thresholds_random(2);
    random_traffic(6);
  endtask

  // A window of 2^m orbits with 65,536 events, all in group G. Item 0 fires on every event and
  // saturates, items 1 to 3 miss 1 to 3 of the last events, and every threshold is 65,535.
  task automatic saturation_run();
    int m = 0;
    while ((ORBIT << m) < COUNT_MAX + 1) m++;
    bring_up(32'hFFFF_FFFD);
    density = 0;
    force_group = 1;
    set_ctrl(1, 3, m);
    for (int i = 0; i < ITEMS; i++) host(1, thresh_word(i), COUNT_MAX);
    host_idle();
    for (int i = 0; i < 4 && i < ITEMS; i++) noisy.push_back(i);
    // the window starts with the new block at the wrap of the orbit number
    while (orbit != 32'hFFFF_FFFF) wait_crossing(2);
    boundary(7'(1 << GRP_PRESCALE));
    $display("%s: window of %0d orbits of %0d crossings from crossing %0d", NAME, 1 << m, ORBIT,
             xc);
    while (!(orbit == (32'd1 << m) - 1 && bcid >= ORBIT - 12)) wait_crossing(ORBIT - 12);
    sat_tail = 1;
    wait_crossing(1);
    sat_tail = 0;
    noisy.delete();
    wait_orbits(3);
    read_all();
    host_idle();
    if (m_flag[3:0] != 4'b0011) begin
      $error("%s: the model has flags %b for items 0 to 3, expected 0011", NAME, m_flag[3:0]);
      errors++;
    end
  endtask

  initial begin
    rst_n = 0;
    phase = 0;
    phase_locked = 0;
    xing_valid = 0;
    xing_bcid = 0;
    orbit_number = 0;
    blk_first = 0;
    blk_decided = 0;
    blk_swap = 0;
    dec_orbit_busy = 0;
    item_valid = 0;
    item_slot = 0;
    item_bits = 0;
    item_blk_first = 0;
    item_bg_bits = 0;
    cfg_hot_enable = 0;
    cfg_hot_group = 0;
    cfg_hot_window = 0;
    host_valid = 0;
    host_write = 0;
    host_addr = 0;
    host_wdata = 0;
    model_reset();
    rng_state = rng_state ^ (longint'($urandom()) << 32 | longint'($urandom()));
    if (SATURATION) saturation_run();
    else mixed_run();
    host_idle();
    wait_orbits(1);
    report();
    done = 1;
  end

  task automatic report();
    $display(
        "%s: %0d boundaries, %0d windows judged, %0d commits, %0d pulses, %0d host accesses (%0d threshold writes, %0d flag reads), %0d mask checks, %0d resets",
        NAME, boundaries, m_windows_judged, cover_commits, cover_pulses, host_checks,
        thresh_writes, cover_flag_reads, cover_mask_checks, cover_resets);
    $display(
        "%s: drops by the window early %0d missing %0d re-lock %0d, by the orbit after it early %0d missing %0d re-lock %0d, menu clears with flags %0d, commits dropped by a menu %0d, clears meeting a commit %0d, commits with the rule disabled %0d, commits of a window whose next orbit a re-lock ended %0d, commits at the transfer %0d, orbit wraps %0d",
        NAME, cover_drop[0][0], cover_drop[0][1], cover_drop[0][2], cover_drop[1][0],
        cover_drop[1][1], cover_drop[1][2], cover_menu_with_flags, cover_menu_commit_dropped,
        cover_w1c_meets_commit, cover_disabled_commits, cover_relock_after_f,
        cover_commit_at_transfer, cover_wrap);
    $display("%s: accesses answered at the bound, reads %0d (%0d cycles), writes %0d (%0d cycles)",
             NAME, cover_read_at_bound, READ_ANSWER_MAX, cover_write_at_bound, WRITE_ANSWER_MAX);
    $display("%s: trips by slot %p, saturated counts %0d, trips at threshold 65,535 %0d", NAME,
             cover_trip_slot, cover_saturated, cover_top_threshold);
    if (SATURATION) begin
      if (cover_top_threshold == 0 || cover_saturated == 0) begin
        $error("%s: the threshold of 65,535 was never reached", NAME);
        errors++;
      end
    end else begin
      if (cover_commits == 0 || cover_pulses == 0 || cover_drop[0][0] == 0 ||
          cover_drop[0][1] == 0 || cover_drop[0][2] == 0 || cover_drop[1][0] == 0 ||
          cover_drop[1][1] == 0 || cover_drop[1][2] == 0 || cover_menu_with_flags == 0 ||
          cover_menu_commit_dropped == 0 || cover_w1c_meets_commit == 0 ||
          cover_disabled_commits == 0 || cover_wrap == 0 || cover_mask_checks == 0 ||
          cover_relock_after_f == 0 || cover_commit_at_transfer == 0 ||
          cover_read_at_bound == 0 || cover_write_at_bound == 0 || cover_resets < 2) begin
        $error("%s: a cover goal was missed", NAME);
        errors++;
      end
      for (int s = 0; s < 8; s++) begin
        if (cover_trip_slot[s] == 0) begin
          $error("%s: no trip in slot %0d", NAME, s);
          errors++;
        end
      end
    end
  endtask

endmodule

module tb;

  bit done_small, done_central, done_saturation;
  int errors_small, errors_central, errors_saturation;

  // CLOCKS
  // Each build has a clock of its own that stops when its scenario is done, because the
  // saturation window runs far longer than the other two.
  logic clk_small = 0;
  logic clk_central = 0;
  logic clk_saturation = 0;

  initial while (!done_small) #1 clk_small = !clk_small;
  initial while (!done_central) #1 clk_central = !clk_central;
  initial while (!done_saturation) #1 clk_saturation = !clk_saturation;

  hot_env #(
      .ITEMS(64),
      .ORBIT(40),
      .SEED(64'h1),
      .RANDOM_ORBITS(80),
      .ITEM_BEAT0(12),
      .NAME("small")
  ) u_small (
      .clk(clk_small),
      .done(done_small),
      .errors(errors_small)
  );

  hot_env #(
      .ITEMS(1024),
      .ORBIT(80),
      .SEED(64'h2),
      .RANDOM_ORBITS(10),
      .NAME("central")
  ) u_central (
      .clk(clk_central),
      .done(done_central),
      .errors(errors_central)
  );

  hot_env #(
      .ITEMS(16),
      .ORBIT(64),
      .SEED(64'h3),
      .SATURATION(1),
      .ITEM_BEAT0(7),
      .NAME("saturation")
  ) u_saturation (
      .clk(clk_saturation),
      .done(done_saturation),
      .errors(errors_saturation)
  );

  initial begin
    fork
      wait (done_small && done_central && done_saturation);
      begin
        #20_000_000;
        $fatal(1, "watchdog: the test did not finish");
      end
    join_any
    if (errors_small + errors_central + errors_saturation == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors_small + errors_central + errors_saturation);
    $finish;
  end

endmodule
