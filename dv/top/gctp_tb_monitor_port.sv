module gctp_tb_monitor_port (
    input  logic        clk,
    input  logic        rst_n,
    output logic [ 3:0] awid,
    output logic [24:0] awaddr,
    output logic [ 7:0] awlen,
    output logic [ 2:0] awsize,
    output logic [ 1:0] awburst,
    output logic        awvalid,
    input  logic        awready,
    output logic [63:0] wdata,
    output logic [ 7:0] wstrb,
    output logic        wlast,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 3:0] bid,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [ 3:0] arid,
    output logic [24:0] araddr,
    output logic [ 7:0] arlen,
    output logic [ 2:0] arsize,
    output logic [ 1:0] arburst,
    output logic        arvalid,
    input  logic        arready,
    input  logic [ 3:0] rid,
    input  logic [63:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rlast,
    input  logic        rvalid,
    output logic        rready
);
  import gctp_tb_pkg::*;

  localparam int Timeout = 20000;
  localparam logic [24:0] Closed = 25'h000000;
  localparam logic [24:0] Open = 25'h010000;
  localparam logic [24:0] Records = 25'h020000;
  localparam logic [24:0] Hist = 25'h100000;
  localparam logic [24:0] Packed = 25'h200000;
  localparam logic [24:0] Tav = 25'h1000000;

  // SETTINGS
  bit enabled;  // background traffic
  bit background_records = 1;  // background bursts may remove block records
  int background_gap_min = 500;
  int background_gap_max = 3000;
  bit background_tav;  // background bursts also in the per-bunch TAV region
  int rready_percent = 75;
  int arvalid_delay_max = 3;

  // RESULTS OF THE LAST READ BURST
  logic [63:0] last_data[$];
  logic [1:0] last_resp[$];
  int last_wait;  // longest wait of a beat for RVALID, from the address or the previous beat
  longint last_accepted;  // address handshake
  longint last_done;  // handshake of the last beat

  int bursts_checked;
  int beats_read;
  bit read_locked;
  bit write_locked;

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
  end

  function automatic bit coin(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // READ BURSTS
  // Every beat goes to out.log as MRB <first RVALID> <handshake> <address> <RRESP> <RDATA>,
  // after a line MAR <cycle> <ARID> <ARADDR> <ARLEN> <ARSIZE> <ARBURST> for the address.
  task automatic read_burst(input logic [24:0] addr, input int len, input logic [3:0] id,
                            input logic [2:0] size = 3'd3, input logic [1:0] burst = 2'b01);
    int n, beat, waited;
    longint accepted, last, seen_at;
    bit seen;
    logic [63:0] held_data;
    logic [1:0] held_resp;
    while (read_locked) @(posedge clk);
    read_locked = 1;
    last_data.delete();
    last_resp.delete();
    last_wait = 0;
    repeat ($urandom_range(arvalid_delay_max, 0)) @(posedge clk);
    arid <= id;
    araddr <= addr;
    arlen <= len[7:0];
    arsize <= size;
    arburst <= burst;
    arvalid <= 1;
    n = 0;
    do begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        read_abort();
        return;
      end
      if (rvalid === 1'b1) tb_error("RVALID before the monitoring read address was taken");
      if (++n > Timeout) begin
        tb_error($sformatf("monitoring read of %07h not accepted", addr));
        read_abort();
        return;
      end
    end while (!(arvalid && arready === 1'b1));
    arvalid <= 0;
    accepted = cycle;
    last_accepted = cycle;
    $fdisplay(out_fd, "MAR %0d %h %07h %0d %0d %0d", cycle, id, addr, len, size, burst);
    last = accepted;
    beat = 0;
    seen = 0;
    n = 0;
    forever begin
      rready <= coin(rready_percent);
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        read_abort();
        return;
      end
      if (rvalid === 1'b1 && !seen) begin
        seen = 1;
        seen_at = cycle;
        held_data = rdata;
        held_resp = rresp;
        waited = int'(cycle - last);
        if (waited > last_wait) last_wait = waited;
      end else if (rvalid !== 1'b1 && seen) begin
        tb_error($sformatf("RVALID dropped before RREADY on beat %0d of %07h", beat, addr));
        seen = 0;
      end else if (seen && (rdata !== held_data || rresp !== held_resp)) begin
        tb_error($sformatf("RDATA or RRESP changed while RVALID held, beat %0d of %07h", beat, addr
                 ));
      end
      if (rvalid === 1'b1 && rready) begin
        if (rid !== id) tb_error($sformatf("RID %0h, expected %0h", rid, id));
        if (rlast !== (beat == len))
          tb_error($sformatf("RLAST %b on beat %0d of %0d", rlast, beat, len + 1));
        if ($isunknown(rdata))
          $fdisplay(out_fd, "MRB %0d %0d %07h %0d x", seen_at, cycle, 25'(addr + 8 * beat), rresp);
        else
          $fdisplay(
              out_fd,
              "MRB %0d %0d %07h %0d %016h",
              seen_at,
              cycle,
              25'(addr + 8 * beat),
              rresp,
              rdata
          );
        last_data.push_back(rdata);
        last_resp.push_back(rresp);
        beats_read++;
        last = cycle;
        last_done = cycle;
        seen = 0;
        n = 0;
        if (beat++ == len) break;
      end
      if (++n > Timeout) begin
        tb_error($sformatf("monitoring read data of %07h missing after beat %0d", addr, beat));
        read_abort();
        return;
      end
    end
    rready <= 0;
    @(posedge clk);
    if (rvalid === 1'b1) tb_error($sformatf("RVALID after the last beat of %07h", addr));
    bursts_checked++;
    read_locked = 0;
  endtask

  task automatic read_abort();
    arvalid <= 0;
    rready  <= 0;
    $fdisplay(out_fd, "MRX %0d", cycle);
    read_locked = 0;
  endtask

  // Reads `beats` beats from `addr` in bursts of random length and returns the data.
  task automatic read_range(input logic [24:0] addr, input int beats, ref logic [63:0] data[$],
                            input int longest = 256);
    data.delete();
    while (beats > 0) begin
      int len;
      len = (beats < longest) ? beats : longest;
      if (coin(30)) len = $urandom_range(len, 1);
      read_burst(addr, len - 1, 4'($urandom()));
      foreach (last_data[n]) data.push_back(last_data[n]);
      addr += 25'(8 * len);
      beats -= len;
    end
  endtask

  // WRITE BURSTS
  // Every write is refused; the answer goes to out.log as MW <cycle> <BVALID> <AWID> <AWADDR>
  // <AWLEN> <BRESP>.
  task automatic write_burst(logic [24:0] addr, int len, logic [3:0] id);
    int n, beat;
    bit aw_done;
    longint accepted, answered;
    while (write_locked) @(posedge clk);
    write_locked = 1;
    repeat ($urandom_range(arvalid_delay_max, 0)) @(posedge clk);
    awid <= id;
    awaddr <= addr;
    awlen <= len[7:0];
    awvalid <= 1;
    beat = 0;
    aw_done = 0;
    n = 0;
    wvalid <= 1;
    wdata  <= {$urandom(), $urandom()};
    wstrb  <= 8'($urandom());
    wlast  <= (len == 0);
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        write_abort();
        return;
      end
      if (bvalid === 1'b1) tb_error("BVALID before the last monitoring write beat");
      if (awvalid && awready === 1'b1) begin
        aw_done  = 1;
        accepted = cycle;
        awvalid <= 0;
      end
      if (wvalid && wready === 1'b1) begin
        beat++;
        if (beat > len) wvalid <= 0;
        else begin
          wvalid <= coin(80);
          wdata  <= {$urandom(), $urandom()};
          wlast  <= (beat == len);
        end
      end else if (!wvalid && beat <= len) begin
        wvalid <= 1;
      end
      if (aw_done && beat > len) break;
      if (++n > Timeout) begin
        tb_error($sformatf("monitoring write to %07h not accepted", addr));
        write_abort();
        return;
      end
    end
    n = 0;
    do begin
      bready <= coin(rready_percent);
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        write_abort();
        return;
      end
      if (++n > Timeout) begin
        tb_error($sformatf("no monitoring write response for %07h", addr));
        write_abort();
        return;
      end
    end while (!(bvalid === 1'b1 && bready));
    answered = cycle;
    if (bid !== id) tb_error($sformatf("BID %0h, expected %0h", bid, id));
    $fdisplay(out_fd, "MW %0d %0d %h %07h %0d %0d", accepted, answered, id, addr, len, bresp);
    bready <= 0;
    bursts_checked++;
    write_locked = 0;
  endtask

  task automatic write_abort();
    awvalid <= 0;
    wvalid  <= 0;
    bready  <= 0;
    $fdisplay(out_fd, "MWX %0d", cycle);
    write_locked = 0;
  endtask

  // QUIET IN RESET
  always @(posedge clk) begin
    if (rst_n === 1'b0 && cycle > 0 && (arready === 1'b1 || rvalid === 1'b1 ||
                                        awready === 1'b1 || wready === 1'b1 || bvalid === 1'b1))
      tb_error("monitoring port ready or valid high while the core is in reset");
  end

  // BACKGROUND TRAFFIC
  // Item pairs and crossings run past the mapped ones, and some bursts start just below the region.
  function automatic logic [24:0] random_tav_address();
    int pair, bin;
    pair = $urandom_range((ITEMS / 2 + 1 < 511) ? ITEMS / 2 + 1 : 511, 0);
    bin  = coin(80) ? $urandom_range(ORBIT - 1, 0) : $urandom_range(4095, ORBIT - 40);
    if (coin(5)) return Tav - 25'(8 * $urandom_range(40, 1));
    return Tav + 25'(8 * (4096 * pair + bin));
  endfunction

  function automatic logic [24:0] random_address();
    if (background_tav && coin(25)) return random_tav_address();
    case ($urandom_range(
        11, 0
    ))
      0, 1: return Closed + 25'(8 * $urandom_range(3599, 0));
      2, 3: return Open + 25'(8 * $urandom_range(3599, 0));
      4: return background_records ? Records + 25'(8 * $urandom_range(1, 0)) : Open;
      5: return Hist + 25'(8 * $urandom_range(24 * ORBIT + 40, 0));
      6, 7: return Packed + 25'(8 * $urandom_range(12 * ORBIT + 40, 0));
      8: return Records + 25'(8 * $urandom_range(300, 2));  // unmapped above the records
      9: return Packed - 25'(8 * $urandom_range(200, 1));
      10: return 25'h300000 + 25'(8 * $urandom_range(1000, 0));
      default: return Closed + 25'(8 * $urandom_range(3568 + 200, 3400));
    endcase
  endfunction

  task automatic background_read();
    logic [24:0] addr;
    logic [2:0] size;
    logic [1:0] burst;
    int len;
    addr = random_address();
    len  = coin(20) ? 255 : $urandom_range(40, 0);
    // keep the beats at 0x020008 out unless records may be removed
    if (!background_records && addr < Records + 8 * 258 && addr + 8 * len >= Records) addr = Closed;
    size  = 3'd3;
    burst = 2'b01;
    if (coin(8)) size = 3'($urandom_range(2, 0));
    if (coin(8)) burst = coin(50) ? 2'b00 : 2'b10;
    read_burst(addr, len, 4'($urandom()), size, burst);
  endtask

  initial begin
    forever begin
      repeat ($urandom_range(background_gap_max, background_gap_min)) @(posedge clk);
      if (enabled && rst_n === 1'b1) begin
        if (coin(15)) begin
          fork
            write_burst(random_address(), $urandom_range(7, 0), 4'($urandom()));
            background_read();
          join
        end else if (coin(10)) begin
          write_burst(random_address(), $urandom_range(3, 0), 4'($urandom()));
        end else begin
          background_read();
        end
      end
    end
  end
endmodule
