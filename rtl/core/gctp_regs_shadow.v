// Shadow copies of the shadowed registers, HIST_SEL and HOT_CTRL.
module gctp_regs_shadow #(
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,

    // ACCESS
    input wire commit,  // write takes effect at this edge
    input wire [5:0] number,
    input wire [5:0] index,
    input wire [31:0] wdata,
    input wire [3:0] wstrb,
    output wire [31:0] rdata,  // zero when nothing is selected

    // ALIGNER
    output wire [6*IN_PORTS-1:0] cfg_align_delay,
    output wire [12*IN_PORTS-1:0] cfg_align_tag_offset,
    output wire [IN_PORTS-1:0] cfg_align_error_mask,
    output wire [32*IN_PORTS-1:0] cfg_align_bit_mask,

    // GENERATORS
    output wire [4*32-1:0] cfg_rgen_seed,
    output wire [4*24-1:0] cfg_rgen_thresh,
    output wire [2*16-1:0] cfg_pgen_period,
    output wire [2*12-1:0] cfg_pgen_start,

    // VETO AND TIMING PORTS
    output wire [PARTS-1:0] cfg_readout_busy_en,
    output wire [PARTS-1:0] cfg_orbit_busy_en,
    output wire [PARTS-1:0] cfg_ecr_guard_en,
    output wire [4*PARTS-1:0] cfg_bucket_mask,
    output wire [TW_PORTS*PARTS-1:0] cfg_busy_mask,
    output wire [16*PARTS-1:0] cfg_deadtime,
    output wire [24*PARTS-1:0] cfg_bucket_limit,
    output wire [64*PARTS-1:0] cfg_bucket_window,
    output wire [2*TW_PORTS-1:0] cfg_port_partition,

    // CALIBRATION, READOUT, HISTOGRAMS
    output wire [3:0] cfg_cal_group,
    output wire cfg_cal_enable,
    output wire [15:0] cfg_cal_modulus,
    output wire [15:0] cfg_cal_turn,
    output wire [TW_PORTS-1:0] cfg_cal_requesters,
    output wire [1:0] cfg_ro_window,
    output wire [3:0] cfg_ro_enable,
    output wire [48*32-1:0] cfg_hist_sel,

    // HOT-ITEM RULE
    output wire cfg_hot_enable,
    output wire [3:0] cfg_hot_group,
    output wire [3:0] cfg_hot_shift,
    output wire [3:0] cfg_hot_window
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  `include "gctp_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST_CHANNELS = 48;
  localparam [31:0] HIST_SEL_MASK = 32'h007F_3FF7;

  // SELECTED REGISTER
  wire select_align_cfg = number == R_ALIGN_CFG;
  wire select_align_mask = number == R_ALIGN_MASK;
  wire select_rgen_seed = number == R_RGEN_SEED;
  wire select_rgen_thresh = number == R_RGEN_THRESH;
  wire select_pgen_period = number == R_PGEN_PERIOD;
  wire select_pgen_start = number == R_PGEN_START;
  wire select_part_ctrl = number == R_PART_CTRL;
  wire select_busy_mask = number == R_PART_BUSY_MASK;
  wire select_deadtime = number == R_PART_DEADTIME;
  wire select_bucket = number == R_PART_BUCKET;
  wire select_port_partition = number == R_PORT_PARTITION;
  wire select_cal_ctrl = number == R_CAL_CTRL;
  wire select_cal_turn = number == R_CAL_TURN;
  wire select_cal_enable = number == R_CAL_ENABLE;
  wire select_ro_ctrl = number == R_RO_CTRL;
  wire select_hist_sel = number == R_HIST_SEL;
  wire select_hot_ctrl = number == R_HOT_CTRL;

  // STORAGE
  reg [6*IN_PORTS-1:0] align_delay_reg;
  reg [12*IN_PORTS-1:0] align_tag_offset_reg;
  reg [IN_PORTS-1:0] align_error_mask_reg;
  reg [32*IN_PORTS-1:0] align_bit_mask_reg;
  reg [4*32-1:0] rgen_seed_reg;
  reg [4*24-1:0] rgen_thresh_reg;
  reg [2*16-1:0] pgen_period_reg;
  reg [2*12-1:0] pgen_start_reg;
  reg [PARTS-1:0] readout_busy_en_reg;
  reg [PARTS-1:0] orbit_busy_en_reg;
  reg [PARTS-1:0] ecr_guard_en_reg;
  reg [4*PARTS-1:0] bucket_mask_reg;
  reg [TW_PORTS*PARTS-1:0] busy_mask_reg;
  reg [16*PARTS-1:0] deadtime_reg;
  reg [24*PARTS-1:0] bucket_limit_reg;
  reg [64*PARTS-1:0] bucket_window_reg;
  reg [2*TW_PORTS-1:0] port_partition_reg;
  reg [3:0] cal_group_reg;
  reg cal_enable_reg;
  reg [15:0] cal_modulus_reg;
  reg [15:0] cal_turn_reg;
  reg [TW_PORTS-1:0] cal_requesters_reg;
  reg [1:0] ro_window_reg;
  reg [3:0] ro_enable_reg;
  reg [48*32-1:0] hist_sel_reg;
  reg hot_enable_reg;
  reg [GCTP_HOT_GROUP_W-1:0] hot_group_reg;
  reg [GCTP_HOT_SHIFT_W-1:0] hot_shift_reg;
  reg [GCTP_HOT_WINDOW_W-1:0] hot_window_reg;

  // WRITE DATA
  // Each field takes the enabled byte lanes of the write and keeps its own bits in the others.
  wire [31:0] strobe_bits = {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  wire [31:0] put = wdata & strobe_bits;
  wire [31:0] keep = ~strobe_bits;
  wire [31:0] index_word = {26'd0, index};

  // ALIGNER AND GENERATOR REGISTERS
  integer p;
  integer g;

  always @(posedge clk) begin
    if (!rst_n) begin
      align_delay_reg      <= {6 * IN_PORTS{1'b0}};
      align_tag_offset_reg <= {12 * IN_PORTS{1'b0}};
      align_error_mask_reg <= {IN_PORTS{1'b0}};
      align_bit_mask_reg   <= {32 * IN_PORTS{1'b1}};
      rgen_seed_reg        <= {4 * 32{1'b0}};
      rgen_thresh_reg      <= {4 * 24{1'b0}};
      pgen_period_reg      <= {2 * 16{1'b0}};
      pgen_start_reg       <= {2 * 12{1'b0}};
    end else begin
      for (p = 0; p < IN_PORTS; p = p + 1) begin
        if (commit && select_align_cfg && index_word == p) begin
          align_delay_reg[6*p+:6] <= put[5:0] | (align_delay_reg[6*p+:6] & keep[5:0]);
          align_tag_offset_reg[12*p+:12] <=
              put[19:8] | (align_tag_offset_reg[12*p+:12] & keep[19:8]);
          align_error_mask_reg[p] <= put[24] | (align_error_mask_reg[p] & keep[24]);
        end
        if (commit && select_align_mask && index_word == p) begin
          align_bit_mask_reg[32*p+:32] <= put | (align_bit_mask_reg[32*p+:32] & keep);
        end
      end
      for (g = 0; g < GCTP_RGENS; g = g + 1) begin
        if (commit && select_rgen_seed && index_word == g) begin
          rgen_seed_reg[32*g+:32] <= put | (rgen_seed_reg[32*g+:32] & keep);
        end
        if (commit && select_rgen_thresh && index_word == g) begin
          rgen_thresh_reg[24*g+:24] <= put[23:0] | (rgen_thresh_reg[24*g+:24] & keep[23:0]);
        end
      end
      for (g = 0; g < GCTP_PGENS; g = g + 1) begin
        if (commit && select_pgen_period && index_word == g) begin
          pgen_period_reg[16*g+:16] <= put[15:0] | (pgen_period_reg[16*g+:16] & keep[15:0]);
        end
        if (commit && select_pgen_start && index_word == g) begin
          pgen_start_reg[12*g+:12] <= put[11:0] | (pgen_start_reg[12*g+:12] & keep[11:0]);
        end
      end
    end
  end

  // PARTITION AND PORT REGISTERS
  integer q;
  integer b;
  integer r;

  always @(posedge clk) begin
    if (!rst_n) begin
      readout_busy_en_reg <= {PARTS{1'b0}};
      orbit_busy_en_reg   <= {PARTS{1'b0}};
      ecr_guard_en_reg    <= {PARTS{1'b0}};
      bucket_mask_reg     <= {4 * PARTS{1'b0}};
      busy_mask_reg       <= {TW_PORTS * PARTS{1'b0}};
      deadtime_reg        <= {16 * PARTS{1'b0}};
      bucket_limit_reg    <= {24 * PARTS{1'b0}};
      bucket_window_reg   <= {64 * PARTS{1'b0}};
      port_partition_reg  <= {2 * TW_PORTS{1'b0}};
    end else begin
      for (q = 0; q < PARTS; q = q + 1) begin
        if (commit && select_part_ctrl && index_word == q) begin
          readout_busy_en_reg[q] <= put[0] | (readout_busy_en_reg[q] & keep[0]);
          orbit_busy_en_reg[q] <= put[1] | (orbit_busy_en_reg[q] & keep[1]);
          ecr_guard_en_reg[q] <= put[2] | (ecr_guard_en_reg[q] & keep[2]);
          bucket_mask_reg[4*q+:4] <= put[7:4] | (bucket_mask_reg[4*q+:4] & keep[7:4]);
        end
        if (commit && select_busy_mask && index_word == q) begin
          busy_mask_reg[TW_PORTS*q+:TW_PORTS] <=
              put[TW_PORTS-1:0] | (busy_mask_reg[TW_PORTS*q+:TW_PORTS] & keep[TW_PORTS-1:0]);
        end
        if (commit && select_deadtime && index_word == q) begin
          deadtime_reg[16*q+:16] <= put[15:0] | (deadtime_reg[16*q+:16] & keep[15:0]);
        end
      end
      for (b = 0; b < GCTP_BUCKETS * PARTS; b = b + 1) begin
        if (commit && select_bucket && index_word == b) begin
          bucket_limit_reg[6*b+:6] <= put[5:0] | (bucket_limit_reg[6*b+:6] & keep[5:0]);
          bucket_window_reg[16*b+:16] <= put[31:16] | (bucket_window_reg[16*b+:16] & keep[31:16]);
        end
      end
      for (r = 0; r < TW_PORTS; r = r + 1) begin
        if (commit && select_port_partition && index_word == (r >> 4)) begin
          port_partition_reg[2*r+:2] <=
              put[2*(r&15)+:2] | (port_partition_reg[2*r+:2] & keep[2*(r&15)+:2]);
        end
      end
    end
  end

  // PERIPHERY REGISTERS
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_group_reg      <= 4'd0;
      cal_enable_reg     <= 1'b0;
      cal_modulus_reg    <= 16'd0;
      cal_turn_reg       <= 16'd0;
      cal_requesters_reg <= {TW_PORTS{1'b0}};
      ro_window_reg      <= 2'd0;
      ro_enable_reg      <= 4'd0;
      hist_sel_reg       <= {48 * 32{1'b0}};
    end else begin
      if (commit && select_cal_ctrl) begin
        cal_group_reg  <= put[3:0] | (cal_group_reg & keep[3:0]);
        cal_enable_reg <= put[8] | (cal_enable_reg & keep[8]);
      end
      if (commit && select_cal_turn) begin
        cal_modulus_reg <= put[15:0] | (cal_modulus_reg & keep[15:0]);
        cal_turn_reg <= put[31:16] | (cal_turn_reg & keep[31:16]);
      end
      if (commit && select_cal_enable) begin
        cal_requesters_reg <= put[TW_PORTS-1:0] | (cal_requesters_reg & keep[TW_PORTS-1:0]);
      end
      if (commit && select_ro_ctrl) begin
        ro_window_reg <= put[1:0] | (ro_window_reg & keep[1:0]);
        ro_enable_reg <= put[7:4] | (ro_enable_reg & keep[7:4]);
      end
      for (c = 0; c < HIST_CHANNELS; c = c + 1) begin
        if (commit && select_hist_sel && index_word == c) begin
          hist_sel_reg[32*c+:32] <= (put | (hist_sel_reg[32*c+:32] & keep)) & HIST_SEL_MASK;
        end
      end
    end
  end

  // HOT-ITEM RULE
  always @(posedge clk) begin
    if (!rst_n) begin
      hot_enable_reg <= 1'b0;
      hot_group_reg  <= {GCTP_HOT_GROUP_W{1'b0}};
      hot_shift_reg  <= {GCTP_HOT_SHIFT_W{1'b0}};
      hot_window_reg <= {GCTP_HOT_WINDOW_W{1'b0}};
    end else if (commit && select_hot_ctrl) begin
      hot_enable_reg <= put[GCTP_HOT_ENABLE] | (hot_enable_reg & keep[GCTP_HOT_ENABLE]);
      hot_group_reg <= put[GCTP_HOT_GROUP_LO+:GCTP_HOT_GROUP_W] |
          (hot_group_reg & keep[GCTP_HOT_GROUP_LO+:GCTP_HOT_GROUP_W]);
      hot_shift_reg <= put[GCTP_HOT_SHIFT_LO+:GCTP_HOT_SHIFT_W] |
          (hot_shift_reg & keep[GCTP_HOT_SHIFT_LO+:GCTP_HOT_SHIFT_W]);
      hot_window_reg <= put[GCTP_HOT_WINDOW_LO+:GCTP_HOT_WINDOW_W] |
          (hot_window_reg & keep[GCTP_HOT_WINDOW_LO+:GCTP_HOT_WINDOW_W]);
    end
  end

  // READ WORDS OF THE INDEXED ENTRY
  reg [31:0] align_cfg_word;
  reg [31:0] align_mask_word;
  reg [31:0] rgen_seed_word;
  reg [31:0] rgen_thresh_word;
  reg [31:0] pgen_period_word;
  reg [31:0] pgen_start_word;
  reg [31:0] part_ctrl_word;
  reg [31:0] busy_mask_word;
  reg [31:0] deadtime_word;
  reg [31:0] bucket_word;
  reg [31:0] port_partition_word;
  reg [31:0] hist_sel_word;
  reg [31:0] cal_enable_word;
  integer e;

  always @* begin
    align_cfg_word  = 32'd0;
    align_mask_word = 32'd0;
    for (e = 0; e < IN_PORTS; e = e + 1) begin
      if (index_word == e) begin
        align_cfg_word[24:0] = {
          align_error_mask_reg[e],
          4'd0,
          align_tag_offset_reg[12*e+:12],
          2'd0,
          align_delay_reg[6*e+:6]
        };
        align_mask_word = align_bit_mask_reg[32*e+:32];
      end
    end

    rgen_seed_word   = 32'd0;
    rgen_thresh_word = 32'd0;
    for (e = 0; e < GCTP_RGENS; e = e + 1) begin
      if (index_word == e) begin
        rgen_seed_word = rgen_seed_reg[32*e+:32];
        rgen_thresh_word[23:0] = rgen_thresh_reg[24*e+:24];
      end
    end

    pgen_period_word = 32'd0;
    pgen_start_word  = 32'd0;
    for (e = 0; e < GCTP_PGENS; e = e + 1) begin
      if (index_word == e) begin
        pgen_period_word[15:0] = pgen_period_reg[16*e+:16];
        pgen_start_word[11:0]  = pgen_start_reg[12*e+:12];
      end
    end

    part_ctrl_word = 32'd0;
    busy_mask_word = 32'd0;
    deadtime_word  = 32'd0;
    for (e = 0; e < PARTS; e = e + 1) begin
      if (index_word == e) begin
        part_ctrl_word[7:0] = {
          bucket_mask_reg[4*e+:4],
          1'b0,
          ecr_guard_en_reg[e],
          orbit_busy_en_reg[e],
          readout_busy_en_reg[e]
        };
        busy_mask_word[TW_PORTS-1:0] = busy_mask_reg[TW_PORTS*e+:TW_PORTS];
        deadtime_word[15:0] = deadtime_reg[16*e+:16];
      end
    end

    bucket_word = 32'd0;
    for (e = 0; e < GCTP_BUCKETS * PARTS; e = e + 1) begin
      if (index_word == e) begin
        bucket_word = {bucket_window_reg[16*e+:16], 10'd0, bucket_limit_reg[6*e+:6]};
      end
    end

    port_partition_word = 32'd0;
    for (e = 0; e < TW_PORTS; e = e + 1) begin
      if (index_word == (e >> 4)) begin
        port_partition_word[2*(e&15)+:2] = port_partition_reg[2*e+:2];
      end
    end

    hist_sel_word = 32'd0;
    for (e = 0; e < HIST_CHANNELS; e = e + 1) begin
      if (index_word == e) begin
        hist_sel_word = hist_sel_reg[32*e+:32];
      end
    end

    cal_enable_word = 32'd0;
    cal_enable_word[TW_PORTS-1:0] = cal_requesters_reg;
  end

  // READ MULTIPLEXER
  wire [31:0] cal_ctrl_word = {23'd0, cal_enable_reg, 4'd0, cal_group_reg};
  wire [31:0] cal_turn_word = {cal_turn_reg, cal_modulus_reg};
  wire [31:0] ro_ctrl_word = {24'd0, ro_enable_reg, 2'd0, ro_window_reg};
  wire [31:0] hot_ctrl_word = {
    16'd0, hot_window_reg, hot_shift_reg, hot_group_reg, 3'd0, hot_enable_reg
  };

  assign rdata = ({32{select_align_cfg}} & align_cfg_word) |
      ({32{select_align_mask}} & align_mask_word) |
      ({32{select_rgen_seed}} & rgen_seed_word) |
      ({32{select_rgen_thresh}} & rgen_thresh_word) |
      ({32{select_pgen_period}} & pgen_period_word) |
      ({32{select_pgen_start}} & pgen_start_word) |
      ({32{select_part_ctrl}} & part_ctrl_word) |
      ({32{select_busy_mask}} & busy_mask_word) |
      ({32{select_deadtime}} & deadtime_word) |
      ({32{select_bucket}} & bucket_word) |
      ({32{select_port_partition}} & port_partition_word) |
      ({32{select_cal_ctrl}} & cal_ctrl_word) |
      ({32{select_cal_turn}} & cal_turn_word) |
      ({32{select_cal_enable}} & cal_enable_word) |
      ({32{select_ro_ctrl}} & ro_ctrl_word) |
      ({32{select_hist_sel}} & hist_sel_word) |
      ({32{select_hot_ctrl}} & hot_ctrl_word);

  // OUTPUTS
  assign cfg_align_delay = align_delay_reg;
  assign cfg_align_tag_offset = align_tag_offset_reg;
  assign cfg_align_error_mask = align_error_mask_reg;
  assign cfg_align_bit_mask = align_bit_mask_reg;
  assign cfg_rgen_seed = rgen_seed_reg;
  assign cfg_rgen_thresh = rgen_thresh_reg;
  assign cfg_pgen_period = pgen_period_reg;
  assign cfg_pgen_start = pgen_start_reg;
  assign cfg_readout_busy_en = readout_busy_en_reg;
  assign cfg_orbit_busy_en = orbit_busy_en_reg;
  assign cfg_ecr_guard_en = ecr_guard_en_reg;
  assign cfg_bucket_mask = bucket_mask_reg;
  assign cfg_busy_mask = busy_mask_reg;
  assign cfg_deadtime = deadtime_reg;
  assign cfg_bucket_limit = bucket_limit_reg;
  assign cfg_bucket_window = bucket_window_reg;
  assign cfg_port_partition = port_partition_reg;
  assign cfg_cal_group = cal_group_reg;
  assign cfg_cal_enable = cal_enable_reg;
  assign cfg_cal_modulus = cal_modulus_reg;
  assign cfg_cal_turn = cal_turn_reg;
  assign cfg_cal_requesters = cal_requesters_reg;
  assign cfg_ro_window = ro_window_reg;
  assign cfg_ro_enable = ro_enable_reg;
  assign cfg_hist_sel = hist_sel_reg;
  assign cfg_hot_enable = hot_enable_reg;
  assign cfg_hot_group = hot_group_reg;
  assign cfg_hot_shift = hot_shift_reg;
  assign cfg_hot_window = hot_window_reg;

endmodule
