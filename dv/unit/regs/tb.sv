// Register block unit test in the central, stand-alone and formal builds.
module tb;

  reg clk;
  wire [2:0] done;
  integer errors[3];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  regs_bench #(
      .ITEMS(1024),
      .TERMS(256),
      .PARTS(4),
      .IN_PORTS(12),
      .TW_PORTS(32),
      .STANDALONE(0),
      .ORBIT(3564)
  ) central (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  regs_bench #(
      .ITEMS(256),
      .TERMS(256),
      .PARTS(1),
      .IN_PORTS(8),
      .TW_PORTS(8),
      .STANDALONE(1),
      .ORBIT(3564)
  ) standalone (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  regs_bench #(
      .ITEMS(16),
      .TERMS(8),
      .PARTS(2),
      .IN_PORTS(1),
      .TW_PORTS(2),
      .STANDALONE(0),
      .ORBIT(12)
  ) formal (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  initial begin
    wait (&done);
    if (errors[0] + errors[1] + errors[2] == 0) $display("TEST PASSED");
    else $error("%0d mismatches", errors[0] + errors[1] + errors[2]);
    $finish;
  end

endmodule
