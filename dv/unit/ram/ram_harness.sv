// Random traffic on one RAM shape, checked against a behavioural array.
module ram_harness #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 6,
    parameter integer CYCLES = 20000,
    parameter bit     MACROS = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int reads;
  int checks;

  gctp_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // IMPLEMENTATION
  // Each shape names the path it must take, so a wrong selection fails to elaborate.
  if (MACROS) begin : g_expect_macros
    initial begin
      $display("%m: %0d x %0d in %0d x %0d macros of kind %0d", DEPTH, WIDTH, dut.g_macros.ROWS,
               dut.g_macros.COLS, dut.g_macros.KIND);
    end
  end else begin : g_expect_flops
    initial begin
      $display("%m: %0d x %0d in %0d flop words", DEPTH, WIDTH, $size(dut.g_flops.mem));
    end
  end

  // STIMULUS
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] wide;
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return '1;
      default: begin
        for (int i = 0; i < WIDTH; i += 32) begin
          wide[i+:32] = $urandom;
        end
        return wide[WIDTH-1:0];
      end
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] random_address(logic [ADDR_W-1:0] last);
    int unsigned word;
    case ($urandom_range(
        0, 7
    ))
      0: word = last;
      1: word = $urandom_range(0, 1) ? DEPTH - 1 : 0;
      2: begin
        word = ($urandom_range(0, DEPTH - 1) & ~31) | ($urandom_range(0, 1) ? 31 : 0);
        if (word >= DEPTH) word = DEPTH - 1;
      end
      default: word = $urandom_range(0, DEPTH - 1);
    endcase
    return word[ADDR_W-1:0];
  endfunction

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    done = 1'b0;

    // Shapes of one depth would otherwise draw the same sequence.
    void'($urandom($urandom ^ (DEPTH * 7919 + WIDTH)));

    // Fill every word, then mix reads, writes and idle cycles.
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = word[ADDR_W-1:0];
      wdata = random_word();
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1) != 0;
      addr = random_address(addr);
      wdata = random_word();
      if ($urandom_range(0, 63) == 0) begin
        en = 1'b0;
        repeat ($urandom_range(1, 8)) @(negedge clk);
      end
    end
    @(negedge clk);
    en = 1'b0;
    repeat (2) @(negedge clk);
    if (reads == 0 || checks == 0) begin
      errors++;
      $error("%m: nothing was checked");
    end
    $display("%m: %0d reads, %0d cycles checked, %0d mismatches", reads, checks, errors);
    done = 1'b1;
  end

  // MODEL
  initial begin
    errors = 0;
    reads = 0;
    checks = 0;
    expected_known = 1'b0;
  end

  always @(posedge clk) begin
    if (en && !we) begin
      expected = model[addr];
      expected_known = written[addr];
      reads++;
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
  end

  // CHECK
  // rdata is checked in every cycle, so writes and idle cycles must leave it alone.
  always @(negedge clk) begin
    if (expected_known) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 10) begin
          $error("%m: rdata %h, expected %h", rdata, expected);
        end
      end
    end
  end

endmodule
