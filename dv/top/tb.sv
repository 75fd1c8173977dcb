`timescale 1ns / 1ps

module tb;
  import gctp_tb_pkg::*;

  // REGISTER AND TABLE ADDRESSES
  localparam logic [19:0] RegId = 20'h00000;
  localparam logic [19:0] RegBuild = 20'h00004;
  localparam logic [19:0] RegStatus = 20'h00008;
  localparam logic [19:0] RegIrqMask = 20'h0000C;
  localparam logic [19:0] RegScratch = 20'h00010;
  localparam logic [19:0] RegTimCtrl = 20'h00100;
  localparam logic [19:0] RegTimStatus = 20'h00104;
  localparam logic [19:0] RegOrbitNumber = 20'h00108;
  localparam logic [19:0] RegEarlyOrbits = 20'h00110;
  localparam logic [19:0] RegMissingOrbits = 20'h00114;
  localparam logic [19:0] RegRelocks = 20'h00118;
  localparam logic [19:0] RegCrossing = 20'h0011C;
  localparam logic [19:0] RegBcrCtrl = 20'h00120;
  localparam logic [19:0] RegEcrCtrl = 20'h00130;
  localparam logic [19:0] RegEcrPeriod = 20'h00134;
  localparam logic [19:0] RegEcrGuard = 20'h00138;
  localparam logic [19:0] RegL1id = 20'h0013C;
  localparam logic [19:0] RegLbCtrl = 20'h00180;
  localparam logic [19:0] RegLbOrbits = 20'h00184;
  localparam logic [19:0] RegLbCmd = 20'h00188;
  localparam logic [19:0] RegLbArm = 20'h0018C;
  localparam logic [19:0] RegLbStatus = 20'h00190;
  localparam logic [19:0] RegLbNumber = 20'h00194;
  localparam logic [19:0] RegLbClosedNumber = 20'h00198;
  localparam logic [19:0] RegLbClosedFirstOrbit = 20'h0019C;
  localparam logic [19:0] RegLbClosedOrbits = 20'h001A0;
  localparam logic [19:0] RegAlignCfg = 20'h00200;
  localparam logic [19:0] RegAlignMask = 20'h00204;
  localparam logic [19:0] RegAlignErrors0 = 20'h00208;
  localparam logic [19:0] RegAlignErrors1 = 20'h0020C;
  localparam logic [19:0] RegAlignErrflags = 20'h002C0;
  localparam logic [19:0] RegRgenSeed = 20'h00300;
  localparam logic [19:0] RegRgenThresh = 20'h00304;
  localparam logic [19:0] RegPgenPeriod = 20'h00320;
  localparam logic [19:0] RegPgenStart = 20'h00324;
  localparam logic [19:0] RegPartCtrl = 20'h00400;
  localparam logic [19:0] RegPartBusyMask = 20'h00404;
  localparam logic [19:0] RegPartDeadtime = 20'h00408;
  localparam logic [19:0] RegPartOndemand = 20'h0040C;
  localparam logic [19:0] RegPartBucket = 20'h00410;
  localparam logic [19:0] RegPortPartition = 20'h00500;
  localparam logic [19:0] RegPsSeed = 20'h00600;
  localparam logic [19:0] RegCalCtrl = 20'h00800;
  localparam logic [19:0] RegCalTurn = 20'h00804;
  localparam logic [19:0] RegCalEnable = 20'h00808;
  localparam logic [19:0] RegFreqStatus = 20'h00908;
  localparam logic [19:0] RegHistSel = 20'h00A00;
  localparam logic [19:0] RegMonStatus = 20'h00B00;
`ifdef GCTP_STANDALONE
  localparam logic [19:0] RegRoCtrl = 20'h00880;
  localparam logic [19:0] RegRoStatus = 20'h00884;
  localparam logic [19:0] RegSaCtrl = 20'h00C00;
  localparam logic [19:0] RegSaUpstream = 20'h00C04;
  localparam logic [19:0] RegSaBusyThresh = 20'h00C08;
  localparam logic [19:0] RegSaStatus = 20'h00C0C;
  localparam logic [19:0] RegSaUpErrors = 20'h00C10;
  localparam logic [19:0] RegSaUpDropped = 20'h00C14;
  localparam logic [19:0] RegSaPatternCtrl = 20'h00C20;
  localparam logic [19:0] RegSaPatternRange = 20'h00C24;
  localparam logic [19:0] TabPattern = 20'h50000;
