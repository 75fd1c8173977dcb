// Calibration arbiter unit test across the wrap of the orbit number.

module tb;

  localparam int PARTS = 4;
  localparam int TW_PORTS = 32;
  localparam int ORBIT = 4;  // crossings per orbit, enough for the residue to settle
  localparam int REGS_GROUP = 0;  // REGS bit of blk_swap
  localparam int ORBITS_BEFORE = 24;  // orbits before the wrap in each run
  localparam int ORBITS_AFTER = 24;
  localparam int RUNS = 10;
  localparam longint unsigned WRAP = 64'h1_0000_0000;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [3:0] phase;
  logic phase_locked;
  logic xing_valid;
  logic [11:0] xing_bcid_next;
  logic [31:0] orbit_number;
  logic blk_decided;
  logic [6:0] blk_swap;
  logic [3*TW_PORTS-1:0] cal_req_sync;
  logic [15:0] bg_bits_next;
  logic [3:0] cfg_cal_group;
  logic cfg_cal_enable;
  logic [15:0] cfg_cal_modulus;
  logic [15:0] cfg_cal_turn;
  logic [TW_PORTS-1:0] cfg_cal_requesters;
  logic [2*TW_PORTS-1:0] cfg_port_partition;
  wire [3:0] cal_bits;
  wire [3*TW_PORTS-1:0] cal_type;

  gctp_cal_arbiter #(
      .PARTS(PARTS),
      .TW_PORTS(TW_PORTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next(xing_bcid_next),
      .orbit_number(orbit_number),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .cal_req_sync(cal_req_sync),
      .bg_bits_next(bg_bits_next),
      .cfg_cal_group(cfg_cal_group),
      .cfg_cal_enable(cfg_cal_enable),
      .cfg_cal_modulus(cfg_cal_modulus),
      .cfg_cal_turn(cfg_cal_turn),
      .cfg_cal_requesters(cfg_cal_requesters),
      .cfg_port_partition(cfg_port_partition),
      .cal_bits(cal_bits),
      .cal_type(cal_type)
  );

  always #1 clk = !clk;

  // CONFIGURATION OF A BLOCK
  typedef struct {
    logic [3:0] group;
    bit enable;
    logic [15:0] modulus;
    logic [15:0] turn;
    logic [TW_PORTS-1:0] requesters;
    logic [2*TW_PORTS-1:0] partition;
  } config_t;

  config_t shadow;
  config_t active;

  // Moduli with 2^32 mod M of 0 (0, 1, 8, 4096) and of other values. A modulus of 0 acts as 1.
  int unsigned moduli[RUNS] = '{1, 3, 7, 8, 10, 1000, 4096, 65521, 65535, 0};

  function automatic int unsigned effective(int unsigned modulus);
    return (modulus == 0) ? 1 : modulus;
  endfunction

  function automatic int unsigned pick_turn(int unsigned modulus);
    int offset;
    int unsigned choice;
    choice = $urandom_range(0, 9);
    if (choice == 0) return effective(modulus) + $urandom_range(0, 3);  // never a turn
    if (choice < 4) return 0;
    // a turn a few orbits before or after the wrap
    offset = $urandom_range(0, 12) - 6;
    return int'((WRAP + longint'(offset)) % effective(modulus));
  endfunction

  function automatic config_t random_config(int unsigned modulus);
    config_t c;
    c.group = 4'($urandom_range(0, 15));
    c.enable = $urandom_range(0, 7) != 0;
    c.modulus = 16'(modulus);
    c.turn = 16'(pick_turn(modulus));
    for (int r = 0; r < TW_PORTS; r++) begin
      c.requesters[r] = $urandom_range(0, 5) != 0;
      c.partition[2*r+:2] = 2'($urandom_range(0, 3));
    end
    return c;
  endfunction

  // REFERENCE ARBITER
  logic [2:0] sample[TW_PORTS];
  logic [2:0] previous[TW_PORTS];
  bit released[TW_PORTS];
  int pointer;
  logic [3*TW_PORTS-1:0] expect_type;
  logic [3:0] expect_bits;

  int errors = 0;
  int grants = 0;
  int grants_after_wrap = 0;
  int turn_events = 0;
  int turns_near_wrap = 0;
  int relocks = 0;
  int relocks_at_wrap = 0;

  task automatic model_reset();
    for (int r = 0; r < TW_PORTS; r++) begin
      sample[r]   = 3'd0;
      previous[r] = 3'd0;
      released[r] = 1'b1;
    end
    pointer = 0;
    expect_type = '0;
    expect_bits = '0;
  endtask

  // Event n with its orbit number and bunch-group word, after the sample of crossing n - 1.
  task automatic model_event(input logic [31:0] event_orbit, input logic [15:0] groups,
                             input bit after_wrap);
    bit turn;
    int winner;
    logic [TW_PORTS-1:0] eligible;
    for (int r = 0; r < TW_PORTS; r++) begin
      if (sample[r] == 3'd0 && previous[r] == 3'd0) released[r] = 1'b1;
    end
    turn = (64'(event_orbit) % 64'(effective(active.modulus))) == 64'(active.turn);
    if (turn) begin
      turn_events++;
      if (event_orbit >= 32'hFFFF_FFF0 || event_orbit < 32'd16) turns_near_wrap++;
    end
    for (int r = 0; r < TW_PORTS; r++) begin
      eligible[r] = active.enable && groups[active.group] && turn && sample[r] != 3'd0 &&
          sample[r] == previous[r] && released[r] && active.requesters[r];
    end
    winner = -1;
    for (int step = 0; step < TW_PORTS && winner < 0; step++) begin
      if (eligible[(pointer+step)%TW_PORTS]) winner = (pointer + step) % TW_PORTS;
    end
    expect_type = '0;
    expect_bits = '0;
    if (winner >= 0) begin
      expect_type[3*winner+:3] = sample[winner];
      expect_bits[active.partition[2*winner+:2]] = 1'b1;
      released[winner] = 1'b0;
      pointer = (winner + 1) % TW_PORTS;
      grants++;
      if (after_wrap) grants_after_wrap++;
    end
  endtask

  // REQUESTS
  // Each requester holds a type for one to four crossings, so requests become valid, drop back
  // and are released again.
  logic [2:0] request[TW_PORTS];
  int hold[TW_PORTS];

  task automatic next_requests();
    for (int r = 0; r < TW_PORTS; r++) begin
      if (hold[r] == 0) begin
        request[r] = ($urandom_range(0, 2) == 0) ? 3'd0 : 3'($urandom_range(1, 7));
        hold[r] = $urandom_range(1, 4);
      end
      hold[r]--;
      cal_req_sync[3*r+:3] = request[r];
    end
  endtask

  // STIMULUS
  function automatic void drive_config(config_t c);
    cfg_cal_group = c.group;
    cfg_cal_enable = c.enable;
    cfg_cal_modulus = c.modulus;
    cfg_cal_turn = c.turn;
    cfg_cal_requesters = c.requesters;
    cfg_port_partition = c.partition;
  endfunction

  // One run: the orbit number starts ORBITS_BEFORE orbits ahead of the wrap. The residue of the
  // starting orbit number is loaded through a REGS swap at the first event, which stands in for
  // the 2^32 orbits that the product needs to get there. A run with relock_wrap reaches orbit 0
  // by a re-lock in the middle of orbit 2^32 - 1, and every run has a few other re-locks.
  task automatic run(int unsigned modulus, bit relock_wrap);
    longint unsigned first_orbit;
    int crossings;
    int boundary_in;  // orbits to the next boundary
    bit swap_pending;
    bit relock;
    int number;  // crossing number of crossing c
    int number_next;  // flywheel prediction for crossing c + 1
    int relock_at;  // flywheel number at which orbit 2^32 - 1 is cut short
    logic [31:0] orbit;  // orbit number of crossing c
    logic [31:0] event_orbit;
    logic [15:0] groups;

    first_orbit = WRAP - ORBITS_BEFORE;
    crossings = (ORBITS_BEFORE + ORBITS_AFTER) * ORBIT;
    relock_at = $urandom_range(1, ORBIT - 1);

    // reset, then the swap decided before the phase lock
    rst_n = 1'b0;
    phase_locked = 1'b0;
    phase = 4'd0;
    xing_valid = 1'b0;
    xing_bcid_next = 12'd0;
    orbit_number = first_orbit[31:0];
    blk_decided = 1'b0;
    blk_swap = 7'd0;
    bg_bits_next = 16'd0;
    cal_req_sync = '0;
    for (int r = 0; r < TW_PORTS; r++) begin
      request[r] = 3'd0;
      hold[r] = 0;
    end
    shadow = random_config(modulus);
    drive_config(shadow);
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    blk_decided = 1'b1;
    blk_swap[REGS_GROUP] = 1'b1;
    repeat (24) @(negedge clk);

    // crossing 0 ends orbit first_orbit
    number = ORBIT - 1;
    orbit = first_orbit[31:0];
    boundary_in = $urandom_range(2, 6);
    swap_pending = 1'b1;
    for (int c = 0; c < crossings; c++) begin
      // Flywheel or re-lock. No re-lock is taken while a boundary is decided and not yet taken.
      if (c > 0) begin
        relock = 1'b0;
        if (!swap_pending && number_next != 0) begin
          if (orbit == 32'hFFFF_FFFF) relock = relock_wrap && number_next == relock_at;
          else relock = $urandom_range(0, 15) == 0;
        end
        if (relock || number_next == 0) orbit = orbit + 32'd1;
        number = relock ? 0 : number_next;
        if (relock) relocks++;
        if (relock && orbit == 32'd0) relocks_at_wrap++;
      end
      number_next = (number + 1) % ORBIT;
      event_orbit = orbit + ((number_next == 0) ? 32'd1 : 32'd0);

      // Boundaries every two to six orbits, and at the wrap unless a re-lock takes it.
      if (number == 1 && !swap_pending) begin
        if (orbit == 32'hFFFF_FFFF ? !relock_wrap : boundary_in == 0) begin
          shadow = random_config(($urandom_range(0, 3) == 0) ? moduli[$urandom_range(0, RUNS-1)] :
                                 modulus);
          drive_config(shadow);
          blk_decided = 1'b1;
          blk_swap[REGS_GROUP] = 1'b1;
          swap_pending = 1'b1;
          boundary_in = $urandom_range(2, 6);
        end else if (boundary_in > 0) begin
          boundary_in--;
        end
      end
      if (number_next == 0 && swap_pending) active = shadow;

      groups = 16'($urandom_range(0, 16'hFFFF)) | (($urandom_range(0, 3) != 0) ? 16'hFFFF : 16'h0);
      for (int p = 0; p < 10; p++) begin
        phase = 4'(p);
        phase_locked = 1'b1;
        if (p == 0) begin
          orbit_number = orbit;
          xing_bcid_next = 12'(number_next);
          xing_valid = 1'b1;
          bg_bits_next = groups;
          next_requests();
          for (int r = 0; r < TW_PORTS; r++) begin
            previous[r] = sample[r];
            sample[r]   = request[r];
          end
        end

        // outputs of event c, prepared in the crossing before
        if (p == 5 && c > 0 && (cal_type !== expect_type || cal_bits !== expect_bits)) begin
          errors++;
          $error("crossing %0d orbit %h: calibration type %h bits %b, expected %h and %b", c,
                 orbit_number, cal_type, cal_bits, expect_type, expect_bits);
        end
        if (p == 9) model_event(event_orbit, groups, event_orbit < 32'h8000_0000);
        @(negedge clk);
      end

      if (number_next == 0 && swap_pending) begin
        blk_decided = 1'b0;
        blk_swap = 7'd0;
        swap_pending = 1'b0;
      end
    end
  endtask

  initial begin
    for (int i = 0; i < RUNS; i++) begin
      run(moduli[i], 1'b0);
      run(moduli[i], 1'b1);
    end
    $display("%0d grants, %0d after the wrap, %0d turn events, %0d near the wrap", grants,
             grants_after_wrap, turn_events, turns_near_wrap);
    $display("%0d re-locks, %0d of them to orbit 0", relocks, relocks_at_wrap);
    if (grants_after_wrap < 20 || turns_near_wrap < 20) begin
      errors++;
      $error("too few turns near the wrap to test it");
    end
    if (relocks_at_wrap != RUNS) begin
      errors++;
      $error("%0d re-locks to orbit 0, expected %0d", relocks_at_wrap, RUNS);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
