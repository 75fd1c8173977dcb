// Trigger processor core, parameterized for the central, stand-alone and formal builds.
module gctp_core #(
    parameter integer ITEMS = 1024,
    parameter integer TERMS = 256,
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32,
    parameter integer ORBIT = 3564,
    parameter integer STANDALONE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire ref_clk,
    input wire ref_rst_n,

    // CLOCK RECOVERY
    input wire bc_strobe,
    input wire orbit_pulse,

    // TRIGGER INPUTS
    input wire [IN_PORTS-1:0] s_in_valid,
    input wire [32*IN_PORTS-1:0] s_in_data,
    input wire [12*IN_PORTS-1:0] s_in_tag,
    input wire [IN_PORTS-1:0] s_in_parity,

    // BUSY AND CALIBRATION, ASYNCHRONOUS
    input wire [  TW_PORTS-1:0] busy_in,
    input wire [3*TW_PORTS-1:0] cal_req_in,

    // TIMING OUTPUTS
    output wire m_tw_valid,
    output wire [16*TW_PORTS-1:0] m_tw_data,

    // CONTROL
    input wire [19:0] s_axil_awaddr,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [19:0] s_axil_araddr,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    // MONITORING
    input wire [3:0] s_axi_awid,
    input wire [24:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [63:0] s_axi_wdata,
    input wire [7:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [3:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [3:0] s_axi_arid,
    input wire [24:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [3:0] s_axi_rid,
    output wire [63:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,

    // RECORDS
    output wire [127:0] m_axis_tdata,
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire m_axis_tlast,

    output wire irq,

    // UPSTREAM TIMING WORD AND BUSY, STAND-ALONE BUILD
    input wire s_tw_in_valid,
    input wire [15:0] s_tw_in_data,
    output wire busy_out
);

  `include "gctp_defs.vh"

  localparam integer LANES = ITEMS / 8;
  localparam integer PAIR_W = $clog2(ITEMS / 2);

  // SCHEDULE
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

  // HOST BUS
  wire [GCTP_HOST_UNITS-1:0] host_valid;
  wire host_write;
  wire [17:0] host_addr;
  wire [31:0] host_wdata;
  wire [GCTP_HOST_UNITS-1:0] host_ack;
  wire [GCTP_HOST_UNITS-1:0] host_err;
  wire [GCTP_HOST_UNITS*32-1:0] host_rdata;
  wire [1:0] sa_host_valid;
  wire [1:0] sa_host_ack;
  wire [1:0] sa_host_err;
  wire [2*32-1:0] sa_host_rdata;

  // TIMING CONFIGURATION AND STATUS
  wire [3:0] cfg_relock_count;
  wire [11:0] cfg_bcr_crossing;
  wire cfg_bcr_periodic;
  wire cmd_bcr_request;
  wire [12*PARTS-1:0] cfg_ecr_crossing;
  wire [PARTS-1:0] cfg_ecr_periodic;
  wire [PARTS-1:0] cmd_ecr_request;
  wire [16*PARTS-1:0] cfg_ecr_period;
  wire [8*PARTS-1:0] cfg_ecr_guard_before;
  wire [8*PARTS-1:0] cfg_ecr_guard_after;
  wire cfg_lb_auto;
  wire [23:0] cfg_lb_orbits;
  wire cmd_lb_close;
  wire cmd_lb_release;
  wire [6:0] cfg_lb_arm;
  wire [6:0] lb_arm_clear;
  wire [2*TW_PORTS-1:0] cfg_port_partition;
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

  // ALIGNER CONFIGURATION AND STATUS
  wire [6*IN_PORTS-1:0] cfg_align_delay;
  wire [12*IN_PORTS-1:0] cfg_align_tag_offset;
  wire [IN_PORTS-1:0] cfg_align_error_mask;
  wire [32*IN_PORTS-1:0] cfg_align_bit_mask;
  wire [16*IN_PORTS-1:0] st_align_tag_errors;
  wire [16*IN_PORTS-1:0] st_align_parity_errors;
  wire [16*IN_PORTS-1:0] st_align_missing_words;
  wire [16*IN_PORTS-1:0] st_align_overruns;
  wire [IN_PORTS-1:0] ev_align_port_error;

  // GENERATOR CONFIGURATION
  wire [4*32-1:0] cfg_rgen_seed;
  wire [4*24-1:0] cfg_rgen_thresh;
  wire [2*16-1:0] cfg_pgen_period;
  wire [2*12-1:0] cfg_pgen_start;

  // VETO CONFIGURATION
  wire [PARTS-1:0] cfg_readout_busy_en;
  wire [PARTS-1:0] cfg_orbit_busy_en;
  wire [PARTS-1:0] cfg_ecr_guard_en;
  wire [4*PARTS-1:0] cfg_bucket_mask;
  wire [TW_PORTS*PARTS-1:0] cfg_busy_mask;
  wire [16*PARTS-1:0] cfg_deadtime;
  wire [24*PARTS-1:0] cfg_bucket_limit;
  wire [64*PARTS-1:0] cfg_bucket_window;
  wire [PARTS-1:0] cfg_ondemand;

  // HOT-ITEM RULE
  wire cfg_hot_enable;
  wire [GCTP_HOT_GROUP_W-1:0] cfg_hot_group;
  wire [GCTP_HOT_SHIFT_W-1:0] cfg_hot_shift;
  wire [GCTP_HOT_WINDOW_W-1:0] cfg_hot_window;
  wire ev_hot_item;
  wire [ITEMS-1:0] hot_mask_next;
  wire [ITEMS-1:0] hot_mask_closed;
  wire st_lb_closed_raised;

  // PERIPHERY CONFIGURATION
  wire [3:0] cfg_cal_group;
  wire cfg_cal_enable;
  wire [15:0] cfg_cal_modulus;
  wire [15:0] cfg_cal_turn;
  wire [TW_PORTS-1:0] cfg_cal_requesters;
  wire [1:0] cfg_ro_window;
  wire [3:0] cfg_ro_enable;
  wire [23:0] cfg_freq_gate;
  wire [4:0] cfg_busy_mon_k;
  wire [48*32-1:0] cfg_hist_sel;

  // TRIGGER PATH
  wire [383:0] align_raw;
  wire [383:0] align_bits;
  wire [5:0] gen_bits;
  wire [3:0] cal_bits;
  wire [3*TW_PORTS-1:0] cal_type;
  wire [399:0] in_bits;
  wire item_valid;
  wire [2:0] item_slot;
  wire [LANES-1:0] item_bits;
  wire item_blk_first;
  wire tbp_valid;
  wire [2:0] tbp_slot;
  wire [LANES-1:0] tbp_bits;
  wire tbp_blk_first;
  wire tap_valid;
  wire [2:0] tap_slot;
  wire [LANES-1:0] tap_bits;
  wire tap_blk_first;
  wire [15:0] bg_bits_next;
  wire [15:0] item_bg_bits;
  wire [PARTS-1:0] res_l1a;
  wire [8*PARTS-1:0] res_ttype;
  wire [PARTS-1:0] res_tap_or;
  wire [PARTS-1:0] res_veto;
  wire [7*PARTS-1:0] res_veto_src;
  wire tav_valid;
  wire [2:0] tav_slot;
  wire [LANES-1:0] tav_bits;
  wire readout_busy;
  wire [TW_PORTS-1:0] busy_sample;
  wire [32*PARTS-1:0] rec_l1id;

  // COUNTING AND PERIPHERY
  wire cnt_rd_valid;
  wire cnt_rd_open;
  wire [9:0] cnt_rd_group;
  wire cnt_rd_ack;
  wire [191:0] cnt_rd_data;
  wire cnt_closed_ready;
  wire cnt_draining;
  wire ev_closed_ready;
  wire hist_rd_valid;
  wire [11:0] hist_rd_bin;
  wire hist_rd_ack;
  wire [48*32-1:0] hist_rd_data;
  wire hist_closed_ready;
  wire tav_rd_valid;
  wire [PAIR_W-1:0] tav_rd_pair;
  wire [11:0] tav_rd_bin;
  wire tav_rd_ack;
  wire [63:0] tav_rd_data;
  wire tav_closed_ready;
  wire [31:0] st_mon_status;
  wire [31:0] st_ro_status;
  wire ev_readout_overflow;
  wire [4:0] ro_free_records;
  wire [6:0] ro_free_slots;
  wire [31:0] st_freq_count;
  wire st_freq_valid;
  wire ev_freq_done;
  wire [32*TW_PORTS-1:0] st_busy_fraction;

  // STAND-ALONE HOOKS
  wire orbit_pulse_used;
  wire [PARTS-1:0] dec_ecr_guard_used;
  wire slave_dec_active;
  wire slave_dec_l1a;
  wire [7:0] slave_dec_ttype;
  wire slave_res_active;
  wire slave_res_bcr;
  wire slave_res_ecr;

  // SYNCHRONIZED ASYNCHRONOUS INPUTS
  wire [TW_PORTS-1:0] busy_sync;
  wire [3*TW_PORTS-1:0] cal_req_sync;

  gctp_sync #(
      .WIDTH(TW_PORTS)
  ) u_busy_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (busy_in),
      .q    (busy_sync)
  );

  gctp_sync #(
      .WIDTH(3 * TW_PORTS)
  ) u_cal_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cal_req_in),
      .q    (cal_req_sync)
  );

  // REGISTERS
  gctp_regs #(
      .ITEMS(ITEMS),
      .TERMS(TERMS),
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS),
      .STANDALONE(STANDALONE),
      .SA_HOSTS(STANDALONE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .host_hold(host_hold),
      .phase(phase),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .sa_host_valid(sa_host_valid),
      .sa_host_ack(sa_host_ack),
      .sa_host_err(sa_host_err),
      .sa_host_rdata(sa_host_rdata),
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
      .st_phase_locked(phase_locked),
      .st_xing_locked(xing_valid),
      .st_orbit_busy(st_orbit_busy),
      .st_crossing(xing_bcid),
      .st_orbit_number(orbit_number),
      .st_phase_errors(st_phase_errors),
      .st_early_orbits(st_early_orbits),
      .st_missing_orbits(st_missing_orbits),
      .st_relocks(st_relocks),
      .st_bcr_pending(st_bcr_pending),
      .st_ecr_pending(st_ecr_pending),
      .st_l1id(st_l1id),
      .st_lb_waiting(st_lb_waiting),
      .st_lb_unreleased(st_lb_unreleased),
      .st_lb_decided(blk_decided),
      .st_lb_close_pending(st_lb_close_pending),
      .st_lb_number(blk_number),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .ev_phase_error(ev_phase_error),
      .ev_early_orbit(ev_early_orbit),
      .ev_missing_orbit(ev_missing_orbit),
      .ev_relock(ev_relock),
      .ev_block_closed(ev_block_closed),
      .ev_boundary_waiting(ev_boundary_waiting),
      .cfg_align_delay(cfg_align_delay),
      .cfg_align_tag_offset(cfg_align_tag_offset),
      .cfg_align_error_mask(cfg_align_error_mask),
      .cfg_align_bit_mask(cfg_align_bit_mask),
      .st_align_tag_errors(st_align_tag_errors),
      .st_align_parity_errors(st_align_parity_errors),
      .st_align_missing_words(st_align_missing_words),
      .st_align_overruns(st_align_overruns),
      .ev_align_port_error(ev_align_port_error),
      .cfg_rgen_seed(cfg_rgen_seed),
      .cfg_rgen_thresh(cfg_rgen_thresh),
      .cfg_pgen_period(cfg_pgen_period),
      .cfg_pgen_start(cfg_pgen_start),
      .cfg_readout_busy_en(cfg_readout_busy_en),
      .cfg_orbit_busy_en(cfg_orbit_busy_en),
      .cfg_ecr_guard_en(cfg_ecr_guard_en),
      .cfg_bucket_mask(cfg_bucket_mask),
      .cfg_busy_mask(cfg_busy_mask),
      .cfg_deadtime(cfg_deadtime),
      .cfg_bucket_limit(cfg_bucket_limit),
      .cfg_bucket_window(cfg_bucket_window),
      .cfg_ondemand(cfg_ondemand),
      .cfg_hot_enable(cfg_hot_enable),
      .cfg_hot_group(cfg_hot_group),
      .cfg_hot_shift(cfg_hot_shift),
      .cfg_hot_window(cfg_hot_window),
      .ev_hot_item(ev_hot_item),
      .cfg_cal_group(cfg_cal_group),
      .cfg_cal_enable(cfg_cal_enable),
      .cfg_cal_modulus(cfg_cal_modulus),
      .cfg_cal_turn(cfg_cal_turn),
      .cfg_cal_requesters(cfg_cal_requesters),
      .cfg_ro_window(cfg_ro_window),
      .cfg_ro_enable(cfg_ro_enable),
      .st_ro_status(st_ro_status),
      .ev_readout_overflow(ev_readout_overflow),
      .cfg_freq_gate(cfg_freq_gate),
      .st_freq_count(st_freq_count),
      .st_freq_valid(st_freq_valid),
      .ev_freq_done(ev_freq_done),
      .ev_closed_ready(ev_closed_ready),
      .cfg_busy_mon_k(cfg_busy_mon_k),
      .st_busy_fraction(st_busy_fraction),
      .cfg_hist_sel(cfg_hist_sel),
      .st_mon_status(st_mon_status)
  );

  // TIMING GENERATOR
  gctp_timing #(
      .PARTS(PARTS),
      .TW_PORTS(TW_PORTS),
      .ORBIT(ORBIT),
      .STANDALONE(STANDALONE)
  ) u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse_used),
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
      .cnt_draining(cnt_draining),
      .slave_res_active(slave_res_active),
      .slave_res_bcr(slave_res_bcr),
      .slave_res_ecr(slave_res_ecr),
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
      .rec_l1id(rec_l1id),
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

  // ALIGNER
  gctp_aligner #(
      .IN_PORTS(IN_PORTS),
      .ORBIT(ORBIT)
  ) u_aligner (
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
      .cfg_delay(cfg_align_delay),
      .cfg_tag_offset(cfg_align_tag_offset),
      .cfg_error_mask(cfg_align_error_mask),
      .cfg_bit_mask(cfg_align_bit_mask),
      .align_bits(align_raw),
      .st_tag_errors(st_align_tag_errors),
      .st_parity_errors(st_align_parity_errors),
      .st_missing_words(st_align_missing_words),
      .st_overruns(st_align_overruns),
      .ev_port_error(ev_align_port_error)
  );

  // GENERATORS
  gctp_generators #(
      .ORBIT(ORBIT)
  ) u_generators (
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

  // CALIBRATION ARBITER
  gctp_cal_arbiter #(
      .PARTS(PARTS),
      .TW_PORTS(TW_PORTS)
  ) u_cal_arbiter (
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

  assign in_bits = {6'd0, cal_bits, gen_bits, align_bits};

  // TERM AND ITEM MATRIX
  gctp_matrix #(
      .ITEMS(ITEMS),
      .TERMS(TERMS)
  ) u_matrix (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .in_bits(in_bits),
      .host_valid(host_valid[GCTP_HOST_MATRIX]),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack[GCTP_HOST_MATRIX]),
      .host_err(host_err[GCTP_HOST_MATRIX]),
      .host_rdata(host_rdata[32*GCTP_HOST_MATRIX+:32]),
      .item_valid(item_valid),
      .item_slot(item_slot),
      .item_bits(item_bits),
      .item_blk_first(item_blk_first)
  );

  // BUNCH GROUPS
  gctp_bunch_group #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) u_bunch_group (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid_next2(xing_bcid_next2),
      .blk_decided(blk_decided),
      .blk_swap(blk_swap),
      .host_valid(host_valid[GCTP_HOST_BGRP]),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack[GCTP_HOST_BGRP]),
      .host_err(host_err[GCTP_HOST_BGRP]),
      .host_rdata(host_rdata[32*GCTP_HOST_BGRP+:32]),
      .item_valid(item_valid),
      .item_slot(item_slot),
      .item_bits(item_bits),
      .item_blk_first(item_blk_first),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .bg_bits_next(bg_bits_next),
      .item_bg_bits(item_bg_bits)
  );

  // HOT-ITEM RULE
  gctp_hot_items #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) u_hot_items (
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
      .host_valid(host_valid[GCTP_HOST_HOT]),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack[GCTP_HOST_HOT]),
      .host_err(host_err[GCTP_HOST_HOT]),
      .host_rdata(host_rdata[32*GCTP_HOST_HOT+:32]),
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

  // PRESCALER
  gctp_prescaler #(
      .ITEMS(ITEMS)
  ) u_prescaler (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .blk_swap(blk_swap),
      .hot_mask_next(hot_mask_next),
      .cfg_hot_shift(cfg_hot_shift),
      .host_valid(host_valid[GCTP_HOST_PRESCALE]),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack[GCTP_HOST_PRESCALE]),
      .host_err(host_err[GCTP_HOST_PRESCALE]),
      .host_rdata(host_rdata[32*GCTP_HOST_PRESCALE+:32]),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first)
  );

  // VETO
  gctp_veto #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .BUSY_INPUTS(TW_PORTS),
      .STANDALONE(STANDALONE)
  ) u_veto (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .blk_swap(blk_swap),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .dec_ecr_guard(dec_ecr_guard_used),
      .dec_orbit_busy(dec_orbit_busy),
      .host_valid(host_valid[GCTP_HOST_VETO]),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack[GCTP_HOST_VETO]),
      .host_err(host_err[GCTP_HOST_VETO]),
      .host_rdata(host_rdata[32*GCTP_HOST_VETO+:32]),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .busy_sync(busy_sync),
      .readout_busy(readout_busy),
      .cfg_readout_busy_en(cfg_readout_busy_en),
      .cfg_orbit_busy_en(cfg_orbit_busy_en),
      .cfg_ecr_guard_en(cfg_ecr_guard_en),
      .cfg_bucket_mask(cfg_bucket_mask),
      .cfg_busy_mask(cfg_busy_mask),
      .cfg_deadtime(cfg_deadtime),
      .cfg_bucket_limit(cfg_bucket_limit),
      .cfg_bucket_window(cfg_bucket_window),
      .cfg_ondemand(cfg_ondemand),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .busy_sample(busy_sample),
      .slave_dec_active(slave_dec_active),
      .slave_dec_l1a(slave_dec_l1a),
      .slave_dec_ttype(slave_dec_ttype)
  );

  // READOUT BUILDER
  gctp_readout #(
      .ITEMS(ITEMS),
      .PARTS(PARTS)
  ) u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .orbit_number(orbit_number),
      .blk_number(blk_number),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .align_bits(align_bits),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .res_l1a(res_l1a),
      .res_ttype(res_ttype),
      .rec_l1id(rec_l1id),
      .cfg_ro_window(cfg_ro_window),
      .cfg_ro_enable(cfg_ro_enable),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .readout_busy(readout_busy),
      .st_ro_status(st_ro_status),
      .ev_readout_overflow(ev_readout_overflow),
      .ro_free_records(ro_free_records),
      .ro_free_slots(ro_free_slots)
  );

  // COUNTER ENGINE
  gctp_counters #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .blk_parity(blk_parity),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .in_bits(in_bits),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .busy_sample(busy_sample),
      .res_l1a(res_l1a),
      .res_tap_or(res_tap_or),
      .res_veto(res_veto),
      .res_veto_src(res_veto_src),
      .cnt_rd_valid(cnt_rd_valid),
      .cnt_rd_open(cnt_rd_open),
      .cnt_rd_group(cnt_rd_group),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rd_data(cnt_rd_data),
      .cnt_closed_ready(cnt_closed_ready),
      .cnt_draining(cnt_draining),
      .ev_closed_ready(ev_closed_ready)
  );

  // HISTOGRAMMER
  gctp_histogram #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .TW_PORTS(TW_PORTS),
      .ORBIT(ORBIT)
  ) u_histogram (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .xing_bcid(xing_bcid),
      .blk_parity(blk_parity),
      .blk_first(blk_first),
      .blk_swap(blk_swap),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .busy_sample(busy_sample),
      .res_veto_src(res_veto_src),
      .cfg_hist_sel(cfg_hist_sel),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_bin(hist_rd_bin),
      .hist_rd_ack(hist_rd_ack),
      .hist_rd_data(hist_rd_data),
      .hist_closed_ready(hist_closed_ready)
  );

  // PER-BUNCH TAV COUNTS
  gctp_bunch_tav #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) u_bunch_tav (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_bcid(xing_bcid),
      .blk_parity(blk_parity),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .tav_rd_valid(tav_rd_valid),
      .tav_rd_pair(tav_rd_pair),
      .tav_rd_bin(tav_rd_bin),
      .tav_rd_ack(tav_rd_ack),
      .tav_rd_data(tav_rd_data),
      .tav_closed_ready(tav_closed_ready)
  );

  // MONITORS
  gctp_monitor #(
      .TW_PORTS(TW_PORTS)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .ref_clk(ref_clk),
      .ref_rst_n(ref_rst_n),
      .phase(phase),
      .phase_locked(phase_locked),
      .xing_valid(xing_valid),
      .busy_sample(busy_sample),
      .cfg_freq_gate(cfg_freq_gate),
      .cfg_busy_mon_k(cfg_busy_mon_k),
      .st_freq_count(st_freq_count),
      .st_freq_valid(st_freq_valid),
      .ev_freq_done(ev_freq_done),
      .st_busy_fraction(st_busy_fraction)
  );

  // MONITORING PORT
  gctp_mon_axi #(
      .ITEMS (ITEMS),
      .ORBIT (ORBIT),
      .PAIR_W(PAIR_W)
  ) u_mon_axi (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .cnt_rd_valid(cnt_rd_valid),
      .cnt_rd_open(cnt_rd_open),
      .cnt_rd_group(cnt_rd_group),
      .cnt_rd_ack(cnt_rd_ack),
      .cnt_rd_data(cnt_rd_data),
      .cnt_closed_ready(cnt_closed_ready),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_bin(hist_rd_bin),
      .hist_rd_ack(hist_rd_ack),
      .hist_rd_data(hist_rd_data),
      .hist_closed_ready(hist_closed_ready),
      .tav_rd_valid(tav_rd_valid),
      .tav_rd_pair(tav_rd_pair),
      .tav_rd_bin(tav_rd_bin),
      .tav_rd_ack(tav_rd_ack),
      .tav_rd_data(tav_rd_data),
      .tav_closed_ready(tav_closed_ready),
      .ev_block_closed(ev_block_closed),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .st_lb_closed_raised(st_lb_closed_raised),
      .st_mon_status(st_mon_status),
      .hot_mask_closed(hot_mask_closed)
  );

  // STAND-ALONE BUILD
  generate
    if (STANDALONE != 0) begin : g_standalone
      wire [32*IN_PORTS-1:0] pattern_bits;

      gctp_slave_if #(
          .PARTS(PARTS),
          .ORBIT(ORBIT)
      ) u_slave_if (
          .clk(clk),
          .rst_n(rst_n),
          .phase(phase),
          .phase_locked(phase_locked),
          .xing_valid(xing_valid),
          .xing_bcid(xing_bcid),
          .blk_first(blk_first),
          .blk_swap(blk_swap),
          .orbit_pulse(orbit_pulse),
          .orbit_pulse_sel(orbit_pulse_used),
          .s_tw_in_valid(s_tw_in_valid),
          .s_tw_in_data(s_tw_in_data),
          .slave_dec_active(slave_dec_active),
          .slave_dec_l1a(slave_dec_l1a),
          .slave_dec_ttype(slave_dec_ttype),
          .slave_res_active(slave_res_active),
          .slave_res_bcr(slave_res_bcr),
          .slave_res_ecr(slave_res_ecr),
          .res_veto(res_veto),
          .ro_free_records(ro_free_records),
          .ro_free_slots(ro_free_slots),
          .busy_out(busy_out),
          .host_valid(sa_host_valid[GCTP_SA_SLAVE]),
          .host_write(host_write),
          .host_addr(host_addr),
          .host_wdata(host_wdata),
          .host_ack(sa_host_ack[GCTP_SA_SLAVE]),
          .host_err(sa_host_err[GCTP_SA_SLAVE]),
          .host_rdata(sa_host_rdata[32*GCTP_SA_SLAVE+:32])
      );

      gctp_pattern_gen #(
          .PORTS(IN_PORTS)
      ) u_pattern_gen (
          .clk(clk),
          .rst_n(rst_n),
          .phase(phase),
          .phase_locked(phase_locked),
          .xing_valid(xing_valid),
          .xing_bcid_next(xing_bcid_next),
          .blk_decided(blk_decided),
          .blk_swap(blk_swap),
          .host_valid(sa_host_valid[GCTP_SA_PATTERN]),
          .host_write(host_write),
          .host_addr(host_addr),
          .host_wdata(host_wdata),
          .host_ack(sa_host_ack[GCTP_SA_PATTERN]),
          .host_err(sa_host_err[GCTP_SA_PATTERN]),
          .host_rdata(sa_host_rdata[32*GCTP_SA_PATTERN+:32]),
          .align_bits(align_raw[32*IN_PORTS-1:0]),
          .pattern_bits(pattern_bits)
      );

      // Local guard windows do not veto events in slave mode.
      assign dec_ecr_guard_used = dec_ecr_guard & {PARTS{!slave_dec_active}};
      assign align_bits = {align_raw[383:32*IN_PORTS], pattern_bits};
    end else begin : g_central
      assign orbit_pulse_used = orbit_pulse;
      assign dec_ecr_guard_used = dec_ecr_guard;
      assign align_bits = align_raw;
      assign slave_dec_active = 1'b0;
      assign slave_dec_l1a = 1'b0;
      assign slave_dec_ttype = 8'd0;
      assign slave_res_active = 1'b0;
      assign slave_res_bcr = 1'b0;
      assign slave_res_ecr = 1'b0;
      assign sa_host_ack = 2'b00;
      assign sa_host_err = 2'b00;
      assign sa_host_rdata = 64'd0;
      assign busy_out = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_standalone = ^{ro_free_records, ro_free_slots, sa_host_valid, s_tw_in_valid,
          s_tw_in_data};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
