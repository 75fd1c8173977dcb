// One item lane, the AND of its enabled terms.
module gctp_matrix_item_lane (
    input wire clk,
    input wire form,
    input wire [255:0] terms,
    input wire [31:0] refs,
    input wire [3:0] enables,
    output wire item
);

  `include "gctp_defs.vh"

  reg item_reg;
  wire [GCTP_ITEM_TERMS-1:0] picked;

  genvar index;
  generate
    for (index = 0; index < GCTP_ITEM_TERMS; index = index + 1) begin : g_pick
      assign picked[index] = terms[refs[index*GCTP_TERM_IDX_W+:GCTP_TERM_IDX_W]];
    end
  endgenerate

  // An item with no enabled term stays 0.
  wire formed = (|enables) && (&(picked | ~enables));

  always @(posedge clk) begin
    if (form) begin
      item_reg <= formed;
    end
  end

  assign item = item_reg;

endmodule
