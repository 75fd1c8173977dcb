// Formal environment of the core at the formal build size.
module gctp_core_formal #(
    parameter int ITEMS = 16,
    parameter int TERMS = 8,
    parameter int PARTS = 2,
    parameter int IN_PORTS = 1,
    parameter int TW_PORTS = 2,
    parameter int ORBIT = 12,
    parameter bit ALIGN_PLAIN = 1  // aligner delays and error masks written as 0
) (
    input logic clk,

    // FREE INPUTS, NEW EVERY CYCLE
    input logic first_strobe,
    input logic orbit_pulse,
    input logic [IN_PORTS-1:0] s_in_valid,
    input logic [32*IN_PORTS-1:0] s_in_data,
    input logic [12*IN_PORTS-1:0] s_in_tag,
    input logic [IN_PORTS-1:0] s_in_parity,
    input logic [TW_PORTS-1:0] busy_in,
    input logic [3*TW_PORTS-1:0] cal_req_in,
    input logic m_axis_tready,
    input logic [3:0] s_axi_awid,
    input logic [23:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awvalid,
    input logic [63:0] s_axi_wdata,
    input logic [7:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    input logic s_axi_bready,
    input logic [3:0] s_axi_arid,
    input logic [23:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    input logic s_axi_rready,

    // HOST CHOICES
    input logic host_go,
    input logic [4:0] host_kind,
    input logic [7:0] host_index,
    input logic [31:0] host_data,
    input logic [3:0] host_strb,
    input logic host_bready
);

  `include "gctp_defs.vh"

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
    if (bc_strobe) begin
      strobe_on_reg <= 1'b1;
    end
    if (bc_strobe || strobe_on_reg) begin
      strobe_phase_reg <= !strobe_on_reg ? 4'd1 : (strobe_phase_reg == 4'd9) ? 4'd0 :
          strobe_phase_reg + 4'd1;
    end
  end

  // HOST
  // One write at a time, to a small set of registers and tables, with free data and free timing.
  // Table contents that are never written start from any value.
  logic aw_pending_reg = 1'b0;
  logic w_pending_reg = 1'b0;
  logic busy_reg = 1'b0;
  logic [19:0] addr_reg;
  logic [31:0] data_reg;
  logic [3:0] strb_reg;
  logic [19:0] pick_addr;

  wire [3:0] item = host_index[3:0];
  wire [19:0] part = {13'd0, host_index[0], 6'd0};

  always_comb begin
    case (host_kind)
      5'd0: pick_addr = GCTP_TAB_ITEM_ENABLE + {14'd0, item, 2'd0};
      5'd1: pick_addr = GCTP_TAB_ITEM_OUTPUT + {14'd0, item, 2'd0};
      5'd2: pick_addr = GCTP_TAB_ITEM_PRESCALE + {14'd0, item, 2'd0};
      5'd3: pick_addr = GCTP_TAB_ITEM_PSMODE + {14'd0, item, 2'd0};
      5'd4: pick_addr = GCTP_TAB_ITEM_TERMS + {14'd0, item, 2'd0};
      5'd5: pick_addr = GCTP_TAB_TERM_SELECT + {12'd0, host_index[5:0], 2'd0};
      5'd6: pick_addr = GCTP_REG_PART_CTRL + part;
      5'd7: pick_addr = GCTP_REG_PART_BUSY_MASK + part;
      5'd8: pick_addr = GCTP_REG_PART_DEADTIME + part;
      5'd9: pick_addr = GCTP_REG_PART_BUCKET + part + {16'd0, host_index[2:1], 2'd0};
      5'd10: pick_addr = GCTP_REG_PART_ONDEMAND + part;
      5'd11: pick_addr = GCTP_REG_LB_ARM;
      5'd12: pick_addr = GCTP_REG_LB_CMD;
      5'd13: pick_addr = GCTP_REG_PORT_PARTITION;
      5'd14: pick_addr = host_index[0] ? GCTP_REG_ALIGN_MASK : GCTP_REG_ALIGN_CFG;
      5'd15: pick_addr = GCTP_REG_RGEN_SEED + {15'd0, host_index[2:0], 2'd0};
      5'd16: pick_addr = GCTP_TAB_TERM_TABLE + {10'd0, host_index, 2'd0};
      5'd17: pick_addr = GCTP_TAB_BUNCH_GROUP + {14'd0, host_index[3:0], 2'd0};
      default: pick_addr = GCTP_TAB_ITEM_BGMASK + {14'd0, item, 2'd0};
    endcase
  end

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
      w_pending_reg <= 1'b0;
      busy_reg <= 1'b0;
    end else if (!busy_reg) begin
      if (host_go) begin
        busy_reg <= 1'b1;
        aw_pending_reg <= 1'b1;
        w_pending_reg <= 1'b1;
        addr_reg <= pick_addr;
        // A zero aligner delay and no error masking keep the 64-crossing buffer and the tag check
        // out of the proofs.
        data_reg <= (ALIGN_PLAIN && host_kind == 5'd14 && !host_index[0]) ?
            {host_data[31:25], 1'b0, host_data[23:6], 6'd0} : host_data;
        strb_reg <= host_strb;
      end
    end else begin
      if (aw_pending_reg && s_axil_awready) aw_pending_reg <= 1'b0;
      if (w_pending_reg && s_axil_wready) w_pending_reg <= 1'b0;
      if (s_axil_bvalid && host_bready) busy_reg <= 1'b0;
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

  // The reference clock domain is not used by the core yet, so it is held still.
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

  // SCHEDULE CHECKS
  // The checker trusts the core's phase, so the phase is checked here against the strobe.
  a_env_phase_lock :
  assert property (@(posedge clk) !boot_reg || u_core.phase_locked == strobe_on_reg);

  a_env_phase :
  assert property (@(posedge clk) !(boot_reg && strobe_on_reg) || u_core.phase == strobe_phase_reg);

  a_env_host_response :
  assert property (@(posedge clk) !(boot_reg && s_axil_bvalid) || busy_reg);

endmodule
