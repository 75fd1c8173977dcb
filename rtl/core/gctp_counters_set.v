// One counter set: front counters, flush snapshot and four RAM banks with their add pipeline.
module gctp_counters_set #(
    parameter integer WINDOWS = 223,
    parameter integer ADDR_W  = 10
) (
    input wire clk,
    input wire rst_n,

    // INCREMENTS, ONE PER PHYSICAL COUNTER
    input wire [16*WINDOWS-1:0] inc,

    // FLUSH OF ONE WINDOW OF 16 COUNTERS
    input wire flush,
    input wire [WINDOWS-1:0] window_hot,

    // BANK PORT, SHARED BY THE FOUR BANKS
    input wire ram_en,
    input wire ram_we,
    input wire [ADDR_W-1:0] ram_addr,

    // ADD PIPELINE
    input wire rmw_capture,
    input wire rmw_add,
    input wire [1:0] rmw_row,
    input wire rmw_first,

    // BANK DATA, BANK b IN BITS 48b+47:48b
    output wire [4*48-1:0] rdata,
    output wire [4*48-1:0] wdata,

    // FRONT COUNTERS, COUNTER p IN BITS 8p+7:8p
    output wire [128*WINDOWS-1:0] front
);

  localparam integer BANKS = 4;
  localparam integer WORD_W = 48;
  localparam integer FRONT_W = 8;
  localparam integer WINDOW_W = 16 * FRONT_W;
  localparam integer DEPTH = 4 * WINDOWS;

  // FRONT COUNTERS
  // A flush keeps an increment of its own cycle, so no count is lost between snapshot and clear.
  genvar window;
  genvar counter;
  generate
    for (window = 0; window < WINDOWS; window = window + 1) begin : g_window
      wire clear = flush & window_hot[window];

      for (counter = 0; counter < 16; counter = counter + 1) begin : g_counter
        localparam integer INDEX = 16 * window + counter;
        reg [FRONT_W-1:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {FRONT_W{1'b0}};
          end else if (clear) begin
            count_reg <= {{(FRONT_W - 1) {1'b0}}, inc[INDEX]};
          end else begin
            count_reg <= count_reg + {{(FRONT_W - 1) {1'b0}}, inc[INDEX]};
          end
        end

        assign front[FRONT_W*INDEX+:FRONT_W] = count_reg;
      end
    end
  endgenerate

  // SNAPSHOT
  // The window select is one-hot and registered, so the selection is a single AND-OR level.
  reg [WINDOW_W-1:0] snap_next;
  reg [WINDOW_W-1:0] snap_reg;
  integer w;

  always @(*) begin
    snap_next = {WINDOW_W{1'b0}};
    for (w = 0; w < WINDOWS; w = w + 1) begin
      snap_next = snap_next | (front[WINDOW_W*w+:WINDOW_W] & {WINDOW_W{window_hot[w]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_reg <= {WINDOW_W{1'b0}};
    end else if (flush) begin
      snap_reg <= snap_next;
    end
  end

  // BANKS
  // The sum is the front byte added to the low byte, with the carry choosing between the upper
  // bits and their increment. The increment is formed when the word is captured, because a full
  // 48-bit add after the first-pass select missed the clock in the stand-alone build.
  localparam integer HIGH_W = WORD_W - FRONT_W;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [ WORD_W-1:0] ram_rdata;
      reg  [ WORD_W-1:0] read_reg;
      reg  [ HIGH_W-1:0] read_high_inc_reg;
      reg  [ WORD_W-1:0] sum_reg;
      wire [FRONT_W-1:0] snap_byte = snap_reg[FRONT_W*(4*rmw_row+bank)+:FRONT_W];
      wire [FRONT_W-1:0] base_low = rmw_first ? {FRONT_W{1'b0}} : read_reg[FRONT_W-1:0];
      wire [  FRONT_W:0] sum_low = {1'b0, base_low} + {1'b0, snap_byte};
      wire [ HIGH_W-1:0] sum_high;

      assign sum_high = rmw_first ? {HIGH_W{1'b0}} :
          sum_low[FRONT_W] ? read_high_inc_reg : read_reg[WORD_W-1:FRONT_W];

      gctp_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(sum_reg),
          .rdata(ram_rdata)
      );

      // read, add and write back in separate cycles
      always @(posedge clk) begin
        if (!rst_n) begin
          read_reg <= {WORD_W{1'b0}};
          read_high_inc_reg <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
          sum_reg <= {WORD_W{1'b0}};
        end else begin
          if (rmw_capture) begin
            read_reg <= ram_rdata;
            read_high_inc_reg <= ram_rdata[WORD_W-1:FRONT_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
          end
          if (rmw_add) begin
            sum_reg <= {sum_high, sum_low[FRONT_W-1:0]};
          end
        end
      end

      assign rdata[WORD_W*bank+:WORD_W] = ram_rdata;
      assign wdata[WORD_W*bank+:WORD_W] = sum_reg;
    end
  endgenerate

endmodule
