// Per-bunch histograms of 48 selectable channels, one set per block parity.
module gctp_histogram #(
    parameter integer ITEMS = 1024,
    parameter integer PARTS = 4,
    parameter integer TW_PORTS = 32,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire xing_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [11:0] xing_bcid,
    input wire blk_parity,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire blk_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [6:0] blk_swap,

    // DECISION STAGE, EVENT c-2 IN LOCAL CROSSING c
    input wire dec_valid,
    input wire dec_blk_first,

    // STREAMS
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tbp_blk_first,
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tap_blk_first,
    input wire tav_valid,
    input wire [2:0] tav_slot,
    input wire [ITEMS/8-1:0] tav_bits,

    // BUSY SAMPLE AND RESULTS
    input wire [TW_PORTS-1:0] busy_sample,
    input wire [ 7*PARTS-1:0] res_veto_src,

    // SHADOW SELECTIONS
    input wire [48*32-1:0] cfg_hist_sel,

    // CLOSED SET READS
    input wire hist_rd_valid,
    input wire [11:0] hist_rd_bin,
    output wire hist_rd_ack,
    output wire [48*32-1:0] hist_rd_data,
    output wire hist_closed_ready
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHANNELS = 48;
  localparam integer BIN_W = 32;
  localparam integer WORD_W = CHANNELS * BIN_W;
  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer ADDR_W = GCTP_BCID_W;
  localparam integer RAM_ADDR_W = (ORBIT > 1) ? $clog2(ORBIT) : 1;
  localparam integer FLAG_SLOTS = 1 << ADDR_W;

  // Event n is taken into the stages at phase 9 of local crossings n to n+4, and its bin is
  // read, added and written in crossing n+5.
  localparam [GCTP_PHASE_W-1:0] PHASE_BUSY_LOAD = 0;
  localparam [GCTP_PHASE_W-1:0] PHASE_READ = 0;
  localparam [GCTP_PHASE_W-1:0] PHASE_CAPTURE = 1;
  localparam [GCTP_PHASE_W-1:0] PHASE_ADD = 2;
  localparam [GCTP_PHASE_W-1:0] PHASE_WRITE = 3;
  localparam [GCTP_PHASE_W-1:0] PHASE_TAKE = 9;

  localparam [GCTP_SLOT_W-1:0] SLOT_FIRST = 0;
  localparam [GCTP_SLOT_W-1:0] SLOT_LAST = {GCTP_SLOT_W{1'b1}};

  wire take = phase_locked && (phase == PHASE_TAKE);
  wire swap = blk_swap[GCTP_GRP_HISTOGRAM];

  // STREAM REGISTERS
  // The streams are registered once before the lane multiplexers, so a selection loaded on the
  // first beat of a block's first event already applies to that beat.
  reg tbp_valid_reg;
  reg [GCTP_SLOT_W-1:0] tbp_slot_reg;
  reg [LANES-1:0] tbp_bits_reg;
  reg tap_valid_reg;
  reg [GCTP_SLOT_W-1:0] tap_slot_reg;
  reg [LANES-1:0] tap_bits_reg;
  reg tav_valid_reg;
  reg [GCTP_SLOT_W-1:0] tav_slot_reg;
  reg [LANES-1:0] tav_bits_reg;
  reg tbp_beat_reg;
  reg tbp_first_reg;
  reg tbp_last_reg;
  reg tap_beat_reg;
  reg tap_first_reg;
  reg tap_last_reg;
  reg tav_beat_reg;
  reg tav_first_reg;
  reg tav_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbp_valid_reg <= 1'b0;
      tbp_slot_reg  <= {GCTP_SLOT_W{1'b0}};
      tbp_bits_reg  <= {LANES{1'b0}};
      tap_valid_reg <= 1'b0;
      tap_slot_reg  <= {GCTP_SLOT_W{1'b0}};
      tap_bits_reg  <= {LANES{1'b0}};
      tav_valid_reg <= 1'b0;
      tav_slot_reg  <= {GCTP_SLOT_W{1'b0}};
      tav_bits_reg  <= {LANES{1'b0}};
      tbp_beat_reg  <= 1'b0;
      tbp_first_reg <= 1'b0;
      tbp_last_reg  <= 1'b0;
      tap_beat_reg  <= 1'b0;
      tap_first_reg <= 1'b0;
      tap_last_reg  <= 1'b0;
      tav_beat_reg  <= 1'b0;
      tav_first_reg <= 1'b0;
      tav_last_reg  <= 1'b0;
    end else begin
      tbp_valid_reg <= tbp_valid;
      tap_valid_reg <= tap_valid;
      tav_valid_reg <= tav_valid;
      if (tbp_valid) begin
        tbp_slot_reg <= tbp_slot;
        tbp_bits_reg <= tbp_bits;
      end
      if (tap_valid) begin
        tap_slot_reg <= tap_slot;
        tap_bits_reg <= tap_bits;
      end
      if (tav_valid) begin
        tav_slot_reg <= tav_slot;
        tav_bits_reg <= tav_bits;
      end
      tbp_beat_reg  <= tbp_valid_reg;
      tbp_first_reg <= tbp_slot_reg == SLOT_FIRST;
      tbp_last_reg  <= tbp_slot_reg == SLOT_LAST;
      tap_beat_reg  <= tap_valid_reg;
      tap_first_reg <= tap_slot_reg == SLOT_FIRST;
      tap_last_reg  <= tap_slot_reg == SLOT_LAST;
      tav_beat_reg  <= tav_valid_reg;
      tav_first_reg <= tav_slot_reg == SLOT_FIRST;
      tav_last_reg  <= tav_slot_reg == SLOT_LAST;
    end
  end

  // SELECTION LOADS
  wire load_tbp = tbp_valid && (tbp_slot == SLOT_FIRST) && tbp_blk_first && swap;
  wire load_tap = tap_valid && (tap_slot == SLOT_FIRST) && tap_blk_first && swap;
  wire dec_load = phase_locked && dec_valid && dec_blk_first && swap;
  wire load_busy = dec_load && (phase == PHASE_BUSY_LOAD);
  wire load_late = dec_load && (phase == PHASE_TAKE);

  // CHANNELS
  wire [CHANNELS-1:0] counts;

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      gctp_histogram_channel #(
          .ITEMS(ITEMS),
          .PARTS(PARTS),
          .TW_PORTS(TW_PORTS)
      ) u_channel (
          .clk(clk),
          .rst_n(rst_n),
          .sel(cfg_hist_sel[32*channel+:32]),
          .load_tbp(load_tbp),
          .load_tap(load_tap),
          .load_busy(load_busy),
          .load_late(load_late),
          .tbp_valid(tbp_valid_reg),
          .tbp_slot(tbp_slot_reg),
          .tbp_bits(tbp_bits_reg),
          .tap_valid(tap_valid_reg),
          .tap_slot(tap_slot_reg),
          .tap_bits(tap_bits_reg),
          .tav_valid(tav_valid_reg),
          .tav_slot(tav_slot_reg),
          .tav_bits(tav_bits_reg),
          .tbp_beat(tbp_beat_reg),
          .tbp_first(tbp_first_reg),
          .tbp_last(tbp_last_reg),
          .tap_beat(tap_beat_reg),
          .tap_first(tap_first_reg),
          .tap_last(tap_last_reg),
          .tav_beat(tav_beat_reg),
          .tav_first(tav_first_reg),
          .tav_last(tav_last_reg),
          .busy_sample(busy_sample),
          .res_veto_src(res_veto_src),
          .take(take),
          .count(counts[channel])
      );
    end
  endgenerate

  // EVENT STAGES
  // The crossing number and parity are read at phase 9, after a lock has renumbered the crossing.
  reg [ADDR_W-1:0] bin0_reg;
  reg [ADDR_W-1:0] bin1_reg;
  reg [ADDR_W-1:0] bin2_reg;
  reg [ADDR_W-1:0] bin3_reg;
  reg [ADDR_W-1:0] bin4_reg;
  reg [4:0] parity_reg;  // one bit per stage
  reg [4:2] valid_reg;
  reg [4:2] first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin0_reg   <= {ADDR_W{1'b0}};
      bin1_reg   <= {ADDR_W{1'b0}};
      bin2_reg   <= {ADDR_W{1'b0}};
      bin3_reg   <= {ADDR_W{1'b0}};
      bin4_reg   <= {ADDR_W{1'b0}};
      parity_reg <= 5'd0;
      valid_reg  <= 3'd0;
      first_reg  <= 3'd0;
    end else if (take) begin
      bin0_reg   <= xing_bcid;
      bin1_reg   <= bin0_reg;
      bin2_reg   <= bin1_reg;
      bin3_reg   <= bin2_reg;
      bin4_reg   <= bin3_reg;
      parity_reg <= {parity_reg[3:0], blk_parity};
      valid_reg  <= {valid_reg[3:2], dec_valid};
      first_reg  <= {first_reg[3:2], dec_valid && dec_blk_first};
    end
  end

  wire event_valid = valid_reg[4];
  wire event_first = first_reg[4];
  wire event_set = parity_reg[4];
  wire [ADDR_W-1:0] event_bin = bin4_reg;

  // BIN READ-MODIFY-WRITE
  wire event_read = phase_locked && (phase == PHASE_READ) && event_valid;
  wire event_capture = phase_locked && (phase == PHASE_CAPTURE) && event_valid;
  wire event_add = phase_locked && (phase == PHASE_ADD) && event_valid;
  wire event_write = phase_locked && (phase == PHASE_WRITE) && event_valid;

  reg [ORBIT-1:0] written0_reg;
  reg [ORBIT-1:0] written1_reg;
  reg event_written_reg;
  reg [WORD_W-1:0] old_reg;
  reg [WORD_W-1:0] sum_reg;
  wire [WORD_W-1:0] ram0_rdata;
  wire [WORD_W-1:0] ram1_rdata;
  wire [WORD_W-1:0] event_rdata = event_set ? ram1_rdata : ram0_rdata;
  wire event_in_orbit = {20'd0, event_bin} < ORBIT;
  // The flags are read through copies padded to 2^12 entries, so every bin number selects a bit.
  wire [FLAG_SLOTS-1:0] written0_padded = {{(FLAG_SLOTS - ORBIT) {1'b0}}, written0_reg};
  wire [FLAG_SLOTS-1:0] written1_padded = {{(FLAG_SLOTS - ORBIT) {1'b0}}, written1_reg};
  wire event_flag = event_set ? written1_padded[event_bin] : written0_padded[event_bin];
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_written_reg <= 1'b0;
      old_reg <= {WORD_W{1'b0}};
      sum_reg <= {WORD_W{1'b0}};
    end else begin
      // A block's first event finds its set's flags about to be cleared.
      if (event_read) begin
        event_written_reg <= !event_first && event_in_orbit && event_flag;
      end
      if (event_capture) begin
        old_reg <= event_written_reg ? event_rdata : {WORD_W{1'b0}};
      end
      if (event_add) begin
        for (index = 0; index < CHANNELS; index = index + 1) begin
          sum_reg[BIN_W*index+:BIN_W] <= old_reg[BIN_W*index+:BIN_W] + {{BIN_W - 1{1'b0}}, counts[index]};
        end
      end
    end
  end

  // WRITTEN FLAGS AND CLOSED SET
  // The first event of a block opens its set: the flags of that set clear and the other set
  // becomes the closed one. hist_closed_ready drops for the cycle after the change, so a reader
  // drops what it holds of the previous closed set.
  wire open_set = event_read && event_first;
  reg closed_reg;
  reg ready_reg;
  reg opened_reg;
  wire [ORBIT-1:0] written_bit = {{(ORBIT - 1) {1'b0}}, 1'b1} << event_bin;

  always @(posedge clk) begin
    if (!rst_n) begin
      written0_reg <= {ORBIT{1'b0}};
      written1_reg <= {ORBIT{1'b0}};
      closed_reg <= 1'b1;
      ready_reg <= 1'b0;
      opened_reg <= 1'b0;
    end else begin
      if (open_set && !event_set) begin
        written0_reg <= {ORBIT{1'b0}};
      end else if (event_write && !event_set) begin
        written0_reg <= written0_reg | written_bit;
      end
      if (open_set && event_set) begin
        written1_reg <= {ORBIT{1'b0}};
      end else if (event_write && event_set) begin
        written1_reg <= written1_reg | written_bit;
      end
      opened_reg <= open_set;
      if (open_set) begin
        closed_reg <= !event_set;
        ready_reg  <= 1'b0;
      end else if (opened_reg) begin
        ready_reg <= 1'b1;
      end
    end
  end

  // CLOSED SET READS
  // A read takes any cycle in which the event does not use the closed set's RAM, which is every
  // cycle while the event sets and the closed set differ, and answers in the next cycle.
  reg  read_ack_reg;
  reg  read_set_reg;
  reg  read_flag_reg;
  wire read_in_orbit = {20'd0, hist_rd_bin} < ORBIT;
  wire read_flag = closed_reg ? written1_padded[hist_rd_bin] : written0_padded[hist_rd_bin];
  wire event_uses_closed = (event_read || event_write) && (event_set == closed_reg);
  wire read_go = hist_rd_valid && !read_ack_reg && !event_uses_closed;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ack_reg  <= 1'b0;
      read_set_reg  <= 1'b0;
      read_flag_reg <= 1'b0;
    end else begin
      read_ack_reg <= read_go;
      if (read_go) begin
        read_set_reg  <= closed_reg;
        read_flag_reg <= read_in_orbit && read_flag;
      end
    end
  end

  wire [WORD_W-1:0] read_rdata = read_set_reg ? ram1_rdata : ram0_rdata;

  assign hist_rd_ack = read_ack_reg;
  assign hist_rd_data = read_flag_reg ? read_rdata : {WORD_W{1'b0}};
  assign hist_closed_ready = ready_reg;

  // BIN RAMS
  wire event_access = event_read || event_write;
  wire ram0_event = event_access && !event_set;
  wire ram1_event = event_access && event_set;
  wire ram0_read = read_go && read_in_orbit && !closed_reg;
  wire ram1_read = read_go && read_in_orbit && closed_reg;
  wire [RAM_ADDR_W-1:0] event_row = event_bin[RAM_ADDR_W-1:0];
  wire [RAM_ADDR_W-1:0] read_row = hist_rd_bin[RAM_ADDR_W-1:0];

  gctp_ram_sp #(
      .DEPTH (ORBIT),
      .WIDTH (WORD_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram0 (
      .clk(clk),
      .en(ram0_event || ram0_read),
      .we(ram0_event && event_write),
      .addr(ram0_event ? event_row : read_row),
      .wdata(sum_reg),
      .rdata(ram0_rdata)
  );

  gctp_ram_sp #(
      .DEPTH (ORBIT),
      .WIDTH (WORD_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram1 (
      .clk(clk),
      .en(ram1_event || ram1_read),
      .we(ram1_event && event_write),
      .addr(ram1_event ? event_row : read_row),
      .wdata(sum_reg),
      .rdata(ram1_rdata)
  );

endmodule
