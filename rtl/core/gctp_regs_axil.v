// AXI4-Lite slave front end that hands one access at a time to the register block.
module gctp_regs_axil (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SLAVE
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [19:0] s_axil_awaddr,  // bits 1:0 ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [19:0] s_axil_araddr,  // bits 1:0 ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    // ACCESS TO THE REGISTER BLOCK
    output wire acc_start,
    output wire [17:0] acc_start_addr,
    output wire acc_write,
    output wire [31:0] acc_wdata,
    output wire [3:0] acc_wstrb,
    input wire acc_done,
    input wire acc_err,
    input wire [31:0] acc_rdata
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // CHANNEL BUFFERS
  reg aw_full_reg;
  reg [17:0] aw_addr_reg;
  reg w_full_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg ar_full_reg;
  reg [17:0] ar_addr_reg;

  // ARBITRATION
  reg wr_wait_reg;  // address and data in, not started
  reg rd_wait_reg;
  reg rd_first_reg;  // waiting read arrived before the write was complete
  reg busy_reg;
  reg write_reg;

  // RESPONSES
  reg b_valid_reg;
  reg b_err_reg;
  reg r_valid_reg;
  reg r_err_reg;
  reg [31:0] r_data_reg;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire b_take = b_valid_reg && s_axil_bready;
  wire r_take = r_valid_reg && s_axil_rready;

  // A write arrives when the later of its address and data is taken.
  wire wr_arrive = (aw_take || aw_full_reg) && (w_take || w_full_reg) && (aw_take || w_take);

  // Ties go to the write, so a read of the same address sees the new value.
  wire pick_write = !busy_reg && wr_wait_reg && (!rd_wait_reg || !rd_first_reg);
  wire pick_read = !busy_reg && rd_wait_reg && !pick_write;

  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready  = rst_n && !w_full_reg;
  assign s_axil_arready = rst_n && !ar_full_reg;

  // CHANNEL BUFFERS
  // Each buffer stays full until its response is taken, which keeps one access per direction open.
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      ar_full_reg <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
      end else if (b_take) begin
        aw_full_reg <= 1'b0;
      end

      if (w_take) begin
        w_full_reg <= 1'b1;
      end else if (b_take) begin
        w_full_reg <= 1'b0;
      end

      if (ar_take) begin
        ar_full_reg <= 1'b1;
      end else if (r_take) begin
        ar_full_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr[19:2];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr[19:2];
    end
  end

  // ARBITRATION
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_wait_reg  <= 1'b0;
      rd_wait_reg  <= 1'b0;
      rd_first_reg <= 1'b0;
      busy_reg     <= 1'b0;
      write_reg    <= 1'b0;
    end else begin
      if (wr_arrive) begin
        wr_wait_reg <= 1'b1;
      end else if (pick_write) begin
        wr_wait_reg <= 1'b0;
      end

      if (ar_take) begin
        rd_wait_reg  <= 1'b1;
        rd_first_reg <= !(wr_wait_reg || wr_arrive);
      end else if (pick_read) begin
        rd_wait_reg <= 1'b0;
      end

      if (pick_write || pick_read) begin
        busy_reg  <= 1'b1;
        write_reg <= pick_write;
      end else if (acc_done) begin
        busy_reg <= 1'b0;
      end
    end
  end

  assign acc_start = pick_write || pick_read;
  assign acc_start_addr = pick_write ? aw_addr_reg : ar_addr_reg;
  assign acc_write = write_reg;
  assign acc_wdata = w_data_reg;
  assign acc_wstrb = w_strb_reg;

  // RESPONSES
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_err_reg   <= 1'b0;
      r_valid_reg <= 1'b0;
      r_err_reg   <= 1'b0;
      r_data_reg  <= 32'd0;
    end else begin
      if (acc_done && write_reg) begin
        b_valid_reg <= 1'b1;
        b_err_reg   <= acc_err;
      end else if (b_take) begin
        b_valid_reg <= 1'b0;
      end

      if (acc_done && !write_reg) begin
        r_valid_reg <= 1'b1;
        r_err_reg   <= acc_err;
        r_data_reg  <= acc_err ? 32'd0 : acc_rdata;
      end else if (r_take) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  // Responses are masked in the first cycle of a reset, before the flops clear.
  assign s_axil_bvalid = b_valid_reg && rst_n;
  assign s_axil_bresp  = b_err_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = r_valid_reg && rst_n;
  assign s_axil_rresp  = r_err_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata  = r_data_reg;

endmodule