`endif
  localparam logic [19:0] TabTermSelect = 20'h10000;
  localparam logic [19:0] TabTermTable = 20'h20000;
  localparam logic [19:0] TabItemTerms = 20'h30000;
  localparam logic [19:0] TabItemEnable = 20'h31000;
  localparam logic [19:0] TabItemBgmask = 20'h32000;
  localparam logic [19:0] TabItemOutput = 20'h33000;
  localparam logic [19:0] TabItemPrescale = 20'h34000;
  localparam logic [19:0] TabItemPsmode = 20'h35000;
  localparam logic [19:0] TabItemCut = 20'h36000;
  localparam logic [19:0] TabBunchGroup = 20'h40000;

  // LB_ARM GROUPS
  localparam int GrpRegs = 1;
  localparam int GrpTermSelect = 2;
  localparam int GrpTermTable = 4;
  localparam int GrpItem = 8;
  localparam int GrpPrescale = 16;
  localparam int GrpBunchGroup = 32;
  localparam int GrpHistogram = 64;
  localparam int GrpAll = 127;
  localparam int GrpPreloaded = GrpTermTable | GrpBunchGroup;  // the groups held in RAM

  // CLOCKS AND RESETS
  logic clk = 0;
  logic ref_clk = 0;
  logic rst_n = 0;
  logic ref_rst_n = 0;
  realtime clk_half_period = 1.25ns;  // the monitor tests move the bunch clock off nominal
  always #(clk_half_period) clk = !clk;
  initial begin
    #3.3;
    forever #5 ref_clk = !ref_clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic bc_strobe, orbit_pulse;
  logic [IN_PORTS-1:0] s_in_valid;
  logic [32*IN_PORTS-1:0] s_in_data;
  logic [12*IN_PORTS-1:0] s_in_tag;
  logic [IN_PORTS-1:0] s_in_parity;
  logic [TW_PORTS-1:0] busy_in;
  logic [3*TW_PORTS-1:0] cal_req_in;
  logic m_tw_valid;
  logic [16*TW_PORTS-1:0] m_tw_data;
  logic [19:0] s_axil_awaddr, s_axil_araddr;
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready, s_axil_rvalid, s_axil_rready;
  logic [3:0] s_axi_awid, s_axi_bid, s_axi_arid, s_axi_rid;
  logic [24:0] s_axi_awaddr, s_axi_araddr;
  logic [7:0] s_axi_awlen, s_axi_arlen, s_axi_wstrb;
  logic [2:0] s_axi_awsize, s_axi_arsize;
  logic [1:0] s_axi_awburst, s_axi_arburst, s_axi_bresp, s_axi_rresp;
  logic s_axi_awvalid, s_axi_awready, s_axi_wlast, s_axi_wvalid, s_axi_wready;
  logic s_axi_bvalid, s_axi_bready, s_axi_arvalid, s_axi_arready;
  logic s_axi_rlast, s_axi_rvalid, s_axi_rready;
  logic [63:0] s_axi_wdata, s_axi_rdata;
  logic [127:0] m_axis_tdata;
  logic m_axis_tvalid, m_axis_tready, m_axis_tlast;
  logic irq;
  logic s_tw_in_valid;
  logic [15:0] s_tw_in_data;
  logic busy_out;

`ifdef GCTP_PNR_STANDALONE
  `define GCTP_PNR_BUILD
`elsif GCTP_PNR_CENTRAL
  `define GCTP_PNR_BUILD
`endif

  // The reduced builds instantiate the core alone, and the gate-level test its netlist, which has
  // no parameters. The core's name goes through a second macro so that the test runner, which
  // takes the dut's module from the GCTP_TB_TOP lines, sees only the two full-size tops.
`define GCTP_TB_CORE gctp_core
`ifdef GCTP_NETLIST
  `define GCTP_TB_TOP `GCTP_TB_CORE
  `define GCTP_TB_CORE_PATH dut
`elsif GCTP_PNR_BUILD
  `define GCTP_TB_TOP `GCTP_TB_CORE #(.ITEMS(ITEMS), .TERMS(TERMS), .PARTS(PARTS), \
      .IN_PORTS(IN_PORTS), .TW_PORTS(TW_PORTS), .ORBIT(ORBIT), \
      .STANDALONE(BUILD == "standalone_pnr"))
  `define GCTP_TB_CORE_PATH dut
`elsif GCTP_STANDALONE
  `define GCTP_TB_TOP gctp_standalone
  `define GCTP_TB_CORE_PATH dut.u_core
`else
  `define GCTP_TB_TOP gctp_central
  `define GCTP_TB_CORE_PATH dut.u_core
`endif

  // The monitor that the per-bunch TAV unit's bind holds
`define GCTP_TB_TAV `GCTP_TB_CORE_PATH.u_bunch_tav.u_tb_tav_monitor

`ifdef GCTP_PNR_BUILD
`ifndef GCTP_STANDALONE
  // the central core's slave input is unused
  assign s_tw_in_valid = 1'b0;
  assign s_tw_in_data  = '0;
