module gctp_tb_monitor_port (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  3:0] awid,
    output logic [ 23:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awvalid,
    input  logic         awready,
    output logic [ 63:0] wdata,
    output logic [  7:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  3:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [  3:0] arid,
    output logic [ 23:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  3:0] rid,
    input  logic [ 63:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready,
    input  logic [127:0] m_axis_tdata,
    input  logic         m_axis_tvalid,
    output logic         m_axis_tready,
    input  logic         m_axis_tlast
);
  import gctp_tb_pkg::*;

  localparam int Timeout = 5000;

  // The counter engine and readout builder are not built yet: every monitoring access must be
  // answered SLVERR and the record stream must stay idle.
  bit expect_unbuilt = 1;
  bit enabled;
  int bursts_checked;
  int stream_beats;

  initial begin
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = 3'd3;
    awburst = 2'b01;
    awvalid = 0;
    wdata = '0;
    wstrb = '1;
    wlast = 0;
    wvalid = 0;
    bready = 0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = 3'd3;
    arburst = 2'b01;
    arvalid = 0;
    rready = 0;
    m_axis_tready = 0;
  end

  // STREAM SINK WITH BACKPRESSURE
  always @(posedge clk) begin
    m_axis_tready <= $urandom_range(3, 0) != 0;
    if (rst_n === 1'b1 && m_axis_tvalid !== 1'b0) begin
      stream_beats++;
      if (expect_unbuilt) tb_error("m_axis_tvalid raised while the readout builder is not built");
    end
  end

  task automatic read_burst(logic [23:0] addr, int len, logic [3:0] id);
    int beats, n;
    arid <= id;
    araddr <= addr;
    arlen <= len[7:0];
    arvalid <= 1;
    n = 0;
    do begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        arvalid <= 0;
        rready  <= 0;
        return;
      end
      if (++n > Timeout) begin
        tb_error("monitoring read not accepted");
        arvalid <= 0;
        return;
      end
    end while (!(arvalid && arready));
    arvalid <= 0;
    beats = 0;
    n = 0;
    forever begin
      rready <= $urandom_range(1, 0);
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        rready <= 0;
        return;
      end
      if (rvalid === 1'b1 && rready) begin
        if (rid !== id) tb_error($sformatf("RID %0h, expected %0h", rid, id));
        if (expect_unbuilt && rresp !== 2'b10)
          tb_error($sformatf("monitoring read RRESP %0d", rresp));
        if (rlast !== (beats == len))
          tb_error($sformatf("RLAST wrong on beat %0d of %0d", beats, len + 1));
        if (beats++ == len) break;
      end
      if (++n > Timeout) begin
        tb_error("monitoring read data missing");
        break;
      end
    end
    rready <= 0;
    bursts_checked++;
  endtask

  task automatic write_burst(logic [23:0] addr, int len, logic [3:0] id);
    int n, beat;
    bit aw_done;
    awid <= id;
    awaddr <= addr;
    awlen <= len[7:0];
    awvalid <= 1;
    beat = 0;
    aw_done = 0;
    n = 0;
    wvalid <= 1;
    wdata  <= {$urandom(), $urandom()};
    wlast  <= (len == 0);
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        awvalid <= 0;
        wvalid  <= 0;
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 0;
      end
      if (wvalid && wready) begin
        beat++;
        if (beat > len) wvalid <= 0;
        else begin
          wdata <= {$urandom(), $urandom()};
          wlast <= (beat == len);
        end
      end
      if (aw_done && beat > len) break;
      if (++n > Timeout) begin
        tb_error("monitoring write not accepted");
        awvalid <= 0;
        wvalid  <= 0;
        return;
      end
    end
    bready <= 1;
    n = 0;
    do begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        bready <= 0;
        return;
      end
      if (++n > Timeout) begin
        tb_error("no monitoring write response");
        break;
      end
    end while (!(bvalid === 1'b1 && bready));
    if (bid !== id) tb_error($sformatf("BID %0h, expected %0h", bid, id));
    if (bresp !== 2'b10) tb_error($sformatf("monitoring write BRESP %0d", bresp));
    bready <= 0;
    bursts_checked++;
  endtask

  // BACKGROUND TRAFFIC
  initial begin
    forever begin
      repeat ($urandom_range(3000, 500)) @(posedge clk);
      if (enabled && rst_n === 1'b1) begin
        logic [23:0] addr;
        case ($urandom_range(
            3, 0
        ))
          0: addr = 24'h000000 + 8 * $urandom_range(3599, 0);
          1: addr = 24'h010000 + 8 * $urandom_range(3599, 0);
          2: addr = 24'h020000;
          default: addr = 24'h100000 + 8 * $urandom_range(9000, 0);
        endcase
        if ($urandom_range(4, 0) == 0) write_burst(addr, $urandom_range(3, 0), 4'($urandom()));
        else read_burst(addr, $urandom_range(255, 0), 4'($urandom()));
      end
    end
  end
endmodule
