// Reader of the closed per-bunch TAV set for the monitoring port.
module gctp_mon_axi_tav #(
    parameter integer ITEMS  = 1024,
    parameter integer ORBIT  = 3564,
    parameter integer PAIR_W = $clog2(ITEMS / 2)
) (
    input wire clk,
    input wire rst_n,

    // READ BURST
    input wire start,  // address handshake
    input wire [21:0] start_word,
    input wire [7:0] start_left,
    input wire burst_bad,
    input wire closed_ready,

    // BEAT OF THE WALKER
    input wire [21:0] beat_word,
    output wire beat_tav,  // a mapped beat of the region
    output wire beat_ready,
    output wire beat_error,
    output wire [63:0] beat_data,
    input wire beat_take,

    // PER-BUNCH TAV UNIT
    output wire tav_rd_valid,
    output wire [PAIR_W-1:0] tav_rd_pair,
    output wire [11:0] tav_rd_bin,
    input wire tav_rd_ack,
    input wire [63:0] tav_rd_data
);

  `include "gctp_defs.vh"

  localparam integer WORD_W = 22;
  localparam integer PAIR_COUNT = ITEMS / 2;
  localparam [9:0] PAIRS = PAIR_COUNT[9:0];
  localparam [12:0] BINS = ORBIT[12:0];
  localparam integer LATENCY = GCTP_TAV_RD_LATENCY;

  // An entry is taken in the cycle after its answer is written, so one beat per cycle needs an
  // entry for the request stage, LATENCY answers in flight, the answer stage and the beat taken.
  localparam integer DEPTH = LATENCY + 3;
  localparam integer PTR_W = 3;
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_ENTRY[PTR_W-1:0];
  localparam [PTR_W:0] FULL = DEPTH[PTR_W:0];

  // BEAT DECODE
  wire beat_pair_mapped = {1'b0, beat_word[20:12]} < PAIRS;
  wire beat_bin_mapped = {1'b0, beat_word[11:0]} < BINS;

  assign beat_tav = !burst_bad && beat_word[21] && beat_pair_mapped && beat_bin_mapped;

  // READ-AHEAD
  // The read-ahead walks the burst's beats from the cycle after the address handshake, one per
  // cycle, and takes an entry for each mapped beat of the region. A beat whose entry is taken
  // while the closed set is not ready gets an error entry and no request.
  reg ahead_active_reg;
  reg [WORD_W-1:0] ahead_word_reg;
  reg [7:0] ahead_left_reg;
  reg [PTR_W:0] held_reg;  // entries taken by the read-ahead and not yet by the walker
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] head_reg;

  wire ahead_pair_mapped = {1'b0, ahead_word_reg[20:12]} < PAIRS;
  wire ahead_bin_mapped = {1'b0, ahead_word_reg[11:0]} < BINS;
  wire ahead_tav = ahead_active_reg && !burst_bad && ahead_word_reg[21] && ahead_pair_mapped &&
      ahead_bin_mapped;
  wire entry_free = held_reg != FULL;
  wire allocate = ahead_tav && entry_free;
  wire ahead_step = ahead_active_reg && (!ahead_tav || entry_free);
  wire issue = allocate && closed_ready;

  wire [PTR_W-1:0] tail_next = (tail_reg == PTR_LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
  wire [PTR_W-1:0] head_next = (head_reg == PTR_LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_active_reg <= 1'b0;
      ahead_word_reg <= {WORD_W{1'b0}};
      ahead_left_reg <= 8'd0;
      held_reg <= {(PTR_W + 1) {1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      head_reg <= {PTR_W{1'b0}};
    end else begin
      if (start) begin
        ahead_active_reg <= 1'b1;
        ahead_word_reg   <= start_word;
        ahead_left_reg   <= start_left;
      end else if (ahead_step) begin
        ahead_word_reg <= ahead_word_reg + 1'b1;
        ahead_left_reg <= ahead_left_reg - 8'd1;
        if (ahead_left_reg == 8'd0) begin
          ahead_active_reg <= 1'b0;
        end
      end

      if (allocate) begin
        tail_reg <= tail_next;
      end
      if (beat_take) begin
        head_reg <= head_next;
      end
      if (allocate && !beat_take) begin
        held_reg <= held_reg + 1'b1;
      end else if (beat_take && !allocate) begin
        held_reg <= held_reg - 1'b1;
      end
    end
  end

  // REQUESTS
  // Requests leave from a register, because the unit addresses its banks in the request cycle.
  // The entry of each request follows it down a delay line that matches the fixed latency.
  reg request_reg;
  reg [PAIR_W-1:0] request_pair_reg;
  reg [11:0] request_bin_reg;
  reg [PTR_W-1:0] request_entry_reg;
  reg [LATENCY-1:0] flight_reg;
  reg [PTR_W*LATENCY-1:0] flight_entry_reg;

  wire answer = flight_reg[LATENCY-1];
  wire [PTR_W-1:0] answer_entry = flight_entry_reg[PTR_W*(LATENCY-1)+:PTR_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
      request_pair_reg <= {PAIR_W{1'b0}};
      request_bin_reg <= 12'd0;
      request_entry_reg <= {PTR_W{1'b0}};
      flight_reg <= {LATENCY{1'b0}};
      flight_entry_reg <= {(PTR_W * LATENCY) {1'b0}};
    end else begin
      request_reg <= issue;
      if (issue) begin
        request_pair_reg  <= ahead_word_reg[12+:PAIR_W];
        request_bin_reg   <= ahead_word_reg[11:0];
        request_entry_reg <= tail_reg;
      end
      flight_reg <= {flight_reg[LATENCY-2:0], request_reg};
      flight_entry_reg <= {flight_entry_reg[PTR_W*(LATENCY-1)-1:0], request_entry_reg};
    end
  end

  assign tav_rd_valid = request_reg;
  assign tav_rd_pair  = request_pair_reg;
  assign tav_rd_bin   = request_bin_reg;

  // ENTRIES
  reg [DEPTH-1:0] done_reg;
  reg [DEPTH-1:0] error_reg;
  reg [63:0] data_reg[0:DEPTH-1];
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg  <= {DEPTH{1'b0}};
      error_reg <= {DEPTH{1'b0}};
    end else begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        if (allocate && (tail_reg == index[PTR_W-1:0])) begin
          done_reg[index]  <= !closed_ready;
          error_reg[index] <= !closed_ready;
        end else if (answer && tav_rd_ack && (answer_entry == index[PTR_W-1:0])) begin
          done_reg[index] <= 1'b1;
        end else if (beat_take && (head_reg == index[PTR_W-1:0])) begin
          done_reg[index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (answer && tav_rd_ack) begin
      data_reg[answer_entry] <= tav_rd_data;
    end
  end

  // The head is selected by compare, because the depth is not a power of two.
  reg head_done;
  reg head_error;
  reg [63:0] head_data;
  integer entry;

  always @(*) begin
    head_done  = 1'b0;
    head_error = 1'b0;
    head_data  = 64'd0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (head_reg == entry[PTR_W-1:0]) begin
        head_done  = done_reg[entry];
        head_error = error_reg[entry];
        head_data  = data_reg[entry];
      end
    end
  end

  assign beat_ready = head_done;
  assign beat_error = head_error;
  assign beat_data  = head_data;

endmodule