`endif
`endif

  `GCTP_TB_TOP dut (
`ifdef GCTP_STANDALONE
      .s_tw_in_valid(s_tw_in_valid),
      .s_tw_in_data(s_tw_in_data),
      .busy_out(busy_out),
`elsif GCTP_PNR_BUILD
      .s_tw_in_valid(s_tw_in_valid),
      .s_tw_in_data(s_tw_in_data),
      .busy_out(busy_out),
`endif
      .clk(clk),
      .rst_n(rst_n),
      .ref_clk(ref_clk),
      .ref_rst_n(ref_rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .s_in_valid(s_in_valid),
      .s_in_data(s_in_data),
      .s_in_tag(s_in_tag),
      .s_in_parity(s_in_parity),
      .busy_in(busy_in),
      .cal_req_in(cal_req_in),
      .m_tw_valid(m_tw_valid),
      .m_tw_data(m_tw_data),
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
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq)
  );

  // INTERRUPT MONITOR
  // The first level after each reset release is logged even when it has not changed: a two-state
  // simulator starts irq_logged at 0, and an irq that stays 0 would otherwise never be logged.
  logic irq_logged = 1'bz;
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    if (irq !== irq_logged || (rst_n === 1'b1 && rst_seen !== 1'b1)) begin
      $fdisplay(out_fd, "Q %0d %s", cycle, (irq === 1'b1) ? "1" : (irq === 1'b0) ? "0" : "x");
      irq_logged <= irq;
    end
    rst_seen <= rst_n;
  end

`ifdef GCTP_STANDALONE
  // BUSY_OUT MONITOR
  logic busy_out_logged = 1'bz;

  always @(posedge clk) begin
    if (busy_out !== busy_out_logged || (rst_n === 1'b1 && rst_seen !== 1'b1)) begin
      $fdisplay(out_fd, "BO %0d %s", cycle,
                (busy_out === 1'b1) ? "1" : (busy_out === 1'b0) ? "0" : "x");
      busy_out_logged <= busy_out;
    end
  end

  gctp_tb_upstream u_upstream (
      .clk(clk),
      .busy_out(busy_out),
      .s_tw_in_valid(s_tw_in_valid),
      .s_tw_in_data(s_tw_in_data)
  );
`endif

  // BEHAVIOURAL MODELS AROUND THE DUT
  gctp_tb_beam u_beam (
      .clk(clk),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .s_in_valid(s_in_valid),
      .s_in_data(s_in_data),
      .s_in_tag(s_in_tag),
      .s_in_parity(s_in_parity)
  );

  gctp_tb_sources u_sources (
      .clk(clk),
      .busy_in(busy_in),
      .cal_req_in(cal_req_in)
  );

  gctp_tb_serializers u_serializers (
      .clk(clk),
      .rst_n(rst_n),
      .m_tw_valid(m_tw_valid),
      .m_tw_data(m_tw_data)
  );

  gctp_tb_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  gctp_tb_monitor_port u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready)
  );

  gctp_tb_records u_records (
      .clk(clk),
      .rst_n(rst_n),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast)
  );

  // HOST ACCESSES
  // Scenarios reach the control and monitoring ports through this object. Verilator copies a
  // module task into every caller, and the access tasks are long, so they are compiled once here.
  class gctp_tb_host;
    task write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      u_axil.write(addr, data, strb);
    endtask

    task read(input logic [19:0] addr, output logic [31:0] data);
      u_axil.read(addr, data);
    endtask

    task write_and_read(input logic [19:0] addr, input logic [31:0] data,
                        output logic [31:0] seen);
      u_axil.write_and_read(addr, data, seen);
    endtask

    task read_burst(input logic [24:0] addr, input int len, input logic [3:0] id);
      u_monitor.read_burst(addr, len, id);
    endtask

    task read_range(input logic [24:0] addr, input int beats, ref logic [63:0] data[$]);
      u_monitor.read_range(addr, beats, data);
    endtask
  endclass

  gctp_tb_host host = new();

  // CONFIGURATION IMAGE
  // The image is what software means to load into the shadow copies before the next swap.
  int unsigned term_sel[TERMS][8];
  logic [255:0] term_tab[TERMS];
  int unsigned item_terms[ITEMS];
  int unsigned item_en[ITEMS];
  int unsigned item_bg[ITEMS];
  int unsigned item_out[ITEMS];
  int unsigned item_ps[ITEMS];
  int unsigned item_mode[ITEMS];
  int unsigned ps_seed[LANES];
  logic [15:0] bg_map[ORBIT];
  int unsigned align_cfg[IN_PORTS];
  int unsigned align_mask[IN_PORTS];
  int unsigned rgen_seed[4];
  int unsigned rgen_thresh[4];
  int unsigned pgen_period[2];
  int unsigned pgen_start[2];
  int unsigned part_ctrl[PARTS];
  int unsigned part_busy[PARTS];
  int unsigned part_deadtime[PARTS];
  int unsigned part_bucket[PARTS][4];
  int unsigned port_part[2];
  int unsigned cal_ctrl;
  int unsigned cal_turn;
  int unsigned cal_enable;
  int link_mode_next[IN_PORTS];
