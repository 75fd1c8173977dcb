// Schedule, sequencer, L1ID and timing word invariants of the timing generator.
module gctp_timing_chk #(
    parameter integer PARTS = 4,
    parameter integer TW_PORTS = 32,
    parameter integer ORBIT = 3564
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [            3:0] phase,
    input wire                   phase_locked,
    input wire                   xing_valid,
    input wire [           11:0] xing_bcid,
    input wire [           11:0] xing_bcid_next,
    input wire [           11:0] xing_bcid_next2,
    input wire [           31:0] orbit_number,
    input wire                   blk_first,
    input wire                   blk_decided,
    input wire [            6:0] blk_swap,
    input wire [           31:0] blk_number,
    input wire                   blk_parity,
    input wire                   host_hold,
    input wire                   dec_valid,
    input wire                   dec_blk_first,
    input wire [      PARTS-1:0] dec_ecr_guard,
    input wire                   dec_orbit_busy,
    input wire [      PARTS-1:0] res_l1a,
    input wire [            6:0] lb_arm_clear,
    input wire [   32*PARTS-1:0] st_l1id,
    input wire [           31:0] st_phase_errors,
    input wire                   ev_phase_error,
    input wire                   m_tw_valid,
    input wire [16*TW_PORTS-1:0] m_tw_data
);

  localparam integer WORD_DELAY = 5;  // veto results of event n in crossing n+3, word in n+8

  // HISTORY
  reg started;
  reg [3:0] phase_q;
  reg phase_locked_q;
  reg xing_valid_q;
  reg [11:0] xing_bcid_q;
  reg [11:0] xing_next_q;
  reg [11:0] xing_next2_q;
  reg [31:0] orbit_q;
  reg blk_first_q;
  reg blk_decided_q;
  reg [6:0] blk_swap_q;
  reg [31:0] blk_number_q;
  reg [31:0] phase_errors_q;
  reg [32*PARTS-1:0] l1id_q;
  reg [16*TW_PORTS-1:0] tw_data_q;
  reg dec_q;
  reg [7:0] since_first;  // local crossings since the last blk_first
  reg dec_valid_seen;
  reg [PARTS-1:0] l1a_history[0:WORD_DELAY-1];

  wire crossing_start = phase_locked && phase_locked_q && (phase == 4'd0);
  wire sample = phase_locked && (phase == 4'd5);
  wire [7:0] since_first_now = !crossing_start ? since_first : blk_first ? 8'd0 :
      (since_first == 8'hFF) ? since_first : since_first + 8'd1;

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      started        <= 1'b0;
      since_first    <= 8'hFF;
      dec_valid_seen <= 1'b0;
      for (index = 0; index < WORD_DELAY; index = index + 1) begin
        l1a_history[index] <= {PARTS{1'b0}};
      end
    end else begin
      started <= 1'b1;
      if (crossing_start) begin
        since_first <= since_first_now;
      end
      // event c-3 is valid when dec_valid was high in the crossing before
      if (sample) begin
        dec_valid_seen <= dec_valid;
        l1a_history[0] <= res_l1a & {PARTS{dec_valid_seen}};
        for (index = 1; index < WORD_DELAY; index = index + 1) begin
          l1a_history[index] <= l1a_history[index-1];
        end
      end
    end
    phase_q        <= phase;
    phase_locked_q <= phase_locked;
    xing_valid_q   <= xing_valid;
    xing_bcid_q    <= xing_bcid;
    xing_next_q    <= xing_bcid_next;
    xing_next2_q   <= xing_bcid_next2;
    orbit_q        <= orbit_number;
    blk_first_q    <= blk_first;
    blk_decided_q  <= blk_decided;
    blk_swap_q     <= blk_swap;
    blk_number_q   <= blk_number;
    phase_errors_q <= st_phase_errors;
    l1id_q         <= st_l1id;
    tw_data_q      <= m_tw_data;
    dec_q          <= dec_valid;
  end

  function [11:0] wrap_add;
    input [11:0] number;
    input integer distance;
    integer sum;
    begin
      sum = number + distance;
      wrap_add = (sum >= ORBIT) ? sum - ORBIT : sum;
    end
  endfunction

  wire in_window = (xing_bcid >= ORBIT - 4) || (xing_bcid <= 5);
  wire past = started && rst_n;

  // PHASE
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase <= 4'd9);
  a_phase_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && phase_locked_q) || (phase_locked && phase == ((phase_q == 4'd9) ? 4'd0 : phase_q + 4'd1)));
  a_phase_unlocked_zero :
  assert property (@(posedge clk) disable iff (!rst_n) phase_locked || phase == 4'd0);
  a_phase_error_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past || (st_phase_errors == phase_errors_q + {31'd0, ev_phase_error}));

  // CROSSING COUNTER
  a_xing_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing_bcid < ORBIT && xing_bcid_next < ORBIT && xing_bcid_next2 < ORBIT);
  a_xing_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) xing_valid || xing_bcid == 12'd0);
  a_xing_locked_stays :
  assert property (@(posedge clk) disable iff (!rst_n) !(past && xing_valid_q) || xing_valid);
  a_xing_lock_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && xing_valid && !xing_valid_q) || phase == 4'd1);
  a_xing_flywheel :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && crossing_start && xing_valid_q) || xing_bcid == wrap_add(
      xing_bcid_q, 1
  ));
  a_xing_renumber :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && phase == 4'd1) || xing_bcid == xing_bcid_q || xing_bcid == 12'd0);
  a_xing_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && phase > 4'd1) || xing_bcid == xing_bcid_q);
  // A lock or re-lock renumbers the predictions in phase 1 together with the crossing.
  a_prediction :
  assert property (@(posedge clk) disable iff (!rst_n) !xing_valid || (xing_bcid_next == wrap_add(
      xing_bcid, 1
  ) && xing_bcid_next2 == wrap_add(
      xing_bcid, 2
  )));
  a_prediction_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && phase > 4'd1) || (xing_bcid_next == xing_next_q && xing_bcid_next2 == xing_next2_q));

  // ORBIT NUMBER
  // It steps by one into crossing 0, at phase 0 after a wrap and at phase 1 after a re-lock.
  a_orbit_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past || orbit_number == orbit_q ||
      (orbit_number == orbit_q + 32'd1 && xing_valid && xing_bcid == 12'd0 && phase <= 4'd1));

  // BLOCK SEQUENCER
  a_first_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !blk_first || (xing_valid && xing_bcid == 12'd0));
  a_first_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && blk_first && !blk_first_q) || (blk_decided_q && !blk_decided && phase == 4'd0));
  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && phase != 4'd0) || blk_first == blk_first_q);
  a_number_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past || blk_number == blk_number_q ||
      (blk_first && !blk_first_q && blk_number == blk_number_q + 32'd1));
  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n) blk_parity == blk_number[0]);
  a_decided_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !blk_decided || (xing_valid && xing_bcid >= ORBIT - 3));
  a_decided_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && blk_decided && !blk_decided_q) || (phase == 4'd1 && xing_bcid == ORBIT - 3));
  a_swap_latched_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && blk_swap != blk_swap_q && blk_swap != 7'd0) || (blk_decided && !blk_decided_q));
  a_swap_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_decided || since_first_now <= 8'd5 || blk_swap == 7'd0);
  a_arm_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_arm_clear == 7'd0 || (blk_decided && !blk_decided_q && lb_arm_clear == blk_swap));

  // HOST HOLD
  a_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_hold == (xing_valid && in_window));

  // DECISION STAGE
  a_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(past && phase != 4'd0) || dec_valid == dec_q);
  a_dec_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid || (!dec_blk_first && dec_ecr_guard == {PARTS{1'b0}} && !dec_orbit_busy));

  // L1ID
  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire [ 7:0] ecr_count = st_l1id[32*part+24+:8];
      wire [23:0] event_count = st_l1id[32*part+:24];
      wire [ 7:0] ecr_count_q = l1id_q[32*part+24+:8];
      wire [23:0] event_count_q = l1id_q[32*part+:24];

      a_l1id_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          !past || st_l1id[32*part+:32] == l1id_q[32*part+:32] ||
          (ecr_count == ecr_count_q && event_count == event_count_q + 24'd1) ||
          (ecr_count == ecr_count_q + 8'd1 && event_count <= 24'd1));
    end
  endgenerate

  // TIMING WORDS
  a_tw_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tw_valid == (phase_locked && phase_locked_q && phase == 4'd0));
  a_tw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past && phase != 4'd0) || m_tw_data == tw_data_q);
  a_tw_zero_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) xing_valid || m_tw_data == {16 * TW_PORTS{1'b0}});

  genvar port;
  generate
    for (port = 0; port < TW_PORTS; port = port + 1) begin : g_port
      wire [15:0] word = m_tw_data[16*port+:16];
      wire [1:0] owner = word[2:1];
      wire l1a_expected = (owner < PARTS) ? l1a_history[WORD_DELAY-1][owner] : 1'b0;

      a_word_latency :
      assert property (@(posedge clk) disable iff (!rst_n) !sample || word[0] == l1a_expected);
      a_word_ttype_needs_l1a :
      assert property (@(posedge clk) disable iff (!rst_n) word[0] || word[10:3] == 8'd0);
    end
  endgenerate

  // NO X AFTER RESET
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        phase,
        phase_locked,
        xing_valid,
        xing_bcid,
        xing_bcid_next,
        xing_bcid_next2,
        orbit_number,
        blk_first,
        blk_decided,
        blk_swap,
        blk_number,
        host_hold,
        dec_valid,
        dec_blk_first,
        dec_ecr_guard,
        dec_orbit_busy,
        lb_arm_clear,
        st_l1id,
        m_tw_valid,
        m_tw_data
      }
  ));

endmodule

bind gctp_timing gctp_timing_chk #(
    .PARTS(PARTS),
    .TW_PORTS(TW_PORTS),
    .ORBIT(ORBIT)
) u_timing_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .lb_arm_clear(lb_arm_clear),
    .st_l1id(st_l1id),
    .st_phase_errors(st_phase_errors),
    .ev_phase_error(ev_phase_error),
    .m_tw_valid(m_tw_valid),
    .m_tw_data(m_tw_data)
);

// Deferral of the boundary decision by an armed re-lock.
module gctp_timing_seq_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       decision_point,
    input wire       due,
    input wire       held_back,
    input wire       relock_armed,
    input wire       relock_now,
    input wire       decided_reg,
    input wire       deferred_reg,
    input wire [6:0] arm_clear_reg,
    input wire       close_pending_reg,
    input wire       waiting_reg,
    input wire       waiting_event_reg
);

  `include "gctp_defs.vh"

  localparam integer RELOCK_WINDOW = (GCTP_DECIDE_BEFORE - 1) * GCTP_PHASES;  // to crossing ORBIT-1

  wire deferred = decision_point && due && !held_back && relock_armed && !deferred_reg;

  a_armed_not_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_point && relock_armed && !deferred_reg |=> !decided_reg && arm_clear_reg == 7'd0 &&
      (close_pending_reg || !$past(
      close_pending_reg
  )));
  a_no_second_deferral :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_point && due && !held_back && deferred_reg |=> decided_reg);

  a_deferral_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) deferred |=> !waiting_reg && !waiting_event_reg);

  c_deferred_relock :
  cover property (@(posedge clk) disable iff (!rst_n) deferred ##[0:RELOCK_WINDOW] relock_now);

endmodule

bind gctp_timing_seq gctp_timing_seq_chk u_timing_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .decision_point(decision_point),
    .due(due),
    .held_back(held_back),
    .relock_armed(relock_armed),
    .relock_now(relock_now),
    .decided_reg(decided_reg),
    .deferred_reg(deferred_reg),
    .arm_clear_reg(arm_clear_reg),
    .close_pending_reg(close_pending_reg),
    .waiting_reg(waiting_reg),
    .waiting_event_reg(waiting_event_reg)
);
