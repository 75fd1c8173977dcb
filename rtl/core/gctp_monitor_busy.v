// Busy monitor: busy crossings per input over intervals of 2^k crossings.
module gctp_monitor_busy #(
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,

    // BUSY SAMPLE OF LOCAL CROSSING c, FROM PHASE 1
    input wire [TW_PORTS-1:0] busy_sample,

    // CONFIGURATION AND STATUS
    input wire [4:0] cfg_busy_mon_k,
    output wire [32*TW_PORTS-1:0] st_busy_fraction
);

  localparam integer COUNT_W = 32;
  localparam [3:0] PHASE_COUNT = 4'd1;
  localparam [3:0] PHASE_COPY = 4'd2;

  wire step_count = phase_locked && (phase == PHASE_COUNT) && xing_valid;
  wire step_copy = phase_locked && (phase == PHASE_COPY);

  // INTERVAL
  // k is read in the first crossing of each interval.
  reg [COUNT_W-1:0] position_reg;
  reg [COUNT_W-1:0] position_plus_reg;  // position_reg + 1 from the cycle after each change
  reg [COUNT_W-1:0] limit_reg;  // last position of the interval, 2^k - 1
  reg end_reg;

  wire interval_first = (position_reg == {COUNT_W{1'b0}});
  wire interval_last = interval_first ? (cfg_busy_mon_k == 5'd0) : (position_reg == limit_reg);
  wire [COUNT_W-1:0] limit_next = ({{(COUNT_W - 1) {1'b0}}, 1'b1} << cfg_busy_mon_k) - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg      <= {COUNT_W{1'b0}};
      position_plus_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      limit_reg         <= {COUNT_W{1'b0}};
      end_reg           <= 1'b0;
    end else begin
      // The position changes only in phase 1, so its increment is registered a cycle ahead and
      // the phase decode only selects it.
      position_plus_reg <= position_reg + 1'b1;
      if (step_count) begin
        position_reg <= interval_last ? {COUNT_W{1'b0}} : position_plus_reg;
        if (interval_first) begin
          limit_reg <= limit_next;
        end
      end
      end_reg <= step_count && interval_last;
    end
  end

  // COUNTS AND RESULTS
  genvar r;
  generate
    for (r = 0; r < TW_PORTS; r = r + 1) begin : g_port
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] count_plus_reg;  // count_reg + 1 from the cycle after each change
      reg [COUNT_W-1:0] fraction_reg;

      // A count steps only in phase 1 and is cleared only in phase 2, and never changes in phase 0,
      // so its increment is registered a cycle ahead and the busy sample only selects it.
      always @(posedge clk) begin
        if (!rst_n) begin
          count_plus_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          count_plus_reg <= count_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg    <= {COUNT_W{1'b0}};
          fraction_reg <= {COUNT_W{1'b0}};
        end else if (step_count) begin
          if (busy_sample[r]) begin
            count_reg <= count_plus_reg;
          end
        end else if (step_copy && end_reg) begin
          count_reg    <= {COUNT_W{1'b0}};
          fraction_reg <= count_reg;
        end
      end

      assign st_busy_fraction[COUNT_W*r+:COUNT_W] = fraction_reg;
    end
  endgenerate

endmodule
