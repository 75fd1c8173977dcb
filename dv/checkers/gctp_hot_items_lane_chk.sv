// Count rules of one hot-item lane.
module gctp_hot_items_lane_chk (
    input wire clk,
    input wire rst_n,
    input wire update_valid,
    input wire [2:0] update_slot,
    input wire update_source,
    input wire update_start,
    input wire [127:0] count_flat
);

  localparam integer COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = 16'hFFFF;

  // The rules hold from the cycle after the first reset, which the initial value waits for.
  reg reset_seen_reg = 1'b0;
  reg settled_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
    settled_reg <= rst_n && reset_seen_reg;
  end

  genvar slot;
  generate
    for (slot = 0; slot < 8; slot = slot + 1) begin : g_slot
      wire [COUNT_W-1:0] count = count_flat[COUNT_W*slot+:COUNT_W];
      wire hit = update_valid && update_slot == slot;
      reg hit_reg;
      reg start_reg;
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] expected_reg;

      always @(posedge clk) begin
        hit_reg   <= hit;
        start_reg <= update_start;
        count_reg <= count;
        if (update_start) begin
          expected_reg <= {{(COUNT_W - 1) {1'b0}}, update_source};
        end else if (count == COUNT_MAX) begin
          expected_reg <= COUNT_MAX;
        end else begin
          expected_reg <= count + {{(COUNT_W - 1) {1'b0}}, update_source};
        end
      end

      // A count moves only on its own beat, by its source, and stops at the largest value.
      a_count_held :
      assert property (@(posedge clk) disable iff (!rst_n || !settled_reg)
                       !hit_reg |-> count == count_reg);

      a_count_update :
      assert property (@(posedge clk) disable iff (!rst_n || !settled_reg)
                       hit_reg |-> count == expected_reg);

      a_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n || !settled_reg)
                       count_reg == COUNT_MAX && !(hit_reg && start_reg) |-> count == COUNT_MAX);

      c_saturated :
      cover property (@(posedge clk) disable iff (!rst_n)
                      hit && !update_start && update_source && count == COUNT_MAX);
    end
  endgenerate

endmodule

bind gctp_hot_items_lane gctp_hot_items_lane_chk u_gctp_hot_items_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .update_valid(update_valid),
    .update_slot(update_slot),
    .update_source(update_source),
    .update_start(update_start),
    .count_flat(count_flat)
);
