// Timing generator with the crossing schedule, block sequencer and timing words.
module gctp_timing #(
    parameter integer PARTS = 4,
    parameter integer TW_PORTS = 32,
    parameter integer ORBIT = 3564,
    parameter integer STANDALONE = 0
) (
    input wire clk,
    input wire rst_n,

    // CLOCK RECOVERY
    input wire bc_strobe,
    input wire orbit_pulse,

    // SCHEDULE
    output wire [3:0] phase,
    output wire phase_locked,
    output wire xing_valid,
    output wire [11:0] xing_bcid,
    output wire [11:0] xing_bcid_next,
    output wire [11:0] xing_bcid_next2,
    output wire [31:0] orbit_number,
    output wire blk_first,
    output wire blk_decided,
    output wire [6:0] blk_swap,
    output wire [31:0] blk_number,
    output wire blk_parity,
    output wire host_hold,

    // DECISION STAGE, EVENT c-2 IN LOCAL CROSSING c
    output wire dec_valid,
    output wire dec_blk_first,
    output wire [PARTS-1:0] dec_ecr_guard,
    output wire dec_orbit_busy,

    // VETO RESULTS, EVENT n IN LOCAL CROSSING n+3
    input wire [  PARTS-1:0] res_l1a,
    input wire [8*PARTS-1:0] res_ttype,

    // CALIBRATION TYPES, EVENT n IN LOCAL CROSSING n
    input wire [3*TW_PORTS-1:0] cal_type,

    // COUNTER ENGINE
    input wire cnt_draining,

    // SLAVE MODE FIELDS, EVENT c-3 IN LOCAL CROSSING c
    input wire slave_res_active,
    input wire slave_res_bcr,
    input wire slave_res_ecr,

    // CONFIGURATION
    input wire [3:0] cfg_relock_count,
    input wire [11:0] cfg_bcr_crossing,
    input wire cfg_bcr_periodic,
    input wire cmd_bcr_request,
    input wire [12*PARTS-1:0] cfg_ecr_crossing,
    input wire [PARTS-1:0] cfg_ecr_periodic,
    input wire [PARTS-1:0] cmd_ecr_request,
    input wire [16*PARTS-1:0] cfg_ecr_period,
    input wire [8*PARTS-1:0] cfg_ecr_guard_before,
    input wire [8*PARTS-1:0] cfg_ecr_guard_after,
    input wire cfg_lb_auto,
    input wire [23:0] cfg_lb_orbits,
    input wire cmd_lb_close,
    input wire cmd_lb_release,
    input wire [6:0] cfg_lb_arm,
    output wire [6:0] lb_arm_clear,
    input wire [2*TW_PORTS-1:0] cfg_port_partition,

    // STATUS
    output wire st_orbit_busy,
    output wire [31:0] st_phase_errors,
    output wire [31:0] st_early_orbits,
    output wire [31:0] st_missing_orbits,
    output wire [31:0] st_relocks,
    output wire st_bcr_pending,
    output wire [PARTS-1:0] st_ecr_pending,
    output wire [32*PARTS-1:0] st_l1id,
    output wire [32*PARTS-1:0] rec_l1id,
    output wire st_lb_waiting,
    output wire st_lb_unreleased,
    output wire st_lb_close_pending,
    output wire [31:0] st_lb_closed_number,
    output wire [31:0] st_lb_closed_first_orbit,
    output wire [31:0] st_lb_closed_orbits,
    output wire ev_phase_error,
    output wire ev_early_orbit,
    output wire ev_missing_orbit,
    output wire ev_relock,
    output wire ev_block_closed,
    output wire ev_boundary_waiting,

    // TIMING WORDS
    output wire m_tw_valid,
    output wire [16*TW_PORTS-1:0] m_tw_data
);

  wire tick;
  wire step;
  wire last;
  wire at_decision;
  wire wrap_next;
  wire zero_now;
  wire relock_now;
  wire relock_allow;
  wire relock_armed;
  wire orbit_busy;
  wire [PARTS-1:0] ecr;
  wire [PARTS-1:0] guard;

  // PHASE, CROSSING AND ORBIT
  gctp_timing_orbit #(
      .ORBIT(ORBIT)
  ) u_orbit (
      .clk(clk),
      .rst_n(rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .cfg_relock_count(cfg_relock_count),
      .relock_allow(relock_allow),
      .phase(phase),
      .phase_locked(phase_locked),
      .tick(tick),
      .step(step),
      .last(last),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .xing_bcid_next(xing_bcid_next),
      .xing_bcid_next2(xing_bcid_next2),
      .orbit_number(orbit_number),
      .at_decision(at_decision),
      .wrap_next(wrap_next),
      .zero_now(zero_now),
      .relock_now(relock_now),
      .relock_armed(relock_armed),
      .orbit_busy(orbit_busy),
      .host_hold(host_hold),
      .st_phase_errors(st_phase_errors),
      .st_early_orbits(st_early_orbits),
      .st_missing_orbits(st_missing_orbits),
      .st_relocks(st_relocks),
      .ev_phase_error(ev_phase_error),
      .ev_early_orbit(ev_early_orbit),
      .ev_missing_orbit(ev_missing_orbit),
      .ev_relock(ev_relock)
  );

  assign st_orbit_busy = orbit_busy;

  // BLOCK SEQUENCER
  gctp_timing_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .step(step),
      .last(last),
      .at_decision(at_decision),
      .wrap_next(wrap_next),
      .relock_now(relock_now),
      .relock_armed(relock_armed),
      .orbit_number(orbit_number),
      .relock_allow(relock_allow),
      .cnt_draining(cnt_draining),
      .cfg_lb_auto(cfg_lb_auto),
      .cfg_lb_orbits(cfg_lb_orbits),
      .cmd_lb_close(cmd_lb_close),
      .cmd_lb_release(cmd_lb_release),
      .cfg_lb_arm(cfg_lb_arm),
      .lb_arm_clear(lb_arm_clear),
      .blk_first(blk_first),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .blk_number(blk_number),
      .blk_parity(blk_parity),
      .st_lb_waiting(st_lb_waiting),
      .st_lb_unreleased(st_lb_unreleased),
      .st_lb_close_pending(st_lb_close_pending),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .ev_block_closed(ev_block_closed),
      .ev_boundary_waiting(ev_boundary_waiting)
  );

  // EVENT COUNTER RESETS
  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_ecr
      gctp_timing_ecr #(
          .ORBIT(ORBIT)
      ) u_ecr (
          .clk(clk),
          .rst_n(rst_n),
          .step(step),
          .zero_now(zero_now),
          .xing_bcid(xing_bcid),
          .cfg_crossing(cfg_ecr_crossing[12*part+:12]),
          .cfg_periodic(cfg_ecr_periodic[part]),
          .cmd_request(cmd_ecr_request[part]),
          .cfg_period(cfg_ecr_period[16*part+:16]),
          .cfg_guard_before(cfg_ecr_guard_before[8*part+:8]),
          .cfg_guard_after(cfg_ecr_guard_after[8*part+:8]),
          .ecr(ecr[part]),
          .guard(guard[part]),
          .pending(st_ecr_pending[part])
      );
    end
  endgenerate

  // EVENTS, L1ID AND TIMING WORDS
  gctp_timing_word #(
      .PARTS(PARTS),
      .TW_PORTS(TW_PORTS),
      .STANDALONE(STANDALONE)
  ) u_word (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .step(step),
      .last(last),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .orbit_busy(orbit_busy),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .ecr(ecr),
      .guard(guard),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .dec_ecr_guard(dec_ecr_guard),
      .dec_orbit_busy(dec_orbit_busy),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .cal_type(cal_type),
      .slave_res_active(slave_res_active),
      .slave_res_bcr(slave_res_bcr),
      .slave_res_ecr(slave_res_ecr),
      .cfg_bcr_crossing(cfg_bcr_crossing),
      .cfg_bcr_periodic(cfg_bcr_periodic),
      .cmd_bcr_request(cmd_bcr_request),
      .cfg_port_partition(cfg_port_partition),
      .st_bcr_pending(st_bcr_pending),
      .st_l1id(st_l1id),
      .rec_l1id(rec_l1id),
      .m_tw_valid(m_tw_valid),
      .m_tw_data(m_tw_data)
  );

endmodule
