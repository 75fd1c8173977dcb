// Calibration request arbiter with round robin, bunch-group slots and turn selection.
module gctp_cal_arbiter #(
    parameter integer PARTS = 4,
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid_next,
    input wire [31:0] orbit_number,
    input wire blk_decided,
    input wire [6:0] blk_swap,
    input wire [3*TW_PORTS-1:0] cal_req_sync,
    input wire [15:0] bg_bits_next,
    input wire [3:0] cfg_cal_group,
    input wire cfg_cal_enable,
    input wire [15:0] cfg_cal_modulus,
    input wire [15:0] cfg_cal_turn,
    input wire [TW_PORTS-1:0] cfg_cal_requesters,
    input wire [2*TW_PORTS-1:0] cfg_port_partition,
    output wire [3:0] cal_bits,
    output wire [3*TW_PORTS-1:0] cal_type
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TYPE_W = GCTP_CAL_TYPE_W;
  localparam integer POINTER_W = (TW_PORTS > 1) ? $clog2(TW_PORTS) : 1;
  localparam integer DIVIDEND_W = 32;
  localparam integer DIV_STEPS = DIVIDEND_W / 2;  // two quotient bits per cycle
  localparam integer DIV_COUNT_W = 5;
  localparam [POINTER_W-1:0] POINTER_LAST = TW_PORTS[POINTER_W-1:0] - 1'b1;

  localparam [3:0] PHASE_SAMPLE = 4'd0;
  localparam [3:0] PHASE_EVENT = 4'd1;
  localparam [3:0] PHASE_OPEN = 4'd2;
  localparam [3:0] PHASE_PICK = 4'd3;
  localparam [3:0] PHASE_GRANT = 4'd4;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;

  // SCHEDULE STROBES
  // Crossing n - 1 works on event n. The schedule inputs are read from phase 1, after a lock or
  // re-lock in phase 0 has renumbered the predictions.
  wire step_sample = phase_locked && (phase == PHASE_SAMPLE);
  wire step_event = phase_locked && (phase == PHASE_EVENT);
  wire step_open = phase_locked && (phase == PHASE_OPEN);
  wire step_pick = phase_locked && (phase == PHASE_PICK);
  wire step_grant = phase_locked && (phase == PHASE_GRANT);
  wire step_last = phase_locked && (phase == PHASE_LAST);

  wire next_zero = (xing_bcid_next == 12'd0);
  wire cfg_swap = blk_decided && next_zero && blk_swap[GCTP_GRP_REGS];
  wire load = step_event && cfg_swap;

  function [15:0] effective_modulus;
    input [15:0] value;
    begin
      effective_modulus = (value == 16'd0) ? 16'd1 : value;
    end
  endfunction

  // ACTIVE CONFIGURATION
  reg [3:0] group_reg;
  reg enable_reg;
  reg [15:0] modulus_reg;  // never zero
  reg [15:0] turn_reg;
  reg [TW_PORTS-1:0] requesters_reg;
  reg [2*TW_PORTS-1:0] partition_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_reg      <= 4'd0;
      enable_reg     <= 1'b0;
      modulus_reg    <= 16'd1;
      turn_reg       <= 16'd0;
      requesters_reg <= {TW_PORTS{1'b0}};
      partition_reg  <= {2 * TW_PORTS{1'b0}};
    end else if (load) begin
      group_reg      <= cfg_cal_group;
      enable_reg     <= cfg_cal_enable;
      modulus_reg    <= effective_modulus(cfg_cal_modulus);
      turn_reg       <= cfg_cal_turn;
      requesters_reg <= cfg_cal_requesters;
      partition_reg  <= cfg_port_partition;
    end
  end

  // ORBIT RESIDUE FOR A NEW MODULUS
  // The orbit number modulo the shadow modulus is worked out serially from the boundary decision
  // on, two bits a cycle, and is ready long before the first event of the block is prepared. No
  // re-lock can move the orbit number while the boundary is decided.
  reg decided_seen_reg;
  reg [DIV_COUNT_W-1:0] div_left_reg;
  reg [DIVIDEND_W-1:0] div_dividend_reg;
  reg [15:0] div_divisor_reg;
  reg [17:0] div_triple_reg;
  reg [15:0] div_rem_reg;

  wire div_start = blk_decided && !decided_seen_reg;
  wire div_busy = (div_left_reg != {DIV_COUNT_W{1'b0}});
  wire [15:0] div_divisor_start = effective_modulus(cfg_cal_modulus);
  wire [17:0] div_triple_start;

  // The quotient digits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] div_digit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] div_rem_next;

  gctp_radix4_step #(
      .WIDTH (16),
      .PREFIX(0)
  ) u_div_step (
      .remainder(div_rem_reg),
      .dividend_bits(div_dividend_reg[DIVIDEND_W-1-:2]),
      .divisor(div_divisor_reg),
      .divisor_triple(div_triple_reg),
      .digit(div_digit),
      .remainder_next(div_rem_next),
      .load_divisor(div_divisor_start),
      .load_divisor_triple(div_triple_start)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      decided_seen_reg <= 1'b0;
      div_left_reg     <= {DIV_COUNT_W{1'b0}};
      div_dividend_reg <= {DIVIDEND_W{1'b0}};
      div_divisor_reg  <= 16'd1;
      div_triple_reg   <= 18'd3;
      div_rem_reg      <= 16'd0;
    end else begin
      decided_seen_reg <= blk_decided;
      if (div_start) begin
        div_left_reg     <= DIV_STEPS[DIV_COUNT_W-1:0];
        div_dividend_reg <= orbit_number;
        div_divisor_reg  <= div_divisor_start;
        div_triple_reg   <= div_triple_start;
        div_rem_reg      <= 16'd0;
      end else if (div_busy) begin
        div_left_reg     <= div_left_reg - 1'b1;
        div_dividend_reg <= {div_dividend_reg[DIVIDEND_W-3:0], 2'b00};
        div_rem_reg      <= div_rem_next;
      end
    end
  end

  // ORBIT RESIDUE
  // The residue follows the orbit number modulo the active modulus. The orbit number only ever
  // steps by one, at a crossing numbered 0 or a re-lock, so the orbit after 2^32 - 1 is 0 and its
  // residue starts again from 0. Counting on would leave 2^32 modulo the modulus there.
  reg [31:0] orbit_seen_reg;
  reg orbit_last_reg;  // orbit number seen is 2^32 - 1
  reg [15:0] residue_reg;
  reg event_reg;
  reg event_zero_reg;

  wire [15:0] residue_sum = residue_reg + 16'd1;
  wire residue_clear = orbit_last_reg || (residue_sum == modulus_reg);
  wire [15:0] residue_advance = residue_clear ? 16'd0 : residue_sum;
  wire residue_load = step_event && (cfg_swap || (orbit_number != orbit_seen_reg));
  wire [15:0] residue_value = cfg_swap ? div_rem_reg : residue_advance;

  always @(posedge clk) begin
    if (!rst_n) begin
      residue_reg <= 16'd0;
    end else if (residue_load) begin
      residue_reg <= residue_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      orbit_seen_reg <= 32'd0;
      orbit_last_reg <= 1'b0;
      event_reg      <= 1'b0;
      event_zero_reg <= 1'b0;
    end else if (step_event) begin
      orbit_seen_reg <= orbit_number;
      orbit_last_reg <= (orbit_number == 32'hFFFF_FFFF);
      event_reg      <= xing_valid;
      event_zero_reg <= next_zero;
    end
  end

  // Event n starts a new orbit when its predicted number is 0. A re-lock in crossing n itself is
  // not known yet, so event n keeps the orbit of its prediction. From phase 2 on, the residue and
  // the orbit number seen are those of crossing n - 1.
  wire [15:0] event_residue = event_zero_reg ? residue_advance : residue_reg;

  wire turn_match = (event_residue == turn_reg);
  wire slot_open = event_reg && enable_reg && bg_bits_next[group_reg] && turn_match;

  // REQUEST SAMPLES
  reg [3*TW_PORTS-1:0] sample_reg;
  reg [3*TW_PORTS-1:0] previous_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_reg   <= {3 * TW_PORTS{1'b0}};
      previous_reg <= {3 * TW_PORTS{1'b0}};
    end else if (step_sample) begin
      sample_reg   <= cal_req_sync;
      previous_reg <= sample_reg;
    end
  end

  // REQUESTERS
  reg  [TW_PORTS-1:0] valid_reg;
  reg  [TW_PORTS-1:0] released_reg;
  reg  [TW_PORTS-1:0] grant_reg;
  wire [TW_PORTS-1:0] quiet;
  wire [TW_PORTS-1:0] steady;

  genvar r;
  generate
    for (r = 0; r < TW_PORTS; r = r + 1) begin : g_request
      wire [TYPE_W-1:0] latest = sample_reg[TYPE_W*r+:TYPE_W];
      wire [TYPE_W-1:0] earlier = previous_reg[TYPE_W*r+:TYPE_W];

      assign quiet[r]  = (latest == {TYPE_W{1'b0}}) && (earlier == {TYPE_W{1'b0}});
      assign steady[r] = (latest != {TYPE_W{1'b0}}) && (latest == earlier);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= {TW_PORTS{1'b0}};
      released_reg <= {TW_PORTS{1'b1}};
    end else begin
      if (step_event) begin
        valid_reg    <= steady;
        released_reg <= released_reg | quiet;
      end else if (step_grant) begin
        released_reg <= released_reg & ~grant_reg;
      end
    end
  end

  // ROUND ROBIN
  reg [POINTER_W-1:0] pointer_reg;
  reg [TW_PORTS-1:0] candidates_reg;
  reg [TW_PORTS-1:0] upper_reg;
  reg [TW_PORTS-1:0] at_or_after;
  integer k;

  always @(*) begin
    for (k = 0; k < TW_PORTS; k = k + 1) begin
      at_or_after[k] = (k >= pointer_reg);
    end
  end

  wire [TW_PORTS-1:0] eligible = valid_reg & released_reg & requesters_reg & {TW_PORTS{slot_open}};

  // lowest set bit through a prefix OR
  function [TW_PORTS-1:0] lowest;
    input [TW_PORTS-1:0] value;
    reg [TW_PORTS-1:0] below;
    integer b;
    begin
      below = {TW_PORTS{1'b0}};
      for (b = 1; b < TW_PORTS; b = b + 1) begin
        below[b] = below[b-1] | value[b-1];
      end
      lowest = value & ~below;
    end
  endfunction

  wire [TW_PORTS-1:0] pick = (upper_reg != {TW_PORTS{1'b0}}) ? lowest(
      upper_reg
  ) : lowest(
      candidates_reg
  );

  reg [POINTER_W-1:0] grant_index;
  integer e;

  always @(*) begin
    grant_index = {POINTER_W{1'b0}};
    for (e = 0; e < TW_PORTS; e = e + 1) begin
      if (grant_reg[e]) begin
        grant_index = grant_index | e[POINTER_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      candidates_reg <= {TW_PORTS{1'b0}};
      upper_reg      <= {TW_PORTS{1'b0}};
      grant_reg      <= {TW_PORTS{1'b0}};
      pointer_reg    <= {POINTER_W{1'b0}};
    end else begin
      if (step_open) begin
        candidates_reg <= eligible;
        upper_reg      <= eligible & at_or_after;
      end
      if (step_pick) begin
        grant_reg <= pick;
      end
      if (step_grant && (grant_reg != {TW_PORTS{1'b0}})) begin
        pointer_reg <= (grant_index == POINTER_LAST) ? {POINTER_W{1'b0}} : grant_index + 1'b1;
      end
    end
  end

  // OUTPUTS, EVENT n IN LOCAL CROSSING n
  reg [3*TW_PORTS-1:0] type_next;
  reg [3:0] bits_next;
  integer p;
  integer q;

  always @(*) begin
    bits_next = 4'd0;
    for (p = 0; p < TW_PORTS; p = p + 1) begin
      type_next[TYPE_W*p+:TYPE_W] = grant_reg[p] ? sample_reg[TYPE_W*p+:TYPE_W] : {TYPE_W{1'b0}};
      for (q = 0; q < PARTS; q = q + 1) begin
        if (grant_reg[p] && (partition_reg[2*p+:2] == q[1:0])) begin
          bits_next[q] = 1'b1;
        end
      end
    end
  end

  reg [3:0] cal_bits_reg;
  reg [3*TW_PORTS-1:0] cal_type_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_bits_reg <= 4'd0;
      cal_type_reg <= {3 * TW_PORTS{1'b0}};
    end else if (step_last) begin
      cal_bits_reg <= bits_next;
      cal_type_reg <= type_next;
    end
  end

  assign cal_bits = cal_bits_reg;
  assign cal_type = cal_type_reg;

endmodule
