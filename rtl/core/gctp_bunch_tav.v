// Per-bunch TAV counts of every item, one set of bins per block parity.
module gctp_bunch_tav #(
    parameter integer ITEMS = 1024,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire [11:0] xing_bcid,
    input wire blk_parity,

    // DECISION STAGE, EVENT c-2 IN LOCAL CROSSING c
    input wire dec_valid,
    input wire dec_blk_first,

    // TAV STREAM, EVENT c-3 IN LOCAL CROSSING c
    input wire tav_valid,
    input wire [2:0] tav_slot,
    input wire [ITEMS/8-1:0] tav_bits,

    // CLOSED SET READS
    input wire tav_rd_valid,
    input wire [$clog2(ITEMS/2)-1:0] tav_rd_pair,
    input wire [11:0] tav_rd_bin,
    output wire tav_rd_ack,
    output wire [63:0] tav_rd_data,
    output wire tav_closed_ready
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BIN_W = GCTP_TAV_BIN_W;
  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer BINS = (LANES < GCTP_TAV_BINS_PER_WORD) ? LANES : GCTP_TAV_BINS_PER_WORD;
  localparam integer WORD_W = BIN_W * BINS;
  localparam integer GROUPS = LANES / BINS;
  localparam integer BANKS = 4 * GROUPS;  // both sets
  localparam integer PAIRS = ITEMS / 2;
  localparam integer PAIR_W = $clog2(PAIRS);
  localparam integer ROW_W = (ORBIT > 1) ? $clog2(ORBIT) : 1;
  localparam integer ADDR_W = ROW_W + 2;
  localparam integer FLAG_SLOTS = 1 << GCTP_BCID_W;
  localparam integer GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer HALF_W = (BINS > 2) ? $clog2(BINS / 2) : 1;
  localparam integer ANSWER_W = 2 * BIN_W;
  localparam integer SLOT_PAIRS = LANES / 2;
  localparam integer HALF_SHIFT = (BINS > 2) ? 1 : 0;
  localparam integer SLOT_PAIR_LAST = SLOT_PAIRS - 1;
  localparam [PAIR_W-1:0] SLOT_PAIRS_WORD = SLOT_PAIRS[PAIR_W-1:0];
  localparam [PAIR_W-1:0] SLOT_PAIR_MASK = SLOT_PAIR_LAST[PAIR_W-1:0];

  // Slot of an item pair, counted from the slot starts at or below it
  function [2:0] slot_of_pair;
    input [PAIR_W-1:0] pair;
    integer slot;
    begin
      slot_of_pair = 3'd0;
      for (slot = 1; slot < GCTP_SLOTS; slot = slot + 1) begin
        if ({{(32 - PAIR_W) {1'b0}}, pair} >= slot * SLOT_PAIRS) begin
          slot_of_pair = slot_of_pair + 3'd1;
        end
      end
    end
  endfunction

  // Event n is taken at phase 9 of local crossings n to n+2; its row flag is looked up in
  // phase 0 of crossing n+3, and its TAV beats follow in phases 1 to 8.
  localparam [GCTP_PHASE_W-1:0] PHASE_LOOKUP = 0;
  localparam [GCTP_PHASE_W-1:0] PHASE_TAKE = 9;

  wire take = phase_locked && (phase == PHASE_TAKE);

  // EVENT STAGES
  reg [GCTP_BCID_W-1:0] row0_reg;
  reg [GCTP_BCID_W-1:0] row1_reg;
  reg [GCTP_BCID_W-1:0] row2_reg;
  reg [2:0] set_reg;  // one bit per stage
  reg event_valid_reg;
  reg event_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row0_reg <= {GCTP_BCID_W{1'b0}};
      row1_reg <= {GCTP_BCID_W{1'b0}};
      row2_reg <= {GCTP_BCID_W{1'b0}};
      set_reg <= 3'd0;
      event_valid_reg <= 1'b0;
      event_first_reg <= 1'b0;
    end else if (take) begin
      row0_reg <= xing_bcid;
      row1_reg <= row0_reg;
      row2_reg <= row1_reg;
      set_reg <= {set_reg[1:0], blk_parity};
      event_valid_reg <= dec_valid;
      event_first_reg <= dec_valid && dec_blk_first;
    end
  end

  wire event_set = set_reg[2];
  wire [GCTP_BCID_W-1:0] event_row = row2_reg;
  wire event_in_orbit = {20'd0, event_row} < ORBIT;
  wire lookup = phase_locked && (phase == PHASE_LOOKUP) && event_valid_reg;
  wire open_set = lookup && event_first_reg;

  // WRITTEN FLAGS
  // The flags are read through copies padded to 2^12 entries, so every crossing number selects a
  // bit. A block's first event clears its set's flags and sets its own row's flag at one edge.
  reg [ORBIT-1:0] written0_reg;
  reg [ORBIT-1:0] written1_reg;
  wire [FLAG_SLOTS-1:0] written0_padded = {{(FLAG_SLOTS - ORBIT) {1'b0}}, written0_reg};
  wire [FLAG_SLOTS-1:0] written1_padded = {{(FLAG_SLOTS - ORBIT) {1'b0}}, written1_reg};
  wire [ORBIT-1:0] written_bit = {{(ORBIT - 1) {1'b0}}, 1'b1} << event_row;
  wire event_flag = event_set ? written1_padded[event_row] : written0_padded[event_row];

  always @(posedge clk) begin
    if (!rst_n) begin
      written0_reg <= {ORBIT{1'b0}};
      written1_reg <= {ORBIT{1'b0}};
    end else if (lookup) begin
      if (!event_set) begin
        written0_reg <= (event_first_reg ? {ORBIT{1'b0}} : written0_reg) | written_bit;
      end else begin
        written1_reg <= (event_first_reg ? {ORBIT{1'b0}} : written1_reg) | written_bit;
      end
    end
  end

  // EVENT OF THE BEATS
  reg count_reg;
  reg visited_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= 1'b0;
      visited_reg <= 1'b0;
    end else if (phase_locked && (phase == PHASE_LOOKUP)) begin
      count_reg   <= lookup && event_in_orbit;
      visited_reg <= lookup && !event_first_reg && event_flag;
    end
  end

  // OPEN AND CLOSED SETS
  // tav_closed_ready is low in the cycle after a change-over, when the last beat of the old
  // block still writes what is now the closed set.
  reg  closed_reg;
  reg  opened_reg;
  reg  ready_reg;
  wire closed_next = open_set ? !event_set : closed_reg;
  wire ready_next = !open_set && (ready_reg || opened_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      closed_reg <= 1'b1;
      opened_reg <= 1'b0;
      ready_reg  <= 1'b0;
    end else begin
      closed_reg <= closed_next;
      opened_reg <= open_set;
      ready_reg  <= ready_next;
    end
  end

  assign tav_closed_ready = ready_reg;

  // BEAT READ, PHASE s+1
  // A later visit reads the words of the slot that have a TAV bit set; a first visit reads none.
  wire count_beat = tav_valid && count_reg;
  wire count_read = count_beat && visited_reg;
  wire [1:0] beat_bank = {event_set, tav_slot[0]};
  wire [ADDR_W-1:0] beat_addr = {event_row[ROW_W-1:0], tav_slot[2:1]};
  wire [GROUPS-1:0] word_hit;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_hit
      assign word_hit[group] = |tav_bits[BINS*group+:BINS];
    end
  endgenerate

  // BEAT STAGES
  reg read_valid_reg;
  reg read_visited_reg;
  reg [1:0] read_bank_reg;
  reg [ADDR_W-1:0] read_addr_reg;
  reg [LANES-1:0] read_bits_reg;
  reg [GROUPS-1:0] read_word_reg;
  reg [1:0] add_bank_reg;
  reg [ADDR_W-1:0] add_addr_reg;
  reg [LANES-1:0] add_bits_reg;
  reg [GROUPS-1:0] add_word_reg;
  reg [1:0] write_bank_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [GROUPS-1:0] write_word_reg;
  wire [GROUPS-1:0] read_word_hit;
  // A first visit captures zero in every word of the slot, a later one the words it read.
  wire [GROUPS-1:0] capture_word = read_word_reg | {GROUPS{read_valid_reg && !read_visited_reg}};

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_read_hit
      assign read_word_hit[group] = |read_bits_reg[BINS*group+:BINS];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_word_reg  <= {GROUPS{1'b0}};
      add_word_reg   <= {GROUPS{1'b0}};
      write_word_reg <= {GROUPS{1'b0}};
    end else begin
      read_valid_reg <= count_beat;
      read_word_reg <= word_hit & {GROUPS{count_read}};
      add_word_reg   <= (read_visited_reg ? read_word_hit : {GROUPS{1'b1}}) &
          {GROUPS{read_valid_reg}};
      write_word_reg <= add_word_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_visited_reg <= 1'b0;
      read_bank_reg <= 2'd0;
      read_addr_reg <= {ADDR_W{1'b0}};
      read_bits_reg <= {LANES{1'b0}};
    end else if (count_beat) begin
      read_visited_reg <= visited_reg;
      read_bank_reg <= beat_bank;
      read_addr_reg <= beat_addr;
      read_bits_reg <= tav_bits;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      add_bank_reg <= 2'd0;
      add_addr_reg <= {ADDR_W{1'b0}};
      add_bits_reg <= {LANES{1'b0}};
    end else if (read_valid_reg) begin
      add_bank_reg <= read_bank_reg;
      add_addr_reg <= read_addr_reg;
      add_bits_reg <= read_bits_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_bank_reg <= 2'd0;
      write_addr_reg <= {ADDR_W{1'b0}};
    end else if (|add_word_reg) begin
      write_bank_reg <= add_bank_reg;
      write_addr_reg <= add_addr_reg;
    end
  end

  // CLOSED SET READ REQUEST
  // Item 2c is lane 2c mod L of slot 2c div L, so the pair number splits into the slot, the lane
  // pair within the slot, the word group and the half word. Where a slot holds a power of two
  // of pairs these are bit fields; otherwise the slot is counted from seven compares with
  // constants and its first pair subtracted.
  wire [2:0] pair_slot;
  wire [PAIR_W-1:0] pair_lane;

  generate
    if ((SLOT_PAIRS & (SLOT_PAIRS - 1)) == 0) begin : g_pair_fields
      assign pair_slot = tav_rd_pair[PAIR_W-1-:3];
      assign pair_lane = tav_rd_pair & SLOT_PAIR_MASK;
    end else begin : g_pair_compares
      assign pair_slot = slot_of_pair(tav_rd_pair);
      assign pair_lane = tav_rd_pair - {{(PAIR_W - 3) {1'b0}}, pair_slot} * SLOT_PAIRS_WORD;
    end
  endgenerate

  // The lane pair number is wider than the group number it gives.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PAIR_W-1:0] pair_group_wide = pair_lane >> HALF_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_W-1:0] pair_group;
  wire [ HALF_W-1:0] pair_half;

  generate
    if (GROUPS > 1) begin : g_pair_group
      assign pair_group = pair_group_wide[GROUP_W-1:0];
    end else begin : g_pair_one_group
      assign pair_group = {GROUP_W{1'b0}};
    end
    if (BINS > 2) begin : g_pair_half
      assign pair_half = pair_lane[0+:HALF_W];
    end else begin : g_pair_one_half
      assign pair_half = {HALF_W{1'b0}};
    end
  endgenerate

  wire host_in_range = ({20'd0, tav_rd_bin} < ORBIT) && ({{(32 - PAIR_W) {1'b0}}, tav_rd_pair} < PAIRS);
  wire host_go = tav_rd_valid && ready_reg && host_in_range;
  wire host_flag = closed_reg ? written1_padded[tav_rd_bin] : written0_padded[tav_rd_bin];
  wire [1:0] host_bank = {closed_reg, pair_slot[0]};
  wire [ADDR_W-1:0] host_addr = {tav_rd_bin[ROW_W-1:0], pair_slot[2:1]};
  reg host_valid_reg;
  reg host_ok_reg;
  reg [1:0] host_bank_reg;
  reg [GROUP_W-1:0] host_group_reg;
  reg [HALF_W-1:0] host_half_reg;

  // BANK ACCESSES
  // Bank (g, p) of set k is bit 2Gk + 2g + p. Counting reads a slot's banks in its beat's phase
  // and writes them three cycles later, when the beat in hand has the other parity, and a host
  // read takes only closed-set banks while the closed set is ready.
  wire [BANKS-1:0] bank_count_read;
  wire [BANKS-1:0] bank_host_read;
  wire [BANKS-1:0] bank_write;
  wire [BANKS-1:0] bank_en = bank_count_read | bank_host_read | bank_write;
  wire [4*ADDR_W-1:0] bank_addr;
  // Bank writes as the testbench's monitor reads them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*GROUPS*WORD_W-1:0] bank_write_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUPS*WORD_W-1:0] group_write_data;
  // Padded to a power of two of words, so that every group number selects a word.
  wire [(1<<GROUP_W)*WORD_W-1:0] group_host_rdata;

  generate
    if ((1 << GROUP_W) > GROUPS) begin : g_host_pad
      assign group_host_rdata[(1<<GROUP_W)*WORD_W-1:GROUPS*WORD_W] = {
        ((1 << GROUP_W) - GROUPS) * WORD_W{1'b0}
      };
    end
  endgenerate

  // ADDRESS SELECTS
  // The bank addresses and write enables reach every bank of a set, so they are steered by
  // registers alone. Per slot parity counting has one address in a cycle, the write or the
  // beat's read, and a set belongs to the host reads while it is the closed set and ready. No
  // bank of a set and parity is read while another one is written, so the banks of a set and
  // parity share one write enable.
  reg [1:0] write_parity_reg;  // one bit per slot parity
  reg [3:0] write_bank_one_reg;  // one bit per set and slot parity
  reg [1:0] host_set_reg;  // one bit per set
  wire [2*ADDR_W-1:0] count_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_parity_reg <= 2'd0;
      write_bank_one_reg <= 4'd0;
      host_set_reg <= 2'd0;
    end else begin
      write_parity_reg <= {(|add_word_reg) && add_bank_reg[0], (|add_word_reg) && !add_bank_reg[0]};
      write_bank_one_reg <= {4{|add_word_reg}} & (4'd1 << add_bank_reg);
      host_set_reg <= {ready_next && closed_next, ready_next && !closed_next};
    end
  end

  genvar bank;
  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_count_addr
      assign count_addr[ADDR_W*parity+:ADDR_W] =
          write_parity_reg[parity] ? write_addr_reg : beat_addr;
    end
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank_addr
      assign bank_addr[ADDR_W*bank+:ADDR_W] =
          host_set_reg[bank/2] ? host_addr : count_addr[ADDR_W*(bank%2)+:ADDR_W];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] bank_write_addr_even =
      write_bank_reg[1] ? bank_addr[ADDR_W*2+:ADDR_W] : bank_addr[0+:ADDR_W];
  wire [ADDR_W-1:0] bank_write_addr_odd =
      write_bank_reg[1] ? bank_addr[ADDR_W*3+:ADDR_W] : bank_addr[ADDR_W+:ADDR_W];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [GROUP_W-1:0] GROUP = group;
      wire [3:0] group_en;
      wire [3:0] group_we;

      for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
        localparam [1:0] BANK = bank;
        localparam integer INDEX = 2 * GROUPS * (bank / 2) + 2 * group + (bank % 2);
        assign bank_count_read[INDEX] = count_read && word_hit[group] && (beat_bank == BANK);
        assign bank_host_read[INDEX] = host_go && (pair_group == GROUP) && (host_bank == BANK);
        assign bank_write[INDEX] = write_word_reg[group] && (write_bank_reg == BANK);
        assign group_en[bank] = bank_en[INDEX];
        assign group_we[bank] = write_bank_one_reg[bank];
      end

      assign bank_write_data[WORD_W*(2*group)+:WORD_W]   = group_write_data[WORD_W*group+:WORD_W];
      assign bank_write_data[WORD_W*(2*group+1)+:WORD_W] = group_write_data[WORD_W*group+:WORD_W];

      gctp_bunch_tav_group #(
          .ORBIT (ORBIT),
          .BINS  (BINS),
          .ADDR_W(ADDR_W)
      ) u_group (
          .clk(clk),
          .bank_en(group_en),
          .bank_we(group_we),
          .bank_addr(bank_addr),
          .capture(capture_word[group]),
          .capture_read(read_visited_reg),
          .capture_bank(read_bank_reg),
          .add(add_word_reg[group]),
          .add_bits(add_bits_reg[BINS*group+:BINS]),
          .write_data(group_write_data[WORD_W*group+:WORD_W]),
          .host_bank(host_bank_reg),
          .host_rdata(group_host_rdata[WORD_W*group+:WORD_W])
      );
    end
  endgenerate

  // CLOSED SET READ PIPELINE
  // The request cycle reads the bank, the next registers the bank's word after the macro select,
  // and the one after that selects the half word and applies the row flag, so the answer is
  // GCTP_TAV_RD_LATENCY cycles after the request.
  reg word_valid_reg;
  reg word_ok_reg;
  reg [HALF_W-1:0] word_half_reg;
  reg [WORD_W-1:0] word_reg;
  reg answer_valid_reg;
  reg [ANSWER_W-1:0] answer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_valid_reg <= 1'b0;
      host_ok_reg <= 1'b0;
      word_valid_reg <= 1'b0;
      word_ok_reg <= 1'b0;
      answer_valid_reg <= 1'b0;
    end else begin
      host_valid_reg <= tav_rd_valid;
      host_ok_reg <= host_go && host_flag;
      word_valid_reg <= host_valid_reg;
      word_ok_reg <= host_ok_reg;
      answer_valid_reg <= word_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_bank_reg  <= 2'd0;
      host_group_reg <= {GROUP_W{1'b0}};
      host_half_reg  <= {HALF_W{1'b0}};
    end else if (host_go) begin
      host_bank_reg  <= host_bank;
      host_group_reg <= pair_group;
      host_half_reg  <= pair_half;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      word_half_reg <= {HALF_W{1'b0}};
    end else if (host_ok_reg) begin
      word_half_reg <= host_half_reg;
    end
  end

  always @(posedge clk) begin
    if (host_ok_reg) begin
      word_reg <= group_host_rdata[WORD_W*host_group_reg+:WORD_W];
    end
  end

  wire [ANSWER_W-1:0] word_pair;

  generate
    if (BINS > 2) begin : g_word_halves
      assign word_pair = word_reg[ANSWER_W*word_half_reg+:ANSWER_W];
    end else begin : g_word_pair
      wire [HALF_W-1:0] half_unused = word_half_reg;
      assign word_pair = word_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_reg <= {ANSWER_W{1'b0}};
    end else if (word_valid_reg) begin
      answer_reg <= word_ok_reg ? word_pair : {ANSWER_W{1'b0}};
    end
  end

  assign tav_rd_ack  = answer_valid_reg;
  assign tav_rd_data = answer_reg;

endmodule
