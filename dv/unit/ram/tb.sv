// RAM wrapper test over flop and macro shapes.
module tb;

  localparam integer SHAPES = 11;

  logic clk = 1'b0;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];
  int total;

  always #1 clk = ~clk;

  // SHAPES
  // Delay buffer
  ram_harness #(
      .DEPTH (64),
      .WIDTH (46),
      .ADDR_W(6),
      .MACROS(1'b0)
  ) u_flops_64x46 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Odd depth
  ram_harness #(
      .DEPTH (100),
      .WIDTH (13),
      .ADDR_W(7),
      .MACROS(1'b0)
  ) u_flops_100x13 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // One bit below the macro limit
  ram_harness #(
      .DEPTH (63),
      .WIDTH (65),
      .ADDR_W(6),
      .MACROS(1'b0)
  ) u_flops_63x65 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Term table
  ram_harness #(
      .DEPTH (512),
      .WIDTH (8),
      .ADDR_W(9),
      .MACROS(1'b1)
  ) u_macro_512x8 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Bunch groups
  ram_harness #(
      .DEPTH (7128),
      .WIDTH (16),
      .ADDR_W(13),
      .MACROS(1'b1)
  ) u_macro_7128x16 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Counter bank
  ram_harness #(
      .DEPTH (1024),
      .WIDTH (48),
      .ADDR_W(10),
      .MACROS(1'b1)
  ) u_macro_1024x48 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Padded columns and a short last row
  ram_harness #(
      .DEPTH (300),
      .WIDTH (70),
      .ADDR_W(9),
      .MACROS(1'b1)
  ) u_macro_300x70 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // At the macro limit
  ram_harness #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6),
      .MACROS(1'b1)
  ) u_macro_64x64 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  // Half-used macro width
  ram_harness #(
      .DEPTH (128),
      .WIDTH (32),
      .ADDR_W(7),
      .MACROS(1'b1)
  ) u_macro_128x32 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // Four rows of one column
  ram_harness #(
      .DEPTH (256),
      .WIDTH (16),
      .ADDR_W(8),
      .MACROS(1'b1)
  ) u_macro_256x16 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  // Address narrower than the macro's
  ram_harness #(
      .DEPTH (16),
      .WIDTH (256),
      .ADDR_W(4),
      .MACROS(1'b1)
  ) u_macro_16x256 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  // RESULT
  initial begin
    wait (&done);
    total = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      total += errors[shape];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", total);
    end
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "time-out");
  end

endmodule
