// Assertions bound to the calibration arbiter.
module gctp_cal_arbiter_chk #(
    parameter int PARTS = 4,
    parameter int TW_PORTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic xing_valid,
    input logic [11:0] xing_bcid_next,
    input logic [31:0] orbit_number,
    input logic [15:0] bg_bits_next,
    input logic [3*TW_PORTS-1:0] cal_req_sync,
    input logic [3:0] cal_bits,
    input logic [3*TW_PORTS-1:0] cal_type,
    input logic load,
    input logic div_busy,
    input logic [3:0] group_reg,
    input logic enable_reg,
    input logic [15:0] modulus_reg,
    input logic [15:0] turn_reg,
    input logic [TW_PORTS-1:0] requesters_reg,
    input logic [2*TW_PORTS-1:0] partition_reg,
    input logic [31:0] orbit_seen_reg,
    input logic [15:0] residue_reg,
    input logic [TW_PORTS-1:0] candidates_reg,
    input logic [TW_PORTS-1:0] grant_reg,
    input logic [$clog2(TW_PORTS > 1 ? TW_PORTS : 2)-1:0] pointer_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Properties that look one cycle back skip the two cycles after a reset.
  logic reset_seen = 1'b1;
  logic after_reset = 1'b1;
  always_ff @(posedge clk) begin
    reset_seen  <= !rst_n;
    after_reset <= reset_seen;
  end

  wire sample_now = phase_locked && phase == 4'd0;
  wire event_now = phase_locked && phase == 4'd1;
  wire grant_now = phase_locked && phase == 4'd4;

  // INDEPENDENT REQUEST BOOKKEEPING
  // Two successive samples per requester, the event orbit of the crossing, and the release rule.
  logic [2:0] sample[TW_PORTS];
  logic [2:0] previous[TW_PORTS];
  logic [TW_PORTS-1:0] released;
  logic event_valid;
  logic [31:0] event_orbit;  // wraps at 2^32 like ORBIT_NUMBER

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < TW_PORTS; r++) begin
        sample[r]   <= 3'd0;
        previous[r] <= 3'd0;
      end
      released <= '1;
      event_valid <= 1'b0;
      event_orbit <= '0;
    end else begin
      if (sample_now) begin
        for (int r = 0; r < TW_PORTS; r++) begin
          sample[r]   <= cal_req_sync[3*r+:3];
          previous[r] <= sample[r];
        end
      end
      if (event_now) begin
        event_valid <= xing_valid;
        event_orbit <= orbit_number + (xing_bcid_next == 12'd0 ? 32'd1 : 32'd0);
        for (int r = 0; r < TW_PORTS; r++)
        if (sample[r] == 3'd0 && previous[r] == 3'd0) released[r] <= 1'b1;
      end
      if (grant_now) released <= released & ~grant_reg;
    end
  end

  // GRANTS
  a_grant_onehot :
  assert property ($onehot0(grant_reg))
  else $error("more than one calibration grant for one event");

  a_grant_event :
  assert property (grant_now && grant_reg != '0 |-> event_valid)
  else $error("calibration grant for a crossing that is not an event");

  a_grant_slot :
  assert property (grant_now && grant_reg != '0 |-> enable_reg && bg_bits_next[group_reg])
  else $error("calibration grant outside the calibration bunch group or while disabled");

  a_grant_turn :
  assert property (grant_now && grant_reg != '0 |->
                   (event_orbit % {16'd0, modulus_reg}) == {16'd0, turn_reg})
  else
    $error(
        "calibration grant on orbit %0d, not a turn (modulus %0d, turn %0d)",
        event_orbit,
        modulus_reg,
        turn_reg
    );

  genvar g;
  generate
    for (g = 0; g < TW_PORTS; g++) begin : g_requester
      a_grant_request :
      assert property (grant_now && grant_reg[g] |->
                       sample[g] != 3'd0 && sample[g] == previous[g] && requesters_reg[g])
      else $error("requester %0d granted without a valid enabled request", g);

      a_grant_released :
      assert property (grant_now && grant_reg[g] |-> released[g])
      else $error("requester %0d granted again before two zero samples", g);
    end
  endgenerate

  // Round robin: no candidate lies between the pointer and the granted requester.
  function automatic logic skipped(input logic [TW_PORTS-1:0] candidates,
                                   input logic [TW_PORTS-1:0] grant, input int pointer);
    int winner;
    winner = -1;
    for (int r = 0; r < TW_PORTS; r++) if (grant[r]) winner = r;
    skipped = 1'b0;
    if (winner >= 0) begin
      for (int step = 0; step < TW_PORTS; step++) begin
        int r;
        r = (pointer + step) % TW_PORTS;
        if (r == winner) break;
        if (candidates[r]) skipped = 1'b1;
      end
    end
  endfunction

  a_round_robin :
  assert property (grant_now |-> !skipped(candidates_reg, grant_reg, int'(pointer_reg)))
  else $error("round robin skipped a requester ahead of the grant");

  a_grant_taken :
  assert property (grant_now && candidates_reg != '0 |-> grant_reg != '0)
  else $error("a valid calibration request in an open slot was not granted");

  a_pointer_range :
  assert property (int'(pointer_reg) < TW_PORTS)
  else $error("round-robin pointer %0d out of range", pointer_reg);

  // TURN RESIDUE
  a_modulus_nonzero :
  assert property (modulus_reg != 16'd0)
  else $error("active calibration modulus is zero");

  a_residue :
  assert property (residue_reg == orbit_seen_reg % {16'd0, modulus_reg})
  else $error("orbit residue %0d, expected %0d mod %0d", residue_reg, orbit_seen_reg, modulus_reg);

  a_divider_ready :
  assert property (load |-> !div_busy)
  else $error("calibration modulus loaded before the orbit residue was ready");

  // OUTPUTS
  a_outputs_held :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   phase_locked && phase != 4'd0 |-> $stable(
      cal_bits
  ) && $stable(
      cal_type
  ))
  else $error("calibration outputs changed inside a crossing");

  a_outputs_known :
  assert property (!$isunknown({cal_bits, cal_type}))
  else $error("calibration outputs unknown");

  // The partition map of event n is still loaded at phase 0 of local crossing n.
  logic [3:0] bits_expected;
  int types_set;

  always_comb begin
    bits_expected = 4'd0;
    types_set = 0;
    for (int r = 0; r < TW_PORTS; r++) begin
      if (cal_type[3*r+:3] != 3'd0) begin
        types_set++;
        if (int'(partition_reg[2*r+:2]) < PARTS) bits_expected[partition_reg[2*r+:2]] = 1'b1;
      end
    end
  end

  a_one_type :
  assert property (types_set <= 1)
  else $error("%0d timing ports carry a calibration type for one event", types_set);

  a_bits_partition :
  assert property (disable iff (!rst_n || reset_seen || after_reset)
                   sample_now |-> cal_bits == bits_expected)
  else
    $error(
        "calibration inputs 0x%0h, expected 0x%0h from the granted port", cal_bits, bits_expected
    );

  // COVERAGE
  c_grant :
  cover property (grant_now && grant_reg != '0);

  c_grant_wrap :
  cover property (grant_now && grant_reg != '0 && int'(pointer_reg) == TW_PORTS - 1);

  c_load :
  cover property (load);

  c_orbit_wrap :
  cover property (event_now && orbit_seen_reg == 32'hFFFF_FFFF && orbit_number == 32'd0);

endmodule

bind gctp_cal_arbiter gctp_cal_arbiter_chk #(
    .PARTS(PARTS),
    .TW_PORTS(TW_PORTS)
) u_gctp_cal_arbiter_chk (.*);