`ifdef GCTP_STANDALONE
  int unsigned sa_ctrl;
  int unsigned sa_pattern_ctrl;
  int unsigned sa_pattern_range;
  int unsigned ro_ctrl;
  logic [31:0] pattern[256][IN_PORTS];
`endif

  typedef struct packed {
    logic [19:0] addr;
    logic [31:0] data;
  } access_t;
  access_t writes_pending[$];
  access_t writes_issued[$];  // since the last swap, for read-back of the shadow copies

  string scenario;
  string test_dir;
  bit tables_preloaded;  // the RAM tables are in through the back door, and the next load skips them
  bit releaser_on = 1;
  int orbits_run;

  // IMAGE BUILDING
  task automatic image_clear();
    for (int i = 0; i < ITEMS; i++) begin
      item_terms[i] = 0;
      item_en[i] = 0;
      item_bg[i] = 0;
      item_out[i] = 0;
      item_ps[i] = 0;
      item_mode[i] = 0;
    end
    for (int t = 0; t < TERMS; t++) begin
      for (int k = 0; k < 8; k++) term_sel[t][k] = 511;
      term_tab[t] = '0;
    end
    for (int l = 0; l < LANES; l++) ps_seed[l] = $urandom();
    for (int n = 0; n < ORBIT; n++) bg_map[n] = 16'h0001;
    for (int p = 0; p < IN_PORTS; p++) begin
      align_cfg[p]  = 0;
      align_mask[p] = 32'hFFFF_FFFF;
    end
    for (int g = 0; g < 4; g++) begin
      rgen_seed[g]   = $urandom();
      rgen_thresh[g] = 0;
    end
    for (int j = 0; j < 2; j++) begin
      pgen_period[j] = 0;
      pgen_start[j]  = 0;
    end
    for (int q = 0; q < PARTS; q++) begin
      part_ctrl[q] = 0;
      part_busy[q] = 0;
      part_deadtime[q] = 0;
      for (int b = 0; b < 4; b++) part_bucket[q][b] = 0;
    end
    port_part[0] = 0;
    port_part[1] = 0;
    cal_ctrl = 0;
    cal_turn = 0;
    cal_enable = 0;
