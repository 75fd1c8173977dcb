// AXI4-Lite control registers, shadow copies and host table access.
module gctp_regs #(
    parameter integer ITEMS = 1024,
    /* verilator lint_off UNUSEDPARAM */
    // The matrix checks term indices itself, so TERMS only keeps the parameter list uniform.
    parameter integer TERMS = 256,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32,
    parameter integer STANDALONE = 0,
    // The stand-alone host units are decoded only where they are attached.
    parameter integer SA_HOSTS = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SLAVE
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
    output wire irq,

    // HOST TABLE ACCESS, ONE VALID BIT PER UNIT
    input wire host_hold,
    input wire [3:0] phase,
    output wire [4:0] host_valid,
    output wire host_write,
    output wire [17:0] host_addr,
    output wire [31:0] host_wdata,
    input wire [4:0] host_ack,
    input wire [4:0] host_err,
    input wire [5*32-1:0] host_rdata,

    // STAND-ALONE HOST UNITS, SLAVE INTERFACE AND PATTERN GENERATOR
    output wire [1:0] sa_host_valid,
    input wire [1:0] sa_host_ack,
    input wire [1:0] sa_host_err,
    input wire [2*32-1:0] sa_host_rdata,

    // TIMING GENERATOR
    output wire [3:0] cfg_relock_count,
    output wire [11:0] cfg_bcr_crossing,
    output wire cfg_bcr_periodic,
    output wire cmd_bcr_request,
    output wire [12*PARTS-1:0] cfg_ecr_crossing,
    output wire [PARTS-1:0] cfg_ecr_periodic,
    output wire [PARTS-1:0] cmd_ecr_request,
    output wire [16*PARTS-1:0] cfg_ecr_period,
    output wire [8*PARTS-1:0] cfg_ecr_guard_before,
    output wire [8*PARTS-1:0] cfg_ecr_guard_after,
    output wire cfg_lb_auto,
    output wire [23:0] cfg_lb_orbits,
    output wire cmd_lb_close,
    output wire cmd_lb_release,
    output wire [6:0] cfg_lb_arm,
    input wire [6:0] lb_arm_clear,
    output wire [2*TW_PORTS-1:0] cfg_port_partition,
    input wire st_phase_locked,
    input wire st_xing_locked,
    input wire st_orbit_busy,
    input wire [11:0] st_crossing,
    input wire [31:0] st_orbit_number,
    input wire [31:0] st_phase_errors,
    input wire [31:0] st_early_orbits,
    input wire [31:0] st_missing_orbits,
    input wire [31:0] st_relocks,
    input wire st_bcr_pending,
    input wire [PARTS-1:0] st_ecr_pending,
    input wire [32*PARTS-1:0] st_l1id,
    input wire st_lb_waiting,
    input wire st_lb_unreleased,
    input wire st_lb_decided,
    input wire st_lb_close_pending,
    input wire [31:0] st_lb_number,
    input wire [31:0] st_lb_closed_number,
    input wire [31:0] st_lb_closed_first_orbit,
    input wire [31:0] st_lb_closed_orbits,
    input wire ev_phase_error,
    input wire ev_early_orbit,
    input wire ev_missing_orbit,
    input wire ev_relock,
    input wire ev_block_closed,
    input wire ev_boundary_waiting,

    // ALIGNER
    output wire [6*IN_PORTS-1:0] cfg_align_delay,
    output wire [12*IN_PORTS-1:0] cfg_align_tag_offset,
    output wire [IN_PORTS-1:0] cfg_align_error_mask,
    output wire [32*IN_PORTS-1:0] cfg_align_bit_mask,
    input wire [16*IN_PORTS-1:0] st_align_tag_errors,
    input wire [16*IN_PORTS-1:0] st_align_parity_errors,
    input wire [16*IN_PORTS-1:0] st_align_missing_words,
    input wire [16*IN_PORTS-1:0] st_align_overruns,
    input wire [IN_PORTS-1:0] ev_align_port_error,

    // GENERATORS
    output wire [4*32-1:0] cfg_rgen_seed,
    output wire [4*24-1:0] cfg_rgen_thresh,
    output wire [2*16-1:0] cfg_pgen_period,
    output wire [2*12-1:0] cfg_pgen_start,

    // VETO
    output wire [PARTS-1:0] cfg_readout_busy_en,
    output wire [PARTS-1:0] cfg_orbit_busy_en,
    output wire [PARTS-1:0] cfg_ecr_guard_en,
    output wire [4*PARTS-1:0] cfg_bucket_mask,
    output wire [TW_PORTS*PARTS-1:0] cfg_busy_mask,
    output wire [16*PARTS-1:0] cfg_deadtime,
    output wire [24*PARTS-1:0] cfg_bucket_limit,
    output wire [64*PARTS-1:0] cfg_bucket_window,
    output wire [PARTS-1:0] cfg_ondemand,

    // HOT-ITEM RULE
    output wire cfg_hot_enable,
    output wire [3:0] cfg_hot_group,
    output wire [3:0] cfg_hot_shift,
    output wire [3:0] cfg_hot_window,
    input wire ev_hot_item,

    // CALIBRATION, READOUT, MONITORS, HISTOGRAMS
    output wire [3:0] cfg_cal_group,
    output wire cfg_cal_enable,
    output wire [15:0] cfg_cal_modulus,
    output wire [15:0] cfg_cal_turn,
    output wire [TW_PORTS-1:0] cfg_cal_requesters,
    output wire [1:0] cfg_ro_window,
    output wire [3:0] cfg_ro_enable,
    input wire [31:0] st_ro_status,
    input wire ev_readout_overflow,
    output wire [23:0] cfg_freq_gate,
    input wire [31:0] st_freq_count,
    input wire st_freq_valid,
    input wire ev_freq_done,
    input wire ev_closed_ready,
    output wire [4:0] cfg_busy_mon_k,
    input wire [32*TW_PORTS-1:0] st_busy_fraction,
    output wire [48*32-1:0] cfg_hist_sel,
    input wire [31:0] st_mon_status
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ACCESS SEQUENCE
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_EXECUTE = 2'd1;
  localparam [1:0] STATE_HOST = 2'd2;
  localparam [3:0] PHASE_SEED_FIRST = 4'd1;  // phases that may start a PS_SEED write
  localparam [3:0] PHASE_SEED_LAST = 4'd6;

  wire access_start;
  wire [17:0] access_start_addr;
  wire access_write;
  wire [31:0] access_wdata;
  wire [3:0] access_wstrb;
  wire access_done;
  wire access_error;
  wire [31:0] access_rdata;

  wire sel_register;
  wire sel_table;
  wire sel_read_only;
  wire sel_held;
  wire sel_seed;
  wire sel_free;
  wire [2:0] sel_unit;
  wire [5:0] sel_number;
  wire [5:0] sel_index;
  wire [31:0] register_rdata;
  wire [31:0] timing_rdata;
  wire [31:0] periphery_rdata;
  wire [31:0] shadow_rdata;

  reg [1:0] state_reg;
  reg [17:0] addr_reg;
  reg [GCTP_HOST_UNITS-1:0] host_valid_reg;

  // AXI4-LITE FRONT END
  gctp_regs_axil u_axil (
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
      .access_start(access_start),
      .access_start_addr(access_start_addr),
      .access_write(access_write),
      .access_wdata(access_wdata),
      .access_wstrb(access_wstrb),
      .access_done(access_done),
      .access_error(access_error),
      .access_rdata(access_rdata)
  );

  // SEQUENCER
  // Held accesses look at host_hold in the cycle before they take effect, so one can still land
  // in the first cycle of the window. The boundary decision comes a crossing later.
  wire sa_select;
  wire sa_done;
  wire sa_error;
  wire [31:0] sa_word;
  wire executing = state_reg == STATE_EXECUTE;
  wire sel_host = sel_table || sa_select;
  wire register_error = !sel_host && (!sel_register || (access_write && sel_read_only));
  wire register_wait = sel_register && access_write && sel_held && host_hold;
  wire register_done = executing && !sel_host && !register_wait;

  // PS_SEED is a register that the prescaler serves, so only its writes wait out the window. A
  // PS_SEED write answers four cycles after it starts, and it starts in phases 1 to 6 only, because
  // a lock raises host_hold in phase 1 and the window edge falls in phase 0. HOT_FLAG and
  // HOT_MASK, which the hot-item unit serves, are never held.
  wire seed_read = sel_seed && !access_write;
  wire seed_write = sel_seed && access_write;
  wire seed_phase = !st_phase_locked || ((phase >= PHASE_SEED_FIRST) && (phase <= PHASE_SEED_LAST));
  wire host_start = executing && sel_host && (!host_hold || seed_read || sel_free) &&
      (!seed_write || seed_phase);
  wire host_done = (state_reg == STATE_HOST) && (|(host_valid_reg & host_ack) || sa_done);
  wire commit = register_done && access_write && !register_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      host_valid_reg <= {GCTP_HOST_UNITS{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (access_start) begin
            state_reg <= STATE_EXECUTE;
          end
        end
        STATE_EXECUTE: begin
          if (register_done) begin
            state_reg <= STATE_IDLE;
          end else if (host_start) begin
            state_reg <= STATE_HOST;
            host_valid_reg <= sa_select ? {GCTP_HOST_UNITS{1'b0}} :
                {{(GCTP_HOST_UNITS - 1) {1'b0}}, 1'b1} << sel_unit;
          end
        end
        default: begin
          if (host_done) begin
            state_reg      <= STATE_IDLE;
            host_valid_reg <= {GCTP_HOST_UNITS{1'b0}};
          end
        end
      endcase
    end
  end

  // The address is reset because the units decode it before they look at host_valid.
  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= 18'd0;
    end else if (access_start) begin
      addr_reg <= access_start_addr;
    end
  end

  // HOST TABLE BUS
  // A HOT_FLAG write of 1 to clear honours WSTRB, so the hot-item unit gets its register writes
  // with the disabled byte lanes zeroed. Table writes take the whole word.
  wire [31:0] access_strobe_bits = {
    {8{access_wstrb[3]}}, {8{access_wstrb[2]}}, {8{access_wstrb[1]}}, {8{access_wstrb[0]}}
  };
  reg [31:0] host_word;
  integer u;

  always @* begin
    host_word = 32'd0;
    for (u = 0; u < GCTP_HOST_UNITS; u = u + 1) begin
      host_word = host_word | (host_rdata[32*u+:32] & {32{host_valid_reg[u]}});
    end
  end

  assign host_valid = host_valid_reg;
  assign host_write = access_write;
  assign host_addr = addr_reg;
  assign host_wdata = sel_free ? (access_wdata & access_strobe_bits) : access_wdata;

  assign access_done = register_done || host_done;
  assign access_error = register_done ? register_error : (|(host_valid_reg & host_err) || sa_error);
  assign access_rdata = register_done ? register_rdata : (host_word | sa_word);

  // STAND-ALONE HOST UNITS
  // The stand-alone registers and the pattern table take the table path, so they wait out the
  // hold window and are written whole.
  generate
    if (STANDALONE != 0 && SA_HOSTS != 0) begin : g_standalone
      wire hit_slave = access_start_addr[17:3] == GCTP_REG_SA_CTRL[19:5];
      wire hit_pattern = (access_start_addr[17:3] == GCTP_REG_SA_PATTERN_CTRL[19:5]) ||
          (access_start_addr[17:14] == GCTP_TAB_PATTERN[19:16]);
      reg select_reg;
      reg unit_reg;
      reg [GCTP_SA_UNITS-1:0] valid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          select_reg <= 1'b0;
          unit_reg   <= 1'b0;
          valid_reg  <= {GCTP_SA_UNITS{1'b0}};
        end else begin
          if (access_start) begin
            select_reg <= hit_slave || hit_pattern;
            unit_reg   <= hit_pattern;
          end
          if (host_start && select_reg) begin
            valid_reg <= unit_reg ? 2'b10 : 2'b01;
          end else if (host_done) begin
            valid_reg <= {GCTP_SA_UNITS{1'b0}};
          end
        end
      end

      assign sa_select = select_reg;
      assign sa_done = |(valid_reg & sa_host_ack);
      assign sa_error = |(valid_reg & sa_host_err);
      assign sa_word = (sa_host_rdata[31:0] & {32{valid_reg[GCTP_SA_SLAVE]}}) |
          (sa_host_rdata[63:32] & {32{valid_reg[GCTP_SA_PATTERN]}});
      assign sa_host_valid = valid_reg;
    end else begin : g_central
      assign sa_select = 1'b0;
      assign sa_done = 1'b0;
      assign sa_error = 1'b0;
      assign sa_word = 32'd0;
      assign sa_host_valid = 2'b00;

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sa = ^{sa_host_ack, sa_host_err, sa_host_rdata};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ADDRESS DECODE
  gctp_regs_decode #(
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .load(access_start),
      .load_addr(access_start_addr),
      .sel_register(sel_register),
      .sel_table(sel_table),
      .sel_read_only(sel_read_only),
      .sel_held(sel_held),
      .sel_seed(sel_seed),
      .sel_free(sel_free),
      .sel_unit(sel_unit),
      .sel_number(sel_number),
      .sel_index(sel_index)
  );

  // COMMON REGISTERS AND STATUS
  gctp_regs_file #(
      .ITEMS(ITEMS),
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS),
      .STANDALONE(STANDALONE)
  ) u_file (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .number(sel_number),
      .wdata(access_wdata),
      .wstrb(access_wstrb),
      .timing_rdata(timing_rdata),
      .periphery_rdata(periphery_rdata),
      .shadow_rdata(shadow_rdata),
      .rdata(register_rdata),
      .irq(irq),
      .ev_phase_error(ev_phase_error),
      .ev_early_orbit(ev_early_orbit),
      .ev_missing_orbit(ev_missing_orbit),
      .ev_relock(ev_relock),
      .ev_align_port_error(ev_align_port_error),
      .ev_block_closed(ev_block_closed),
      .ev_boundary_waiting(ev_boundary_waiting),
      .ev_readout_overflow(ev_readout_overflow),
      .ev_freq_done(ev_freq_done),
      .ev_closed_ready(ev_closed_ready),
      .ev_hot_item(ev_hot_item)
  );

  // TIMING AND SEQUENCER REGISTERS
  gctp_regs_timing #(
      .PARTS(PARTS)
  ) u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .number(sel_number),
      .index(sel_index),
      .wdata(access_wdata[23:0]),
      .wstrb(access_wstrb[2:0]),
      .rdata(timing_rdata),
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
      .st_phase_locked(st_phase_locked),
      .st_xing_locked(st_xing_locked),
      .st_orbit_busy(st_orbit_busy),
      .st_crossing(st_crossing),
      .st_orbit_number(st_orbit_number),
      .st_phase_errors(st_phase_errors),
      .st_early_orbits(st_early_orbits),
      .st_missing_orbits(st_missing_orbits),
      .st_relocks(st_relocks),
      .st_bcr_pending(st_bcr_pending),
      .st_ecr_pending(st_ecr_pending),
      .st_l1id(st_l1id),
      .st_lb_waiting(st_lb_waiting),
      .st_lb_unreleased(st_lb_unreleased),
      .st_lb_decided(st_lb_decided),
      .st_lb_close_pending(st_lb_close_pending),
      .st_lb_number(st_lb_number),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits)
  );

  // ALIGNER, READOUT AND MONITOR REGISTERS
  gctp_regs_periphery #(
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS)
  ) u_periphery (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .number(sel_number),
      .index(sel_index),
      .wdata(access_wdata[23:0]),
      .wstrb(access_wstrb[2:0]),
      .rdata(periphery_rdata),
      .st_align_tag_errors(st_align_tag_errors),
      .st_align_parity_errors(st_align_parity_errors),
      .st_align_missing_words(st_align_missing_words),
      .st_align_overruns(st_align_overruns),
      .ev_align_port_error(ev_align_port_error),
      .cfg_ondemand(cfg_ondemand),
      .st_ro_status(st_ro_status),
      .cfg_freq_gate(cfg_freq_gate),
      .st_freq_count(st_freq_count),
      .st_freq_valid(st_freq_valid),
      .cfg_busy_mon_k(cfg_busy_mon_k),
      .st_busy_fraction(st_busy_fraction),
      .st_mon_status(st_mon_status)
  );

  // SHADOWED REGISTERS
  gctp_regs_shadow #(
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .number(sel_number),
      .index(sel_index),
      .wdata(access_wdata),
      .wstrb(access_wstrb),
      .rdata(shadow_rdata),
      .cfg_align_delay(cfg_align_delay),
      .cfg_align_tag_offset(cfg_align_tag_offset),
      .cfg_align_error_mask(cfg_align_error_mask),
      .cfg_align_bit_mask(cfg_align_bit_mask),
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
      .cfg_port_partition(cfg_port_partition),
      .cfg_cal_group(cfg_cal_group),
      .cfg_cal_enable(cfg_cal_enable),
      .cfg_cal_modulus(cfg_cal_modulus),
      .cfg_cal_turn(cfg_cal_turn),
      .cfg_cal_requesters(cfg_cal_requesters),
      .cfg_ro_window(cfg_ro_window),
      .cfg_ro_enable(cfg_ro_enable),
      .cfg_hist_sel(cfg_hist_sel),
      .cfg_hot_enable(cfg_hot_enable),
      .cfg_hot_group(cfg_hot_group),
      .cfg_hot_shift(cfg_hot_shift),
      .cfg_hot_window(cfg_hot_window)
  );

endmodule
