// Register block, its host units and a register model written from the register map.
module regs_bench #(
    parameter integer ITEMS = 1024,
    parameter integer TERMS = 256,
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32,
    parameter integer STANDALONE = 0,
    parameter integer ORBIT = 3564,
    parameter integer RANDOM_ACCESSES = 20000
) (
    input wire clk,
    output reg done,
    output integer errors
);

  // ACCESS KINDS OF THE REGISTER MAP
  localparam int K_NONE = 0;  // unmapped
  localparam int K_RW = 1;
  localparam int K_RO = 2;
  localparam int K_W1C = 3;
  localparam int K_CTRL = 4;  // RW fields and a W1S request in bit 17
  localparam int K_LBCMD = 5;
  localparam int K_TABLE = 6;

  localparam int U_MATRIX = 0;
  localparam int U_BGRP = 1;
  localparam int U_VETO = 2;
  localparam int U_PRESCALE = 3;
  localparam int U_HOT = 4;
  localparam int UNITS = 5;

  localparam bit [31:0] TW_MASK = (TW_PORTS == 32) ? 32'hFFFF_FFFF : (32'd1 << TW_PORTS) - 1;
  localparam bit [31:0] IN_MASK = (32'd1 << IN_PORTS) - 1;
  localparam int PP_WORDS = (TW_PORTS + 15) / 16;
  localparam int HOT_WORDS = (ITEMS + 31) / 32;  // HOT_FLAG and HOT_MASK words of the build

  typedef struct {
    int kind;
    bit [31:0] mask;
    bit [31:0] rst;
    bit held;
    int unit;
  } desc_t;

  // DUT SIGNALS
  reg rst_n;
  reg [19:0] awaddr;
  reg awvalid;
  wire awready;
  reg [31:0] wdata;
  reg [3:0] wstrb;
  reg wvalid;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  reg bready;
  reg [19:0] araddr;
  reg arvalid;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  reg rready;
  wire irq;

  reg host_hold;
  wire [UNITS-1:0] host_valid;
  wire host_write;
  wire [17:0] host_addr;
  wire [31:0] host_wdata;
  reg [UNITS-1:0] host_ack;
  reg [UNITS-1:0] host_err;
  reg [UNITS*32-1:0] host_rdata;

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
  reg [6:0] lb_arm_clear;
  wire [2*TW_PORTS-1:0] cfg_port_partition;
  wire [6*IN_PORTS-1:0] cfg_align_delay;
  wire [12*IN_PORTS-1:0] cfg_align_tag_offset;
  wire [IN_PORTS-1:0] cfg_align_error_mask;
  wire [32*IN_PORTS-1:0] cfg_align_bit_mask;
  wire [4*32-1:0] cfg_rgen_seed;
  wire [4*24-1:0] cfg_rgen_thresh;
  wire [2*16-1:0] cfg_pgen_period;
  wire [2*12-1:0] cfg_pgen_start;
  wire [PARTS-1:0] cfg_readout_busy_en;
  wire [PARTS-1:0] cfg_orbit_busy_en;
  wire [PARTS-1:0] cfg_ecr_guard_en;
  wire [4*PARTS-1:0] cfg_bucket_mask;
  wire [TW_PORTS*PARTS-1:0] cfg_busy_mask;
  wire [16*PARTS-1:0] cfg_deadtime;
  wire [24*PARTS-1:0] cfg_bucket_limit;
  wire [64*PARTS-1:0] cfg_bucket_window;
  wire [PARTS-1:0] cfg_ondemand;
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
  wire cfg_hot_enable;
  wire [3:0] cfg_hot_group;
  wire [3:0] cfg_hot_shift;
  wire [3:0] cfg_hot_window;

  // STATUS INPUTS AND EVENTS
  reg [3:0] phase = 4'd0;
  reg st_phase_locked;
  reg st_xing_locked;
  reg st_orbit_busy;
  reg [11:0] st_crossing;
  reg [31:0] st_orbit_number;
  reg [31:0] st_phase_errors;
  reg [31:0] st_early_orbits;
  reg [31:0] st_missing_orbits;
  reg [31:0] st_relocks;
  reg st_bcr_pending;
  reg [PARTS-1:0] st_ecr_pending;
  reg [32*PARTS-1:0] st_l1id;
  reg st_lb_waiting;
  reg st_lb_unreleased;
  reg st_lb_decided;
  reg st_lb_close_pending;
  reg [31:0] st_lb_number;
  reg [31:0] st_lb_closed_number;
  reg [31:0] st_lb_closed_first_orbit;
  reg [31:0] st_lb_closed_orbits;
  reg [16*IN_PORTS-1:0] st_align_tag_errors;
  reg [16*IN_PORTS-1:0] st_align_parity_errors;
  reg [16*IN_PORTS-1:0] st_align_missing_words;
  reg [16*IN_PORTS-1:0] st_align_overruns;
  reg [31:0] st_ro_status;
  reg [31:0] st_freq_count;
  reg st_freq_valid;
  reg [32*TW_PORTS-1:0] st_busy_fraction;
  reg [31:0] st_mon_status;
  reg [10:0] ev;  // STATUS events in bit order, bit 4 unused (from the aligner)
  reg [IN_PORTS-1:0] ev_align_port_error;

  gctp_regs #(
      .ITEMS(ITEMS),
      .TERMS(TERMS),
      .PARTS(PARTS),
      .IN_PORTS(IN_PORTS),
      .TW_PORTS(TW_PORTS),
      .STANDALONE(STANDALONE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .irq(irq),
      .host_hold(host_hold),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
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
      .phase(phase),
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
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .ev_phase_error(ev[0]),
      .ev_early_orbit(ev[1]),
      .ev_missing_orbit(ev[2]),
      .ev_relock(ev[3]),
      .ev_block_closed(ev[5]),
      .ev_boundary_waiting(ev[6]),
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
      .cfg_cal_group(cfg_cal_group),
      .cfg_cal_enable(cfg_cal_enable),
      .cfg_cal_modulus(cfg_cal_modulus),
      .cfg_cal_turn(cfg_cal_turn),
      .cfg_cal_requesters(cfg_cal_requesters),
      .cfg_ro_window(cfg_ro_window),
      .cfg_ro_enable(cfg_ro_enable),
      .st_ro_status(st_ro_status),
      .ev_readout_overflow(ev[7]),
      .cfg_freq_gate(cfg_freq_gate),
      .st_freq_count(st_freq_count),
      .st_freq_valid(st_freq_valid),
      .ev_freq_done(ev[8]),
      .ev_closed_ready(ev[9]),
      .cfg_busy_mon_k(cfg_busy_mon_k),
      .st_busy_fraction(st_busy_fraction),
      .cfg_hist_sel(cfg_hist_sel),
      .st_mon_status(st_mon_status),
      .cfg_hot_enable(cfg_hot_enable),
      .cfg_hot_group(cfg_hot_group),
      .cfg_hot_shift(cfg_hot_shift),
      .cfg_hot_window(cfg_hot_window),
      .ev_hot_item(ev[10])
  );

  // ERRORS
  integer cycle;
  string  bench_name;

  task automatic fail(input string what);
    errors = errors + 1;
    $error("[%s] cycle %0d: %s", bench_name, cycle, what);
  endtask

  // REGISTER MAP
  function automatic bit hot_register(input bit [19:0] a);
    return a >= 20'h00D80 && a < 20'h00E80;
  endfunction

  function automatic bit hot_flag(input bit [19:0] a);
    return a >= 20'h00D80 && a < 20'h00E00;
  endfunction

  function automatic desc_t lookup(input bit [19:0] byte_addr);
    desc_t d;
    bit [19:0] a;
    a = {byte_addr[19:2], 2'b00};
    d.kind = K_NONE;
    d.mask = 32'd0;
    d.rst = 32'd0;
    d.held = 1'b0;
    d.unit = -1;

    // tables and their units
    if (a >= 20'h10000 && a < 20'h32000) d.unit = U_MATRIX;
    if ((a >= 20'h32000 && a < 20'h33000) || (a >= 20'h40000 && a < 20'h50000)) d.unit = U_BGRP;
    if (a >= 20'h33000 && a < 20'h34000) d.unit = U_VETO;
    if ((a >= 20'h34000 && a < 20'h37000) || (a >= 20'h00600 && a < 20'h00800)) d.unit = U_PRESCALE;
    if (a >= 20'h37000 && a < 20'h38000) d.unit = U_HOT;
    if (d.unit >= 0) begin
      d.kind = K_TABLE;
      d.held = 1'b1;
      return d;
    end

    // HOT_FLAG and HOT_MASK, served by the hot-item unit at any time
    if (hot_register(a)) begin
      d.kind = K_TABLE;
      d.unit = U_HOT;
      return d;
    end

    case (a)
      20'h000, 20'h004: d.kind = K_RO;
      20'h008: begin
        d.kind = K_W1C;
        d.mask = 32'h7FF;
      end
      20'h00C: begin
        d.kind = K_RW;
        d.mask = 32'h7FF;
      end
      20'h010: begin
        d.kind = K_RW;
        d.mask = 32'hFFFF_FFFF;
      end
      20'h100: begin
        d.kind = K_RW;
        d.mask = 32'hF;
        d.rst  = 32'd3;
      end
      20'h104, 20'h108, 20'h10C, 20'h110, 20'h114, 20'h118, 20'h11C: d.kind = K_RO;
      20'h120: begin
        d.kind = K_CTRL;
        d.mask = 32'h1_0FFF;
      end
      20'h180: begin
        d.kind = K_RW;
        d.mask = 32'h1;
      end
      20'h184: begin
        d.kind = K_RW;
        d.mask = 32'hFF_FFFF;
        d.rst  = 32'd1;
      end
      20'h188: begin
        d.kind = K_LBCMD;
        d.held = 1'b1;
      end
      20'h18C: begin
        d.kind = K_RW;
        d.mask = 32'h7F;
        d.held = 1'b1;
      end
      20'h190, 20'h194, 20'h198, 20'h19C, 20'h1A0: d.kind = K_RO;
      20'h2C0: begin
        d.kind = K_W1C;
        d.mask = IN_MASK;
      end
      20'h800: begin
        d.kind = K_RW;
        d.mask = 32'h10F;
        d.held = 1'b1;
      end
      20'h804: begin
        d.kind = K_RW;
        d.mask = 32'hFFFF_FFFF;
        d.held = 1'b1;
      end
      20'h808: begin
        d.kind = K_RW;
        d.mask = TW_MASK;
        d.held = 1'b1;
      end
      20'h880: begin
        d.kind = K_RW;
        d.mask = 32'hF3;
        d.held = 1'b1;
      end
      20'h884: d.kind = K_RO;
      20'h900: begin
        d.kind = K_RW;
        d.mask = 32'hFF_FFFF;
        d.rst  = 32'd4096;
      end
      20'h904, 20'h908: d.kind = K_RO;
      20'h90C: begin
        d.kind = K_RW;
        d.mask = 32'h1F;
        d.rst  = 32'd12;
      end
      20'hB00: d.kind = K_RO;
      20'hD00: begin
        d.kind = K_RW;
        d.mask = 32'hFFF1;
        d.held = 1'b1;
      end
      default: ;
    endcase

    for (int q = 0; q < PARTS; q++) begin
      if (a == 20'h130 + 16 * q) begin
        d.kind = K_CTRL;
        d.mask = 32'h1_0FFF;
      end
      if (a == 20'h134 + 16 * q || a == 20'h138 + 16 * q) begin
        d.kind = K_RW;
        d.mask = 32'hFFFF;
      end
      if (a == 20'h13C + 16 * q) d.kind = K_RO;
      if (a == 20'h400 + 64 * q) begin
        d.kind = K_RW;
        d.mask = 32'hF7;
        d.held = 1'b1;
      end
      if (a == 20'h404 + 64 * q) begin
        d.kind = K_RW;
        d.mask = TW_MASK;
        d.held = 1'b1;
      end
      if (a == 20'h408 + 64 * q) begin
        d.kind = K_RW;
        d.mask = 32'hFFFF;
        d.held = 1'b1;
      end
      if (a == 20'h40C + 64 * q) begin
        d.kind = K_RW;
        d.mask = 32'h1;
      end
      for (int b = 0; b < 4; b++) begin
        if (a == 20'h410 + 64 * q + 4 * b) begin
          d.kind = K_RW;
          d.mask = 32'hFFFF_003F;
          d.held = 1'b1;
        end
      end
    end
    for (int p = 0; p < IN_PORTS; p++) begin
      if (a == 20'h200 + 16 * p) begin
        d.kind = K_RW;
        d.mask = 32'h010F_FF3F;
        d.held = 1'b1;
      end
      if (a == 20'h204 + 16 * p) begin
        d.kind = K_RW;
        d.mask = 32'hFFFF_FFFF;
        d.rst  = 32'hFFFF_FFFF;
        d.held = 1'b1;
      end
      if (a == 20'h208 + 16 * p || a == 20'h20C + 16 * p) d.kind = K_RO;
    end
    for (int g = 0; g < 4; g++) begin
      if (a == 20'h300 + 8 * g) begin
        d.kind = K_RW;
        d.mask = 32'hFFFF_FFFF;
        d.held = 1'b1;
      end
      if (a == 20'h304 + 8 * g) begin
        d.kind = K_RW;
        d.mask = 32'hFF_FFFF;
        d.held = 1'b1;
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (a == 20'h320 + 8 * j) begin
        d.kind = K_RW;
        d.mask = 32'hFFFF;
        d.held = 1'b1;
      end
      if (a == 20'h324 + 8 * j) begin
        d.kind = K_RW;
        d.mask = 32'hFFF;
        d.held = 1'b1;
      end
    end
    for (int k = 0; k < PP_WORDS; k++) begin
      if (a == 20'h500 + 4 * k) begin
        d.kind = K_RW;
        d.held = 1'b1;
        for (int r = 16 * k; r < 16 * k + 16 && r < TW_PORTS; r++) d.mask[2*(r-16*k)+:2] = 2'b11;
      end
    end
    for (int r = 0; r < TW_PORTS; r++) begin
      if (a == 20'h980 + 4 * r) d.kind = K_RO;
    end
    for (int c = 0; c < 48; c++) begin
      if (a == 20'hA00 + 4 * c) begin
        d.kind = K_RW;
        d.mask = 32'h007F_3FF7;
        d.held = 1'b1;
      end
    end
    return d;
  endfunction

  // MODEL STATE
  bit [31:0] mreg[0:20'hFFF];  // stored words of RW, CTRL and W1C registers, by byte address
  bit [31:0] tmem[int];  // table words as software wrote them
  bit [31:0] umem[int];  // table words as the host units hold them

  task automatic model_reset();
    desc_t d;
    for (int a = 0; a < 20'h1000; a += 4) begin
      d = lookup(a[19:0]);
      mreg[a] = (d.kind == K_RW || d.kind == K_CTRL || d.kind == K_W1C) ? d.rst : 32'd0;
    end
  endtask

  function automatic bit [31:0] table_init(input int a);
    return (a * 32'h9E37_79B9) ^ 32'h5A5A_0F0F;
  endfunction

  // A unit answers an error for entries beyond the build and for writes to ITEM_CUT and HOT_MASK.
  function automatic bit table_error(input int a, input bit write);
    int w;
    w = a >> 2;
    if (a >= 20'h10000 && a < 20'h20000) return ((a - 20'h10000) >> 2) / 8 >= TERMS;
    if (a >= 20'h20000 && a < 20'h30000) return ((a - 20'h20000) >> 2) / 32 >= TERMS;
    if (a >= 20'h30000 && a < 20'h37000) begin
      if (a >= 20'h36000 && write) return 1'b1;
      return ((a & 32'hFFF) >> 2) >= ITEMS;
    end
    if (a >= 20'h40000 && a < 20'h50000) return ((a - 20'h40000) >> 2) >= ORBIT;
    if (a >= 20'h600 && a < 20'h800) return ((a - 20'h600) >> 2) >= ITEMS / 8;
    if (a >= 20'h37000 && a < 20'h38000) return ((a - 20'h37000) >> 2) >= ITEMS;
    if (hot_flag(a)) return ((a - 20'hD80) >> 2) >= HOT_WORDS;
    if (hot_register(a)) return write || ((a - 20'hE00) >> 2) >= HOT_WORDS;
    return 1'b1;
  endfunction

  function automatic bit [31:0] ro_value(input bit [19:0] a);
    bit [31:0] v;
    v = 32'd0;
    case (a)
      20'h000: v = 32'h4743_5450;
      20'h004: v = ITEMS | (PARTS << 12) | (TW_PORTS << 16) | (IN_PORTS << 24) | (STANDALONE << 28);
      20'h104: v = {29'd0, st_orbit_busy, st_xing_locked, st_phase_locked};
      20'h108: v = st_orbit_number;
      20'h10C: v = st_phase_errors;
      20'h110: v = st_early_orbits;
      20'h114: v = st_missing_orbits;
      20'h118: v = st_relocks;
      20'h11C: v = {20'd0, st_crossing};
      20'h190: v = {29'd0, st_lb_decided, st_lb_unreleased, st_lb_waiting};
      20'h194: v = st_lb_number;
      20'h198: v = st_lb_closed_number;
      20'h19C: v = st_lb_closed_first_orbit;
      20'h1A0: v = st_lb_closed_orbits;
      20'h884: v = st_ro_status & 32'h0001_7F1F;
      20'h904: v = st_freq_count;
      20'h908: v = {31'd0, st_freq_valid};
      20'hB00: v = st_mon_status & 32'h7F;
      default: ;
    endcase
    for (int q = 0; q < PARTS; q++) if (a == 20'h13C + 16 * q) v = st_l1id[32*q+:32];
    for (int p = 0; p < IN_PORTS; p++) begin
      if (a == 20'h208 + 16 * p)
        v = {st_align_parity_errors[16*p+:16], st_align_tag_errors[16*p+:16]};
      if (a == 20'h20C + 16 * p)
        v = {st_align_overruns[16*p+:16], st_align_missing_words[16*p+:16]};
    end
    for (int r = 0; r < TW_PORTS; r++) if (a == 20'h980 + 4 * r) v = st_busy_fraction[32*r+:32];
    return v;
  endfunction

  function automatic bit [31:0] pending_bit(input bit [19:0] a);
    if (a == 20'h120) return {14'd0, st_bcr_pending, 17'd0};
    for (int q = 0; q < PARTS; q++)
    if (a == 20'h130 + 16 * q) return {14'd0, st_ecr_pending[q], 17'd0};
    return 32'd0;
  endfunction

  // Expected read data and response of an address in the current state.
  task automatic expect_read(input bit [19:0] a, output bit [31:0] data, output bit err);
    desc_t d;
    d = lookup(a);
    err = 1'b0;
    data = 32'd0;
    case (d.kind)
      K_RW, K_W1C: data = mreg[a];
      K_CTRL: data = mreg[a] | pending_bit(a);
      K_LBCMD: data = {31'd0, st_lb_close_pending};
      K_RO: data = ro_value(a);
      K_TABLE: begin
        err = table_error(a, 1'b0);
        if (!err) data = tmem.exists(a) ? tmem[a] : table_init(a);
      end
      default: err = 1'b1;
    endcase
  endtask

  // Commands expected in the cycle a write takes effect.
  reg exp_bcr_request;
  reg [PARTS-1:0] exp_ecr_request;
  reg exp_lb_close;
  reg exp_lb_release;

  task automatic model_write(input bit [19:0] a, input bit [31:0] data, input bit [3:0] strb,
                             output bit err);
    desc_t d;
    bit [31:0] sm;
    d   = lookup(a);
    sm  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    err = 1'b0;
    case (d.kind)
      K_RW, K_CTRL: mreg[a] = ((mreg[a] & ~sm) | (data & sm)) & d.mask;
      K_W1C: mreg[a] = mreg[a] & ~(data & sm);
      K_LBCMD: begin
        exp_lb_close   = strb[0] && data[0];
        exp_lb_release = strb[0] && data[1];
      end
      K_TABLE: begin
        err = table_error(a, 1'b1);
        if (!err && hot_flag(a)) tmem[a] = (tmem.exists(a) ? tmem[a] : table_init(a)) & ~(data & sm);
        else if (!err) tmem[a] = data;
      end
      default: err = 1'b1;
    endcase
    if (d.kind == K_CTRL && strb[2] && data[17]) begin
      if (a == 20'h120) exp_bcr_request = 1'b1;
      for (int q = 0; q < PARTS; q++) if (a == 20'h130 + 16 * q) exp_ecr_request[q] = 1'b1;
    end
  endtask

  // OUTPUT COMPARISON
  // Expected outputs are rebuilt from the model words and compared as whole vectors, each at its
  // own width, because a task with 2,048-bit ports took about a third of the run.
`define CHECK_VECTOR(NAME, GOT, WANT) \
    if ((GOT) !== (WANT)) fail($sformatf("%s is 0x%0h, model 0x%0h", NAME, GOT, WANT))

  task automatic check_outputs();
    bit [31:0] w;
    bit [12*PARTS-1:0] ecr_crossing;
    bit [PARTS-1:0] ecr_periodic;
    bit [16*PARTS-1:0] ecr_period;
    bit [8*PARTS-1:0] guard_before;
    bit [8*PARTS-1:0] guard_after;
    bit [PARTS-1:0] readout_busy_en;
    bit [PARTS-1:0] orbit_busy_en;
    bit [PARTS-1:0] ecr_guard_en;
    bit [4*PARTS-1:0] bucket_mask;
    bit [TW_PORTS*PARTS-1:0] busy_mask;
    bit [16*PARTS-1:0] deadtime;
    bit [PARTS-1:0] ondemand;
    bit [24*PARTS-1:0] bucket_limit;
    bit [64*PARTS-1:0] bucket_window;
    bit [2*TW_PORTS-1:0] port_partition;
    bit [6*IN_PORTS-1:0] align_delay;
    bit [12*IN_PORTS-1:0] align_tag_offset;
    bit [IN_PORTS-1:0] align_error_mask;
    bit [32*IN_PORTS-1:0] align_bit_mask;
    bit [4*32-1:0] rgen_seed;
    bit [4*24-1:0] rgen_thresh;
    bit [2*16-1:0] pgen_period;
    bit [2*12-1:0] pgen_start;
    bit [48*32-1:0] hist_sel;

    for (int q = 0; q < PARTS; q++) begin
      w = mreg[20'h130+16*q];
      ecr_crossing[12*q+:12] = w[11:0];
      ecr_periodic[q] = w[16];
      ecr_period[16*q+:16] = mreg[20'h134+16*q][15:0];
      w = mreg[20'h138+16*q];
      guard_before[8*q+:8] = w[7:0];
      guard_after[8*q+:8] = w[15:8];
      w = mreg[20'h400+64*q];
      readout_busy_en[q] = w[0];
      orbit_busy_en[q] = w[1];
      ecr_guard_en[q] = w[2];
      bucket_mask[4*q+:4] = w[7:4];
      busy_mask[TW_PORTS*q+:TW_PORTS] = mreg[20'h404+64*q] & TW_MASK;
      deadtime[16*q+:16] = mreg[20'h408+64*q][15:0];
      ondemand[q] = mreg[20'h40C+64*q][0];
      for (int b = 0; b < 4; b++) begin
        w = mreg[20'h410+64*q+4*b];
        bucket_limit[24*q+6*b+:6] = w[5:0];
        bucket_window[64*q+16*b+:16] = w[31:16];
      end
    end
    for (int r = 0; r < TW_PORTS; r++) begin
      w = mreg[20'h500+4*(r/16)];
      port_partition[2*r+:2] = w[2*(r%16)+:2];
    end
    for (int p = 0; p < IN_PORTS; p++) begin
      w = mreg[20'h200+16*p];
      align_delay[6*p+:6] = w[5:0];
      align_tag_offset[12*p+:12] = w[19:8];
      align_error_mask[p] = w[24];
      align_bit_mask[32*p+:32] = mreg[20'h204+16*p];
    end
    for (int g = 0; g < 4; g++) begin
      rgen_seed[32*g+:32]   = mreg[20'h300+8*g];
      rgen_thresh[24*g+:24] = mreg[20'h304+8*g][23:0];
    end
    for (int j = 0; j < 2; j++) begin
      pgen_period[16*j+:16] = mreg[20'h320+8*j][15:0];
      pgen_start[12*j+:12]  = mreg[20'h324+8*j][11:0];
    end
    for (int c = 0; c < 48; c++) hist_sel[32*c+:32] = mreg[20'hA00+4*c];

    `CHECK_VECTOR("cfg_relock_count", cfg_relock_count, mreg[20'h100][3:0]);
    `CHECK_VECTOR("cfg_bcr_crossing", cfg_bcr_crossing, mreg[20'h120][11:0]);
    `CHECK_VECTOR("cfg_bcr_periodic", cfg_bcr_periodic, mreg[20'h120][16]);
    `CHECK_VECTOR("cfg_lb_auto", cfg_lb_auto, mreg[20'h180][0]);
    `CHECK_VECTOR("cfg_lb_orbits", cfg_lb_orbits, mreg[20'h184][23:0]);
    `CHECK_VECTOR("cfg_lb_arm", cfg_lb_arm, mreg[20'h18C][6:0]);
    `CHECK_VECTOR("cfg_ecr_crossing", cfg_ecr_crossing, ecr_crossing);
    `CHECK_VECTOR("cfg_ecr_periodic", cfg_ecr_periodic, ecr_periodic);
    `CHECK_VECTOR("cfg_ecr_period", cfg_ecr_period, ecr_period);
    `CHECK_VECTOR("cfg_ecr_guard_before", cfg_ecr_guard_before, guard_before);
    `CHECK_VECTOR("cfg_ecr_guard_after", cfg_ecr_guard_after, guard_after);
    `CHECK_VECTOR("cfg_readout_busy_en", cfg_readout_busy_en, readout_busy_en);
    `CHECK_VECTOR("cfg_orbit_busy_en", cfg_orbit_busy_en, orbit_busy_en);
    `CHECK_VECTOR("cfg_ecr_guard_en", cfg_ecr_guard_en, ecr_guard_en);
    `CHECK_VECTOR("cfg_bucket_mask", cfg_bucket_mask, bucket_mask);
    `CHECK_VECTOR("cfg_busy_mask", cfg_busy_mask, busy_mask);
    `CHECK_VECTOR("cfg_deadtime", cfg_deadtime, deadtime);
    `CHECK_VECTOR("cfg_ondemand", cfg_ondemand, ondemand);
    `CHECK_VECTOR("cfg_bucket_limit", cfg_bucket_limit, bucket_limit);
    `CHECK_VECTOR("cfg_bucket_window", cfg_bucket_window, bucket_window);
    `CHECK_VECTOR("cfg_port_partition", cfg_port_partition, port_partition);
    `CHECK_VECTOR("cfg_align_delay", cfg_align_delay, align_delay);
    `CHECK_VECTOR("cfg_align_tag_offset", cfg_align_tag_offset, align_tag_offset);
    `CHECK_VECTOR("cfg_align_error_mask", cfg_align_error_mask, align_error_mask);
    `CHECK_VECTOR("cfg_align_bit_mask", cfg_align_bit_mask, align_bit_mask);
    `CHECK_VECTOR("cfg_rgen_seed", cfg_rgen_seed, rgen_seed);
    `CHECK_VECTOR("cfg_rgen_thresh", cfg_rgen_thresh, rgen_thresh);
    `CHECK_VECTOR("cfg_pgen_period", cfg_pgen_period, pgen_period);
    `CHECK_VECTOR("cfg_pgen_start", cfg_pgen_start, pgen_start);
    w = mreg[20'h800];
    `CHECK_VECTOR("cfg_cal_group", cfg_cal_group, w[3:0]);
    `CHECK_VECTOR("cfg_cal_enable", cfg_cal_enable, w[8]);
    w = mreg[20'h804];
    `CHECK_VECTOR("cfg_cal_modulus", cfg_cal_modulus, w[15:0]);
    `CHECK_VECTOR("cfg_cal_turn", cfg_cal_turn, w[31:16]);
    `CHECK_VECTOR("cfg_cal_requesters", cfg_cal_requesters, mreg[20'h808] & TW_MASK);
    w = mreg[20'h880];
    `CHECK_VECTOR("cfg_ro_window", cfg_ro_window, w[1:0]);
    `CHECK_VECTOR("cfg_ro_enable", cfg_ro_enable, w[7:4]);
    `CHECK_VECTOR("cfg_freq_gate", cfg_freq_gate, mreg[20'h900][23:0]);
    `CHECK_VECTOR("cfg_busy_mon_k", cfg_busy_mon_k, mreg[20'h90C][4:0]);
    `CHECK_VECTOR("cfg_hist_sel", cfg_hist_sel, hist_sel);
    w = mreg[20'hD00];
    `CHECK_VECTOR("cfg_hot_enable", cfg_hot_enable, w[0]);
    `CHECK_VECTOR("cfg_hot_group", cfg_hot_group, w[7:4]);
    `CHECK_VECTOR("cfg_hot_shift", cfg_hot_shift, w[11:8]);
    `CHECK_VECTOR("cfg_hot_window", cfg_hot_window, w[15:12]);
    `CHECK_VECTOR("irq", irq, |(mreg[20'h008] & mreg[20'h00C]));
    `CHECK_VECTOR("cmd_bcr_request", cmd_bcr_request, exp_bcr_request);
    `CHECK_VECTOR("cmd_ecr_request", cmd_ecr_request, exp_ecr_request);
    `CHECK_VECTOR("cmd_lb_close", cmd_lb_close, exp_lb_close);
    `CHECK_VECTOR("cmd_lb_release", cmd_lb_release, exp_lb_release);
  endtask

  // COVERAGE OF THE CORNER CASES
  int cov_w1c_meets_event;
  int cov_flags_meet_event;
  int cov_arm_write_meets_clear;
  int cov_held_write_waited;
  int cov_table_waited;
  int cov_read_before_write;
  int cov_write_wins_tie;
  int cov_reset_open;
  int cov_first_cycle;
  int cov_w1s;
  int cov_table_read;
  int cov_table_write;
  int cov_table_error;
  int cov_hot_item_meets_clear;
  int cov_hot_register_in_hold;
  int cov_hot_flag_strobe;

  // MONITOR
  // Inputs change just after the rising edge and everything is sampled on the falling edge, so
  // each sample holds the values of one clock cycle.
  bit prev_rst_n;
  bit prev_bvalid;
  bit prev_rvalid;
  bit prev_hold;
  bit [UNITS-1:0] prev_host_valid;
  bit [10:0] prev_events;
  bit [IN_PORTS-1:0] prev_align_events;
  bit [6:0] prev_arm_clear;
  bit aw_open;
  bit w_open;
  bit ar_open;
  bit [19:0] aw_open_addr;
  bit [31:0] w_open_data;
  bit [3:0] w_open_strb;
  bit [19:0] ar_open_addr;
  bit wr_answered;
  bit rd_answered;
  bit wr_acked;  // the host unit has answered the open table write
  bit rd_acked;
  int wr_ack_cycle;
  int rd_ack_cycle;
  int wr_arrival;
  int rd_arrival;
  bit [31:0] read_expect_data;
  bit read_expect_err;
  int hold_cycles;

  always @(negedge clk) begin
    bit b_rise;
    bit r_rise;
    bit err;
    desc_t d;
    cycle = cycle + 1;
    exp_bcr_request = 1'b0;
    exp_ecr_request = {PARTS{1'b0}};
    exp_lb_close = 1'b0;
    exp_lb_release = 1'b0;
    hold_cycles = host_hold ? hold_cycles + 1 : 0;

    if (!prev_rst_n) begin
      model_reset();
      prev_bvalid = 1'b0;
      prev_rvalid = 1'b0;
      prev_events = 11'd0;
      prev_align_events = {IN_PORTS{1'b0}};
      prev_arm_clear = 7'd0;
      prev_host_valid = {UNITS{1'b0}};
      if (aw_open || w_open || ar_open) cov_reset_open++;
      // A table write cut by the reset may or may not have reached its unit.
      if (aw_open && w_open && lookup(aw_open_addr).kind == K_TABLE) begin
        if (umem.exists(aw_open_addr)) tmem[aw_open_addr] = umem[aw_open_addr];
      end
      aw_open = 1'b0;
      w_open  = 1'b0;
      ar_open = 1'b0;
    end

    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid)
        fail("a ready or response is high during reset");
    end

    b_rise = bvalid && !prev_bvalid;
    r_rise = rvalid && !prev_rvalid;

    // READ RESPONSE
    if (r_rise) begin
      if (!ar_open) fail("read response without a read");
      if (read_expect_err) begin
        if (rresp !== 2'b10 || rdata !== 32'd0)
          fail($sformatf(
               "read 0x%05h: resp %0d data 0x%0h, model SLVERR and 0", ar_open_addr, rresp, rdata));
      end else if (rresp !== 2'b00 || rdata !== read_expect_data) begin
        fail($sformatf(
             "read 0x%05h: resp %0d data 0x%0h, model OKAY 0x%0h",
             ar_open_addr,
             rresp,
             rdata,
             read_expect_data
             ));
      end
      if (aw_open && w_open && !wr_answered && wr_arrival <= rd_arrival)
        fail($sformatf("read 0x%05h answered before the earlier write", ar_open_addr));
      if (aw_open && w_open && !wr_answered && wr_arrival > rd_arrival) cov_read_before_write++;
      if (lookup(ar_open_addr).kind == K_TABLE) begin
        cov_table_read++;
        if (!rd_acked) fail($sformatf("table read 0x%05h answered before its unit", ar_open_addr));
        else if (cycle != rd_ack_cycle + 1)
          fail($sformatf(
               "read 0x%05h: RVALID rose %0d cycles after the ack", ar_open_addr, cycle - rd_ack_cycle
               ));
      end
      rd_answered = 1'b1;
    end

    // WRITE TAKES EFFECT
    if (b_rise) begin
      if (!(aw_open && w_open)) fail("write response without a write");
      d = lookup(aw_open_addr);
      model_write(aw_open_addr, w_open_data, w_open_strb, err);
      if (bresp !== (err ? 2'b10 : 2'b00))
        fail($sformatf("write 0x%05h: resp %0d, model %0d", aw_open_addr, bresp, err ? 2 : 0));
      if (d.held && !err && d.kind != K_TABLE && prev_hold)
        fail($sformatf("held write 0x%05h took effect in the hold window", aw_open_addr));
      if (ar_open && !rd_answered && rd_arrival < wr_arrival)
        fail($sformatf("write 0x%05h answered before the earlier read", aw_open_addr));
      if (ar_open && !rd_answered && rd_arrival == wr_arrival) cov_write_wins_tie++;
      if (aw_open_addr == 20'h008 && (prev_events & w_open_data[10:0]) != 0 && w_open_strb[0])
        cov_w1c_meets_event++;
      if (aw_open_addr == 20'h008 && prev_events[10] && w_open_data[10] && w_open_strb[1])
        cov_hot_item_meets_clear++;
      if (hot_flag(aw_open_addr) && w_open_strb != 4'hF && !err) cov_hot_flag_strobe++;
      if (aw_open_addr == 20'h2C0 && (prev_align_events & w_open_data) != 0 && w_open_strb[0])
        cov_flags_meet_event++;
      if (aw_open_addr == 20'h18C && prev_arm_clear != 0) cov_arm_write_meets_clear++;
      if (d.kind == K_TABLE) begin
        cov_table_write++;
        if (err) cov_table_error++;
        if (!wr_acked) fail($sformatf("table write 0x%05h answered before its unit", aw_open_addr));
        else if (cycle != wr_ack_cycle + 1)
          fail($sformatf(
               "write 0x%05h: BVALID rose %0d cycles after the ack", aw_open_addr, cycle - wr_ack_cycle
               ));
      end
      if ((d.kind == K_CTRL && w_open_strb[2] && w_open_data[17]) || d.kind == K_LBCMD) cov_w1s++;
      wr_answered = 1'b1;
    end

    // EVENTS OF THE PREVIOUS CYCLE
    if (prev_rst_n) begin
      mreg[20'h008] = mreg[20'h008] | prev_events | ((|prev_align_events) << 4);
      mreg[20'h2C0] = mreg[20'h2C0] | prev_align_events;
      mreg[20'h18C] = mreg[20'h18C] & ~prev_arm_clear;
    end

    if (rst_n) check_outputs();

    // HOST BUS
    // The window holds PS_SEED writes only, so a PS_SEED read may start inside it. HOT_FLAG and
    // HOT_MASK accesses are never held.
    if ((host_valid != 0) && (prev_host_valid == 0) && prev_hold &&
        !(!host_write && host_addr[17:7] == 11'h003) && !hot_register({host_addr, 2'b00}))
      fail("table access started after a cycle of host_hold");
    if ((host_valid != 0) && (prev_host_valid == 0) && prev_hold && hot_register({host_addr, 2'b00}))
      cov_hot_register_in_hold++;
    if ((host_valid != 0) && hold_cycles > 0 && !hot_register({host_addr, 2'b00}))
      cov_table_waited++;

    // HANDSHAKES OF THIS CYCLE
    if (rst_n && |(host_valid & host_ack)) begin
      if (host_write) begin
        wr_acked = 1'b1;
        wr_ack_cycle = cycle;
      end else begin
        rd_acked = 1'b1;
        rd_ack_cycle = cycle;
      end
    end
    if (bvalid && bready) begin
      aw_open = 1'b0;
      w_open  = 1'b0;
    end
    if (rvalid && rready) ar_open = 1'b0;
    if (rst_n && awvalid && awready) begin
      aw_open = 1'b1;
      aw_open_addr = {awaddr[19:2], 2'b00};
      wr_answered = 1'b0;
      wr_acked = 1'b0;
      if (w_open || (wvalid && wready)) wr_arrival = cycle;
      if (!prev_rst_n) cov_first_cycle++;
    end
    if (rst_n && wvalid && wready) begin
      w_open = 1'b1;
      w_open_data = wdata;
      w_open_strb = wstrb;
      if (aw_open) wr_arrival = cycle;
    end
    if (rst_n && arvalid && arready) begin
      ar_open = 1'b1;
      ar_open_addr = {araddr[19:2], 2'b00};
      rd_answered = 1'b0;
      rd_acked = 1'b0;
      rd_arrival = cycle;
      if (!prev_rst_n) cov_first_cycle++;
    end
    if (aw_open && w_open && !wr_answered && lookup(aw_open_addr).held && host_hold)
      cov_held_write_waited++;
    if (ar_open) expect_read(ar_open_addr, read_expect_data, read_expect_err);

    prev_rst_n = rst_n;
    prev_bvalid = bvalid;
    prev_rvalid = rvalid;
    prev_hold = host_hold;
    prev_host_valid = host_valid;
    prev_events = {ev[10:5], 1'b0, ev[3:0]};
    prev_align_events = ev_align_port_error;
    prev_arm_clear = lb_arm_clear;
  end

  // HOST UNITS
  // Each unit acks after its own random delay and keeps the table words.
  int unit_wait[UNITS];
  bit unit_busy[UNITS];
  bit unit_quick;  // every unit answers at once, for latency comparisons

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // The units run a little after the other drivers so that they see this cycle's reset.
  // phase of the crossing, free running
  always @(posedge clk) phase <= (phase == 4'd9) ? 4'd0 : phase + 4'd1;

  always @(posedge clk) begin
    #2;
    host_ack   = {UNITS{1'b0}};
    host_err   = {UNITS{1'b0}};
    host_rdata = {UNITS * 32{1'b1}};  // data is don't-care outside an ack
    if (!rst_n || !prev_rst_n) begin
      for (int u = 0; u < UNITS; u++) unit_busy[u] = 1'b0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (host_valid[u] && !unit_busy[u]) begin
          unit_busy[u] = 1'b1;
          unit_wait[u] = ($urandom_range(0, 9) == 0) ? $urandom_range(8, 40) : $urandom_range(0, 4);
          if (unit_quick) unit_wait[u] = 0;
        end
        if (unit_busy[u]) begin
          if (!host_valid[u]) begin
            fail($sformatf("host_valid[%0d] dropped before the ack", u));
            unit_busy[u] = 1'b0;
          end else if (unit_wait[u] == 0) begin
            int a;
            desc_t d;
            a = {host_addr, 2'b00};
            d = lookup(a[19:0]);
            if (d.kind != K_TABLE || d.unit != u)
              fail($sformatf("unit %0d got address 0x%05h", u, a));
            host_ack[u] = 1'b1;
            host_err[u] = table_error(a, host_write);
            // A HOT_FLAG write clears the flags of its one bits.
            if (!host_err[u]) begin
              if (host_write && hot_flag(a))
                umem[a] = (umem.exists(a) ? umem[a] : table_init(a)) & ~host_wdata;
              else if (host_write) umem[a] = host_wdata;
              else host_rdata[32*u+:32] = umem.exists(a) ? umem[a] : table_init(a);
            end
            unit_busy[u] = 1'b0;
          end else begin
            unit_wait[u]--;
          end
        end
      end
    end
  end

  // A table write must reach its unit with the AXI data before the write response. A HOT_FLAG
  // or HOT_MASK write carries only the bytes that WSTRB enables.
  always @(negedge clk) begin
    bit [31:0] sent;
    sent = w_open_data;
    if (hot_register(aw_open_addr))
      sent = w_open_data & {{8{w_open_strb[3]}}, {8{w_open_strb[2]}}, {8{w_open_strb[1]}},
                            {8{w_open_strb[0]}}};
    if (rst_n && |(host_valid & host_ack) && host_write) begin
      if (!(aw_open && w_open)) fail("table write on the host bus without an AXI write");
      else if ({host_addr, 2'b00} != aw_open_addr || host_wdata != sent)
        fail($sformatf(
             "table write 0x%05h data 0x%0h, AXI 0x%05h data 0x%0h",
             {
               host_addr, 2'b00
             },
             host_wdata,
             aw_open_addr,
             sent
             ));
    end
    if (rst_n && |(host_valid & host_ack) && !host_write) begin
      if (!ar_open || {host_addr, 2'b00} != ar_open_addr)
        fail($sformatf("table read 0x%05h on the host bus without that AXI read", {host_addr, 2'b00}
             ));
    end
  end

  // BACKGROUND STIMULUS
  int hold_mode;  // 0 off, 1 random windows, 2 driven by the test
  int event_rate;  // events per 1000 cycles and bit
  int hold_left;
  bit force_hot_item;  // one hot_item pulse at the next cycle

  task automatic randomize_status();
    st_phase_locked = $urandom;
    st_xing_locked = $urandom;
    st_orbit_busy = $urandom;
    st_crossing = $urandom;
    st_orbit_number = $urandom;
    st_phase_errors = $urandom;
    st_early_orbits = $urandom;
    st_missing_orbits = $urandom;
    st_relocks = $urandom;
    st_bcr_pending = $urandom;
    st_ecr_pending = $urandom;
    for (int q = 0; q < PARTS; q++) st_l1id[32*q+:32] = $urandom;
    st_lb_waiting = $urandom;
    st_lb_unreleased = $urandom;
    st_lb_decided = $urandom;
    st_lb_close_pending = $urandom;
    st_lb_number = $urandom;
    st_lb_closed_number = $urandom;
    st_lb_closed_first_orbit = $urandom;
    st_lb_closed_orbits = $urandom;
    for (int p = 0; p < IN_PORTS; p++) begin
      st_align_tag_errors[16*p+:16] = $urandom;
      st_align_parity_errors[16*p+:16] = $urandom;
      st_align_missing_words[16*p+:16] = $urandom;
      st_align_overruns[16*p+:16] = $urandom;
    end
    st_ro_status  = $urandom;
    st_freq_count = $urandom;
    st_freq_valid = $urandom;
    for (int r = 0; r < TW_PORTS; r++) st_busy_fraction[32*r+:32] = $urandom;
    st_mon_status = $urandom;
  endtask

  always @(posedge clk) begin
    #1;
    if ($urandom_range(0, 15) == 0) randomize_status();
    for (int i = 0; i < 11; i++) ev[i] = ($urandom_range(0, 999) < event_rate);
    ev[4] = 1'b0;
    if (force_hot_item) begin
      ev[10] = 1'b1;
      force_hot_item = 1'b0;
    end
    for (int p = 0; p < IN_PORTS; p++)
    ev_align_port_error[p] = ($urandom_range(0, 999) < event_rate);
    lb_arm_clear = ($urandom_range(0, 999) < event_rate) ? 7'($urandom) : 7'd0;
    if (hold_mode == 0) begin
      host_hold = 1'b0;
    end else if (hold_mode == 1) begin
      if (hold_left == 0) begin
        host_hold = !host_hold;
        hold_left = host_hold ? $urandom_range(5, 120) : $urandom_range(20, 300);
      end else begin
        hold_left--;
      end
    end
  end

  // AXI4-LITE MANAGER
  task automatic idle_delay(input int max_delay);
    int n;
    n = ($urandom_range(0, 3) == 0) ? $urandom_range(0, max_delay) : 0;
    repeat (n) step();
  endtask

  int max_delay;

  task automatic axi_write(input bit [19:0] a, input bit [31:0] data, input bit [3:0] strb,
                           output bit [1:0] resp);
    fork
      begin
        idle_delay(max_delay);
        awaddr  = a | 20'($urandom_range(0, 3));
        awvalid = 1'b1;
        do @(negedge clk); while (!awready);
        step();
        awvalid = 1'b0;
        awaddr  = 20'($urandom);
      end
      begin
        idle_delay(max_delay);
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        do @(negedge clk); while (!wready);
        step();
        wvalid = 1'b0;
        wdata  = $urandom;
      end
      begin
        if ($urandom_range(0, 1)) begin
          bready = 1'b1;
        end else begin
          bready = 1'b0;
          do @(negedge clk); while (!bvalid);
          step();
          idle_delay(max_delay);
          bready = 1'b1;
        end
      end
    join
    do @(negedge clk); while (!(bvalid && bready));
    resp = bresp;
    step();
    bready = $urandom;
  endtask

  task automatic axi_read(input bit [19:0] a, output bit [31:0] data, output bit [1:0] resp);
    fork
      begin
        idle_delay(max_delay);
        araddr  = a | 20'($urandom_range(0, 3));
        arvalid = 1'b1;
        do @(negedge clk); while (!arready);
        step();
        arvalid = 1'b0;
        araddr  = 20'($urandom);
      end
      begin
        if ($urandom_range(0, 1)) begin
          rready = 1'b1;
        end else begin
          rready = 1'b0;
          do @(negedge clk); while (!rvalid);
          step();
          idle_delay(max_delay);
          rready = 1'b1;
        end
      end
    join
    do @(negedge clk); while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    step();
    rready = $urandom;
  endtask

  task automatic axi_quiet();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
  endtask

  // ADDRESS CHOICE
  function automatic bit [19:0] random_table_addr();
    case ($urandom_range(
        0, 9
    ))
      0: return 20'h10000 + 4 * $urandom_range(0, 8 * TERMS + 7);
      1: return 20'h20000 + 4 * $urandom_range(0, 32 * TERMS + 3);
      2: return 20'h30000 + 20'h1000 * $urandom_range(0, 6) + 4 * $urandom_range(0, ITEMS + 1);
      3: return 20'h40000 + 4 * $urandom_range(0, ORBIT + 2);
      4: return 20'h600 + 4 * $urandom_range(0, 127);
      5: return 20'h30000 + 20'h1000 * $urandom_range(0, 6) + 4 * $urandom_range(0, 3);
      6: return 20'h40000 + 4 * $urandom_range(0, 7);
      7: return 20'h36000 + 4 * $urandom_range(0, 3);
      8: return 20'h37000 + 4 * $urandom_range(0, ITEMS + 1);
      default: return 20'h10000 + 4 * $urandom_range(0, 7);
    endcase
  endfunction

  function automatic bit [19:0] random_addr();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 55) return 4 * $urandom_range(0, 20'h2FF);  // register pages
    if (pick < 65) return 20'h010 + 4 * $urandom_range(0, 1);  // scratch neighbourhood
    if (pick < 85) return random_table_addr();
    if (pick < 88) return 20'hD80 + 4 * $urandom_range(0, 63);  // HOT_FLAG and HOT_MASK
    if (pick < 90) return 20'hD00 + 4 * $urandom_range(0, 1);  // HOT_CTRL neighbourhood
    return {$urandom_range(0, 15), 16'd0} | (20'($urandom) & 20'hFFFC);  // anywhere
  endfunction

  function automatic bit [3:0] random_strobe();
    return ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  // TEST STEPS
  task automatic read_check(input bit [19:0] a, input bit [31:0] want, input bit [1:0] want_resp);
    bit [31:0] data;
    bit [ 1:0] resp;
    axi_read(a, data, resp);
    if (data !== want || resp !== want_resp)
      fail($sformatf(
           "directed read 0x%05h: resp %0d data 0x%0h, expected %0d 0x%0h",
           a,
           resp,
           data,
           want_resp,
           want
           ));
  endtask

  task automatic reset_pulse(input int cycles);
    rst_n = 1'b0;
    axi_quiet();
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // Every word of the register pages: reset value, then writes of random, all-one and zero data.
  task automatic sweep_registers();
    bit [31:0] data;
    bit [ 1:0] resp;
    for (int a = 0; a < 20'h1000; a += 4) begin
      axi_read(a[19:0], data, resp);
      axi_write(a[19:0], $urandom, random_strobe(), resp);
      axi_read(a[19:0], data, resp);
      axi_write(a[19:0], 32'hFFFF_FFFF, 4'hF, resp);
      axi_read(a[19:0], data, resp);
      axi_write(a[19:0], 32'h0000_0000, 4'hF, resp);
      axi_read(a[19:0], data, resp);
    end
  endtask

  task automatic sweep_unmapped();
    bit [19:0] probes[$];
    bit [31:0] data;
    bit [ 1:0] resp;
    probes = '{
        20'h00014,
        20'h000FC,
        20'h00124,
        20'h00130 + 16 * PARTS,
        20'h001A4,
        20'h00200 + 16 * IN_PORTS,
        20'h002C4,
        20'h00330,
        20'h00400 + 64 * PARTS,
        20'h00420,
        20'h00500 + 4 * PP_WORDS,
        20'h0080C,
        20'h00888,
        20'h00910,
        20'h00980 + 4 * TW_PORTS,
        20'h00AC0,
        20'h00B04,
        20'h00C00,
        20'h00D04,
        20'h00D7C,
        20'h00E80,
        20'h00EFC,
        20'h01000,
        20'h08000,
        20'h0FFFC,
        20'h38000,
        20'h3FFFC,
        20'h50000,
        20'h5FFFC,
        20'h60000,
        20'hFFFFC
    };
    foreach (probes[i]) begin
      if (probes[i] < 20'h00C00 && lookup(probes[i]).kind != K_NONE) continue;
      read_check(probes[i], 32'd0, 2'b10);
      axi_write(probes[i], $urandom, 4'hF, resp);
      if (resp !== 2'b10) fail($sformatf("write to unmapped 0x%05h: resp %0d", probes[i], resp));
    end
  endtask

  task automatic random_traffic(input int count);
    fork
      begin
        bit [1:0] resp;
        for (int i = 0; i < count; i++) begin
          axi_write(random_addr(), $urandom, random_strobe(), resp);
        end
      end
      begin
        bit [31:0] data;
        bit [ 1:0] resp;
        for (int i = 0; i < count; i++) begin
          axi_read(random_addr(), data, resp);
        end
      end
    join
  endtask

  // Address, data and read address presented to an idle port in one cycle: the write goes first.
  task automatic same_cycle_read_write(input bit [19:0] a, input bit [31:0] value);
    bit [31:0] data;
    desc_t d;
    d = lookup(a);
    step();
    awaddr  = a;
    awvalid = 1'b1;
    wdata   = value;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = a;
    arvalid = 1'b1;
    bready  = 1'b1;
    rready  = 1'b1;
    @(negedge clk);
    if (!(awready && wready && arready)) fail("idle port did not take all three channels");
    step();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    do @(negedge clk); while (!rvalid);
    data = rdata;
    if (d.kind == K_RW && data !== (value & d.mask))
      fail($sformatf("read beside a write of 0x%05h returned 0x%0h", a, data));
    step();
    repeat (3) step();
  endtask

  // The read address is taken before the write data, so the read is served first.
  task automatic read_before_write();
    bit [31:0] old_value;
    old_value = mreg[20'h010];
    step();
    awaddr  = 20'h010;
    awvalid = 1'b1;
    araddr  = 20'h010;
    arvalid = 1'b1;
    bready  = 1'b1;
    rready  = 1'b0;
    @(negedge clk);
    if (!(awready && arready)) fail("idle port did not take the address channels");
    step();
    awvalid = 1'b0;
    arvalid = 1'b0;
    repeat (2) step();
    wdata  = ~old_value;
    wstrb  = 4'hF;
    wvalid = 1'b1;
    step();
    wvalid = 1'b0;
    do @(negedge clk); while (!rvalid);
    if (rdata !== old_value) fail("read taken before the write data saw the new value");
    step();
    rready = 1'b1;
    repeat (8) step();
  endtask

  // Held writes wait for the end of the window while other accesses go on.
  task automatic hold_window();
    bit [1:0] resp;
    bit [31:0] data;
    int start;
    int finish;
    bit [19:0] held_addrs[$];
    held_addrs = '{
        20'h00200,
        20'h00300,
        20'h0018C,
        20'h00188,
        20'h00A00,
        20'h10000,
        20'h00600,
        20'h40000,
        20'h00D00,
        20'h37000,
        20'h37004,
        20'h00D00
    };
    hold_mode = 2;
    foreach (held_addrs[i]) begin
      step();
      host_hold = 1'b1;
      repeat (5) step();
      start = cycle;
      fork
        begin
          if (i % 2 == 0) axi_write(held_addrs[i], $urandom, 4'hF, resp);
          else if (lookup(held_addrs[i]).kind == K_TABLE) axi_read(held_addrs[i], data, resp);
          else axi_write(held_addrs[i], 32'h3, 4'hF, resp);
          finish = cycle;
        end
        begin
          repeat (60) step();
          host_hold = 1'b0;
        end
      join
      if (finish - start < 60)
        fail($sformatf("access 0x%05h did not wait for the window", held_addrs[i]));
    end
    step();
    host_hold = 1'b1;
    start = cycle;
    axi_write(20'h010, 32'h1234_5678, 4'hF, resp);
    axi_read(20'h010, data, resp);
    axi_write(20'h40C, 32'h1, 4'hF, resp);
    axi_read(20'h200, data, resp);
    if (cycle - start > 80) fail("unheld accesses waited for the window");
    if (!host_hold) fail("window ended early");
    host_hold = 1'b0;

    // Other accesses are served as outside the window: same latency, cycle for cycle.
    unit_quick = 1'b1;
    foreach (unheld_writes[i]) begin
      int out_window;
      int in_window;
      repeat (4) step();
      fixed_latency(unheld_writes[i], 1'b1, out_window);
      host_hold = 1'b1;
      repeat (4) step();
      fixed_latency(unheld_writes[i], 1'b1, in_window);
      host_hold = 1'b0;
      if (in_window != out_window)
        fail($sformatf("write 0x%05h took %0d cycles in the window and %0d outside",
                       unheld_writes[i], in_window, out_window));
    end
    foreach (unheld_reads[i]) begin
      int out_window;
      int in_window;
      repeat (4) step();
      fixed_latency(unheld_reads[i], 1'b0, out_window);
      host_hold = 1'b1;
      repeat (4) step();
      fixed_latency(unheld_reads[i], 1'b0, in_window);
      host_hold = 1'b0;
      if (in_window != out_window)
        fail($sformatf("read 0x%05h took %0d cycles in the window and %0d outside",
                       unheld_reads[i], in_window, out_window));
    end
    unit_quick = 1'b0;
    hold_mode = 0;
  endtask

  // Registers that the window does not hold, and reads of held ones.
  bit [19:0] unheld_writes[$] = '{
      20'h00008, 20'h0000C, 20'h00010, 20'h00100, 20'h00120, 20'h00180, 20'h00184, 20'h0040C,
      20'h00900, 20'h00104, 20'h00D80, 20'h00D84, 20'h00E00, 20'h00DFC
  };
  bit [19:0] unheld_reads[$] = '{
      20'h00008, 20'h00200, 20'h00204, 20'h00300, 20'h0018C, 20'h00188, 20'h00A00, 20'h00808,
      20'h00500, 20'h00014, 20'h00D80, 20'h00E00, 20'h00E7C, 20'h00D00
  };

  // An access with every ready and valid high at once: cycles from the request to the response.
  task automatic fixed_latency(input bit [19:0] a, input bit write, output int cycles);
    int start;
    step();
    start  = cycle;
    bready = 1'b1;
    rready = 1'b1;
    if (write) begin
      awaddr  = a;
      awvalid = 1'b1;
      wdata   = 32'h0;
      wstrb   = 4'hF;
      wvalid  = 1'b1;
    end else begin
      araddr  = a;
      arvalid = 1'b1;
    end
    @(negedge clk);
    step();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    do @(negedge clk); while (!(write ? bvalid : rvalid));
    cycles = cycle - start;
    step();
  endtask

  // Reset while accesses are open, then an access in the first cycle after the reset.
  task automatic reset_in_traffic();
    bit got_b;
    bit got_r;
    for (int n = 0; n < 6; n++) begin
      fork
        random_traffic(1000);
        repeat ($urandom_range(30, 400)) step();
      join_any
      disable fork;
      rst_n = 1'b0;
      axi_quiet();
      repeat ($urandom_range(1, 4)) step();
      rst_n   = 1'b1;
      awaddr  = 20'h010;
      awvalid = 1'b1;
      wdata   = 32'hCAFE_0000 + n;
      wstrb   = 4'hF;
      wvalid  = 1'b1;
      araddr  = 20'h100;
      arvalid = 1'b1;
      bready  = 1'b1;
      rready  = 1'b1;
      @(negedge clk);
      if (!(awready && wready && arready)) fail("access in the first cycle after reset not taken");
      step();
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      got_b   = 1'b0;
      got_r   = 1'b0;
      while (!(got_b && got_r)) begin
        @(negedge clk);
        if (bvalid) got_b = 1'b1;
        if (rvalid) begin
          got_r = 1'b1;
          if (rdata !== 32'd3) fail("TIM_CTRL after reset is not 3");
        end
      end
      step();
      read_check(20'h010, 32'hCAFE_0000 + n, 2'b00);
    end
  endtask

  // STATUS bits cleared in the cycle an event sets them stay set.
  task automatic w1c_against_events();
    bit [ 1:0] resp;
    bit [31:0] data;
    event_rate = 150;
    for (int i = 0; i < 200; i++) begin
      axi_write(20'h008, 32'h7FF, 4'h3, resp);
      axi_read(20'h008, data, resp);
      axi_write(20'h00C, $urandom, 4'($urandom), resp);
      axi_write(20'h2C0, 32'hFFFF_FFFF, 4'($urandom), resp);
      axi_read(20'h2C0, data, resp);
      axi_write(20'h18C, $urandom, 4'hF, resp);
      axi_read(20'h18C, data, resp);
    end
    event_rate = 5;
  endtask

  // STATUS.hot_item alone: set in the cycle after the pulse, irq through IRQ_MASK bit 10 only.
  task automatic hot_item_status();
    bit [1:0] resp;
    event_rate = 0;
    repeat (2) step();
    axi_write(20'h008, 32'h7FF, 4'hF, resp);
    axi_write(20'h00C, 32'h3FF, 4'hF, resp);
    read_check(20'h008, 32'd0, 2'b00);
    force_hot_item = 1'b1;
    do @(negedge clk); while (!ev[10]);
    @(negedge clk);
    if (irq) fail("irq raised by hot_item with IRQ_MASK bit 10 clear");
    step();
    read_check(20'h008, 32'h400, 2'b00);
    axi_write(20'h00C, 32'h400, 4'h2, resp);
    @(negedge clk);
    if (!irq) fail("irq not raised by hot_item with IRQ_MASK bit 10 set");
    step();
    read_check(20'h00C, 32'h4FF, 2'b00);
    axi_write(20'h008, 32'h400, 4'h1, resp);
    read_check(20'h008, 32'h400, 2'b00);
    axi_write(20'h008, 32'h400, 4'h2, resp);
    read_check(20'h008, 32'd0, 2'b00);
    @(negedge clk);
    if (irq) fail("irq still high after hot_item was cleared");
    step();
    axi_write(20'h00C, 32'h0, 4'hF, resp);
    event_rate = 5;
  endtask

  // HOT_CTRL reads back as written and drives its four fields, byte lane by byte lane.
  task automatic hot_ctrl_fields();
    bit [1:0] resp;
    axi_write(20'hD00, 32'hFFFF_FFFF, 4'hF, resp);
    read_check(20'hD00, 32'h0000_FFF1, 2'b00);
    if (!(cfg_hot_enable && cfg_hot_group == 4'hF && cfg_hot_shift == 4'hF &&
          cfg_hot_window == 4'hF))
      fail("HOT_CTRL fields not all set");
    axi_write(20'hD00, 32'h0000_0000, 4'h2, resp);
    read_check(20'hD00, 32'h0000_00F1, 2'b00);
    axi_write(20'hD00, 32'h0000_A530, 4'h3, resp);
    read_check(20'hD00, 32'h0000_A530, 2'b00);
    if (cfg_hot_enable || cfg_hot_group != 4'h3 || cfg_hot_shift != 4'h5 || cfg_hot_window != 4'hA)
      fail($sformatf(
           "HOT_CTRL 0xA530 gave enable %0d group %0d shift %0d window %0d",
           cfg_hot_enable,
           cfg_hot_group,
           cfg_hot_shift,
           cfg_hot_window
           ));
  endtask

  // WATCHDOG
  always @(negedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "[%s] watchdog: test hung", bench_name);
  end

  // SEQUENCE
  initial begin
    bench_name = $sformatf("p%0d_i%0d_t%0d", PARTS, IN_PORTS, TW_PORTS);
    done = 1'b0;
    errors = 0;
    cycle = 0;
    hold_mode = 0;
    hold_left = 0;
    event_rate = 5;
    max_delay = 4;
    host_hold = 1'b0;
    host_ack = {UNITS{1'b0}};
    host_err = {UNITS{1'b0}};
    host_rdata = {UNITS * 32{1'b0}};
    lb_arm_clear = 7'd0;
    ev = 11'd0;
    force_hot_item = 1'b0;
    unit_quick = 1'b0;
    ev_align_port_error = {IN_PORTS{1'b0}};
    awaddr = 20'd0;
    wdata = 32'd0;
    wstrb = 4'd0;
    araddr = 20'd0;
    rst_n = 1'b0;
    prev_rst_n = 1'b0;
    axi_quiet();
    randomize_status();
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();

    event_rate = 0;
    sweep_registers();
    sweep_unmapped();
    event_rate = 5;
    $display("[%s] sweep done at cycle %0d", bench_name, cycle);
    same_cycle_read_write(20'h010, 32'hA5A5_5A5A);
    same_cycle_read_write(20'h200, 32'h0103_0405);
    same_cycle_read_write(20'h00C, 32'h0000_03FF);
    read_before_write();
    hold_window();
    w1c_against_events();
    hot_item_status();
    hot_ctrl_fields();
    $display("[%s] directed steps done at cycle %0d", bench_name, cycle);

    hold_mode = 1;
    max_delay = 6;
    random_traffic(RANDOM_ACCESSES);
    $display("[%s] random traffic done at cycle %0d", bench_name, cycle);

    reset_in_traffic();
    max_delay = 2;
    random_traffic(RANDOM_ACCESSES / 2);
    hold_mode = 0;
    repeat (50) step();

    if (cov_w1c_meets_event == 0) fail("never cleared a STATUS bit in the cycle of its event");
    if (cov_flags_meet_event == 0)
      fail("never cleared an ALIGN_ERRFLAGS bit in the cycle of its event");
    if (cov_arm_write_meets_clear == 0) fail("never wrote LB_ARM in the cycle of a clear");
    if (cov_held_write_waited == 0) fail("no held write waited");
    if (cov_table_waited == 0) fail("no table access waited");
    if (cov_read_before_write == 0) fail("no read overtook a later write");
    if (cov_write_wins_tie == 0) fail("no read and write tie");
    if (cov_reset_open == 0) fail("no reset with an open access");
    if (cov_first_cycle == 0) fail("no access in the first cycle after reset");
    if (cov_w1s == 0) fail("no request bit written");
    if (cov_table_read == 0 || cov_table_write == 0 || cov_table_error == 0)
      fail("table reads, writes or errors not seen");
    if (cov_hot_item_meets_clear == 0) fail("never cleared STATUS.hot_item in the cycle of its event");
    if (cov_hot_register_in_hold == 0) fail("no HOT_FLAG or HOT_MASK access started in the window");
    if (cov_hot_flag_strobe == 0) fail("no HOT_FLAG write with a partial WSTRB");
    $display("[%s] %0d cycles, %0d errors; W1C meets event %0d, arm meets clear %0d, tie %0d",
             bench_name, cycle, errors, cov_w1c_meets_event, cov_arm_write_meets_clear,
             cov_write_wins_tie);
    done = 1'b1;
  end

`undef CHECK_VECTOR

endmodule
