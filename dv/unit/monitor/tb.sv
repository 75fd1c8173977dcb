// Frequency meter test against reference edges counted over each gate, with core and reference resets.
module tb;

  localparam int TW_PORTS = 4;
  localparam int PHASES = 10;
  localparam int LATENCY = 8;  // core cycles from a gate's end to its result
  localparam int EPOCHS = 4;  // phase locks, each after a core reset
  localparam int GATES = 12;  // gates per epoch
  localparam int PRINT_LIMIT = 50;

  // CLOCKS AND DUT
  int ref_half = 7;
  logic clk = 1'b0;
  logic ref_clk = 1'b0;
  always #5 clk = !clk;
  initial begin
    ref_half = 4 + $urandom_range(6);
    forever #(ref_half) ref_clk = !ref_clk;
  end

  logic rst_n = 1'b0;
  logic ref_rst_n = 1'b0;
  logic [3:0] phase = '0;
  logic phase_locked = 1'b0;
  logic [23:0] cfg_freq_gate = 24'd1;
  wire [31:0] st_freq_count;
  wire st_freq_valid;
  wire ev_freq_done;
  wire [32*TW_PORTS-1:0] st_busy_fraction;

  gctp_monitor #(
      .TW_PORTS(TW_PORTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ref_clk(ref_clk),
      .ref_rst_n(ref_rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(1'b0),
      .busy_sample('0),
      .cfg_freq_gate(cfg_freq_gate),
      .cfg_busy_mon_k(5'd0),
      .st_freq_count(st_freq_count),
      .st_freq_valid(st_freq_valid),
      .ev_freq_done(ev_freq_done),
      .st_busy_fraction(st_busy_fraction)
  );

  // CHECK STATE
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= PRINT_LIMIT) $error("cycle %0d: %s", cycle, what);
  endfunction

  // Reference edges since time zero, whatever the reference reset does
  longint ref_edges = 0;
  always @(posedge ref_clk) ref_edges++;

  // GATE MODEL
  // The first gate starts with the lock crossing, whose phase 0 is the cycle before the lock. A
  // gate lasts max(FREQ_GATE, 1) crossings read at its start, counted at phase 0, and the next one
  // starts where it ends.
  bit gate_open = 0;
  int gate_length;
  int gate_crossings;
  longint gate_start_cycle;
  longint gate_start_edges;
  bit gate_bad;  // overlaps a reference reset
  bit phase_locked_before = 0;
  longint strobe_edges;  // at the cycle before the phase lock, phase 0 of the lock crossing
  typedef struct {
    longint end_cycle;
    longint edges;
  } result_t;
  result_t results[$];  // good gates whose result is due
  bit valid_model = 0;  // FREQ_STATUS.valid once every due result is in
  logic [31:0] count_model = '0;
  bit ref_reset_pending = 0;  // a reference reset came, and no gate started after it has ended
  longint ref_reset_cycle = -1;
  int gates_ended = 0;
  int gates_checked = 0;
  int gates_dropped = 0;
  int zero_gates = 0;

  function automatic void start_gate();
    gate_open = 1;
    gate_length = (cfg_freq_gate == 0) ? 1 : int'(cfg_freq_gate);
    if (cfg_freq_gate == 0) zero_gates++;
    gate_crossings = 0;
    gate_start_cycle = cycle;
    gate_start_edges = phase_locked_before ? ref_edges : strobe_edges;
    gate_bad = 0;
  endfunction

  // Rising edge of the core clock: the inputs are those driven at the falling edge before it.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      gate_open = 0;
      results.delete();
      valid_model = 0;
      count_model = '0;
      ref_reset_pending = 0;
    end else begin
      if (phase_locked) begin
        if (gate_open && phase == 0) begin
          gate_crossings++;
          if (gate_crossings == gate_length) begin
            gates_ended++;
            if (gate_bad) begin
              gates_dropped++;
            end else begin
              results.push_back('{cycle, ref_edges - gate_start_edges});
              // the first gate that starts after a reference reset ends with a good result
              if (ref_reset_pending && gate_start_cycle > ref_reset_cycle) begin
                ref_reset_pending = 0;
                valid_model = 0;
              end
            end
            gate_open = 0;
          end
        end
        if (!gate_open) start_gate();
      end
      strobe_edges = ref_edges;
    end
    phase_locked_before = rst_n && phase_locked;
  end

  // Outputs, sampled just before each rising edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (ev_freq_done === 1'b1) begin
        if (results.size() == 0) begin
          fail("STATUS.freq_done without a gate that ended");
        end else begin
          automatic result_t r = results.pop_front();
          automatic longint diff = longint'(st_freq_count) - r.edges;
          gates_checked++;
          if (diff < -1 || diff > 1) begin
            fail($sformatf("FREQ_COUNT %0d, reference edges in the gate %0d", st_freq_count,
                           r.edges));
          end
          if (st_freq_valid !== 1'b1) fail("FREQ_STATUS.valid is 0 with a new count");
          count_model = st_freq_count;
          if (!ref_reset_pending) valid_model = 1;
        end
      end else begin
        if (st_freq_count !== count_model) begin
          fail($sformatf("FREQ_COUNT changed to %0d without STATUS.freq_done (was %0d)",
                         st_freq_count, count_model));
        end
        if (ev_freq_done !== 1'b0) fail("STATUS.freq_done is not 0 or 1");
      end
      if (results.size() > 0 && cycle - results[0].end_cycle > LATENCY) begin
        fail("no result for a gate that ended");
        void'(results.pop_front());
      end
      // A reference reset's effect may lag it by the synchronizer.
      if (ref_reset_pending && cycle - ref_reset_cycle > LATENCY && st_freq_valid !== 1'b0) begin
        fail("FREQ_STATUS.valid is 1 after a reference reset");
      end
      if (!ref_reset_pending && st_freq_valid !== valid_model) begin
        fail($sformatf("FREQ_STATUS.valid %b, expected %b", st_freq_valid, valid_model));
      end
    end
  end

  // DRIVERS
  int phase_count = 0;
  bit long_gates = 0;  // gates of three crossings or more, for a reference reset

  task automatic crossing();
    for (int p = 0; p < PHASES; p++) begin
      @(negedge clk);
      phase = 4'(phase_count);
      phase_count = (phase_count + 1) % PHASES;
      // FREQ_GATE changes at random inside a gate, away from the phase 0 where a gate starts
      if (phase >= 3 && phase <= 6) begin
        if (long_gates) cfg_freq_gate = 24'd3 + 24'($urandom_range(2));
        else if ($urandom_range(99) < 3) cfg_freq_gate = 24'($urandom_range(4));
      end
    end
  endtask

  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    phase_locked = 1'b0;
    phase = 4'($urandom);
    repeat (2 + $urandom_range(5)) @(negedge clk);
    rst_n = 1'b1;
    cfg_freq_gate = 24'($urandom_range(3));
    // every output reads zero after a core reset until the first gate ends
    repeat (1 + $urandom_range(30)) begin
      @(negedge clk);
      phase = 4'($urandom);
      if (st_freq_valid !== 1'b0 || st_freq_count !== 32'd0 || ev_freq_done !== 1'b0) begin
        fail($sformatf("after a core reset: valid %b count %0d done %b", st_freq_valid,
                       st_freq_count, ev_freq_done));
      end
    end
    // the phase lock, as the timing unit makes it: phase 1 in the first locked cycle
    phase_count = 1;
  endtask

  // A reference reset inside a gate of three crossings or more and at least 12 core cycles from
  // either end of it. A long one lasts three to nine core cycles. A short one ends one time unit
  // after the first reference edge, so it can end before the next core edge.
  task automatic reference_reset(bit short);
    long_gates = 1;
    while (!(gate_open && gate_length >= 3 && gate_crossings == 0)) crossing();
    long_gates = 0;
    repeat (12) @(negedge clk);
    ref_reset_pending = 1;
    ref_reset_cycle = cycle;
    gate_bad = 1;
    ref_rst_n = 1'b0;
    if (!short) begin
      #(30 + $urandom_range(20));
      repeat ($urandom_range(1)) @(posedge ref_clk);
    end
    @(posedge ref_clk);
    #1 ref_rst_n = 1'b1;
  endtask

  initial begin
    int goal;
    $display("[monitor] reference half period %0d, core half period 5", ref_half);
    repeat (3) @(negedge clk);
    ref_rst_n = 1'b1;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      core_reset();
      @(negedge clk);
      phase_locked = 1'b1;
      phase = 4'(phase_count);
      phase_count = (phase_count + 1) % PHASES;
      goal = gates_ended + GATES / 2;
      while (gates_ended < goal) crossing();
      // the short reset only where the reference clock is slower than the core clock, as specified
      if (epoch % 2 == 1) reference_reset(epoch == 3 && ref_half > 5);
      goal = gates_ended + GATES / 2;
      while (gates_ended < goal) crossing();
      repeat (LATENCY + 2) @(negedge clk);
    end

    $display("[monitor] %0d gates ended, %0d results checked, %0d dropped by a reference reset, %0d gates of FREQ_GATE 0",
             gates_ended, gates_checked, gates_dropped, zero_gates);
    if (gates_checked < EPOCHS * GATES / 2 || gates_dropped == 0 || zero_gates == 0) begin
      fail("too few gates were checked");
    end
    $display("[monitor] %0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'd20_000_000);
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
