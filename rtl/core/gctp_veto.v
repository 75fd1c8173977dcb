// Per-partition dead-time and vetoes, L1A, TAV and trigger type.
module gctp_veto #(
    parameter integer ITEMS = 1024,
    parameter integer PARTS = 4,
    parameter integer BUSY_INPUTS = 32,
    parameter integer STANDALONE = 0
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire [6:0] blk_swap,

    // DECISION STAGE, EVENT c-2 IN LOCAL CROSSING c
    input wire dec_valid,
    input wire dec_blk_first,
    input wire [PARTS-1:0] dec_ecr_guard,
    input wire dec_orbit_busy,

    // HOST TABLE ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // TAP STREAM IN
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tap_blk_first,

    // BUSY
    input wire [BUSY_INPUTS-1:0] busy_sync,
    input wire readout_busy,

    // SHADOW CONFIGURATION
    input wire [PARTS-1:0] cfg_readout_busy_en,
    input wire [PARTS-1:0] cfg_orbit_busy_en,
    input wire [PARTS-1:0] cfg_ecr_guard_en,
    input wire [4*PARTS-1:0] cfg_bucket_mask,
    input wire [BUSY_INPUTS*PARTS-1:0] cfg_busy_mask,
    input wire [16*PARTS-1:0] cfg_deadtime,
    input wire [24*PARTS-1:0] cfg_bucket_limit,
    input wire [64*PARTS-1:0] cfg_bucket_window,

    // IMMEDIATE CONFIGURATION
    input wire [PARTS-1:0] cfg_ondemand,

    // RESULTS, EVENT n IN LOCAL CROSSING n+3
    output wire [  PARTS-1:0] res_l1a,
    output wire [8*PARTS-1:0] res_ttype,
    output wire [  PARTS-1:0] res_tap_or,
    output wire [  PARTS-1:0] res_veto,
    output wire [7*PARTS-1:0] res_veto_src,

    // TAV STREAM, EVENT n IN LOCAL CROSSING n+3
    output wire tav_valid,
    output wire [2:0] tav_slot,
    output wire [ITEMS/8-1:0] tav_bits,

    // BUSY SAMPLE OF LOCAL CROSSING c, FOR THE DECISION OF EVENT c-2
    output wire [BUSY_INPUTS-1:0] busy_sample,

    // SLAVE MODE DECISION OF EVENT c-2, STAND-ALONE BUILD
    input wire slave_dec_active,
    input wire slave_dec_l1a,
    input wire [7:0] slave_dec_ttype
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = ITEMS / GCTP_SLOTS;
  localparam integer GROUP_LANES = 16;
  localparam integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam integer PART_CODES = 4;
  localparam integer MASK_W = GCTP_BUCKETS;
  localparam integer LIMITS_W = GCTP_BUCKETS * GCTP_BUCKET_LIMIT_W;
  localparam integer WINDOWS_W = GCTP_BUCKETS * GCTP_BUCKET_WIN_W;

  // Phases of the decision crossing. The TAP stream of event n ends by phase 6 of local crossing
  // n+2, and its three pipeline stages are through by phase 9, where the decision is taken.
  localparam [GCTP_PHASE_W-1:0] PHASE_SAMPLE = 0;
  localparam [GCTP_PHASE_W-1:0] PHASE_SELECT = 1;
  localparam [GCTP_PHASE_W-1:0] PHASE_COMPARE = 2;
  localparam [GCTP_PHASE_W-1:0] PHASE_SOURCES = 3;
  localparam [GCTP_PHASE_W-1:0] PHASE_TAV_END = 8;
  localparam [GCTP_PHASE_W-1:0] PHASE_DECIDE = 9;

  localparam [GCTP_SLOT_W-1:0] SLOT_FIRST = 0;
  localparam [GCTP_SLOT_W-1:0] SLOT_LAST = {GCTP_SLOT_W{1'b1}};

  // STAGE STROBES
  wire sample_stage = phase_locked & (phase == PHASE_SAMPLE);
  wire select_stage = phase_locked & (phase == PHASE_SELECT);
  wire compare_stage = phase_locked & (phase == PHASE_COMPARE);
  wire source_stage = phase_locked & (phase == PHASE_SOURCES);
  wire decide = phase_locked & (phase == PHASE_DECIDE);
  wire tav_stage = phase_locked & (phase < PHASE_TAV_END);

  // ACTIVE CONFIGURATION
  reg [PARTS-1:0] act_readout_busy_en_reg;
  reg [PARTS-1:0] act_orbit_busy_en_reg;
  reg [PARTS-1:0] act_ecr_guard_en_reg;
  reg [MASK_W*PARTS-1:0] act_bucket_mask_reg;
  reg [BUSY_INPUTS*PARTS-1:0] act_busy_mask_reg;
  reg [GCTP_DEADTIME_W*PARTS-1:0] act_deadtime_reg;
  reg [LIMITS_W*PARTS-1:0] act_bucket_limit_reg;
  reg [WINDOWS_W*PARTS-1:0] act_bucket_window_reg;

  wire regs_load = sample_stage & dec_valid & dec_blk_first & blk_swap[GCTP_GRP_REGS];

  always @(posedge clk) begin
    if (!rst_n) begin
      act_readout_busy_en_reg <= {PARTS{1'b0}};
      act_orbit_busy_en_reg <= {PARTS{1'b0}};
      act_ecr_guard_en_reg <= {PARTS{1'b0}};
      act_bucket_mask_reg <= {MASK_W * PARTS{1'b0}};
      act_busy_mask_reg <= {BUSY_INPUTS * PARTS{1'b0}};
      act_deadtime_reg <= {GCTP_DEADTIME_W * PARTS{1'b0}};
      act_bucket_limit_reg <= {LIMITS_W * PARTS{1'b0}};
      act_bucket_window_reg <= {WINDOWS_W * PARTS{1'b0}};
    end else if (regs_load) begin
      act_readout_busy_en_reg <= cfg_readout_busy_en;
      act_orbit_busy_en_reg <= cfg_orbit_busy_en;
      act_ecr_guard_en_reg <= cfg_ecr_guard_en;
      act_bucket_mask_reg <= cfg_bucket_mask;
      act_busy_mask_reg <= cfg_busy_mask;
      act_deadtime_reg <= cfg_deadtime;
      act_bucket_limit_reg <= cfg_bucket_limit;
      act_bucket_window_reg <= cfg_bucket_window;
    end
  end

  // BUSY SAMPLES
  reg [BUSY_INPUTS-1:0] busy_sample_reg;
  reg [PARTS-1:0] ondemand_sample_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_sample_reg <= {BUSY_INPUTS{1'b0}};
      ondemand_sample_reg <= {PARTS{1'b0}};
    end else if (sample_stage) begin
      busy_sample_reg <= busy_sync;
      ondemand_sample_reg <= cfg_ondemand;
    end
  end

  // EVENT TICK
  reg [GCTP_TICK_W-1:0] tick_reg;
  reg [GCTP_TICK_W-1:0] tick_plus_reg;  // tick_reg + 1 from the cycle after each change

  // The tick steps at most once a crossing, so its increment is registered a cycle ahead and the
  // decision strobe only selects it.
  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg <= {GCTP_TICK_W{1'b0}};
      tick_plus_reg <= {{(GCTP_TICK_W - 1) {1'b0}}, 1'b1};
    end else begin
      tick_plus_reg <= tick_reg + 1'b1;
      if (decide && dec_valid) begin
        tick_reg <= tick_plus_reg;
      end
    end
  end

  // ITEM BANK
  reg  item_bank_reg;
  wire item_flip = tap_valid & (tap_slot == SLOT_FIRST) & tap_blk_first & blk_swap[GCTP_GRP_ITEM];
  wire item_bank_next = item_bank_reg ^ item_flip;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_bank_reg <= 1'b0;
    end else begin
      item_bank_reg <= item_bank_next;
    end
  end

  // TAP BEAT CAPTURE
  reg beat_valid_reg;
  reg [GCTP_SLOT_W-1:0] beat_slot_reg;
  reg [LANES-1:0] beat_bits_reg;
  reg beat_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_slot_reg  <= {GCTP_SLOT_W{1'b0}};
      beat_bits_reg  <= {LANES{1'b0}};
      beat_bank_reg  <= 1'b0;
    end else begin
      beat_valid_reg <= tap_valid;
      if (tap_valid) begin
        beat_slot_reg <= tap_slot;
        beat_bits_reg <= tap_bits;
        beat_bank_reg <= item_bank_next;
      end
    end
  end

  // ITEM_OUTPUT TABLE
  wire [LANES-1:0] tap_enable;
  wire [GCTP_PART_W*LANES-1:0] tap_partition;
  wire [GCTP_TTYPE_W*LANES-1:0] tap_ttype;
  wire [LANES-1:0] tav_enable;
  wire [GCTP_PART_W*LANES-1:0] tav_partition;
  reg tav_bank_reg;

  gctp_veto_table #(
      .ITEMS(ITEMS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .shadow_bank(~item_bank_reg),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .tap_row({beat_bank_reg, beat_slot_reg}),
      .tap_enable(tap_enable),
      .tap_partition(tap_partition),
      .tap_ttype(tap_ttype),
      .tav_row({tav_bank_reg, phase[GCTP_SLOT_W-1:0]}),
      .tav_enable(tav_enable),
      .tav_partition(tav_partition)
  );

  // TAP PARTITION OR PER LANE GROUP
  reg [PARTS*GROUPS-1:0] group_tap_next;
  reg [GCTP_TTYPE_W*PARTS*GROUPS-1:0] group_ttype_next;
  reg [PARTS*GROUPS-1:0] group_tap_reg;
  reg [GCTP_TTYPE_W*PARTS*GROUPS-1:0] group_ttype_reg;
  reg group_valid_reg;
  reg [GCTP_SLOT_W-1:0] group_slot_reg;
  reg [LANES-1:0] group_bits_reg;
  reg group_bank_reg;
  integer g;
  integer k;
  integer q;
  integer lane;

  always @(*) begin
    group_tap_next   = {PARTS * GROUPS{1'b0}};
    group_ttype_next = {GCTP_TTYPE_W * PARTS * GROUPS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (k = 0; k < GROUP_LANES; k = k + 1) begin
        lane = g * GROUP_LANES + k;
        if (lane < LANES) begin
          for (q = 0; q < PARTS; q = q + 1) begin
            if (beat_bits_reg[lane] && tap_enable[lane] && (tap_partition[GCTP_PART_W*lane+:GCTP_PART_W] == q[GCTP_PART_W-1:0])) begin
              group_tap_next[q*GROUPS+g] = 1'b1;
              group_ttype_next[GCTP_TTYPE_W*(q*GROUPS+g)+:GCTP_TTYPE_W] =
                  group_ttype_next[GCTP_TTYPE_W*(q*GROUPS+g)+:GCTP_TTYPE_W] |
                  tap_ttype[GCTP_TTYPE_W*lane+:GCTP_TTYPE_W];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group_valid_reg <= 1'b0;
      group_slot_reg  <= {GCTP_SLOT_W{1'b0}};
      group_tap_reg   <= {PARTS * GROUPS{1'b0}};
      group_ttype_reg <= {GCTP_TTYPE_W * PARTS * GROUPS{1'b0}};
      group_bits_reg  <= {LANES{1'b0}};
      group_bank_reg  <= 1'b0;
    end else begin
      group_valid_reg <= beat_valid_reg;
      if (beat_valid_reg) begin
        group_slot_reg  <= beat_slot_reg;
        group_tap_reg   <= group_tap_next;
        group_ttype_reg <= group_ttype_next;
        group_bits_reg  <= beat_bits_reg;
        group_bank_reg  <= beat_bank_reg;
      end
    end
  end

  // TAP OR OVER THE EIGHT SLOTS
  // The done registers hold event n from three cycles after its slot 7 beat until the next event
  // ends. For slot 7 at cycle 17 to 26 of local crossing n this always covers the decision at
  // phase 9 of crossing n+2, whatever the fixed latency of the stream.
  reg [PARTS-1:0] slot_tap;
  reg [GCTP_TTYPE_W*PARTS-1:0] slot_ttype;
  reg [PARTS-1:0] partial_tap_reg;
  reg [GCTP_TTYPE_W*PARTS-1:0] partial_ttype_reg;
  reg [PARTS-1:0] done_tap_reg;
  reg [GCTP_TTYPE_W*PARTS-1:0] done_ttype_reg;
  reg done_half_reg;
  reg done_bank_reg;
  reg store_half_reg;
  wire [PARTS-1:0] partial_tap_next;
  wire [GCTP_TTYPE_W*PARTS-1:0] partial_ttype_next;
  wire partial_restart = (group_slot_reg == SLOT_FIRST);

  always @(*) begin
    slot_tap   = {PARTS{1'b0}};
    slot_ttype = {GCTP_TTYPE_W * PARTS{1'b0}};
    for (q = 0; q < PARTS; q = q + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        slot_tap[q] = slot_tap[q] | group_tap_reg[q*GROUPS+g];
        slot_ttype[GCTP_TTYPE_W*q+:GCTP_TTYPE_W] = slot_ttype[GCTP_TTYPE_W*q+:GCTP_TTYPE_W] |
            group_ttype_reg[GCTP_TTYPE_W*(q*GROUPS+g)+:GCTP_TTYPE_W];
      end
    end
  end

  assign partial_tap_next = (partial_restart ? {PARTS{1'b0}} : partial_tap_reg) | slot_tap;
  assign partial_ttype_next = (partial_restart ? {GCTP_TTYPE_W * PARTS{1'b0}} : partial_ttype_reg) | slot_ttype;

  always @(posedge clk) begin
    if (!rst_n) begin
      partial_tap_reg <= {PARTS{1'b0}};
      partial_ttype_reg <= {GCTP_TTYPE_W * PARTS{1'b0}};
      done_tap_reg <= {PARTS{1'b0}};
      done_ttype_reg <= {GCTP_TTYPE_W * PARTS{1'b0}};
      done_half_reg <= 1'b0;
      done_bank_reg <= 1'b0;
      store_half_reg <= 1'b0;
    end else if (group_valid_reg) begin
      partial_tap_reg   <= partial_tap_next;
      partial_ttype_reg <= partial_ttype_next;
      if (group_slot_reg == SLOT_LAST) begin
        done_tap_reg   <= partial_tap_next;
        done_ttype_reg <= partial_ttype_next;
        done_half_reg  <= store_half_reg;
        done_bank_reg  <= group_bank_reg;
        store_half_reg <= ~store_half_reg;
      end
    end
  end

  // TAP BITS KEPT FOR TAV, TWO EVENTS DEEP
  // Event n+2 overwrites the rows of event n. Its slot s arrives no earlier than cycle 8+s of its
  // own crossing, so it lands after slot s of event n has been read for TAV.
  wire [2*GCTP_SLOTS*LANES-1:0] tap_store_flat;
  wire [GCTP_SLOT_W:0] store_row = {store_half_reg, group_slot_reg};

  genvar row;
  generate
    for (row = 0; row < 2 * GCTP_SLOTS; row = row + 1) begin : g_store
      reg [LANES-1:0] bits_reg;

      always @(posedge clk) begin
        if (group_valid_reg && store_row == row) bits_reg <= group_bits_reg;
      end

      assign tap_store_flat[LANES*row+:LANES] = bits_reg;
    end
  endgenerate

  // SLAVE MODE
  // In the stand-alone build the upstream L1A replaces the decision of partition 0.
  wire [  PARTS-1:0] slave_active;
  wire [  PARTS-1:0] slave_l1a;
  wire [8*PARTS-1:0] slave_ttype;

  generate
    if (STANDALONE != 0) begin : g_slave
      genvar q_slave;
      for (q_slave = 0; q_slave < PARTS; q_slave = q_slave + 1) begin : g_part_slave
        if (q_slave == 0) begin : g_first
          assign slave_active[q_slave] = slave_dec_active;
          assign slave_l1a[q_slave] = slave_dec_l1a;
          assign slave_ttype[GCTP_TTYPE_W*q_slave+:GCTP_TTYPE_W] = slave_dec_ttype;
        end else begin : g_other
          assign slave_active[q_slave] = 1'b0;
          assign slave_l1a[q_slave] = 1'b0;
          assign slave_ttype[GCTP_TTYPE_W*q_slave+:GCTP_TTYPE_W] = {GCTP_TTYPE_W{1'b0}};
        end
      end
    end else begin : g_local
      assign slave_active = {PARTS{1'b0}};
      assign slave_l1a = {PARTS{1'b0}};
      assign slave_ttype = {8 * PARTS{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_slave = ^{slave_dec_active, slave_dec_l1a, slave_dec_ttype};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // PARTITIONS
  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      gctp_veto_partition #(
          .BUSY_INPUTS(BUSY_INPUTS)
      ) u_partition (
          .clk(clk),
          .rst_n(rst_n),
          .select_stage(select_stage),
          .compare_stage(compare_stage),
          .source_stage(source_stage),
          .decide(decide),
          .dec_valid(dec_valid),
          .dec_ecr_guard(dec_ecr_guard[p]),
          .dec_orbit_busy(dec_orbit_busy),
          .tick(tick_reg),
          .tap_or(done_tap_reg[p]),
          .tap_ttype(done_ttype_reg[GCTP_TTYPE_W*p+:GCTP_TTYPE_W]),
          .busy_sample(busy_sample_reg),
          .ondemand_sample(ondemand_sample_reg[p]),
          .readout_busy(readout_busy),
          .readout_busy_en(act_readout_busy_en_reg[p]),
          .orbit_busy_en(act_orbit_busy_en_reg[p]),
          .ecr_guard_en(act_ecr_guard_en_reg[p]),
          .bucket_mask(act_bucket_mask_reg[MASK_W*p+:MASK_W]),
          .busy_mask(act_busy_mask_reg[BUSY_INPUTS*p+:BUSY_INPUTS]),
          .deadtime(act_deadtime_reg[GCTP_DEADTIME_W*p+:GCTP_DEADTIME_W]),
          .bucket_limit(act_bucket_limit_reg[LIMITS_W*p+:LIMITS_W]),
          .bucket_window(act_bucket_window_reg[WINDOWS_W*p+:WINDOWS_W]),
          .res_l1a(res_l1a[p]),
          .res_ttype(res_ttype[GCTP_TTYPE_W*p+:GCTP_TTYPE_W]),
          .res_tap_or(res_tap_or[p]),
          .res_veto(res_veto[p]),
          .res_veto_src(res_veto_src[GCTP_VETO_SRCS*p+:GCTP_VETO_SRCS]),
          .slave_active(slave_active[p]),
          .slave_l1a(slave_l1a[p]),
          .slave_ttype(slave_ttype[GCTP_TTYPE_W*p+:GCTP_TTYPE_W])
      );
    end
  endgenerate

  // TAV STREAM
  // Slot s of event n is formed at phase s of local crossing n+3 and leaves at phase s+1. A
  // partition's TAV items are exactly its TAP items when it has an L1A.
  reg tav_half_reg;
  reg tav_valid_reg;
  reg [GCTP_SLOT_W-1:0] tav_slot_reg;
  reg [LANES-1:0] tav_bits_reg;
  reg [LANES-1:0] tav_bits_next;
  wire [GCTP_SLOT_W:0] tav_row = {tav_half_reg, phase[GCTP_SLOT_W-1:0]};
  wire [LANES-1:0] tav_tap = tap_store_flat[LANES*tav_row+:LANES];
  reg [PART_CODES-1:0] l1a_by_code;

  always @(*) begin
    for (q = 0; q < PART_CODES; q = q + 1) begin
      l1a_by_code[q] = (q < PARTS) ? res_l1a[q%PARTS] : 1'b0;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      tav_bits_next[lane] = tav_tap[lane] & tav_enable[lane] &
          l1a_by_code[tav_partition[GCTP_PART_W*lane+:GCTP_PART_W]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tav_half_reg <= 1'b0;
      tav_bank_reg <= 1'b0;
    end else if (decide) begin
      tav_half_reg <= done_half_reg;
      tav_bank_reg <= done_bank_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tav_valid_reg <= 1'b0;
      tav_slot_reg  <= {GCTP_SLOT_W{1'b0}};
      tav_bits_reg  <= {LANES{1'b0}};
    end else begin
      tav_valid_reg <= tav_stage;
      if (tav_stage) begin
        tav_slot_reg <= phase[GCTP_SLOT_W-1:0];
        tav_bits_reg <= tav_bits_next;
      end
    end
  end

  assign busy_sample = busy_sample_reg;
  assign tav_valid = tav_valid_reg;
  assign tav_slot = tav_slot_reg;
  assign tav_bits = tav_bits_reg;

endmodule
