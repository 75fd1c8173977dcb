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
    output wire access_start,
    output wire [17:0] access_start_addr,
    output wire access_write,
    output wire [31:0] access_wdata,
    output wire [3:0] access_wstrb,
    input wire access_done,
    input wire access_error,
    input wire [31:0] access_rdata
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
  reg write_wait_reg;  // address and data in, not started
  reg read_wait_reg;
  reg read_first_reg;  // waiting read arrived before the write was complete
  reg busy_reg;
  reg write_reg;

  // RESPONSES
  reg b_valid_reg;
  reg b_error_reg;
  reg r_valid_reg;
  reg r_error_reg;
  reg [31:0] r_data_reg;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire b_take = b_valid_reg && s_axil_bready;
  wire r_take = r_valid_reg && s_axil_rready;

  // A write arrives when the later of its address and data is taken.
  wire write_arrive = (aw_take || aw_full_reg) && (w_take || w_full_reg) && (aw_take || w_take);

  // Ties go to the write, so a read of the same address sees the new value.
  wire pick_write = !busy_reg && write_wait_reg && (!read_wait_reg || !read_first_reg);
  wire pick_read = !busy_reg && read_wait_reg && !pick_write;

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

  // Write data is reset because it is seen on the host table bus.
  always @(posedge clk) begin
    if (!rst_n) begin
      w_data_reg <= 32'd0;
    end else if (w_take) begin
      w_data_reg <= s_axil_wdata;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr[19:2];
    end
    if (w_take) begin
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr[19:2];
    end
  end

  // ARBITRATION
  always @(posedge clk) begin
    if (!rst_n) begin
      write_wait_reg <= 1'b0;
      read_wait_reg  <= 1'b0;
      read_first_reg <= 1'b0;
      busy_reg       <= 1'b0;
      write_reg      <= 1'b0;
    end else begin
      if (write_arrive) begin
        write_wait_reg <= 1'b1;
      end else if (pick_write) begin
        write_wait_reg <= 1'b0;
      end

      if (ar_take) begin
        read_wait_reg  <= 1'b1;
        read_first_reg <= !(write_wait_reg || write_arrive);
      end else if (pick_read) begin
        read_wait_reg <= 1'b0;
      end

      if (pick_write || pick_read) begin
        busy_reg  <= 1'b1;
        write_reg <= pick_write;
      end else if (access_done) begin
        busy_reg <= 1'b0;
      end
    end
  end

  assign access_start = pick_write || pick_read;
  assign access_start_addr = pick_write ? aw_addr_reg : ar_addr_reg;
  assign access_write = write_reg;
  assign access_wdata = w_data_reg;
  assign access_wstrb = w_strb_reg;

  // RESPONSES
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_error_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_error_reg <= 1'b0;
      r_data_reg  <= 32'd0;
    end else begin
      if (access_done && write_reg) begin
        b_valid_reg <= 1'b1;
        b_error_reg <= access_error;
      end else if (b_take) begin
        b_valid_reg <= 1'b0;
      end

      if (access_done && !write_reg) begin
        r_valid_reg <= 1'b1;
        r_error_reg <= access_error;
        r_data_reg  <= access_error ? 32'd0 : access_rdata;
      end else if (r_take) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  // Responses are masked in the first cycle of a reset, before the flops clear.
  assign s_axil_bvalid = b_valid_reg && rst_n;
  assign s_axil_bresp  = b_error_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = r_valid_reg && rst_n;
  assign s_axil_rresp  = r_error_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata  = r_data_reg;

endmodule
