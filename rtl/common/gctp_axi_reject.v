// AXI4 slave that answers every write and every read burst with SLVERR.
module gctp_axi_reject (
    input wire clk,
    input wire rst_n,

    // WRITE
    input wire [3:0] s_axi_awid,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [3:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,

    // READ
    input wire [3:0] s_axi_arid,
    input wire [7:0] s_axi_arlen,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [3:0] s_axi_rid,
    output wire [63:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready
);

  localparam [1:0] RESP_SLVERR = 2'b10;

  // WRITE CHANNEL
  reg aw_busy_reg;  // address taken, data beats still coming
  reg w_done_reg;
  reg b_valid_reg;
  reg [3:0] b_id_reg;

  assign s_axi_awready = rst_n && !aw_busy_reg && !b_valid_reg;
  assign s_axi_wready  = rst_n && aw_busy_reg && !w_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_busy_reg <= 1'b0;
      w_done_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_id_reg    <= 4'd0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_busy_reg <= 1'b1;
        b_id_reg    <= s_axi_awid;
      end
      if (s_axi_wvalid && s_axi_wready && s_axi_wlast) begin
        w_done_reg <= 1'b1;
      end
      if (aw_busy_reg && w_done_reg && !b_valid_reg) begin
        b_valid_reg <= 1'b1;
        aw_busy_reg <= 1'b0;
        w_done_reg  <= 1'b0;
      end
      if (b_valid_reg && s_axi_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  assign s_axi_bid = b_id_reg;
  assign s_axi_bresp = RESP_SLVERR;
  assign s_axi_bvalid = b_valid_reg;

  // READ CHANNEL
  reg r_valid_reg;
  reg [3:0] r_id_reg;
  reg [7:0] r_left_reg;  // beats after the current one

  assign s_axi_arready = rst_n && !r_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_id_reg    <= 4'd0;
      r_left_reg  <= 8'd0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      r_valid_reg <= 1'b1;
      r_id_reg    <= s_axi_arid;
      r_left_reg  <= s_axi_arlen;
    end else if (r_valid_reg && s_axi_rready) begin
      if (r_left_reg == 8'd0) begin
        r_valid_reg <= 1'b0;
      end else begin
        r_left_reg <= r_left_reg - 8'd1;
      end
    end
  end

  assign s_axi_rid = r_id_reg;
  assign s_axi_rdata = 64'd0;
  assign s_axi_rresp = RESP_SLVERR;
  assign s_axi_rlast = r_valid_reg && (r_left_reg == 8'd0);
  assign s_axi_rvalid = r_valid_reg;

endmodule
