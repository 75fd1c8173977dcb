// Histogrammer and monitoring port as the core connects them.
module histogram_pair #(
    parameter int ITEMS = 16,
    parameter int PARTS = 2,
    parameter int TW_PORTS = 4,
    parameter int ORBIT = 40
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE
    input logic [3:0] phase,
    input logic phase_locked,
    input logic xing_valid,
    input logic [11:0] xing_bcid,
    input logic blk_parity,
    input logic blk_first,
    input logic [6:0] blk_swap,
    input logic dec_valid,
    input logic dec_blk_first,

    // STREAMS AND RESULTS
    input logic tbp_valid,
    input logic [2:0] tbp_slot,
    input logic [ITEMS/8-1:0] tbp_bits,
    input logic tbp_blk_first,
    input logic tap_valid,
    input logic [2:0] tap_slot,
    input logic [ITEMS/8-1:0] tap_bits,
    input logic tap_blk_first,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,
    input logic [TW_PORTS-1:0] busy_sample,
    input logic [7*PARTS-1:0] res_veto_src,
    input logic [48*32-1:0] cfg_hist_sel,

    // MONITORING PORT
    input logic [3:0] s_axi_awid,
    input logic [23:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [63:0] s_axi_wdata,
    input logic [7:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [3:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [3:0] s_axi_arid,
    input logic [23:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    output logic [3:0] s_axi_rid,
    output logic [63:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,

    // COUNTER ENGINE
    output logic cnt_rd_valid,
    output logic cnt_rd_open,
    output logic [9:0] cnt_rd_group,
    input logic cnt_rd_ack,
    input logic [191:0] cnt_rd_data,
    input logic cnt_closed_ready,

    // BLOCK RECORDS
    input logic ev_block_closed,
    input logic [31:0] st_lb_closed_number,
    input logic [31:0] st_lb_closed_first_orbit,
    input logic [31:0] st_lb_closed_orbits,
    output logic [31:0] st_mon_status
);

  wire hist_rd_valid;
  wire [11:0] hist_rd_bin;
  wire hist_rd_ack;
  wire [48*32-1:0] hist_rd_data;
  wire hist_closed_ready;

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

  gctp_mon_axi #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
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
      .ev_block_closed(ev_block_closed),
      .st_lb_closed_number(st_lb_closed_number),
      .st_lb_closed_first_orbit(st_lb_closed_first_orbit),
      .st_lb_closed_orbits(st_lb_closed_orbits),
      .st_lb_closed_raised(1'b0),
      .st_mon_status(st_mon_status),
      .hot_mask_closed({ITEMS{1'b0}})
  );

endmodule
