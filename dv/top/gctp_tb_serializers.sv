module gctp_tb_serializers
  import gctp_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_tw_valid,
    input logic [16*TW_PORTS-1:0] m_tw_data
);
  logic   [16*TW_PORTS-1:0] held;
  bit                       have_word;
  longint                   words;

  always @(posedge clk) begin
    if (m_tw_valid === 1'b1) begin
      $fdisplay(out_fd, "TW %0d %h", cycle, m_tw_data);
      held <= m_tw_data;
      have_word <= 1;
      words++;
    end else if (m_tw_valid !== 1'b0 && rst_n === 1'b1) begin
      tb_error("m_tw_valid is unknown");
    end else if (have_word && rst_n === 1'b1 && m_tw_data !== held) begin
      $fdisplay(out_fd, "TWX %0d", cycle);
      held <= m_tw_data;
    end
    if (rst_n !== 1'b1) have_word <= 0;
  end
endmodule
