module gctp_tb_axil (
    input  logic        clk,
    input  logic        rst_n,
    output logic [19:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [19:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);
  import gctp_tb_pkg::*;

  localparam int Timeout = 20000;  // cycles for one access, hold window included

  bit locked;
  bit reserved;  // a reset task owns the next access
  bit random_delays = 1;
  int max_delay = 3;
  int writes;
  int reads;
  int aborts;
  int longest;

  initial begin
    awaddr  = '0;
    awvalid = 0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 0;
    bready  = 0;
    araddr  = '0;
    arvalid = 0;
    rready  = 0;
  end

  // QUIET IN RESET
  // The first edge of the run is left out, because the start state is random until then.
  always @(posedge clk) begin
    if (rst_n === 1'b0 && cycle > 0 && (awready === 1'b1 || wready === 1'b1 ||
                                        arready === 1'b1 || bvalid === 1'b1 || rvalid === 1'b1))
      tb_error("control port ready or valid high while the core is in reset");
  end

  // One access at a time, as software on one thread would issue them.
  task automatic acquire();
    while (locked || reserved) @(posedge clk);
    locked = 1;
  endtask

  task automatic acquire_reserved();
    while (locked) @(posedge clk);
    locked = 1;
  endtask

  // Takes the bus for the next access, waiting out a core reset without holding the bus.
  task automatic acquire_running();
    forever begin
      acquire();
      @(posedge clk);
      if (rst_n === 1'b1) break;
      release_bus();
      while (rst_n !== 1'b1 || reserved) @(posedge clk);
    end
  endtask

  task automatic release_bus();
    locked = 0;
  endtask

  function automatic int pick_delay();
    return random_delays ? $urandom_range(max_delay, 0) : 0;
  endfunction

  task automatic drop_all();
    awvalid <= 0;
    wvalid  <= 0;
    bready  <= 0;
    arvalid <= 0;
    rready  <= 0;
  endtask

  // Drives from the current edge; the caller holds the bus and sits just after a clock edge.
  task automatic write_held(input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, output bit ok);
    int aw_delay, w_delay, b_delay, n;
    bit aw_done, w_done, seen;
    longint accepted, answered;
    aw_delay = pick_delay();
    w_delay = pick_delay();
    b_delay = pick_delay();
    aw_done = 0;
    w_done = 0;
    seen = 0;
    ok = 0;
    resp = 2'b11;
    n = 0;
    forever begin
      if (!aw_done && n >= aw_delay) begin
        awvalid <= 1;
        awaddr  <= addr;
      end
      if (!w_done && n >= w_delay) begin
        wvalid <= 1;
        wdata  <= data;
        wstrb  <= strb;
      end
      if (random_delays && $urandom_range(3, 0) == 0) bready <= 1;
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        abort("W", addr);
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 0;
      end
      if (bvalid === 1'b1) begin
        tb_error($sformatf("BVALID before the write to %05h was accepted", addr));
      end
      if (aw_done && w_done) break;
      if (++n > Timeout) begin
        tb_error($sformatf("write to %05h not accepted", addr));
        drop_all();
        return;
      end
    end
    accepted = cycle;
    n = 0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        abort("W", addr);
        return;
      end
      if (bvalid === 1'b1 && !seen) begin
        seen = 1;
        answered = cycle;
        n = 0;
      end
      if (bvalid === 1'b1 && bready) begin
        resp = bresp;
        bready <= 0;
        break;
      end
      if (seen && n >= b_delay) bready <= 1;
      n++;
      if (!seen && n > Timeout) begin
        tb_error($sformatf("no write response for %05h", addr));
        drop_all();
        return;
      end
    end
    if (answered - accepted > longest) longest = answered - accepted;
    writes++;
    ok = 1;
    $fdisplay(stim_fd, "WR %0d %0d %05h %08h %h %0d", accepted, answered, addr, data, strb, resp);
  endtask

  task automatic read_held(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, output bit ok);
    int ar_delay, r_delay, n;
    bit seen;
    longint accepted, answered;
    ar_delay = pick_delay();
    r_delay = pick_delay();
    seen = 0;
    ok = 0;
    resp = 2'b11;
    data = '0;
    n = 0;
    forever begin
      if (n >= ar_delay) begin
        arvalid <= 1;
        araddr  <= addr;
      end
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        abort("R", addr);
        return;
      end
      if (arvalid && arready) begin
        arvalid <= 0;
        break;
      end
      if (++n > Timeout) begin
        tb_error($sformatf("read of %05h not accepted", addr));
        drop_all();
        return;
      end
    end
    accepted = cycle;
    n = 0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        abort("R", addr);
        return;
      end
      if (rvalid === 1'b1 && !seen) begin
        seen = 1;
        answered = cycle;
        data = rdata;
        n = 0;
      end
      if (rvalid === 1'b1 && rready) begin
        if (rdata !== data) tb_error($sformatf("RDATA of %05h changed while RVALID held", addr));
        resp = rresp;
        rready <= 0;
        break;
      end
      if (seen && n >= r_delay) rready <= 1;
      n++;
      if (!seen && n > Timeout) begin
        tb_error($sformatf("no read response for %05h", addr));
        drop_all();
        return;
      end
    end
    reads++;
    ok = 1;
    if ($isunknown(data))
      $fdisplay(stim_fd, "RD %0d %0d %05h x %0d", accepted, answered, addr, resp);
    else $fdisplay(stim_fd, "RD %0d %0d %05h %08h %0d", accepted, answered, addr, data, resp);
  endtask

  task automatic abort(string kind, logic [19:0] addr);
    drop_all();
    aborts++;
    $fdisplay(stim_fd, "ABORT %0d %s %05h", cycle, kind, addr);
  endtask

  task automatic write(input logic [19:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    bit ok;
    acquire_running();
    write_held(addr, data, strb, resp, ok);
    release_bus();
  endtask

  task automatic read(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bit ok;
    acquire_running();
    read_held(addr, data, resp, ok);
    release_bus();
  endtask

  // A read and a write presented in the same cycle: the write must be served first.
  task automatic write_and_read(input logic [19:0] addr, input logic [31:0] data,
                                output logic [31:0] seen);
    bit keep;
    logic [1:0] wresp, rresp_seen;
    bit wok, rok;
    acquire_running();
    keep = random_delays;
    random_delays = 0;
    fork
      write_held(addr, data, 4'hF, wresp, wok);
      read_held(addr, seen, rresp_seen, rok);
    join
    random_delays = keep;
    release_bus();
  endtask

  // A read, and a write whose address and data handshakes both fall `lag` cycles after the read's
  // address handshake. The write waits for that handshake and is then driven without delays. The
  // other outputs give the cycles of the write's handshakes and of the first RVALID and BVALID,
  // counted from the read's address handshake, or -1 for one that was not seen.
  task automatic read_under_write(input logic [19:0] read_addr, output logic [31:0] value,
                                  input logic [19:0] write_addr, input logic [31:0] data,
                                  input int lag, output int aw_at, output int w_at,
                                  output int r_at, output int b_at);
    bit keep, rok, wok;
    logic [1:0] rresp_seen, wresp;
    longint ar_cycle, aw_cycle, w_cycle, r_cycle, b_cycle;
    acquire_running();
    keep = random_delays;
    random_delays = 0;
    ar_cycle = -1;
    aw_cycle = -1;
    w_cycle = -1;
    r_cycle = -1;
    b_cycle = -1;
    fork
      read_held(read_addr, value, rresp_seen, rok);

      begin
        do @(posedge clk); while (!(arvalid && arready === 1'b1) && rst_n === 1'b1);
        if (rst_n === 1'b1) begin
          repeat (lag - 1) @(posedge clk);
          write_held(write_addr, data, 4'hF, wresp, wok);
        end
      end

      // Handshake cycles, sampled at each edge with the values the DUT sees there
      begin
        int n;
        n = 0;
        forever begin
          @(posedge clk);
          if (rst_n !== 1'b1) break;
          if (arvalid && arready === 1'b1 && ar_cycle < 0) ar_cycle = cycle;
          if (awvalid && awready === 1'b1 && aw_cycle < 0) aw_cycle = cycle;
          if (wvalid && wready === 1'b1 && w_cycle < 0) w_cycle = cycle;
          if (rvalid === 1'b1 && r_cycle < 0) r_cycle = cycle;
          if (bvalid === 1'b1 && b_cycle < 0) b_cycle = cycle;
          if (r_cycle >= 0 && b_cycle >= 0) break;
          if (++n > 2 * Timeout) break;
        end
      end
    join
    random_delays = keep;
    release_bus();
    aw_at = (ar_cycle < 0 || aw_cycle < 0) ? -1 : int'(aw_cycle - ar_cycle);
    w_at  = (ar_cycle < 0 || w_cycle < 0) ? -1 : int'(w_cycle - ar_cycle);
    r_at  = (ar_cycle < 0 || r_cycle < 0) ? -1 : int'(r_cycle - ar_cycle);
    b_at  = (ar_cycle < 0 || b_cycle < 0) ? -1 : int'(b_cycle - ar_cycle);
  endtask
endmodule
