// Slot capture of one item stream, presented as rows of the readout store.
module gctp_readout_stage #(
    parameter integer ITEMS = 1024,
    parameter integer ROW_W = 512
) (
    input wire clk,
    input wire rst_n,

    // STREAM IN
    input wire stream_valid,
    input wire [2:0] stream_slot,
    input wire [ITEMS/8-1:0] stream_bits,

    // ROWS OF THE EVENT
    output wire [ROW_W-1:0] row_low,
    output wire [ROW_W-1:0] row_high
);

  localparam integer SLOTS = 8;
  localparam integer LANES = ITEMS / SLOTS;
  localparam [0:0] SPLIT = (ITEMS > ROW_W) ? 1'b1 : 1'b0;
  localparam [0:0] SLOT_ROWS = (ITEMS == 2 * ROW_W) ? 1'b1 : 1'b0;  // four whole slots a row
  localparam [2:0] SLOT_LAST = 3'd7;

  // SLOT REGISTERS
  // Slot s of an event is kept until slot s of the next event, ten cycles later.
  reg [LANES-1:0] slot_reg[0:SLOTS-1];
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_reg[s] <= {LANES{1'b0}};
      end
    end else if (stream_valid) begin
      slot_reg[stream_slot] <= stream_bits;
    end
  end

  generate
    if (SLOT_ROWS) begin : g_split

      // TWO ROWS, SLOTS 0 TO 3 AND 4 TO 7
      assign row_low  = {slot_reg[3], slot_reg[2], slot_reg[1], slot_reg[0]};
      assign row_high = {slot_reg[7], slot_reg[6], slot_reg[5], slot_reg[4]};

    end else begin : g_vector

      // WHOLE VECTOR, HELD FROM SLOT 7 TO SLOT 7 OF THE NEXT EVENT
      // Holding it a full crossing lets a vector of one row be written at the phase of the upper
      // row of a split build, and lets a build whose item 512 falls inside a slot cut both rows
      // from it, the lower one written a crossing later than with four slots a row.
      reg [ITEMS-1:0] vector_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          vector_reg <= {ITEMS{1'b0}};
        end else if (stream_valid && stream_slot == SLOT_LAST) begin
          vector_reg <= {
            stream_bits,
            slot_reg[6],
            slot_reg[5],
            slot_reg[4],
            slot_reg[3],
            slot_reg[2],
            slot_reg[1],
            slot_reg[0]
          };
        end
      end

      if (SPLIT) begin : g_cut
        assign row_low  = vector_reg[ROW_W-1:0];
        assign row_high = {{(2 * ROW_W - ITEMS) {1'b0}}, vector_reg[ITEMS-1:ROW_W]};
      end else begin : g_one_row
        assign row_low  = {{(ROW_W - ITEMS) {1'b0}}, vector_reg};
        assign row_high = {ROW_W{1'b0}};
      end

    end
  endgenerate

endmodule
