// Count rules of the event counter.
module gctp_event_count_chk #(
    parameter integer WIDTH    = 32,
    parameter integer SATURATE = 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             count_en,
    input wire [WIDTH-1:0] count
);

  localparam [WIDTH-1:0] COUNT_MAX = {WIDTH{1'b1}};

  wire full = (SATURATE != 0) && (count == COUNT_MAX);

  // PARAMETERS
  initial begin
    if (WIDTH < 2) begin
      $error("WIDTH %0d leaves no upper bits", WIDTH);
    end
  end

  // COUNT
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) count_en && !full |=> count == $past(
      count
  ) + 1'b1);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(count_en && !full) |=> count == $past(
      count
  ));

  a_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0);

  // The upper bits stepping twice in three cycles
  c_upper_steps_in_a_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_en && !full && count[0] ##1 count_en && !full ##1 count_en && !full);

endmodule

bind gctp_event_count gctp_event_count_chk #(
    .WIDTH   (WIDTH),
    .SATURATE(SATURATE)
) u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .count_en(count_en),
    .count   (count)
);
