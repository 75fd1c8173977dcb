// One hot-item lane with the counts, thresholds and candidates of its eight items.
module gctp_hot_items_lane (
    input wire clk,
    input wire rst_n,

    // UPDATE STAGE
    input wire update_valid,
    input wire [2:0] update_slot,
    input wire update_source,
    input wire update_start,
    input wire update_judge,

    // CANDIDATES
    input wire transfer,
    output wire [7:0] candidates,

    // THRESHOLD TABLE
    input wire [2:0] read_slot,  // the update slot while an update runs
    output wire [15:0] read_threshold,
    input wire write_threshold,
    input wire [2:0] write_slot,
    input wire [15:0] write_data
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = GCTP_HOT_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // TABLES, INDEXED BY SLOT
  wire [GCTP_SLOTS*COUNT_W-1:0] count_flat;
  wire [GCTP_SLOTS*COUNT_W-1:0] threshold_flat;
  wire [GCTP_SLOTS-1:0] judged_flat;
  wire [GCTP_SLOTS-1:0] pending_flat;

  // COUNT AND JUDGMENT
  wire [COUNT_W-1:0] count_old;
  wire [COUNT_W-1:0] threshold_old;
  wire [COUNT_W-1:0] count_sum;
  wire [COUNT_W-1:0] count_new;
  wire candidate_new;

  assign count_old = count_flat[COUNT_W*update_slot+:COUNT_W];
  assign threshold_old = threshold_flat[COUNT_W*read_slot+:COUNT_W];
  assign count_sum = (count_old == COUNT_MAX) ? COUNT_MAX :
      count_old + {{(COUNT_W - 1) {1'b0}}, update_source};
  assign count_new = update_start ? {{(COUNT_W - 1) {1'b0}}, update_source} : count_sum;
  assign candidate_new = (threshold_old != {COUNT_W{1'b0}}) && (count_old >= threshold_old);

  genvar slot;
  generate
    for (slot = 0; slot < GCTP_SLOTS; slot = slot + 1) begin : g_slot
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] threshold_reg;
      reg judged_reg;
      reg pending_reg;
      wire hit;

      assign hit = update_valid && update_slot == slot;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
          threshold_reg <= {COUNT_W{1'b0}};
          judged_reg <= 1'b0;
          pending_reg <= 1'b0;
        end else begin
          if (hit) begin
            count_reg <= count_new;
          end
          if (hit && update_judge) begin
            judged_reg <= candidate_new;
          end
          if (transfer) begin
            pending_reg <= judged_reg;
          end
          if (write_threshold && write_slot == slot) begin
            threshold_reg <= write_data;
          end
        end
      end

      assign count_flat[COUNT_W*slot+:COUNT_W] = count_reg;
      assign threshold_flat[COUNT_W*slot+:COUNT_W] = threshold_reg;
      assign judged_flat[slot] = judged_reg;
      assign pending_flat[slot] = pending_reg;
    end
  endgenerate

  // A window whose following orbit is a single event commits in the cycle of its transfer.
  assign candidates = transfer ? judged_flat : pending_flat;
  assign read_threshold = threshold_old;

endmodule
