// Generators unit test at a short orbit and at the full orbit, against a model of the specification.
module gen_env #(
    parameter int ORBIT = 24,
    parameter int ORBITS = 40,
    parameter int RESET_ORBIT = -1,
    parameter int RELOCK_ORBIT = -1,
    parameter string NAME = "short"
) (
    input  logic clk,
    output bit   done
);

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

  logic [4*32-1:0] cfg_rgen_seed;
  logic [4*24-1:0] cfg_rgen_thresh;
  logic [2*16-1:0] cfg_pgen_period;
  logic [2*12-1:0] cfg_pgen_start;
  logic [5:0] gen_bits;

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

  gctp_generators #(
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_bcid_next(xing_bcid_next),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .cfg_rgen_seed(cfg_rgen_seed),
      .cfg_rgen_thresh(cfg_rgen_thresh),
      .cfg_pgen_period(cfg_pgen_period),
      .cfg_pgen_start(cfg_pgen_start),
      .gen_bits(gen_bits)
  );

  // MODEL
  bit [31:0] m_y[4];
  bit m_y_known[4];
  bit [23:0] m_thresh[4];
  bit [15:0] m_period[2];
  bit [11:0] m_start[2];
  bit m_started[2];
  bit [15:0] m_count[2];

  int errors = 0;
  int checks = 0;
  int rng_checks = 0;
  int fires[6];
  int quiet[6];
  int period_one_fires = 0;
  int wrap_fires = 0;

  function automatic bit [31:0] xorshift(bit [31:0] y);
    y = y ^ (y << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  task automatic model_reset();
    for (int g = 0; g < 4; g++) begin
      m_y_known[g] = 0;
      m_thresh[g]  = 0;
    end
    for (int j = 0; j < 2; j++) begin
      m_period[j]  = 0;
      m_start[j]   = 0;
      m_started[j] = 0;
      m_count[j]   = 0;
    end
  endtask

  task automatic expect_bit(int index, bit expected, int c, string what);
    checks++;
    if (gen_bits[index] !== expected) begin
      errors++;
      $error("%s: crossing %0d (number %0d) %s bit %0d is %b, expected %b", NAME, c,
             u_sched.h_bcid[c], what, index, gen_bits[index], expected);
    end
    if (expected) fires[index]++;
    else quiet[index]++;
  endtask

  // One call per phase-locked crossing c, in phase 5
  task automatic model_crossing(int c);
    bit event_now;
    bit swap_regs;
    int number;
    bit fire;
    bit [31:0] seed;
    if (c < u_sched.lock_xc) return;
    event_now = u_sched.h_valid[c];
    swap_regs = u_sched.h_first[c] && u_sched.h_swap[c][0];

    // random generators step on every crossing
    for (int g = 0; g < 4; g++) begin
      if (event_now && swap_regs) begin
        seed = cfg_rgen_seed[32*g+:32];
        m_y[g] = (seed == 0) ? 32'h6B8B4567 : seed;
        m_y_known[g] = 1;
        m_thresh[g] = cfg_rgen_thresh[24*g+:24];
      end
      // nothing is prepared in the crossing of the phase lock, whose phase 0 precedes the lock
      if (c > u_sched.lock_xc + 1) m_y[g] = xorshift(m_y[g]);
      if (event_now && (m_y_known[g] || m_thresh[g] == 0)) begin
        rng_checks++;
        expect_bit(g, m_y_known[g] && (m_y[g][31:8] < m_thresh[g]), c, "random");
      end
    end

    // periodic generators act on events
    if (!event_now) return;
    number = (c > u_sched.lock_xc && u_sched.h_valid[c-1]) ? u_sched.h_next[c-1] : u_sched.h_bcid[c];
    for (int j = 0; j < 2; j++) begin
      if (swap_regs) begin
        m_started[j] = 0;
        m_period[j]  = cfg_pgen_period[16*j+:16];
        m_start[j]   = cfg_pgen_start[12*j+:12];
      end
      fire = 0;
      if (m_period[j] == 0) begin
        m_started[j] = 0;
      end else if (number == m_start[j]) begin
        fire = 1;
        m_started[j] = 1;
        m_count[j] = 1;
      end else if (m_started[j]) begin
        if (m_count[j] == m_period[j]) begin
          fire = 1;
          m_count[j] = 1;
        end else begin
          m_count[j]++;
        end
      end
      if (fire && m_period[j] == 1 && number != m_start[j]) period_one_fires++;
      if (fire && number < m_start[j]) wrap_fires++;
      expect_bit(4 + j, fire, c, "periodic");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && phase_locked && phase == 4'd5) model_crossing(u_sched.xc);
  end

  // STIMULUS
  task automatic wait_number(int number);
    do
      @(posedge clk);
    while (!(phase_locked && phase == 4'd1 && xing_valid && xing_bcid == number));
  endtask

  task automatic shadow_reset();
    cfg_rgen_seed   = '0;
    cfg_rgen_thresh = '0;
    cfg_pgen_period = '0;
    cfg_pgen_start  = '0;
  endtask

  task automatic lock_up(bit at_once);
    // at once: phase and crossing lock in the first cycle after reset
    if (!at_once) repeat ($urandom_range(1, 40)) @(posedge clk);
    u_sched.want_phase_lock = 1;
    if (!at_once) repeat ($urandom_range(1, 5) * 10) @(posedge clk);
    u_sched.want_xing_lock = 1;
    wait_number(0);
  endtask

  // Shadow contents for orbit k; directed cases first, then random ones
  task automatic choose_config(int k);
    bit [31:0] seed;
    bit [23:0] thresh;
    for (int g = 0; g < 4; g++) begin
      seed = $urandom();
      if ((k + g) % 5 == 0) seed = 0;
      case ((k + g) % 4)
        0: thresh = $urandom_range(0, 24'hFFFFFF);
        1: thresh = 24'hFFFFFF;
        2: thresh = (k % 3 == 0) ? 24'd0 : 24'h800000;
        default: thresh = $urandom_range(0, 24'h0FFFFF);
      endcase
      // a threshold equal to the first stepped state must not fire
      if ((k + g) % 7 == 1) thresh = xorshift((seed == 0) ? 32'h6B8B4567 : seed) >> 8;
      cfg_rgen_seed[32*g+:32]   = seed;
      cfg_rgen_thresh[24*g+:24] = thresh;
    end
    case (k)
      0: begin
        cfg_pgen_period = {16'd0, 16'd1};
        cfg_pgen_start  = {12'd5, 12'd0};
      end
      1: begin
        cfg_pgen_period = {16'(ORBIT + 5), 16'd3};
        cfg_pgen_start  = {12'd1, 12'(ORBIT - 2)};
      end
      2: begin
        cfg_pgen_period = {16'd2, 16'd7};
        cfg_pgen_start  = {12'(ORBIT - 1), 12'd3};
      end
      3: begin
        cfg_pgen_period = {16'(ORBIT / 3), 16'd1};
        cfg_pgen_start  = {12'(ORBIT / 2), 12'(ORBIT - 1)};
      end
      default: begin
        for (int j = 0; j < 2; j++) begin
          case ($urandom_range(
              0, 5
          ))
            0: cfg_pgen_period[16*j+:16] = 0;
            1: cfg_pgen_period[16*j+:16] = 1;
            2: cfg_pgen_period[16*j+:16] = $urandom_range(2, 9);
            3: cfg_pgen_period[16*j+:16] = $urandom_range(ORBIT / 2, 2 * ORBIT);
            4: cfg_pgen_period[16*j+:16] = 16'hFFFF;
            default: cfg_pgen_period[16*j+:16] = $urandom_range(2, ORBIT);
          endcase
          cfg_pgen_start[12*j+:12] = $urandom_range(0, ORBIT - 1);
        end
      end
    endcase
  endtask

  initial begin
    int k;
    bit [6:0] swap;
    rst_n = 0;
    shadow_reset();
    model_reset();
    repeat (7) @(posedge clk);
    rst_n = 1;
    lock_up(0);
    for (k = 0; k < ORBITS; k++) begin
      wait_number(6);
      // every fourth orbit has no boundary, every fifth swaps other groups only
      if (k % 4 != 3 && k != RELOCK_ORBIT) begin
        choose_config(k);
        swap = 7'($urandom_range(0, 127));
        swap[0] = (k % 5 != 4);
        u_sched.want_swap = swap;
        u_sched.want_boundary = 1;
      end else if (k % 8 == 3) begin
        // changes in the shadow alone must not show
        choose_config(k + 100);
      end
      if (k == RELOCK_ORBIT) begin
        wait_number(ORBIT / 2);
        u_sched.want_relock = 1;
      end
      if (k == RESET_ORBIT) begin
        wait_number(ORBIT / 2 + 1);
        repeat ($urandom_range(0, 9)) @(posedge clk);
        rst_n = 0;
        shadow_reset();
        model_reset();
        repeat (3) @(posedge clk);
        rst_n = 1;
        lock_up(1);
      end
    end
    wait_number(0);
    wait_number(ORBIT / 2);
    $display("%s: %0d checks (%0d random), %0d boundaries, %0d re-locks", NAME, checks, rng_checks,
             u_sched.boundary_count, u_sched.relock_count);
    for (int i = 0; i < 6; i++)
    $display("%s: bit %0d fired %0d, quiet %0d", NAME, i, fires[i], quiet[i]);
    $display("%s: period-1 repeats %0d, fires after an orbit wrap %0d", NAME, period_one_fires,
             wrap_fires);
    for (int i = 0; i < 6; i++) begin
      if (fires[i] < 3 || quiet[i] < 3) begin
        errors++;
        $error("%s: bit %0d was not exercised", NAME, i);
      end
    end
    if (period_one_fires == 0 || wrap_fires == 0) begin
      errors++;
      $error("%s: period 1 or orbit wrap not exercised", NAME);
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

  gen_env #(
      .ORBIT(24),
      .ORBITS(48),
      .RESET_ORBIT(30),
      .RELOCK_ORBIT(16),
      .NAME("short")
  ) u_short (
      .clk (clk),
      .done(done_short)
  );

  gen_env #(
      .ORBIT(3564),
      .ORBITS(6),
      .RESET_ORBIT(-1),
      .RELOCK_ORBIT(3),
      .NAME("full")
  ) u_full (
      .clk (clk),
      .done(done_full)
  );

  // formal build: 12-crossing orbit
  gen_env #(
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
        repeat (400000) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_any
    if (u_short.errors == 0 && u_full.errors == 0 && u_formal.errors == 0) $display("TEST PASSED");
    else $error("%0d mismatches", u_short.errors + u_full.errors + u_formal.errors);
    $finish;
  end

endmodule