`ifdef GCTP_STANDALONE
    sa_pattern_ctrl = 0;
    sa_pattern_range = 0;
    ro_ctrl = 0;
`endif
  endtask

  // Term t reads one input through select 0; the table is 1 on odd addresses.
  task automatic image_wire_term(int t, int input_bit);
    term_sel[t][0] = input_bit;
    for (int k = 1; k < 8; k++) term_sel[t][k] = 511;
    for (int a = 0; a < 256; a++) term_tab[t][a] = a[0];
  endtask

  task automatic image_item(int i, int term, int partition, int ttype, int prescale = 256,
                            int deterministic = 0, int bgmask = 1);
    item_terms[i] = term;
    item_en[i] = 1;
    item_bg[i] = bgmask;
    item_out[i] = partition | 4 | ttype << 8;
    item_ps[i] = prescale;
    item_mode[i] = deterministic;
  endtask

  function automatic int port_partition_of(int r);
    return (port_part[r/16] >> (2 * (r % 16))) & 3;
  endfunction

  function automatic void set_port_partition(int r, int q);
    port_part[r/16] = (port_part[r/16] & ~(3 << (2 * (r % 16)))) | (q << (2 * (r % 16)));
  endfunction

  task automatic push(logic [19:0] addr, logic [31:0] data);
    access_t a;
    a.addr = addr;
    a.data = data;
    writes_pending.push_back(a);
  endtask

  task automatic push_regs();
    for (int p = 0; p < IN_PORTS; p++) begin
      push(RegAlignCfg + 20'h10 * p, align_cfg[p]);
      push(RegAlignMask + 20'h10 * p, align_mask[p]);
    end
    for (int g = 0; g < 4; g++) begin
      push(RegRgenSeed + 8 * g, rgen_seed[g]);
      push(RegRgenThresh + 8 * g, rgen_thresh[g]);
    end
    for (int j = 0; j < 2; j++) begin
      push(RegPgenPeriod + 8 * j, pgen_period[j]);
      push(RegPgenStart + 8 * j, pgen_start[j]);
    end
    for (int q = 0; q < PARTS; q++) begin
      push(RegPartCtrl + 20'h40 * q, part_ctrl[q]);
      push(RegPartBusyMask + 20'h40 * q, part_busy[q]);
      push(RegPartDeadtime + 20'h40 * q, part_deadtime[q]);
      for (int b = 0; b < 4; b++) push(RegPartBucket + 20'h40 * q + 4 * b, part_bucket[q][b]);
    end
    for (int k = 0; k < (TW_PORTS + 15) / 16; k++) push(RegPortPartition + 4 * k, port_part[k]);
    push(RegCalCtrl, cal_ctrl);
    push(RegCalTurn, cal_turn);
    push(RegCalEnable, cal_enable);
`ifdef GCTP_STANDALONE
    push(RegSaCtrl, sa_ctrl);
    push(RegSaPatternCtrl, sa_pattern_ctrl);
    push(RegSaPatternRange, sa_pattern_range);
    push(RegRoCtrl, ro_ctrl);
`endif
  endtask

  bit term_used[TERMS];

  function automatic void find_used_terms();
    for (int t = 0; t < TERMS; t++) term_used[t] = 0;
    for (int i = 0; i < ITEMS; i++)
    for (int k = 0; k < 4; k++) if (item_en[i][k]) term_used[(item_terms[i]>>(8*k))&255] = 1;
  endfunction

  function automatic bit term_in_use(int t);
    return term_used[t];
  endfunction

  task automatic push_term_selects(bit all_terms = 0);
    find_used_terms();
    for (int t = 0; t < TERMS; t++)
      if (all_terms || term_in_use(t))
        for (int k = 0; k < 8; k++) push(TabTermSelect + 4 * (8 * t + k), term_sel[t][k]);
  endtask

  task automatic push_term_tables(bit all_terms = 0);
    find_used_terms();
    for (int t = 0; t < TERMS; t++)
      if (all_terms || term_in_use(t))
        for (int w = 0; w < 32; w++) push(TabTermTable + 4 * (32 * t + w), term_tab[t][8*w+:8]);
  endtask

  task automatic push_items();
    for (int i = 0; i < ITEMS; i++) begin
      push(TabItemEnable + 4 * i, item_en[i]);
      if (item_en[i] != 0) begin
        push(TabItemTerms + 4 * i, item_terms[i]);
        push(TabItemBgmask + 4 * i, item_bg[i]);
        push(TabItemOutput + 4 * i, item_out[i]);
      end
    end
  endtask

  task automatic push_prescales();
    for (int i = 0; i < ITEMS; i++)
      if (item_en[i] != 0) begin
        push(TabItemPrescale + 4 * i, item_ps[i]);
        push(TabItemPsmode + 4 * i, item_mode[i]);
      end
    for (int l = 0; l < LANES; l++) push(RegPsSeed + 4 * l, ps_seed[l]);
  endtask

  task automatic push_bunch_groups();
    for (int n = 0; n < ORBIT; n++) push(TabBunchGroup + 4 * n, bg_map[n]);
  endtask

  task automatic push_groups(int groups);
    if (groups & GrpRegs) push_regs();
    if (groups & GrpTermSelect) push_term_selects();
    if (groups & GrpTermTable) push_term_tables();
    if (groups & GrpItem) push_items();
    if (groups & GrpPrescale) push_prescales();
    if (groups & GrpBunchGroup) push_bunch_groups();
  endtask

  // Issues the pending writes, in order or shuffled, with or without random delays.
  task automatic issue(bit shuffle = 0, bit full_rate = 0);
    bit keep;
    keep = u_axil.random_delays;
    if (full_rate) u_axil.random_delays = 0;
    if (shuffle) writes_pending.shuffle();
    while (writes_pending.size() > 0) begin
      access_t a;
      a = writes_pending.pop_front();
      host.write(a.addr, a.data);
      writes_issued.push_back(a);
    end
    u_axil.random_delays = keep;
  endtask

  // SOFTWARE HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits until the current edge is phase `phase` of aligned crossing `number`.
  task automatic wait_crossing(int number, int phase = 0);
    do
      @(posedge clk);
    while (!(u_beam.running && u_beam.aligned() == number && u_beam.phase_q == phase));
  endtask

  task automatic wait_orbits(int n);
    repeat (n) wait_crossing(20);
  endtask

  // Writes a register that takes effect at a phase-0 read so that BVALID lands mid-crossing.
  task automatic write_timed(logic [19:0] addr, logic [31:0] data);
    bit keep;
    keep = u_axil.random_delays;
    u_axil.random_delays = 0;
    do @(posedge clk); while (u_beam.phase_q != 2);
    host.write(addr, data);
    u_axil.random_delays = keep;
  endtask

  // Arms the groups and requests a close early enough for this orbit's decision, then waits for
  // the boundary and applies the link settings that go with the new configuration.
  task automatic swap(int groups);
    int x;
    x = u_beam.aligned();
    if (x < 40 || x > ORBIT - 600) wait_crossing(40);
    host.write(RegLbArm, groups);
    host.write(RegLbCmd, 1);
    wait_crossing(ORBIT - 3);
    wait_crossing(0);
    apply_link_settings();
  endtask

  task automatic apply_link_settings();
    for (int p = 0; p < IN_PORTS; p++) begin
      u_beam.delay[p] = align_cfg[p] & 63;
      u_beam.tag_offset[p] = (align_cfg[p] >> 8) & 12'hFFF;
    end
  endtask

  // Configures and swaps in one go: the pending image of the given groups.
  task automatic load(int groups, bit shuffle = 0, bit full_rate = 0, int checks = 0);
    if (tables_preloaded) begin
      load_preloaded(groups);
      return;
    end
    push_groups(groups & ~GrpBunchGroup);
    issue(shuffle, full_rate);

    // The map goes at full rate so that a first load ends before the second orbit's decision.
    if (groups & GrpBunchGroup) begin
      push_bunch_groups();
      issue(shuffle, 1);
    end
    table_checks(checks);
    swap(groups);
    writes_issued.delete();
  endtask

  // Reads back shadow entries written since the last swap, and the cuts of written prescales.
  task automatic table_checks(int count);
    logic [31:0] value;
    for (int n = 0; n < count && writes_issued.size() > 0; n++) begin
      access_t a;
      a = writes_issued[$urandom_range(writes_issued.size()-1, 0)];
      if (a.addr >= TabTermSelect || (a.addr >= RegPsSeed && a.addr < RegPsSeed + 4 * LANES)) begin
        host.read(a.addr, value);
        if (a.addr >= TabItemPrescale && a.addr < TabItemPsmode)
          host.read(a.addr - TabItemPrescale + TabItemCut, value);
      end
    end
  endtask

  // Releases the closed block once per orbit, early in the orbit.
  initial begin
    forever begin
      wait_crossing(30);
      if (releaser_on && rst_n === 1'b1) host.write(RegLbCmd, 2);
    end
  end

  // RESETS
  task automatic core_reset(int length);
    logic [31:0] value;
    logic [ 1:0] resp;
    bit ok, keep;
    @(posedge clk);
    u_axil.reserved = 1;
    rst_n <= 0;
    $fdisplay(stim_fd, "RST %0d 0", cycle + 1);
    repeat (length) @(posedge clk);
    u_axil.acquire_reserved();
    keep = u_axil.random_delays;
    u_axil.random_delays = 0;
    rst_n <= 1;
    $fdisplay(stim_fd, "RST %0d 1", cycle + 1);
    u_axil.write_held(RegScratch, 32'h5A5A_0001, 4'hF, resp, ok);
    u_axil.read_held(RegScratch, value, resp, ok);
    u_axil.random_delays = keep;
    u_axil.reserved = 0;
    u_axil.release_bus();
  endtask

  task automatic ref_reset(int length);
    logic [31:0] value;
    logic [ 1:0] resp;
    bit ok, keep;
    @(posedge ref_clk);
    ref_rst_n <= 0;
    @(posedge clk);
    $fdisplay(stim_fd, "REFRST %0d 0", cycle);
    u_axil.reserved = 1;
    u_axil.acquire_reserved();
    repeat (length) @(posedge ref_clk);
    ref_rst_n <= 1;
    @(posedge clk);
    $fdisplay(stim_fd, "REFRST %0d 1", cycle);
    keep = u_axil.random_delays;
    u_axil.random_delays = 0;
    u_axil.read_held(RegFreqStatus, value, resp, ok);
    u_axil.write_held(RegScratch, 32'h5A5A_0002, 4'hF, resp, ok);
    u_axil.random_delays = keep;
    u_axil.reserved = 0;
    u_axil.release_bus();
  endtask

  // Brings the core up: beam running, resets released, crossing lock about 120 crossings later.
  task automatic bring_up();
    image_clear();
    u_beam.start(ORBIT - 120);
    u_sources.set_busy('0);
    u_sources.set_cal('0);
    repeat (20) @(posedge clk);
    rst_n <= 1;
    ref_rst_n <= 1;
    $fdisplay(stim_fd, "RST %0d 1", cycle + 1);
    $fdisplay(stim_fd, "REFRST %0d 1", cycle + 1);
    u_monitor.enabled = 1;
    repeat (40) @(posedge clk);
    host.write(RegBcrCtrl, 32'h0001_0000);
  endtask

  // BACK-DOOR TABLE LOAD
  // The term tables and the bunch-group maps are written straight into bank 0 of their RAMs while
  // the core is in reset. Bank 0 is active after reset and the RAMs keep their contents through
  // it, so the image is in effect from the first crossing. Each word is logged as
  // LOAD <cycle> <table address> <data> for the model. Through the control port the map alone
  // takes one word per crossing, a whole orbit of set-up.
  localparam int TermLanes = TERMS / 8;
  localparam int MapRows = (ORBIT + 511) / 512;  // rows of bank 0, two fakeram_512x8 tiles each

  event preload_request;
  event preload_check;
  int preload_mismatches;

  // Term t is in lane t mod TermLanes and slot t div TermLanes, at {bank, slot, word} of its lane.
  `define GCTP_TB_TERM_RAM(LANE) \
    `GCTP_TB_CORE_PATH.u_matrix.g_term_lane[LANE].u_lane.u_table.g_macros.g_row[0].g_col[0].g_macro.u_ram

  // The map of crossing n is at {bank, n}, bytes in two tiles of a row.
  `define GCTP_TB_MAP_RAM(ROW, COL) \
    `GCTP_TB_CORE_PATH.u_bunch_group.u_map.g_macros.g_row[ROW].g_col[COL].g_macro.u_ram

  // A netlist has none of these paths. The reduced builds leave the back door out, so that their
  // RTL and netlist runs share one testbench.
`ifndef GCTP_PNR_BUILD
  for (genvar lane = 0; lane < TermLanes; lane++) begin : g_term_preload
    always @(preload_request) begin
      for (int slot = 0; slot < 8; slot++)
        for (int w = 0; w < 32; w++)
          `GCTP_TB_TERM_RAM(lane).mem[32*slot+w] <= term_tab[TermLanes*slot+lane][8*w+:8];
    end

    always @(preload_check) begin
      for (int slot = 0; slot < 8; slot++)
        for (int w = 0; w < 32; w++)
          if (`GCTP_TB_TERM_RAM(lane).mem[32*slot+w] !== term_tab[TermLanes*slot+lane][8*w+:8])
            preload_mismatches++;
    end
  end

  for (genvar row = 0; row < MapRows; row++) begin : g_map_preload
    for (genvar col = 0; col < 2; col++) begin : g_col
      always @(preload_request) begin
        for (int a = 0; a < 512 && 512 * row + a < ORBIT; a++)
          `GCTP_TB_MAP_RAM(row, col).mem[a] <= bg_map[512*row+a][8*col+:8];
      end

      always @(preload_check) begin
        for (int a = 0; a < 512 && 512 * row + a < ORBIT; a++)
          if (`GCTP_TB_MAP_RAM(row, col).mem[a] !== bg_map[512*row+a][8*col+:8])
            preload_mismatches++;
      end
    end
  end

`endif

  // The load waits for two edges of the reset, so that a write the random start state may still
  // carry out at the first edge cannot land on the image.
  task automatic preload_tables();
    if (rst_n !== 1'b0) $fatal(1, "the tables are loaded through the back door only in reset");
`ifdef GCTP_PNR_BUILD
    $fatal(1, "the reduced builds have no back door for the tables");
`endif
    repeat (2) @(posedge clk);
    -> preload_request;
    for (int t = 0; t < TERMS; t++)
      for (int w = 0; w < 32; w++)
        $fdisplay(stim_fd, "LOAD %0d %05h %08h", cycle, TabTermTable + 4 * (32 * t + w),
                  32'(term_tab[t][8*w+:8]));
    for (int n = 0; n < ORBIT; n++)
      $fdisplay(stim_fd, "LOAD %0d %05h %08h", cycle, TabBunchGroup + 4 * n, 32'(bg_map[n]));
    tables_preloaded = 1;
  endtask

  // Every word is read back after some reset cycles: the RAMs must keep the image through reset.
  task automatic check_preload();
    preload_mismatches = 0;
    -> preload_check;
    @(posedge clk);
    if (preload_mismatches != 0)
      tb_error($sformatf("%0d words of the back-door table load not in the RAMs at reset release",
                         preload_mismatches));
  endtask

  // Brings the core up with the image built so far: its RAM tables through the back door, the
  // rest by the next load. The scenario calls image_clear() before it builds the image.
  task automatic bring_up_preloaded();
    u_beam.start(ORBIT - 120);
    u_sources.set_busy('0);
    u_sources.set_cal('0);
    preload_tables();
    repeat (18) @(posedge clk);
    check_preload();
    rst_n <= 1;
    ref_rst_n <= 1;
    $fdisplay(stim_fd, "RST %0d 1", cycle + 1);
    $fdisplay(stim_fd, "REFRST %0d 1", cycle + 1);
    u_monitor.enabled = 1;
    repeat (40) @(posedge clk);
    host.write(RegBcrCtrl, 32'h0001_0000);
  endtask

  // Enables of unused items are not written: a core reset clears them in both banks.
  task automatic push_used_items();
    for (int i = 0; i < ITEMS; i++)
      if (item_en[i] != 0) begin
        push(TabItemEnable + 4 * i, item_en[i]);
        push(TabItemTerms + 4 * i, item_terms[i]);
        push(TabItemBgmask + 4 * i, item_bg[i]);
        push(TabItemOutput + 4 * i, item_out[i]);
      end
  endtask

  // The first load after a back-door start writes the rest of the image at full rate and leaves
  // the RAM groups unarmed, so that bank 0 stays active.
  task automatic load_preloaded(int groups);
    groups &= ~GrpPreloaded;
    push_groups(groups & ~GrpItem);
    if (groups & GrpItem) push_used_items();
    issue(0, 1);
    tables_preloaded = 0;
    swap(groups);
    writes_issued.delete();
  endtask

  task automatic finish();
    u_monitor.enabled = 0;
    wait (!u_monitor.read_locked && !u_monitor.write_locked);
    wait_cycles(200);
    $fdisplay(stim_fd, "END %0d", cycle);
    $fclose(stim_fd);
    $fclose(out_fd);
    $display("testbench: %0d AXI4-Lite writes, %0d reads, %0d aborted, longest answer %0d cycles",
             u_axil.writes, u_axil.reads, u_axil.aborts, u_axil.longest);
    $display("testbench: %0d monitoring bursts, %0d beats read, %0d cycles simulated",
             u_monitor.bursts_checked, u_monitor.beats_read, cycle);
    if (tb_errors != 0) $error("testbench found %0d problems", tb_errors);
    else $display("TEST PASSED");
    $finish;
  endtask

  // SCENARIOS
  // Every scenario runs in a class of its own, so that Verilator builds each into its own
  // coroutine and source files instead of one coroutine for the whole suite, which the C++
  // compiler cannot optimize. `GCTP_SCENARIO(NAME) follows the task scenario_NAME() and registers
  // it under NAME for +scenario=NAME. The layout-size builds of the gate-level test register only
  // that scenario, and the stand-alone one also relock_decision, which keeps their Verilator
  // builds small.
  virtual class gctp_scenario;
    pure virtual task run();
  endclass

  gctp_scenario scenarios[string];

`define GCTP_SCENARIO_CLASS(NAME) \
  class scenario_``NAME``_c extends gctp_scenario; \
    virtual task run(); \
      scenario_``NAME``(); \
    endtask \
  endclass \
  initial begin \
    scenario_``NAME``_c object; \
    object = new(); \
    scenarios[`"NAME`"] = object; \
  end

`ifdef GCTP_PNR_BUILD
`define GCTP_SCENARIO(NAME)
`elsif GCTP_SCENARIO_SET
  // A coverage build registers only the scenarios that it runs, each given as GCTP_SCENARIO_NAME.
`define GCTP_SCENARIO(NAME) `ifdef GCTP_SCENARIO_``NAME `GCTP_SCENARIO_CLASS(NAME) `endif
`else
`define GCTP_SCENARIO(NAME) `GCTP_SCENARIO_CLASS(NAME)
`endif

  `include "tb_scenarios.svh"
`ifdef GCTP_STANDALONE
  `include "tb_standalone.svh"
  `include "tb_release_standalone.svh"
`else
  `include "tb_periphery.svh"
  `include "tb_release.svh"
`endif
`ifndef GCTP_HOT_BUILD
  `include "tb_gate_level.svh"
`endif

  // MAIN
  initial begin
    longint limit;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    if (!$value$plusargs("limit=%d", limit)) limit = 64'd2_000_000;
    stim_fd = $fopen({test_dir, "/stim.log"}, "w");
    out_fd  = $fopen({test_dir, "/out.log"}, "w");
    if (stim_fd == 0 || out_fd == 0) $fatal(1, "cannot open the logs in %s", test_dir);
    $fdisplay(stim_fd, "BUILD %s", BUILD);
    $fdisplay(stim_fd, "MARK 0 scenario %s", scenario);
    $fdisplay(stim_fd, "RST 0 0");
    $fdisplay(stim_fd, "REFRST 0 0");
`ifdef GCTP_STANDALONE
    u_upstream.log_start();
`endif

    // The scenarios register at time zero, before this block looks them up.
    #0;
    if (!scenarios.exists(scenario)) $fatal(1, "unknown scenario %s", scenario);
    fork
      scenarios[scenario].run();
      begin
        wait (cycle > limit);
        $fatal(1, "scenario %s did not finish in %0d cycles", scenario, limit);
      end
    join_any
    finish();
  end

  // Scenarios registered after the main block, so that the random state the main block starts
  // from stays that of the scenarios above.
  `include "tb_hot_items.svh"
  `include "tb_hot_random.svh"
  `include "tb_bunch_tav.svh"
  `include "tb_host_overlap.svh"
  `include "tb_slave_bcr.svh"
  `include "tb_relock.svh"
endmodule
