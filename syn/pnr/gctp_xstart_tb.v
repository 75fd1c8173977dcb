`timescale 1ns / 1ps
// Netlist start from unknown flops and RAMs: after reset every control output must be known.
module gctp_xstart_tb;

  parameter integer IN_PORTS = 4;
  parameter integer TW_PORTS = 4;
  parameter integer RESET_CYCLES = 20;
  parameter integer CHECK_CYCLES = 2000;
  parameter integer CROSSING = 10;

  localparam integer CONTROLS = 16;

  // CLOCKS AND RESETS
  reg clk = 1'b0;
  reg ref_clk = 1'b0;
  reg rst_n = 1'b0;
  reg ref_rst_n = 1'b0;

  always #1.25 clk = !clk;

  initial begin
    #3.3;
    forever #5 ref_clk = !ref_clk;
  end

  // INPUTS
  // Every input is idle and every ready is high, and the bunch strobe runs so that the phase and
  // crossing logic leave reset as they would in use.
  reg bc_strobe = 1'b0;
  reg orbit_pulse = 1'b0;
  reg [31:0] cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    bc_strobe <= (cycle % CROSSING) == 0;
    orbit_pulse <= (cycle % (CROSSING * 256)) == 0;
  end

  // OUTPUTS
  wire m_tw_valid;
  wire [16*TW_PORTS-1:0] m_tw_data;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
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
  wire busy_out;

  gctp_core dut (
      .clk(clk),
      .rst_n(rst_n),
      .ref_clk(ref_clk),
      .ref_rst_n(ref_rst_n),
      .bc_strobe(bc_strobe),
      .orbit_pulse(orbit_pulse),
      .s_in_valid({IN_PORTS{1'b0}}),
      .s_in_data({32 * IN_PORTS{1'b0}}),
      .s_in_tag({12 * IN_PORTS{1'b0}}),
      .s_in_parity({IN_PORTS{1'b0}}),
      .busy_in({TW_PORTS{1'b0}}),
      .cal_req_in({3 * TW_PORTS{1'b0}}),
      .m_tw_valid(m_tw_valid),
      .m_tw_data(m_tw_data),
      .s_axil_awaddr(20'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr(20'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axi_awid(4'd0),
      .s_axi_awaddr(24'd0),
      .s_axi_awlen(8'd0),
      .s_axi_awsize(3'd0),
      .s_axi_awburst(2'd0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(64'd0),
      .s_axi_wstrb(8'd0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(1'b1),
      .s_axi_arid(4'd0),
      .s_axi_araddr(24'd0),
      .s_axi_arlen(8'd0),
      .s_axi_arsize(3'd0),
      .s_axi_arburst(2'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(1'b1),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq),
      .s_tw_in_valid(1'b0),
      .s_tw_in_data(16'd0),
      .busy_out(busy_out)
  );

  // CONTROL OUTPUTS
  wire [CONTROLS-1:0] controls = {
    m_tw_valid,
    busy_out,
    irq,
    m_axis_tvalid,
    m_axis_tlast,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_axi_rlast
  };

  function [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        15: control_name = "m_tw_valid";
        14: control_name = "busy_out";
        13: control_name = "irq";
        12: control_name = "m_axis_tvalid";
        11: control_name = "m_axis_tlast";
        10: control_name = "s_axil_awready";
        9: control_name = "s_axil_wready";
        8: control_name = "s_axil_bvalid";
        7: control_name = "s_axil_arready";
        6: control_name = "s_axil_rvalid";
        5: control_name = "s_axi_awready";
        4: control_name = "s_axi_wready";
        3: control_name = "s_axi_bvalid";
        2: control_name = "s_axi_arready";
        1: control_name = "s_axi_rvalid";
        default: control_name = "s_axi_rlast";
      endcase
    end
  endfunction

  // CHECK
  // Each control output is sampled just before every rising edge, from the first edge after the
  // reset release on.
  integer errors = 0;
  integer index;
  integer checked;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    ref_rst_n <= 1'b1;
    for (checked = 0; checked < CHECK_CYCLES; checked = checked + 1) begin
      @(posedge clk);
      #2.4;
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $display("xstart: %0s is %b in cycle %0d after reset", control_name(index),
                     controls[index], checked);
          end
        end
      end
    end
    if (errors != 0) begin
      $error("xstart: %0d unknown control output samples in %0d cycles after reset", errors,
             CHECK_CYCLES);
    end else begin
      $display("xstart: every control output known in %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
