// RESET
// The core is reset in the first cycle and never again.
logic boot_reg = 1'b0;
always_ff @(posedge clk) boot_reg <= 1'b1;
wire rst_n = boot_reg;

// BUNCH CLOCK
// The first strobe comes at a free time after reset, then one every ten cycles.
logic strobe_on_reg = 1'b0;
logic [3:0] strobe_phase_reg = 4'd0;
wire bc_strobe = strobe_on_reg ? strobe_phase_reg == 4'd0 : rst_n && first_strobe;

always_ff @(posedge clk) begin
  if (bc_strobe) strobe_on_reg <= 1'b1;
  if (bc_strobe || strobe_on_reg) begin
    strobe_phase_reg <= !strobe_on_reg ? 4'd1 : (strobe_phase_reg == 4'd9) ? 4'd0 :
        strobe_phase_reg + 4'd1;
  end
end

// HOST
// One write at a time to the address the harness picks, with free data, strobes and timing.
logic aw_pending_reg = 1'b0;
logic w_pending_reg = 1'b0;
logic host_busy_reg = 1'b0;
logic [19:0] addr_reg;
logic [31:0] data_reg;
logic [3:0] strb_reg;

wire s_axil_awready;
wire s_axil_wready;
wire [1:0] s_axil_bresp;
wire s_axil_bvalid;
wire s_axil_arready;
wire [31:0] s_axil_rdata;
wire [1:0] s_axil_rresp;
wire s_axil_rvalid;

always_ff @(posedge clk) begin
  if (!rst_n) begin
    aw_pending_reg <= 1'b0;
    w_pending_reg  <= 1'b0;
    host_busy_reg  <= 1'b0;
  end else if (!host_busy_reg) begin
    if (host_go) begin
      host_busy_reg <= 1'b1;
      aw_pending_reg <= 1'b1;
      w_pending_reg <= 1'b1;
      addr_reg <= pick_addr;
      data_reg <= pick_data;
      strb_reg <= host_strb;
    end
  end else begin
    if (aw_pending_reg && s_axil_awready) aw_pending_reg <= 1'b0;
    if (w_pending_reg && s_axil_wready) w_pending_reg <= 1'b0;
    if (s_axil_bvalid && host_bready) host_busy_reg <= 1'b0;
  end
end

// CORE
wire m_tw_valid;
wire [16*TW_PORTS-1:0] m_tw_data;
wire s_axi_awready;
wire s_axi_wready;
wire [3:0] s_axi_bid;
wire [1:0] s_axi_bresp;
wire s_axi_bvalid;
wire s_axi_arready;
wire [3:0] s_axi_rid;
wire [63:0] s_axi_rdata;
wire [1:0] s_axi_rresp;
wire s_axi_rlast;
wire s_axi_rvalid;
wire [127:0] m_axis_tdata;
wire m_axis_tvalid;
wire m_axis_tlast;
wire irq;

// The reference clock domain is held still, and the upstream timing words of the stand-alone
// build are not used.
gctp_core #(
    .ITEMS(ITEMS),
    .TERMS(TERMS),
    .PARTS(PARTS),
    .IN_PORTS(IN_PORTS),
    .TW_PORTS(TW_PORTS),
    .ORBIT(ORBIT),
    .STANDALONE(0)
) u_core (
    .clk(clk),
    .rst_n(rst_n),
    .ref_clk(1'b0),
    .ref_rst_n(rst_n),
    .bc_strobe(bc_strobe),
    .orbit_pulse(orbit_pulse),
    .s_in_valid(s_in_valid),
    .s_in_data(s_in_data),
    .s_in_tag(s_in_tag),
    .s_in_parity(s_in_parity),
    .busy_in(busy_in),
    .cal_req_in(cal_req_in),
    .s_tw_in_valid(1'b0),
    .s_tw_in_data(16'd0),
    .m_tw_valid(m_tw_valid),
    .m_tw_data(m_tw_data),
    .s_axil_awaddr(addr_reg),
    .s_axil_awvalid(aw_pending_reg),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(data_reg),
    .s_axil_wstrb(strb_reg),
    .s_axil_wvalid(w_pending_reg),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(host_bready),
    .s_axil_araddr(20'd0),
    .s_axil_arvalid(1'b0),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(1'b1),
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

// ENVIRONMENT CHECKS
// The checkers trust the core's phase, so the phase is checked here against the strobe.
a_env_phase_lock :
assert property (@(posedge clk) !boot_reg || u_core.phase_locked == strobe_on_reg);

a_env_phase :
assert property (@(posedge clk) !(boot_reg && strobe_on_reg) || u_core.phase == strobe_phase_reg);

a_env_host_response :
assert property (@(posedge clk) !(boot_reg && s_axil_bvalid) || host_busy_reg);

always_comb a_env_phase_range : assert final (strobe_phase_reg <= 4'd9);
