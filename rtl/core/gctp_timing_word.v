// Event pipeline of the timing generator, from the BCR to the timing words.
module gctp_timing_word #(
    parameter integer PARTS = 4,
    parameter integer TW_PORTS = 32,
    parameter integer STANDALONE = 0
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire        tick,
    input wire        step,
    input wire        last,
    input wire        xing_valid,
    input wire [11:0] xing_bcid,
    input wire        orbit_busy,
    input wire        blk_first,
    input wire [ 6:0] blk_swap,

    // CURRENT CROSSING, VALID AT STEP
    input wire [PARTS-1:0] ecr,
    input wire [PARTS-1:0] guard,

    // DECISION STAGE, EVENT c-2 IN LOCAL CROSSING c
    output wire             dec_valid,
    output wire             dec_blk_first,
    output wire [PARTS-1:0] dec_ecr_guard,
    output wire             dec_orbit_busy,

    // VETO RESULTS, EVENT n IN LOCAL CROSSING n+3
    input wire [  PARTS-1:0] res_l1a,
    input wire [8*PARTS-1:0] res_ttype,

    // CALIBRATION TYPES, EVENT n IN LOCAL CROSSING n
    input wire [3*TW_PORTS-1:0] cal_type,

    // SLAVE MODE FIELDS, EVENT c-3 IN LOCAL CROSSING c
    input wire slave_res_active,
    input wire slave_res_bcr,
    input wire slave_res_ecr,

    // CONFIGURATION
    input wire [          11:0] cfg_bcr_crossing,
    input wire                  cfg_bcr_periodic,
    input wire                  cmd_bcr_request,
    input wire [2*TW_PORTS-1:0] cfg_port_partition,

    // STATUS
    output wire                st_bcr_pending,
    output wire [32*PARTS-1:0] st_l1id,

    // L1ID OF AN L1A OF EVENT c-4 IN LOCAL CROSSING c
    output wire [32*PARTS-1:0] rec_l1id,

    // TIMING WORDS
    output wire                   m_tw_valid,
    output wire [16*TW_PORTS-1:0] m_tw_data
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PART_SLOTS = 1 << GCTP_PART_W;  // partition field values
  localparam integer CAL_W = GCTP_CAL_TYPE_W * TW_PORTS;
  localparam integer MAP_W = GCTP_PART_W * TW_PORTS;
  localparam integer EARLY_STAGES = GCTP_DEC_XING;  // events c-0 to c-2
  localparam integer LATE_STAGES = GCTP_LATENCY - GCTP_DEC_XING;  // events c-3 to c-7

  // BCR
  reg  [11:0] bcr_crossing_reg;
  reg         bcr_enable_reg;
  reg         bcr_pending_reg;

  wire        bcr_fire = xing_valid && bcr_enable_reg && (xing_bcid == bcr_crossing_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      bcr_crossing_reg <= 12'd0;
      bcr_enable_reg   <= 1'b0;
      bcr_pending_reg  <= 1'b0;
    end else begin
      // settings and request as they stand at phase 0
      if (tick) begin
        bcr_crossing_reg <= cfg_bcr_crossing;
        bcr_enable_reg   <= cfg_bcr_periodic || bcr_pending_reg || cmd_bcr_request;
      end
      bcr_pending_reg <= (bcr_pending_reg && !(step && bcr_fire)) || cmd_bcr_request;
    end
  end

  // EARLY STAGES, EVENTS c TO c-2
  reg [EARLY_STAGES-1:0] early_valid_reg;
  reg [EARLY_STAGES-1:0] early_bcr_reg;
  reg [EARLY_STAGES-1:0] early_first_reg;
  reg [EARLY_STAGES-1:0] early_load_reg;
  reg [EARLY_STAGES-1:0] early_busy_reg;
  reg [PARTS-1:0] early_ecr_reg[0:EARLY_STAGES-1];
  reg [PARTS-1:0] early_guard_reg[0:EARLY_STAGES-1];
  reg [CAL_W-1:0] early_cal_reg[0:EARLY_STAGES-1];

  // LATE STAGES, EVENTS c-3 TO c-7
  reg [LATE_STAGES-1:0] late_valid_reg;
  reg [LATE_STAGES-1:0] late_bcr_reg;
  reg [LATE_STAGES-1:0] late_load_reg;
  reg [PARTS-1:0] late_ecr_reg[0:LATE_STAGES-1];
  reg [PARTS-1:0] late_l1a_reg[0:LATE_STAGES-1];
  reg [8*PARTS-1:0] late_ttype_reg[0:LATE_STAGES-1];
  reg [CAL_W-1:0] late_cal_reg[0:LATE_STAGES-1];

  wire load_map = blk_first && blk_swap[GCTP_GRP_REGS];
  wire oldest_valid = early_valid_reg[EARLY_STAGES-1];
  wire [PARTS-1:0] oldest_ecr;
  wire oldest_bcr;

  // SLAVE MODE
  // In the stand-alone build the upstream word's BCR and ECR replace the local ones of an event in
  // slave mode, in time for its L1ID update.
  generate
    if (STANDALONE != 0) begin : g_slave
      assign oldest_ecr = slave_res_active ? {PARTS{slave_res_ecr}} : early_ecr_reg[EARLY_STAGES-1];
      assign oldest_bcr = slave_res_active ? slave_res_bcr : early_bcr_reg[EARLY_STAGES-1];
    end else begin : g_local
      assign oldest_ecr = early_ecr_reg[EARLY_STAGES-1];
      assign oldest_bcr = early_bcr_reg[EARLY_STAGES-1];

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_slave = ^{slave_res_active, slave_res_bcr, slave_res_ecr};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate
  wire [PARTS-1:0] oldest_l1a = res_l1a & {PARTS{oldest_valid}};

  integer stage;
  integer partition;

  always @(posedge clk) begin
    if (!rst_n) begin
      early_valid_reg <= {EARLY_STAGES{1'b0}};
      early_bcr_reg   <= {EARLY_STAGES{1'b0}};
      early_first_reg <= {EARLY_STAGES{1'b0}};
      early_load_reg  <= {EARLY_STAGES{1'b0}};
      early_busy_reg  <= {EARLY_STAGES{1'b0}};
      late_valid_reg  <= {LATE_STAGES{1'b0}};
      late_bcr_reg    <= {LATE_STAGES{1'b0}};
      late_load_reg   <= {LATE_STAGES{1'b0}};
      for (stage = 0; stage < EARLY_STAGES; stage = stage + 1) begin
        early_ecr_reg[stage]   <= {PARTS{1'b0}};
        early_guard_reg[stage] <= {PARTS{1'b0}};
        early_cal_reg[stage]   <= {CAL_W{1'b0}};
      end
      for (stage = 0; stage < LATE_STAGES; stage = stage + 1) begin
        late_ecr_reg[stage]   <= {PARTS{1'b0}};
        late_l1a_reg[stage]   <= {PARTS{1'b0}};
        late_ttype_reg[stage] <= {8 * PARTS{1'b0}};
        late_cal_reg[stage]   <= {CAL_W{1'b0}};
      end
    end else if (step) begin
      // merge the veto results of event c-3
      late_valid_reg  <= {late_valid_reg[LATE_STAGES-2:0], oldest_valid};
      late_bcr_reg    <= {late_bcr_reg[LATE_STAGES-2:0], oldest_bcr};
      late_load_reg   <= {late_load_reg[LATE_STAGES-2:0], early_load_reg[EARLY_STAGES-1]};
      late_ecr_reg[0] <= oldest_ecr;
      late_l1a_reg[0] <= oldest_l1a;
      late_cal_reg[0] <= early_cal_reg[EARLY_STAGES-1];
      for (partition = 0; partition < PARTS; partition = partition + 1) begin
        late_ttype_reg[0][8*partition+:8] <= res_ttype[8*partition+:8] & {8{oldest_l1a[partition]}};
      end
      for (stage = 1; stage < LATE_STAGES; stage = stage + 1) begin
        late_ecr_reg[stage]   <= late_ecr_reg[stage-1];
        late_l1a_reg[stage]   <= late_l1a_reg[stage-1];
        late_ttype_reg[stage] <= late_ttype_reg[stage-1];
        late_cal_reg[stage]   <= late_cal_reg[stage-1];
      end

      // event c enters
      early_valid_reg <= {early_valid_reg[EARLY_STAGES-2:0], xing_valid};
      early_bcr_reg <= {early_bcr_reg[EARLY_STAGES-2:0], bcr_fire};
      early_first_reg <= {early_first_reg[EARLY_STAGES-2:0], blk_first};
      early_load_reg <= {early_load_reg[EARLY_STAGES-2:0], load_map};
      early_busy_reg <= {early_busy_reg[EARLY_STAGES-2:0], orbit_busy};
      early_ecr_reg[0] <= ecr;
      early_guard_reg[0] <= guard;
      early_cal_reg[0] <= cal_type;
      for (stage = 1; stage < EARLY_STAGES; stage = stage + 1) begin
        early_ecr_reg[stage]   <= early_ecr_reg[stage-1];
        early_guard_reg[stage] <= early_guard_reg[stage-1];
        early_cal_reg[stage]   <= early_cal_reg[stage-1];
      end
    end
  end

  // L1ID
  reg [GCTP_ECRCNT_W-1:0] ecr_count_reg[0:PARTS-1];
  reg [GCTP_EVCNT_W-1:0] event_count_reg[0:PARTS-1];
  reg [GCTP_EVCNT_W-1:0] event_count_plus_reg[0:PARTS-1];
  reg [32*PARTS-1:0] rec_l1id_step_reg;
  reg [32*PARTS-1:0] rec_l1id_reg;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_l1id
      wire ecr_here = step && oldest_ecr[part];
      wire l1a_here = step && oldest_l1a[part];

      always @(posedge clk) begin
        if (!rst_n) begin
          ecr_count_reg[part]        <= {GCTP_ECRCNT_W{1'b0}};
          event_count_reg[part]      <= {GCTP_EVCNT_W{1'b0}};
          event_count_plus_reg[part] <= {{(GCTP_EVCNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          // The event count changes only in phase 1, so its increment is registered a cycle ahead
          // and the step only selects it.
          event_count_plus_reg[part] <= event_count_reg[part] + 1'b1;

          if (ecr_here) begin
            ecr_count_reg[part] <= ecr_count_reg[part] + 1'b1;
          end
          // an L1A on the ECR crossing takes event count 0
          if (ecr_here && l1a_here) begin
            event_count_reg[part] <= {{(GCTP_EVCNT_W - 1) {1'b0}}, 1'b1};
          end else if (ecr_here) begin
            event_count_reg[part] <= {GCTP_EVCNT_W{1'b0}};
          end else if (l1a_here) begin
            event_count_reg[part] <= event_count_plus_reg[part];
          end
        end
      end

      assign st_l1id[32*part+:32] = {ecr_count_reg[part], event_count_reg[part]};

      // record L1ID, taken at the step that counts the event and held for its next crossing
      always @(posedge clk) begin
        if (!rst_n) begin
          rec_l1id_step_reg[32*part+:32] <= 32'd0;
          rec_l1id_reg[32*part+:32] <= 32'd0;
        end else begin
          if (step) begin
            rec_l1id_step_reg[32*part+:32] <= ecr_here ?
                {ecr_count_reg[part] + 1'b1, {GCTP_EVCNT_W{1'b0}}} :
                {ecr_count_reg[part], event_count_reg[part]};
          end
          if (last) begin
            rec_l1id_reg[32*part+:32] <= rec_l1id_step_reg[32*part+:32];
          end
        end
      end
    end
  endgenerate

  assign rec_l1id = rec_l1id_reg;

  // PORT MAP
  // The map of a block is taken from the shadow in its first crossing, inside the hold window, and
  // made active for the word of its first event eight crossings later.
  reg [MAP_W-1:0] map_staged_reg;
  reg [MAP_W-1:0] map_active_reg;

  wire oldest_load = late_load_reg[LATE_STAGES-1];
  wire [MAP_W-1:0] map_used = oldest_load ? map_staged_reg : map_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_staged_reg <= {MAP_W{1'b0}};
      map_active_reg <= {MAP_W{1'b0}};
    end else begin
      if (step && load_map) begin
        map_staged_reg <= cfg_port_partition;
      end
      if (last) begin
        map_active_reg <= map_used;
      end
    end
  end

  // TIMING WORDS
  wire [PART_SLOTS-1:0] word_l1a;
  wire [PART_SLOTS-1:0] word_ecr;
  wire [8*PART_SLOTS-1:0] word_ttype;
  wire word_valid = late_valid_reg[LATE_STAGES-1];
  wire word_bcr = late_bcr_reg[LATE_STAGES-1];
  wire [CAL_W-1:0] word_cal = late_cal_reg[LATE_STAGES-1];

  // partition numbers beyond the build read as a partition without triggers
  generate
    for (part = 0; part < PART_SLOTS; part = part + 1) begin : g_slot
      if (part < PARTS) begin : g_used
        assign word_l1a[part] = late_l1a_reg[LATE_STAGES-1][part];
        assign word_ecr[part] = late_ecr_reg[LATE_STAGES-1][part];
        assign word_ttype[8*part+:8] = late_ttype_reg[LATE_STAGES-1][8*part+:8];
      end else begin : g_empty
        assign word_l1a[part] = 1'b0;
        assign word_ecr[part] = 1'b0;
        assign word_ttype[8*part+:8] = 8'd0;
      end
    end
  endgenerate

  reg [16*TW_PORTS-1:0] tw_data_reg;
  reg tw_valid_reg;
  wire [16*TW_PORTS-1:0] tw_data_next;

  genvar port;
  generate
    for (port = 0; port < TW_PORTS; port = port + 1) begin : g_port
      wire [GCTP_PART_W-1:0] owner = map_used[GCTP_PART_W*port+:GCTP_PART_W];
      wire [  GCTP_TW_W-1:0] word;

      assign word[GCTP_TW_L1A] = word_l1a[owner];
      assign word[GCTP_TW_PART_LO+:GCTP_PART_W] = owner;
      assign word[GCTP_TW_TTYPE_LO+:GCTP_TTYPE_W] = word_ttype[8*owner+:8];
      assign word[GCTP_TW_BCR] = word_bcr;
      assign word[GCTP_TW_ECR] = word_ecr[owner];
      assign word[GCTP_TW_CAL_LO+:GCTP_CAL_TYPE_W] = word_cal[GCTP_CAL_TYPE_W*port+:GCTP_CAL_TYPE_W];

      assign tw_data_next[16*port+:16] = word_valid ? word : 16'd0;
    end
  endgenerate

  // DECISION STAGE
  reg dec_valid_reg;
  reg dec_first_reg;
  reg dec_busy_reg;
  reg [PARTS-1:0] dec_guard_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tw_data_reg   <= {16 * TW_PORTS{1'b0}};
      tw_valid_reg  <= 1'b0;
      dec_valid_reg <= 1'b0;
      dec_first_reg <= 1'b0;
      dec_busy_reg  <= 1'b0;
      dec_guard_reg <= {PARTS{1'b0}};
    end else begin
      tw_valid_reg <= last;
      if (last) begin
        tw_data_reg   <= tw_data_next;
        dec_valid_reg <= early_valid_reg[EARLY_STAGES-2];
        dec_first_reg <= early_first_reg[EARLY_STAGES-2];
        dec_busy_reg  <= early_busy_reg[EARLY_STAGES-2];
        dec_guard_reg <= early_guard_reg[EARLY_STAGES-2];
      end
    end
  end

  // OUTPUTS
  assign dec_valid      = dec_valid_reg;
  assign dec_blk_first  = dec_first_reg;
  assign dec_ecr_guard  = dec_guard_reg;
  assign dec_orbit_busy = dec_busy_reg;
  assign st_bcr_pending = bcr_pending_reg;
  assign m_tw_valid     = tw_valid_reg && rst_n;
  assign m_tw_data      = tw_data_reg;

endmodule
