// Unit testbench of the timing generator against a crossing-level model written from the spec.
`timescale 1ns / 1ps

`ifndef TB_ORBIT
`define TB_ORBIT 3564
`endif
`ifndef TB_PARTS
`define TB_PARTS 4
`endif
`ifndef TB_TW_PORTS
`define TB_TW_PORTS 32
`endif
`ifndef TB_ORBITS
`define TB_ORBITS 40
`endif

// A stand-in that writes LB_CMD and LB_ARM through the hold window reaches the decision cycle itself.
`ifdef TB_LB_THROUGH_HOLD
`define TB_LB_HOLD 1'b0
`else
`define TB_LB_HOLD host_hold
`endif

module tb;

  localparam int ORBIT = `TB_ORBIT;
  localparam int PARTS = `TB_PARTS;
  localparam int TW = `TB_TW_PORTS;
  localparam int DECIDE = ORBIT - 3;
  localparam int HOLD_FROM = ORBIT - 4;
  localparam int HOLD_TO = 5;
  localparam int SHIFT_AT = (ORBIT > 200) ? 100 : HOLD_TO + 1;
  localparam int EVENTS = 64;  // model event ring, a power of two above the latency
  localparam int REGS_GROUP = 0;
  localparam longint CYCLES_PER_ORBIT = 10 * ORBIT;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // DUT PORTS
  logic bc_strobe = 1'b0;
  logic orbit_pulse = 1'b0;
  wire [3:0] phase;
  wire phase_locked;
  wire xing_valid;
  wire [11:0] xing_bcid;
  wire [11:0] xing_bcid_next;
  wire [11:0] xing_bcid_next2;
  wire [31:0] orbit_number;
  wire blk_first;
  wire blk_decided;
  wire [6:0] blk_swap;
  wire [31:0] blk_number;
  wire blk_parity;
  wire host_hold;
  wire dec_valid;
  wire dec_blk_first;
  wire [PARTS-1:0] dec_ecr_guard;
  wire dec_orbit_busy;
  logic [PARTS-1:0] res_l1a = '0;
  logic [8*PARTS-1:0] res_ttype = '0;
  logic [3*TW-1:0] cal_type = '0;
  logic [3:0] cfg_relock_count = 4'd3;
  logic [11:0] cfg_bcr_crossing = '0;
  logic cfg_bcr_periodic = 1'b0;
  logic cmd_bcr_request = 1'b0;
  logic [12*PARTS-1:0] cfg_ecr_crossing = '0;
  logic [PARTS-1:0] cfg_ecr_periodic = '0;
  logic [PARTS-1:0] cmd_ecr_request = '0;
  logic [16*PARTS-1:0] cfg_ecr_period = '0;
  logic [8*PARTS-1:0] cfg_ecr_guard_before = '0;
  logic [8*PARTS-1:0] cfg_ecr_guard_after = '0;
  logic cfg_lb_auto = 1'b0;
  logic [23:0] cfg_lb_orbits = 24'd1;
  logic cmd_lb_close = 1'b0;
  logic cmd_lb_release = 1'b0;
  logic [6:0] cfg_lb_arm = '0;
  wire [6:0] lb_arm_clear;
  logic [2*TW-1:0] cfg_port_partition = '0;
  wire st_orbit_busy;
  wire [31:0] st_phase_errors;
  wire [31:0] st_early_orbits;
  wire [31:0] st_missing_orbits;
  wire [31:0] st_relocks;
  wire st_bcr_pending;
  wire [PARTS-1:0] st_ecr_pending;
  wire [32*PARTS-1:0] st_l1id;
  wire st_lb_waiting;
  wire st_lb_unreleased;
  wire st_lb_close_pending;
  wire [31:0] st_lb_closed_number;
  wire [31:0] st_lb_closed_first_orbit;
  wire [31:0] st_lb_closed_orbits;
  wire ev_phase_error;
  wire ev_early_orbit;
  wire ev_missing_orbit;
  wire ev_relock;
  wire ev_block_closed;
  wire ev_boundary_waiting;
  wire m_tw_valid;
  wire [16*TW-1:0] m_tw_data;

  gctp_timing #(
      .PARTS(PARTS),
      .TW_PORTS(TW),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .xing_bcid_next(xing_bcid_next),
      .xing_bcid_next2(xing_bcid_next2),
      .orbit_number(orbit_number),
      .blk_first(blk_first),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .blk_number(blk_number),
      .blk_parity(blk_parity),
      .host_hold(host_hold),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .dec_ecr_guard(dec_ecr_guard),
      .dec_orbit_busy(dec_orbit_busy),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .cal_type(cal_type),
      .cnt_draining(1'b0),
      .cfg_relock_count(cfg_relock_count),
      .cfg_bcr_crossing(cfg_bcr_crossing),
      .cfg_bcr_periodic(cfg_bcr_periodic),
      .cmd_bcr_request(cmd_bcr_request),
      .cfg_ecr_crossing(cfg_ecr_crossing),
      .cfg_ecr_periodic(cfg_ecr_periodic),
      .cmd_ecr_request(cmd_ecr_request),
      .cfg_ecr_period(cfg_ecr_period),
      .cfg_ecr_guard_before(cfg_ecr_guard_before),
      .cfg_ecr_guard_after(cfg_ecr_guard_after),
      .cfg_lb_auto(cfg_lb_auto),
      .cfg_lb_orbits(cfg_lb_orbits),
      .cmd_lb_close(cmd_lb_close),
      .cmd_lb_release(cmd_lb_release),
      .cfg_lb_arm(cfg_lb_arm),
      .lb_arm_clear(lb_arm_clear),
      .cfg_port_partition(cfg_port_partition),
      .st_orbit_busy(st_orbit_busy),
      .st_phase_errors(st_phase_errors),
      .st_early_orbits(st_early_orbits),
      .st_missing_orbits(st_missing_orbits),
      .st_relocks(st_relocks),
      .st_bcr_pending(st_bcr_pending),
      .st_ecr_pending(st_ecr_pending),
      .st_l1id(st_l1id),
      .st_lb_waiting(st_lb_waiting),
      .st_lb_unreleased(st_lb_unreleased),
      .st_lb_close_pending(st_lb_close_pending),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .ev_phase_error(ev_phase_error),
      .ev_early_orbit(ev_early_orbit),
      .ev_missing_orbit(ev_missing_orbit),
      .ev_relock(ev_relock),
      .ev_block_closed(ev_block_closed),
      .ev_boundary_waiting(ev_boundary_waiting),
      .m_tw_valid(m_tw_valid),
      .m_tw_data(m_tw_data)
  );

  // ===========================================================================================
  // MODEL
  // ===========================================================================================

  typedef struct {
    longint index;
    bit valid;
    bit bcr;
    bit first;
    bit busy;
    bit [PARTS-1:0] ecr;
    bit [PARTS-1:0] guard;
    bit [PARTS-1:0] l1a;
    bit [8*PARTS-1:0] ttype;
    bit [2*TW-1:0] map;
    bit [3*TW-1:0] cal;
  } event_t;

  event_t ring[EVENTS];

  // phase and crossing
  bit m_plock;
  int m_phase;
  longint m_k;  // local crossing since the phase lock
  bit m_xlock;
  int m_fly;
  int m_num;
  longint m_orbit;
  bit m_busy;
  bit m_cand_valid;
  int m_cand;
  int m_cand_count;
  longint m_cand_k;
  longint m_phase_errors;
  longint m_early;
  longint m_missing;
  longint m_relocks;

  // BCR, ECR and L1ID
  bit m_bcr_pending;
  bit m_ecr_request[PARTS];
  bit m_ecr_taken[PARTS];
  bit m_ecr_due[PARTS];
  int m_ecr_count[PARTS];
  int m_ecr_at[PARTS];
  int m_ecr_before[PARTS];
  int m_ecr_after[PARTS];
  longint m_post_until[PARTS];
  bit m_prev_periodic[PARTS];
  int m_l1_ecr[PARTS];
  int m_l1_event[PARTS];

  // block sequencer
  bit m_decided;
  bit m_close_pending;
  bit m_unreleased;
  bit m_waiting;
  longint m_deferred_k;  // crossing of the last deferred decision
  bit m_deferred;  // the last decision point deferred its boundary
  bit [6:0] m_swap;
  longint m_swap_until;
  longint m_block;
  longint m_block_orbits;
  longint m_first_orbit;
  longint m_closed_number;
  longint m_closed_first;
  longint m_closed_orbits;
  bit m_prev_auto;
  int m_prev_lb_orbits;
  bit [2*TW-1:0] m_map;

  // expected outputs
  bit e_xing_valid;
  int e_bcid;
  int e_next;
  int e_next2;
  bit e_first;
  bit e_hold;
  bit e_busy;
  bit e_dec_valid;
  bit e_dec_first;
  bit [PARTS-1:0] e_dec_guard;
  bit e_dec_busy;
  bit [6:0] e_arm_clear;
  bit e_tw_valid;
  bit [16*TW-1:0] e_tw;

  // expected and seen event pulses
  longint x_phase_error, d_phase_error;
  longint x_early, d_early;
  longint x_missing, d_missing;
  longint x_relock, d_relock;
  longint x_closed, d_closed;
  longint x_waiting, d_waiting;

  // coverage
  longint c_locks;
  longint c_relock_blocked;
  longint c_relock_blocked_at_decision;
  longint c_deferred;
  longint c_deferred_relock;
  longint c_decided_armed;
  longint c_bcr_requested;
  longint c_ecr_requested;
  longint c_ecr_carried;
  longint c_l1a_on_ecr;
  longint c_guard_wrap;
  longint c_guard_overlap;
  longint c_close_at_decision;
  bit decision_now;
  longint c_boundary_swap_regs;
  longint c_close_decided;
  longint c_waited;
  longint c_l1a;
  int c_error_streak;  // phase errors in consecutive cycles up to this one
  longint c_error_runs[2];  // runs of three or more, by the parity of the count before the run

  // ERROR REPORTING
  int errors = 0;
  longint cycle = 0;

  task automatic fail(string what, longint seen, longint expected);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d crossing %0d phase %0d: %s is %0h, expected %0h", cycle, m_k, m_phase,
             what, seen, expected);
    end
  endtask

  function automatic event_t event_at(longint index);
    event_t empty;
    empty = '{default: 0};
    if (index < 1) return empty;
    if (ring[index%EVENTS].index != index) return empty;
    return ring[index%EVENTS];
  endfunction

  function automatic bit in_window(int number);
    return number >= HOLD_FROM || number <= HOLD_TO;
  endfunction

  function automatic bit [16*TW-1:0] word_of(longint index);
    event_t rec;
    bit [16*TW-1:0] words;
    rec   = event_at(index);
    words = '0;
    if (!rec.valid) return words;
    for (int r = 0; r < TW; r++) begin
      int q;
      bit l1a;
      bit ecr;
      bit [7:0] ttype;
      q               = rec.map[2*r+:2];
      l1a             = (q < PARTS) ? rec.l1a[q] : 1'b0;
      ecr             = (q < PARTS) ? rec.ecr[q] : 1'b0;
      ttype           = l1a ? rec.ttype[8*q+:8] : 8'd0;
      words[16*r+:16] = {rec.cal[3*r+:3], ecr, rec.bcr, ttype, q[1:0], l1a};
    end
    return words;
  endfunction

  task automatic model_reset();
    event_t empty;
    empty = '{default: 0};
    for (int i = 0; i < EVENTS; i++) begin
      ring[i] = empty;
      ring[i].index = -1;
    end
    m_plock = 0;
    m_phase = 0;
    m_k = 0;
    m_xlock = 0;
    m_fly = 0;
    m_num = 0;
    m_orbit = 0;
    m_busy = 0;
    m_cand_valid = 0;
    m_cand = 0;
    m_cand_count = 0;
    m_cand_k = 0;
    m_phase_errors = 0;
    m_early = 0;
    m_missing = 0;
    m_relocks = 0;
    m_bcr_pending = 0;
    for (int q = 0; q < PARTS; q++) begin
      m_ecr_request[q] = 0;
      m_ecr_taken[q] = 0;
      m_ecr_due[q] = 0;
      m_ecr_count[q] = 0;
      m_ecr_at[q] = 0;
      m_ecr_before[q] = 0;
      m_ecr_after[q] = 0;
      m_post_until[q] = -1;
      m_prev_periodic[q] = 0;
      m_l1_ecr[q] = 0;
      m_l1_event[q] = 0;
    end
    m_decided = 0;
    m_close_pending = 0;
    m_unreleased = 0;
    m_waiting = 0;
    m_deferred_k = -1;
    m_deferred = 0;
    m_swap = 0;
    m_swap_until = -1;
    m_block = 0;
    m_block_orbits = 1;
    m_first_orbit = 0;
    m_closed_number = 0;
    m_closed_first = 0;
    m_closed_orbits = 0;
    m_map = '0;
    e_xing_valid = 0;
    e_bcid = 0;
    e_next = 0;
    e_next2 = 0;
    e_first = 0;
    e_hold = 0;
    e_busy = 0;
    e_dec_valid = 0;
    e_dec_first = 0;
    e_dec_guard = '0;
    e_dec_busy = 0;
    e_arm_clear = '0;
    e_tw_valid = 0;
    e_tw = '0;
  endtask

  // Start of local crossing k: flywheel, block boundary and the held signals of the crossing.
  task automatic model_crossing_start(output bit boundary);
    event_t rec;
    m_k++;
    m_fly = m_xlock ? (m_num + 1) % ORBIT : 0;
    m_num = m_fly;
    boundary = 0;
    if (m_xlock && m_fly == 0) begin
      m_orbit++;
      if (m_decided) boundary = 1;
      else m_block_orbits++;
    end
    if (boundary) begin
      m_closed_number = m_block;
      m_closed_first  = m_first_orbit;
      m_closed_orbits = m_block_orbits;
      m_block++;
      m_block_orbits = 1;
      m_first_orbit = m_orbit;
      m_unreleased = 1;
      m_decided = 0;
      m_swap_until = m_k + 5;
      x_closed++;
      if (m_swap[REGS_GROUP]) begin
        m_map = cfg_port_partition;
        c_boundary_swap_regs++;
      end
    end else if (!m_decided && m_k > m_swap_until) begin
      m_swap = 0;
    end
    e_first = boundary;
    e_bcid = m_fly;
    e_next = m_xlock ? (m_fly + 1) % ORBIT : 0;
    e_next2 = m_xlock ? (m_fly + 2) % ORBIT : 0;
    e_hold = m_xlock && in_window(m_fly);
    rec = event_at(m_k - 2);
    e_dec_valid = rec.valid;
    e_dec_first = rec.first;
    e_dec_guard = rec.guard;
    e_dec_busy = rec.busy;
    e_tw = word_of(m_k - 8);
    e_tw_valid = 1;
  endtask

  // Phase 0 of local crossing k: orbit pulse, sequencer decision, BCR and ECR of event k, and the
  // veto results of event k-3.
  task automatic model_phase0(bit pulse);
    bit early;
    bit missing;
    bit renumbered;
    event_t rec;
    longint n;
    early = 0;
    missing = 0;
    renumbered = 0;

    // The decision goes first: a re-lock is not taken while a boundary is decided. A candidate
    // whose phase has passed since its last pulse is gone, and one from crossing ORBIT-3 on whose
    // next pulse would re-lock defers the decision, unless the previous decision point deferred.
    if (m_xlock && m_fly == DECIDE) begin
      bit due;
      bit armed;
      bit deferred_before;
      int wanted;
      wanted = (m_prev_lb_orbits == 0) ? 1 : m_prev_lb_orbits;
      due = m_close_pending || (m_prev_auto && m_block_orbits >= wanted);
      armed = m_cand_valid && (m_k - m_cand_k) <= ORBIT && m_cand >= DECIDE &&
          cfg_relock_count != 0 && ((m_cand_count == 15) ? 15 : m_cand_count + 1) >= cfg_relock_count;
      deferred_before = m_deferred;
      m_deferred = due && !m_unreleased && armed && !deferred_before;
      if (m_deferred) begin
        c_deferred++;
        m_deferred_k = m_k;
      end
      if (due && !m_unreleased && !m_deferred) begin
        if (armed) c_decided_armed++;
        if (m_close_pending) c_close_decided++;
        decision_now = 1;
        m_decided = 1;
        m_swap = cfg_lb_arm;
        e_arm_clear = cfg_lb_arm;
        m_close_pending = 0;
        m_waiting = 0;
      end else begin
        m_waiting = due && m_unreleased;
        if (m_waiting) begin
          x_waiting++;
          c_waited++;
        end
      end
    end

    // orbit pulse
    if (!m_xlock) begin
      if (pulse) begin
        m_xlock = 1;
        m_num = 0;
        renumbered = 1;
        c_locks++;
      end
    end else if (m_fly == 0) begin
      if (pulse) begin
        m_cand_valid = 0;
      end else begin
        missing = 1;
        m_missing++;
        x_missing++;
      end
    end else if (pulse) begin
      bit joined;
      int count;
      early = 1;
      m_early++;
      x_early++;
      joined = m_cand_valid && m_cand == m_fly && (m_k - m_cand_k) == ORBIT;
      count  = joined ? ((m_cand_count == 15) ? 15 : m_cand_count + 1) : 1;
      if (cfg_relock_count != 0 && count >= cfg_relock_count && !m_decided) begin
        m_num = 0;
        renumbered = 1;
        m_orbit++;
        m_block_orbits++;
        m_relocks++;
        x_relock++;
        m_cand_valid = 0;
        if (m_fly >= DECIDE && m_k - m_deferred_k == m_fly - DECIDE) c_deferred_relock++;
      end else begin
        if (cfg_relock_count != 0 && count >= cfg_relock_count) begin
          c_relock_blocked++;
          if (decision_now) c_relock_blocked_at_decision++;
        end
        m_cand_valid = 1;
        m_cand = m_fly;
        m_cand_count = count;
        m_cand_k = m_k;
      end
    end
    if (early || missing) m_busy = 1;
    else if (m_xlock && m_num == 0) m_busy = 0;

    e_xing_valid = m_xlock;
    e_bcid = m_num;
    e_hold = m_xlock && in_window(m_num);
    e_busy = m_busy;

    // A lock or re-lock renumbers the predictions with the crossing: the aligner checks the tag of
    // event c+1 and the bunch-group unit reads the map of event c+2 with them from phase 1.
    if (renumbered) begin
      e_next  = 1 % ORBIT;
      e_next2 = 2 % ORBIT;
    end

    // ECR decision of the orbit
    if (m_xlock && m_num == 0) begin
      for (int q = 0; q < PARTS; q++) begin
        bit periodic;
        bit periodic_due;
        int period;
        periodic = cfg_ecr_periodic[q];
        period = cfg_ecr_period[16*q+:16];
        periodic_due = periodic && m_ecr_count[q] == 0;
        if (periodic)
          m_ecr_count[q] = periodic_due ? ((period == 0) ? 0 : period - 1) : m_ecr_count[q] - 1;
        if (m_ecr_taken[q]) c_ecr_carried++;
        m_ecr_due[q] = m_ecr_request[q] || m_ecr_taken[q] || periodic_due;
        m_ecr_taken[q] = m_ecr_request[q] || m_ecr_taken[q];
        m_ecr_request[q] = 0;
        m_ecr_at[q] = cfg_ecr_crossing[12*q+:12];
        m_ecr_before[q] = cfg_ecr_guard_before[8*q+:8];
        m_ecr_after[q] = cfg_ecr_guard_after[8*q+:8];
      end
    end

    // event k
    rec = '{default: 0};
    rec.index = m_k;
    rec.valid = m_xlock;
    if (m_xlock) begin
      rec.bcr = (m_num == cfg_bcr_crossing) && (cfg_bcr_periodic || m_bcr_pending);
      if (rec.bcr) begin
        if (!cfg_bcr_periodic) c_bcr_requested++;
        m_bcr_pending = 0;
      end
      for (int q = 0; q < PARTS; q++) begin
        bit live;
        int low;
        live = m_ecr_due[q] && m_ecr_at[q] < ORBIT;
        if (live && m_num == m_ecr_at[q]) begin
          rec.ecr[q] = 1;
          if (m_ecr_taken[q]) c_ecr_requested++;
          m_ecr_taken[q] = 0;
          if (m_k + m_ecr_after[q] > m_post_until[q]) m_post_until[q] = m_k + m_ecr_after[q];
          else if (m_k + m_ecr_after[q] < m_post_until[q]) c_guard_overlap++;
          if (m_num + m_ecr_after[q] >= ORBIT) c_guard_wrap++;
        end
        low = m_ecr_at[q] - m_ecr_before[q];
        if (low < 0) low = 0;
        rec.guard[q] = (live && m_num >= low && m_num <= m_ecr_at[q]) || (m_k <= m_post_until[q]);
      end
    end
    rec.first = e_first;
    rec.busy = m_busy;
    rec.map = m_map;
    rec.cal = cal_type;
    ring[m_k%EVENTS] = rec;

    // veto results of event k-3
    n = m_k - 3;
    rec = event_at(n);
    if (rec.valid) begin
      for (int q = 0; q < PARTS; q++) begin
        if (rec.ecr[q]) begin
          m_l1_ecr[q]   = (m_l1_ecr[q] + 1) % 256;
          m_l1_event[q] = 0;
        end
        if (res_l1a[q]) begin
          if (rec.ecr[q]) c_l1a_on_ecr++;
          c_l1a++;
          m_l1_event[q] = (m_l1_event[q] + 1) % (1 << 24);
          rec.l1a[q] = 1;
          rec.ttype[8*q+:8] = res_ttype[8*q+:8];
        end
      end
      ring[n%EVENTS] = rec;
    end
  endtask

  task automatic model_clock();
    bit boundary;
    e_tw_valid = 0;
    e_arm_clear = '0;
    boundary = 0;
    decision_now = 0;
    if (!rst_n) begin
      model_reset();
    end else begin
      if (m_plock && (bc_strobe != (m_phase == 0))) begin
        m_phase_errors++;
        x_phase_error++;
        c_error_streak++;
        if (c_error_streak == 3) c_error_runs[(m_phase_errors-3)%2]++;
      end else begin
        c_error_streak = 0;
      end
      // writes that the phase 0 rules of this cycle see
      if (cmd_bcr_request) m_bcr_pending = 1;
      for (int q = 0; q < PARTS; q++) begin
        if (cmd_ecr_request[q]) m_ecr_request[q] = 1;
        if (cfg_ecr_periodic[q] && !m_prev_periodic[q]) m_ecr_count[q] = 0;
        m_prev_periodic[q] = cfg_ecr_periodic[q];
      end

      if (!m_plock) begin
        if (bc_strobe) begin
          m_plock = 1;
          m_phase = 1;
          m_k = 0;
        end
      end else begin
        if (m_phase == 0) model_phase0(orbit_pulse);
        if (m_phase == 9) model_crossing_start(boundary);
        m_phase = (m_phase == 9) ? 0 : m_phase + 1;
      end

      // writes that the decision of this cycle does not see
      if (cmd_lb_close) begin
        if (decision_now) c_close_at_decision++;
        m_close_pending = 1;
      end
      if (cmd_lb_release && !boundary) m_unreleased = 0;
    end
    m_prev_auto = cfg_lb_auto;
    m_prev_lb_orbits = cfg_lb_orbits;
  endtask

  bit model_started = 0;

  always @(posedge clk) begin
    cycle++;
    model_clock();
    model_started <= 1;
  end

  // ===========================================================================================
  // COMPARISON
  // ===========================================================================================

  task automatic compare_words();
    for (int r = 0; r < TW; r++) begin
      if (m_tw_data[16*r+:16] !== e_tw[16*r+:16]) begin
        errors++;
        if (errors <= 30) begin
          $error("cycle %0d crossing %0d: word of port %0d is %04h, expected %04h (event %0d)",
                 cycle, m_k, r, m_tw_data[16*r+:16], e_tw[16*r+:16], m_k - 8);
        end
      end
    end
  endtask

  task automatic compare();
    d_phase_error += ev_phase_error;
    d_early += ev_early_orbit;
    d_missing += ev_missing_orbit;
    d_relock += ev_relock;
    d_closed += ev_block_closed;
    d_waiting += ev_boundary_waiting;

    if (phase_locked !== m_plock) fail("phase_locked", phase_locked, m_plock);
    if (phase !== m_phase[3:0]) fail("phase", phase, m_phase);
    if (xing_valid !== e_xing_valid) fail("xing_valid", xing_valid, e_xing_valid);
    if (xing_bcid !== e_bcid[11:0]) fail("xing_bcid", xing_bcid, e_bcid);
    if (xing_bcid_next !== e_next[11:0]) fail("xing_bcid_next", xing_bcid_next, e_next);
    if (xing_bcid_next2 !== e_next2[11:0]) fail("xing_bcid_next2", xing_bcid_next2, e_next2);
    if (orbit_number !== m_orbit[31:0]) fail("orbit_number", orbit_number, m_orbit);
    if (blk_first !== e_first) fail("blk_first", blk_first, e_first);
    if (blk_decided !== m_decided) fail("blk_decided", blk_decided, m_decided);
    if (blk_swap !== m_swap) fail("blk_swap", blk_swap, m_swap);
    if (blk_number !== m_block[31:0]) fail("blk_number", blk_number, m_block);
    if (host_hold !== e_hold) fail("host_hold", host_hold, e_hold);
    if (lb_arm_clear !== e_arm_clear) fail("lb_arm_clear", lb_arm_clear, e_arm_clear);
    if (st_orbit_busy !== e_busy) fail("st_orbit_busy", st_orbit_busy, e_busy);
    if (dec_valid !== e_dec_valid) fail("dec_valid", dec_valid, e_dec_valid);
    if (dec_blk_first !== e_dec_first) fail("dec_blk_first", dec_blk_first, e_dec_first);
    if (dec_ecr_guard !== e_dec_guard) fail("dec_ecr_guard", dec_ecr_guard, e_dec_guard);
    if (dec_orbit_busy !== e_dec_busy) fail("dec_orbit_busy", dec_orbit_busy, e_dec_busy);
    if (m_tw_valid !== e_tw_valid) fail("m_tw_valid", m_tw_valid, e_tw_valid);
    compare_words();

    if (st_phase_errors !== m_phase_errors[31:0])
      fail("PHASE_ERRORS", st_phase_errors, m_phase_errors);
    if (st_early_orbits !== m_early[31:0]) fail("EARLY_ORBITS", st_early_orbits, m_early);
    if (st_missing_orbits !== m_missing[31:0]) fail("MISSING_ORBITS", st_missing_orbits, m_missing);
    if (st_relocks !== m_relocks[31:0]) fail("RELOCKS", st_relocks, m_relocks);

    // registers the spec ties to no phase are compared away from phases 0 and 1
    if (m_plock && m_phase >= 2) begin
      if (st_bcr_pending !== m_bcr_pending) fail("BCR pending", st_bcr_pending, m_bcr_pending);
      for (int q = 0; q < PARTS; q++) begin
        bit pending;
        logic [31:0] l1id;
        pending = m_ecr_request[q] || m_ecr_taken[q];
        l1id = {m_l1_ecr[q][7:0], m_l1_event[q][23:0]};
        if (st_ecr_pending[q] !== pending)
          fail($sformatf("ECR %0d pending", q), st_ecr_pending[q], pending);
        if (st_l1id[32*q+:32] !== l1id) fail($sformatf("L1ID %0d", q), st_l1id[32*q+:32], l1id);
      end
      if (st_lb_waiting !== m_waiting) fail("LB waiting", st_lb_waiting, m_waiting);
      if (st_lb_unreleased !== m_unreleased) fail("LB unreleased", st_lb_unreleased, m_unreleased);
      if (st_lb_close_pending !== m_close_pending)
        fail("LB close pending", st_lb_close_pending, m_close_pending);
      if (st_lb_closed_number !== m_closed_number[31:0]) begin
        fail("LB_CLOSED_NUMBER", st_lb_closed_number, m_closed_number);
      end
      if (st_lb_closed_first_orbit !== m_closed_first[31:0]) begin
        fail("LB_CLOSED_FIRST_ORBIT", st_lb_closed_first_orbit, m_closed_first);
      end
      if (st_lb_closed_orbits !== m_closed_orbits[31:0]) begin
        fail("LB_CLOSED_ORBITS", st_lb_closed_orbits, m_closed_orbits);
      end
    end
    if (m_phase == 5) begin
      if (d_phase_error != x_phase_error) fail("phase error pulses", d_phase_error, x_phase_error);
      if (d_early != x_early) fail("early orbit pulses", d_early, x_early);
      if (d_missing != x_missing) fail("missing orbit pulses", d_missing, x_missing);
      if (d_relock != x_relock) fail("relock pulses", d_relock, x_relock);
      if (d_closed != x_closed) fail("block closed pulses", d_closed, x_closed);
      if (d_waiting != x_waiting) fail("boundary waiting pulses", d_waiting, x_waiting);
    end
  endtask

  always @(negedge clk) begin
    if (model_started) compare();
  end

  // ===========================================================================================
  // STIMULUS
  // ===========================================================================================

  // machine: the true crossing and phase of the accelerator
  int w_phase = 0;
  int w_bcid = 0;
  bit w_strobes = 0;
  bit w_pulses = 0;
  bit w_skip_pulse = 0;  // next machine orbit has no pulse
  int w_early_at = -1;  // one early pulse at this machine crossing
  int w_shift = 0;  // machine crossing jumps by this at the next crossing
  bit w_slip = 0;  // machine phase stands still for one cycle
  int w_missing_rate = 0;  // per mille of orbits without a pulse
  int w_early_rate = 0;  // per million crossings with an early pulse
  int w_glitch_rate = 0;  // per million cycles with a strobe glitch
  int w_stray_rate = 0;  // per million cycles with a pulse away from phase 0
  int w_invert_from = -1;  // machine phase that starts a run of inverted strobes
  int w_invert_left = 0;  // cycles of the run still to come

  // software behind the register file
  int s_rate = 0;  // per million cycles with a random register write
  bit s_release = 1;  // release closed blocks
  int s_release_max = 2 * CYCLES_PER_ORBIT;
  int s_release_wait = 0;
  bit s_close_wanted = 0;
  bit s_release_wanted = 0;
  bit s_arm_wanted = 0;
  bit [6:0] s_arm_value = '0;
  bit s_map_wanted = 0;
  bit [2*TW-1:0] s_map_value = '0;
  bit s_first_access = 0;  // accesses in the first cycle after reset
  bit rst_n_seen = 0;

  // directed writes at a crossing and phase: [0] BCR request, [1] ECR request of partition
  // d_part, [2] ECR periodic rise of d_part, [3] close request, [4] release
  bit [4:0] d_armed = '0;
  int d_crossing[5];
  int d_phase[5];
  int d_part = 0;
  int d_fired[5];

  // veto and calibration stand-ins
  int v_l1a_rate = 300;  // per mille

  function automatic bit chance(int rate, int scale);
    return ($urandom % scale) < rate;
  endfunction

  function automatic int pick_crossing();
    case ($urandom % 6)
      0: return $urandom % 3;
      1: return ORBIT - 1 - ($urandom % 3);
      2: return DECIDE + ($urandom % 3) - 1;
      3: return ORBIT + ($urandom % 4);
      default: return $urandom % ORBIT;
    endcase
  endfunction

  task automatic machine_step();
    if (w_slip) begin
      w_slip = 0;
    end else begin
      w_phase++;
      if (w_phase == 10) begin
        w_phase = 0;
        w_bcid  = (w_bcid + 1 + w_shift) % ORBIT;
        w_shift = 0;
      end
    end
    bc_strobe   <= w_strobes && (w_phase == 0);
    orbit_pulse <= 1'b0;
    if (w_strobes && chance(w_glitch_rate, 1000000)) bc_strobe <= !(w_phase == 0);
    if (w_strobes && w_invert_left > 0 && (w_invert_from < 0 || w_phase == w_invert_from)) begin
      bc_strobe <= !(w_phase == 0);
      w_invert_from = -1;
      w_invert_left--;
    end
    if (w_pulses && w_phase == 0) begin
      if (w_bcid == 0) begin
        if (w_skip_pulse || chance(w_missing_rate, 1000)) w_skip_pulse = 0;
        else orbit_pulse <= 1'b1;
      end else if (w_bcid == w_early_at) begin
        orbit_pulse <= 1'b1;
        w_early_at = -1;
      end else if (chance(w_early_rate, 1000000)) begin
        orbit_pulse <= 1'b1;
      end
    end else if (w_pulses && chance(w_stray_rate, 1000000)) begin
      orbit_pulse <= 1'b1;
    end
  endtask

  task automatic random_write();
    int q;
    q = $urandom % PARTS;
    case ($urandom % 16)
      0: cfg_relock_count <= ($urandom % 4 == 0) ? $urandom % 16 : 1 + $urandom % 3;
      1: cfg_bcr_crossing <= pick_crossing();
      2: cfg_bcr_periodic <= $urandom % 2;
      3: cmd_bcr_request <= 1'b1;
      4: cfg_ecr_crossing[12*q+:12] <= pick_crossing();
      5: cfg_ecr_periodic[q] <= $urandom % 2;
      6: cmd_ecr_request[q] <= 1'b1;
      7: cfg_ecr_period[16*q+:16] <= $urandom % 4;
      8: cfg_ecr_guard_before[8*q+:8] <= ($urandom % 2) ? $urandom % 4 : $urandom % 256;
      9: cfg_ecr_guard_after[8*q+:8] <= ($urandom % 2) ? $urandom % 4 : $urandom % 256;
      10: cfg_lb_auto <= $urandom % 2;
      11: cfg_lb_orbits <= $urandom % 4;
      12: s_close_wanted = 1;
      13: begin
        s_arm_wanted = 1;
        s_arm_value  = $urandom;
      end
      14: begin
        s_map_wanted = 1;
        s_map_value  = {$urandom, $urandom};
      end
      default: s_release = $urandom % 4 != 0;
    endcase
  endtask

  task automatic software_step();
    cmd_bcr_request <= 1'b0;
    cmd_ecr_request <= '0;
    cmd_lb_close    <= 1'b0;
    cmd_lb_release  <= 1'b0;

    // the register file resets with the core
    if (!rst_n) begin
      cfg_relock_count     <= 4'd3;
      cfg_bcr_crossing     <= '0;
      cfg_bcr_periodic     <= 1'b0;
      cfg_ecr_crossing     <= '0;
      cfg_ecr_periodic     <= '0;
      cfg_ecr_period       <= '0;
      cfg_ecr_guard_before <= '0;
      cfg_ecr_guard_after  <= '0;
      cfg_lb_auto          <= 1'b0;
      cfg_lb_orbits        <= 24'd1;
      cfg_lb_arm           <= '0;
      cfg_port_partition   <= '0;
      s_close_wanted = 0;
      s_release_wanted = 0;
      s_arm_wanted = 0;
      s_map_wanted = 0;
      rst_n_seen = 0;
      return;
    end

    // accesses in the first cycle after reset
    if (!rst_n_seen) begin
      rst_n_seen = 1;
      if (s_first_access) begin
        cmd_bcr_request <= 1'b1;
        cmd_ecr_request <= '1;
        cmd_lb_close    <= 1'b1;
        cfg_ecr_periodic <= '1;
        cfg_bcr_periodic <= 1'b1;
      end
    end

    if (lb_arm_clear != 0) cfg_lb_arm <= cfg_lb_arm & ~lb_arm_clear;

    if (chance(s_rate, 1000000)) random_write();

    // directed writes
    for (int i = 0; i < 5; i++) begin
      if (d_armed[i] && xing_valid && xing_bcid == d_crossing[i] && phase == d_phase[i]) begin
        d_armed[i] = 0;
        d_fired[i]++;
        case (i)
          0: cmd_bcr_request <= 1'b1;
          1: cmd_ecr_request[d_part] <= 1'b1;
          2: cfg_ecr_periodic[d_part] <= 1'b1;
          3: s_close_wanted = 1;
          default: s_release_wanted = 1;
        endcase
      end
    end

    // closed blocks are released after a while
    if (st_lb_unreleased && s_release) begin
      if (s_release_wait == 0) s_release_wait = 1 + $urandom % s_release_max;
      else if (--s_release_wait == 0) s_release_wanted = 1;
    end

    // writes that the register file holds in the hold window
    if (!`TB_LB_HOLD && lb_arm_clear == 0) begin
      if (s_close_wanted) cmd_lb_close <= 1'b1;
      if (s_release_wanted) cmd_lb_release <= 1'b1;
      if (s_arm_wanted) cfg_lb_arm <= s_arm_value;
      s_close_wanted = 0;
      s_release_wanted = 0;
      s_arm_wanted = 0;
    end
    if (!host_hold && s_map_wanted) begin
      cfg_port_partition <= s_map_value;
      s_map_wanted = 0;
    end
  endtask

  task automatic veto_step();
    if (phase_locked && phase == 0) begin
      for (int q = 0; q < PARTS; q++) begin
        res_l1a[q] <= chance(v_l1a_rate, 1000);
        res_ttype[8*q+:8] <= ($urandom % 4 == 0) ? 8'd0 : $urandom;
      end
      for (int r = 0; r < TW; r++) begin
        cal_type[3*r+:3] <= ($urandom % 2) ? 3'd0 : $urandom;
      end
    end
  endtask

  always @(negedge clk) begin
    machine_step();
    software_step();
    veto_step();
  end

  // ===========================================================================================
  // SCENARIO
  // ===========================================================================================

  longint watchdog_limit;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  task automatic wait_orbits(int orbits);
    repeat (orbits * CYCLES_PER_ORBIT) @(posedge clk);
  endtask

  task automatic wait_crossing(int number, int ph);
    do @(negedge clk); while (!(xing_valid && xing_bcid == number && phase == ph));
  endtask

  task automatic core_reset(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic directed(int kind, int number, int ph);
    d_crossing[kind] = number;
    d_phase[kind] = ph;
    d_armed[kind] = 1;
    do @(negedge clk); while (d_armed[kind]);
  endtask

  task automatic set_ecr(int q, int at, bit periodic, int period, int lead, int trail);
    cfg_ecr_crossing[12*q+:12] <= at;
    cfg_ecr_periodic[q] <= periodic;
    cfg_ecr_period[16*q+:16] <= period;
    cfg_ecr_guard_before[8*q+:8] <= lead;
    cfg_ecr_guard_after[8*q+:8] <= trail;
  endtask

  // A quiet, fully configured run: BCR every orbit, ECRs, automatic blocks.
  task automatic configure_normal();
    @(negedge clk);
    cfg_bcr_crossing <= $urandom % ORBIT;
    cfg_bcr_periodic <= 1'b1;
    for (int q = 0; q < PARTS; q++) begin
      set_ecr(q, pick_crossing(), 1'b1, q, $urandom % 8, $urandom % 8);
    end
    set_ecr(0, ORBIT - 2, 1'b1, 1, 2, 5);
    if (PARTS > 1) set_ecr(1, 1, 1'b1, 2, 4, 3);
    cfg_lb_auto   <= 1'b1;
    cfg_lb_orbits <= 24'd1;
    s_map_wanted = 1;
    s_map_value  = {$urandom, $urandom};
    s_arm_wanted = 1;
    s_arm_value  = 7'h7F;
  endtask

  task automatic quiet_world();
    w_missing_rate = 0;
    w_early_rate   = 0;
    w_glitch_rate  = 0;
    w_stray_rate   = 0;
    s_rate         = 0;
  endtask

  // The machine moves in crossing SHIFT_AT so that its pulse comes with flywheel crossing
  // ORBIT-shift, while a boundary is due every orbit. A pulse re-locks when its count reaches
  // relock_count, except the first one, which meets a boundary decided with no candidate armed.
  // The next decision is deferred, so the second pulse re-locks. The busy clears one orbit after
  // the re-lock.
  task automatic relock_near_decision(int count, int shift);
    longint early;
    longint missing;
    longint relocks;
    int pulses;
    cfg_relock_count <= count;
    cfg_lb_auto <= 1'b1;
    cfg_lb_orbits <= 24'd1;
    wait_orbits(2);
    wait_crossing(SHIFT_AT, 5);
    if (st_orbit_busy) $error("re-lock at ORBIT-%0d: orbit-error busy before the move", shift);
    early   = st_early_orbits;
    missing = st_missing_orbits;
    relocks = st_relocks;
    w_shift = shift;
    pulses  = (count < 2) ? 2 : count;
    wait_orbits(pulses + 2);
    early   = st_early_orbits - early;
    missing = st_missing_orbits - missing;
    relocks = st_relocks - relocks;
    $display("re-lock at ORBIT-%0d, relock_count %0d: EARLY +%0d, MISSING +%0d, RELOCKS +%0d",
             shift, count, early, missing, relocks);
    if (early != pulses || missing != pulses - 1 || relocks != 1 || st_orbit_busy) begin
      errors++;
      $error("re-lock at ORBIT-%0d, relock_count %0d: expected EARLY +%0d, MISSING +%0d, %s",
             shift, count, pulses, pulses - 1, "RELOCKS +1 and the busy clear");
    end
  endtask

  // For eight orbits the pulse leaves crossing 0 and comes at ORBIT-2 and ORBIT-1 in turn, under
  // relock_count 2. Each pulse starts a fresh candidate of count 1, so every decision point after
  // the first finds a re-lock armed that never comes. Only every other decision may be deferred,
  // so a due block closes at least every second orbit.
  task automatic pulse_hops(bit by_close);
    longint early;
    longint missing;
    longint relocks;
    longint first_block;
    longint block;
    int quiet;
    cfg_relock_count <= 4'd2;
    cfg_lb_auto <= !by_close;
    cfg_lb_orbits <= 24'd1;
    wait_orbits(2);
    wait_crossing(SHIFT_AT, 5);
    if (st_orbit_busy) $error("hopping pulse: orbit-error busy before the first hop");
    early = st_early_orbits;
    missing = st_missing_orbits;
    relocks = st_relocks;
    first_block = blk_number;
    block = blk_number;
    quiet = 0;
    for (int n = 0; n < 8; n++) begin
      w_skip_pulse = 1;
      w_early_at   = ORBIT - 2 + n % 2;
      if (by_close) s_close_wanted = 1;
      wait_crossing(SHIFT_AT, 5);
      quiet = (blk_number == block) ? quiet + 1 : 0;
      block = blk_number;
      if (quiet >= 2) begin
        errors++;
        $error("hopping pulse (%s): no block closed in orbits %0d and %0d",
               by_close ? "close requests" : "automatic blocks", n - 1, n);
      end
    end
    early   = st_early_orbits - early;
    missing = st_missing_orbits - missing;
    relocks = st_relocks - relocks;
    $display("hopping pulse (%s): blocks +%0d, EARLY +%0d, MISSING +%0d, RELOCKS +%0d",
             by_close ? "close requests" : "automatic blocks", blk_number - first_block, early,
             missing, relocks);
    if (blk_number - first_block < 4 || early != 8 || missing != 8 || relocks != 0) begin
      errors++;
      $error("hopping pulse: expected at least 4 blocks, EARLY +8, MISSING +8 and RELOCKS +0");
    end
    wait_orbits(2);
  endtask

  // The strobe is inverted for a run of cycles from a machine phase, so every cycle of the run is
  // a phase error and the count steps in consecutive cycles.
  task automatic strobe_run(int from, int cycles);
    logic [31:0] first;
    logic [31:0] added;
    do @(negedge clk); while (phase != 4'd5);
    first = st_phase_errors;
    w_invert_from = from;
    w_invert_left = cycles;
    repeat (cycles + 20) @(negedge clk);
    added = st_phase_errors - first;
    if (added != cycles) begin
      errors++;
      $error("strobe inverted for %0d cycles from phase %0d: PHASE_ERRORS +%0d, expected +%0d",
             cycles, from, added, cycles);
    end
  endtask

  // Each orbit has an early pulse and no pulse at crossing 0 under relock_count 0, then each orbit
  // the machine moves ahead by five crossings under relock_count 1, which re-locks once. The
  // moves come in crossing 1, so that the machine never skips its crossing 0.
  task automatic count_carries(int orbits);
    logic [31:0] early;
    logic [31:0] missing;
    logic [31:0] relocks;
    quiet_world();
    s_release = 1;
    s_release_max = 1;
    cfg_lb_auto <= 1'b1;
    cfg_lb_orbits <= 24'd1;
    cfg_relock_count <= 4'd0;
    wait_orbits(1);
    early   = st_early_orbits;
    missing = st_missing_orbits;
    relocks = st_relocks;
    repeat (orbits) begin
      wait_crossing(1, 5);
      w_skip_pulse = 1;
      w_early_at   = ORBIT / 2;
    end
    wait_orbits(2);
    cfg_relock_count <= 4'd1;
    repeat (orbits) begin
      wait_crossing(1, 5);
      w_shift = 5;
    end
    wait_orbits(2);
    early   = st_early_orbits - early;
    missing = st_missing_orbits - missing;
    relocks = st_relocks - relocks;
    $display("count carries: EARLY +%0d, MISSING +%0d, RELOCKS +%0d, orbit %0d, block %0d", early,
             missing, relocks, orbit_number, blk_number);
    if (early != 2 * orbits || missing != orbits || relocks != orbits) begin
      errors++;
      $error("count carries: expected EARLY +%0d, MISSING +%0d and RELOCKS +%0d", 2 * orbits,
             orbits, orbits);
    end
    if (st_early_orbits < 256 || st_missing_orbits < 256 || st_relocks < 256 ||
        orbit_number < 256 || blk_number < 256)
      $error("coverage: counts short of 256 after the carries");
    s_release_max = 2 * CYCLES_PER_ORBIT;
  endtask

  int orbits_main;
  int seed;

  initial begin
    if (!$value$plusargs("orbits=%d", orbits_main)) orbits_main = `TB_ORBITS;
    watchdog_limit = (orbits_main + 200) * CYCLES_PER_ORBIT + 200000;
    $display("timing unit test: ORBIT=%0d PARTS=%0d TW_PORTS=%0d orbits=%0d", ORBIT, PARTS, TW,
             orbits_main);

    // LOCK
    // Nothing for a while, then strobes, then the first orbit pulse together with the first strobe.
    core_reset(4);
    repeat (37) @(negedge clk);
    w_phase = 9;
    w_bcid = ORBIT - 1;
    w_strobes = 1;
    w_pulses = 1;
    wait_orbits(2);
    if (c_locks != 1) $error("crossing lock not seen (%0d)", c_locks);

    // NORMAL RUNNING
    configure_normal();
    wait_orbits(3);

    // BCR AND ECR REQUESTS AT THEIR CROSSING
    cfg_bcr_periodic <= 1'b0;
    cfg_bcr_crossing <= 12'd5;
    directed(0, 5, 0);  // served at once
    directed(0, 5, 1);  // served in the next orbit
    wait_orbits(1);
    cfg_ecr_period[15:0] <= 16'd3;
    wait_orbits(1);
    while (m_ecr_count[0] == 0) wait_orbits(1);
    cfg_ecr_periodic[0] <= 1'b0;  // stops with the periodic count away from zero
    cfg_ecr_crossing[11:0] <= 12'd3;
    wait_orbits(1);
    d_part = 0;
    directed(1, 0, 0);  // served in this orbit
    directed(1, 0, 1);  // served in the next orbit
    directed(2, 0, 0);  // periodic from this orbit
    wait_orbits(2);
    cfg_ecr_periodic[0] <= 1'b0;
    wait_orbits(1);
    directed(2, 0, 1);  // periodic from the next orbit
    wait_orbits(2);

    // ECR AT A CROSSING BEYOND THE ORBIT, THEN BACK
    set_ecr(0, ORBIT + 1, 1'b0, 0, 3, 3);
    d_part = 0;
    directed(1, 4, 4);
    wait_orbits(2);
    cfg_ecr_crossing[11:0] <= 12'd2;
    wait_orbits(2);

    // GUARD WINDOWS THAT OVERLAP
    // The window after an ECR at the end of one orbit outlasts the short one of the next ECR.
    set_ecr(0, ORBIT - 1, 1'b1, 1, 2, 40);
    wait_orbits(2);
    wait_crossing(5, 5);
    cfg_ecr_crossing[11:0]   <= 12'd10;
    cfg_ecr_guard_after[7:0] <= 8'd2;
    wait_orbits(2);

    // ORBIT ERRORS
    cfg_relock_count <= 4'd3;
    w_early_at = ORBIT / 2;  // single early pulse
    wait_orbits(2);
    w_skip_pulse = 1;  // single missing pulse
    wait_orbits(2);
    w_shift = ORBIT / 3;  // machine jumps: re-lock after three orbits
    wait_orbits(5);
    cfg_relock_count <= 4'd1;
    w_shift = 5;  // re-lock at once
    wait_orbits(2);
    cfg_relock_count <= 4'd2;
    w_shift = 7;
    wait_orbits(1);
    w_skip_pulse = 1;  // candidate broken by a missing pulse
    wait_orbits(4);
    cfg_relock_count <= 4'd0;  // never re-locks
    w_shift = ORBIT - 6;
    wait_orbits(3);
    cfg_relock_count <= 4'd4;
    wait_orbits(5);

    // RE-LOCK NEAR THE DECISION
    // Blocks of one orbit, each released as soon as it closes, with the pulse moved to crossing
    // ORBIT-2, ORBIT-1 and ORBIT-3 (the decision cycle).
    s_release = 1;
    s_release_max = 1;
    relock_near_decision(1, 2);
    relock_near_decision(1, 1);
    relock_near_decision(1, 3);
    relock_near_decision(2, 1);
    relock_near_decision(3, 2);
    pulse_hops(0);
    pulse_hops(1);
    s_release_max = 2 * CYCLES_PER_ORBIT;

    // SEQUENCER
    // A close written in the last cycle before the hold window is decided in this orbit; one
    // written in the first cycle of the window waits for the next orbit.
    quiet_world();
    s_release = 0;
    cfg_lb_auto <= 1'b0;
    wait_orbits(1);
    directed(4, 10, 0);
    s_arm_wanted = 1;
    s_arm_value  = 7'h55;
    directed(3, HOLD_FROM - 1, 9);
    wait_orbits(1);
    directed(4, 10, 0);
    s_arm_wanted = 1;
    s_arm_value  = 7'h2B;
    directed(3, HOLD_FROM, 0);
    wait_orbits(2);
    // Block due but not released: it waits, then a release lets the next decision take it.
    directed(3, HOLD_TO + 1, 3);
    wait_orbits(2);
    directed(4, HOLD_TO + 2, 2);
    wait_orbits(2);
    // A second close in the cycle of a decision is kept for the next orbit.
    directed(4, 10, 0);
    directed(3, 2, 0);
    directed(3, DECIDE, 0);
    wait_orbits(1);
    directed(4, 10, 0);
    wait_orbits(2);
    cfg_lb_auto   <= 1'b1;
    cfg_lb_orbits <= 24'd3;
    s_release = 1;
    wait_orbits(7);
    cfg_lb_orbits <= 24'd0;
    wait_orbits(2);

    // RESET IN MID-TRAFFIC
    s_rate = 20000;
    wait_orbits(1);
    repeat ($urandom % CYCLES_PER_ORBIT) @(negedge clk);
    s_first_access = 1;
    core_reset(3 + $urandom % 5);
    wait_orbits(2);
    configure_normal();
    wait_orbits(2);

    // PHASE ERRORS
    w_glitch_rate = 200;
    wait_orbits(2);
    w_glitch_rate = 0;
    w_slip = 1;  // the phase stays wrong until a core reset
    wait_orbits(2);
    core_reset(2);
    wait_orbits(2);
    configure_normal();

    // PHASE ERRORS IN A ROW
    // Strobes held high from phase 1 for 1 to 9 cycles, then runs that take in a missing strobe
    // at phase 0.
    for (int cycles = 1; cycles <= 9; cycles++) strobe_run(1, cycles);
    strobe_run(0, 3);
    strobe_run(7, 12);
    strobe_run(3, 25);
    wait_orbits(1);

    // COUNTS PAST A BYTE
    // Only at the short orbits, where 514 orbits take little time.
    if (ORBIT <= 100) count_carries(257);

    // RANDOM
    s_rate         = 3000;
    w_missing_rate = 30;
    w_early_rate   = 200000 / ORBIT;
    w_stray_rate   = 20;
    w_glitch_rate  = 2;
    repeat (orbits_main) begin
      wait_orbits(1);
      if (chance(100, 1000)) w_shift = $urandom % ORBIT;
      if (chance(30, 1000)) begin
        repeat ($urandom % CYCLES_PER_ORBIT) @(negedge clk);
        core_reset(1 + $urandom % 4);
        configure_normal();
      end
    end
    quiet_world();
    wait_orbits(2);

    // COVERAGE OF THE CASES ABOVE
    $display(
        "locks %0d, early %0d, missing %0d, relocks %0d (blocked %0d, %0d in a decision cycle)",
        c_locks, x_early, x_missing, x_relock, c_relock_blocked, c_relock_blocked_at_decision);
    $display("decisions deferred %0d, followed by their re-lock %0d, decided while armed %0d",
             c_deferred, c_deferred_relock, c_decided_armed);
    $display(
        "phase errors %0d, runs of three or more from an even count %0d, from an odd count %0d",
        x_phase_error, c_error_runs[0], c_error_runs[1]);
    $display("blocks closed %0d (close requests %0d, waited %0d, REGS swaps %0d)", x_closed,
             c_close_decided, c_waited, c_boundary_swap_regs);
    $display("BCR by request %0d, ECR by request %0d (carried %0d), L1As %0d, on an ECR %0d",
             c_bcr_requested, c_ecr_requested, c_ecr_carried, c_l1a, c_l1a_on_ecr);
    $display(
        "guard windows past the orbit end %0d, kept over a shorter one %0d, closes in a decision cycle %0d",
        c_guard_wrap, c_guard_overlap, c_close_at_decision);
    if (c_locks < 3) $error("coverage: crossing locks %0d", c_locks);
    if (x_early == 0 || x_missing == 0 || x_relock < 3) $error("coverage: orbit errors");
    if (c_relock_blocked == 0) $error("coverage: no re-lock blocked by a decided boundary");
    if (c_relock_blocked_at_decision == 0)
      $error("coverage: no re-lock blocked in a decision cycle");
    if (c_deferred_relock == 0) $error("coverage: no re-lock after a deferred decision");
    if (c_decided_armed == 0) $error("coverage: no decision with a re-lock armed");
    if (x_phase_error == 0) $error("coverage: no phase error");
    if (c_error_runs[0] == 0 || c_error_runs[1] == 0)
      $error("coverage: no run of three phase errors from an even and from an odd count");
    if (c_close_decided < 2 || c_waited == 0 || c_boundary_swap_regs == 0)
      $error("coverage: sequencer");
    if (c_bcr_requested < 2 || c_ecr_requested < 2) $error("coverage: requests");
    if (c_l1a_on_ecr == 0) $error("coverage: no L1A on an ECR crossing");
    if (c_guard_wrap == 0) $error("coverage: no guard window past the orbit end");
    if (c_guard_overlap == 0) $error("coverage: no guard window kept over a shorter one");
`ifdef TB_LB_THROUGH_HOLD
    if (c_close_at_decision == 0) $error("coverage: no close request in a decision cycle");
`endif
    for (int i = 0; i < 5; i++) begin
      if (d_fired[i] == 0) $error("coverage: directed write %0d never fired", i);
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", errors);
    $finish;
  end

endmodule
