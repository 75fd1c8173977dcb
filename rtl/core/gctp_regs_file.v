// Address decode, immediate registers and read multiplexer of the control port.
module gctp_regs_file #(
    parameter integer ITEMS = 1024,
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32,
    parameter integer STANDALONE = 0
) (
    input wire clk,
    input wire rst_n,

    // ACCESS
    input wire load,  // latch the decode of load_addr
    input wire [17:0] load_addr,
    output wire sel_register,
    output wire sel_table,
    output wire sel_read_only,
    output wire sel_held,
    output wire sel_seed,
    output wire [1:0] sel_unit,
    input wire commit,  // write takes effect at this edge
    input wire [31:0] wdata,
    input wire [3:0] wstrb,
    output wire [31:0] rdata,
    output wire irq,

    // SHADOWED REGISTERS
    output wire [5:0] shadow_index,
    output wire select_align_cfg,
    output wire select_align_mask,
    output wire select_rgen_seed,
    output wire select_rgen_thresh,
    output wire select_pgen_period,
    output wire select_pgen_start,
    output wire select_part_ctrl,
    output wire select_busy_mask,
    output wire select_deadtime,
    output wire select_bucket,
    output wire select_port_partition,
    output wire select_cal_ctrl,
    output wire select_cal_turn,
    output wire select_cal_enable,
    output wire select_ro_ctrl,
    output wire select_hist_sel,
    input wire [31:0] shadow_rdata,

    // TIMING GENERATOR
    output wire [3:0] cfg_relock_count,
    output wire [11:0] cfg_bcr_crossing,
    output wire cfg_bcr_periodic,
    output wire cmd_bcr_request,
    output wire [12*PARTS-1:0] cfg_ecr_crossing,
    output wire [PARTS-1:0] cfg_ecr_periodic,
    output wire [PARTS-1:0] cmd_ecr_request,
    output wire [16*PARTS-1:0] cfg_ecr_period,
    output wire [8*PARTS-1:0] cfg_ecr_guard_before,
    output wire [8*PARTS-1:0] cfg_ecr_guard_after,
    output wire cfg_lb_auto,
    output wire [23:0] cfg_lb_orbits,
    output wire cmd_lb_close,
    output wire cmd_lb_release,
    output wire [6:0] cfg_lb_arm,
    input wire [6:0] lb_arm_clear,
    input wire st_phase_locked,
    input wire st_xing_locked,
    input wire st_orbit_busy,
    input wire [11:0] st_crossing,
    input wire [31:0] st_orbit_number,
    input wire [31:0] st_phase_errors,
    input wire [31:0] st_early_orbits,
    input wire [31:0] st_missing_orbits,
    input wire [31:0] st_relocks,
    input wire st_bcr_pending,
    input wire [PARTS-1:0] st_ecr_pending,
    input wire [32*PARTS-1:0] st_l1id,
    input wire st_lb_waiting,
    input wire st_lb_unreleased,
    input wire st_lb_decided,
    input wire st_lb_close_pending,
    input wire [31:0] st_lb_number,
    input wire [31:0] st_lb_closed_number,
    input wire [31:0] st_lb_closed_first_orbit,
    input wire [31:0] st_lb_closed_orbits,
    input wire ev_phase_error,
    input wire ev_early_orbit,
    input wire ev_missing_orbit,
    input wire ev_relock,
    input wire ev_block_closed,
    input wire ev_boundary_waiting,

    // ALIGNER
    input wire [16*IN_PORTS-1:0] st_align_tag_errors,
    input wire [16*IN_PORTS-1:0] st_align_parity_errors,
    input wire [16*IN_PORTS-1:0] st_align_missing_words,
    input wire [16*IN_PORTS-1:0] st_align_overruns,
    input wire [IN_PORTS-1:0] ev_align_port_error,

    // VETO
    output wire [PARTS-1:0] cfg_ondemand,

    // READOUT AND MONITORS
    input wire [31:0] st_ro_status,
    input wire ev_readout_overflow,
    output wire [23:0] cfg_freq_gate,
    input wire [31:0] st_freq_count,
    input wire st_freq_valid,
    input wire ev_freq_done,
    input wire ev_closed_ready,
    output wire [4:0] cfg_busy_mon_k,
    input wire [32*TW_PORTS-1:0] st_busy_fraction,
    input wire [31:0] st_mon_status
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ACCESS KINDS AND UNITS
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_REG = 2'd1;
  localparam [1:0] KIND_TABLE = 2'd2;

  // REGISTER NUMBERS
  localparam [5:0] R_ID = 6'd0;
  localparam [5:0] R_BUILD = 6'd1;
  localparam [5:0] R_STATUS = 6'd2;
  localparam [5:0] R_IRQ_MASK = 6'd3;
  localparam [5:0] R_SCRATCH = 6'd4;
  localparam [5:0] R_TIM_CTRL = 6'd5;
  localparam [5:0] R_TIM_STATUS = 6'd6;
  localparam [5:0] R_ORBIT_NUMBER = 6'd7;
  localparam [5:0] R_PHASE_ERRORS = 6'd8;
  localparam [5:0] R_EARLY_ORBITS = 6'd9;
  localparam [5:0] R_MISSING_ORBITS = 6'd10;
  localparam [5:0] R_RELOCKS = 6'd11;
  localparam [5:0] R_CROSSING = 6'd12;
  localparam [5:0] R_BCR_CTRL = 6'd13;
  localparam [5:0] R_ECR_CTRL = 6'd14;
  localparam [5:0] R_ECR_PERIOD = 6'd15;
  localparam [5:0] R_ECR_GUARD = 6'd16;
  localparam [5:0] R_L1ID = 6'd17;
  localparam [5:0] R_LB_CTRL = 6'd18;
  localparam [5:0] R_LB_ORBITS = 6'd19;
  localparam [5:0] R_LB_CMD = 6'd20;
  localparam [5:0] R_LB_ARM = 6'd21;
  localparam [5:0] R_LB_STATUS = 6'd22;
  localparam [5:0] R_LB_NUMBER = 6'd23;
  localparam [5:0] R_LB_CLOSED_NUMBER = 6'd24;
  localparam [5:0] R_LB_CLOSED_FIRST_ORBIT = 6'd25;
  localparam [5:0] R_LB_CLOSED_ORBITS = 6'd26;
  localparam [5:0] R_ALIGN_CFG = 6'd27;
  localparam [5:0] R_ALIGN_MASK = 6'd28;
  localparam [5:0] R_ALIGN_ERRORS0 = 6'd29;
  localparam [5:0] R_ALIGN_ERRORS1 = 6'd30;
  localparam [5:0] R_ALIGN_ERRFLAGS = 6'd31;
  localparam [5:0] R_RGEN_SEED = 6'd32;
  localparam [5:0] R_RGEN_THRESH = 6'd33;
  localparam [5:0] R_PGEN_PERIOD = 6'd34;
  localparam [5:0] R_PGEN_START = 6'd35;
  localparam [5:0] R_PART_CTRL = 6'd36;
  localparam [5:0] R_PART_BUSY_MASK = 6'd37;
  localparam [5:0] R_PART_DEADTIME = 6'd38;
  localparam [5:0] R_PART_ONDEMAND = 6'd39;
  localparam [5:0] R_PART_BUCKET = 6'd40;
  localparam [5:0] R_PORT_PARTITION = 6'd41;
  localparam [5:0] R_CAL_CTRL = 6'd42;
  localparam [5:0] R_CAL_TURN = 6'd43;
  localparam [5:0] R_CAL_ENABLE = 6'd44;
  localparam [5:0] R_RO_CTRL = 6'd45;
  localparam [5:0] R_RO_STATUS = 6'd46;
  localparam [5:0] R_FREQ_GATE = 6'd47;
  localparam [5:0] R_FREQ_COUNT = 6'd48;
  localparam [5:0] R_FREQ_STATUS = 6'd49;
  localparam [5:0] R_BUSY_MON_CTRL = 6'd50;
  localparam [5:0] R_BUSY_FRACTION = 6'd51;
  localparam [5:0] R_HIST_SEL = 6'd52;
  localparam [5:0] R_MON_STATUS = 6'd53;

  // BUILD SIZES
  localparam integer HIST_CHANNELS = 48;
  localparam integer PARTITION_WORDS = (TW_PORTS + 15) / 16;  // PORT_PARTITION words
  localparam integer INDEX_W = 6;
  localparam [31:0] ITEMS_WORD = ITEMS;
  localparam [31:0] PARTS_WORD = PARTS;
  localparam [31:0] IN_PORTS_WORD = IN_PORTS;
  localparam [31:0] TW_PORTS_WORD = TW_PORTS;
  localparam [31:0] PARTITION_WORDS_WORD = PARTITION_WORDS;
  localparam [31:0] HIST_CHANNELS_WORD = HIST_CHANNELS;
  localparam [11:0] BUILD_ITEMS = ITEMS_WORD[11:0];
  localparam [3:0] BUILD_PARTS = PARTS_WORD[3:0];
  localparam [5:0] BUILD_TW_PORTS = TW_PORTS_WORD[5:0];
  localparam [3:0] BUILD_IN_PORTS = IN_PORTS_WORD[3:0];
  localparam BUILD_STANDALONE = (STANDALONE != 0);
  localparam [31:0] BUILD_VALUE = {
    3'd0, BUILD_STANDALONE, BUILD_IN_PORTS, 2'd0, BUILD_TW_PORTS, BUILD_PARTS, BUILD_ITEMS
  };

  // FIELD MASKS
  localparam [31:0] RO_STATUS_MASK = 32'h0001_7F1F;
  localparam [31:0] MON_STATUS_MASK = 32'h0000_007F;

  // ADDRESS DECODE
  wire [19:0] addr = {load_addr, 2'b00};
  wire [3:0] addr_page = addr[11:8];
  wire [7:0] addr_low = addr[7:0];
  wire in_registers = (addr[19:12] == 8'h00);
  wire [3:0] ecr_slot = addr[7:4] - GCTP_REG_ECR_CTRL[7:4];
  wire decode_seed = in_registers && (addr[11:9] == GCTP_REG_PS_SEED[11:9]);

  reg [1:0] decode_kind;
  reg [5:0] decode_number;
  reg [INDEX_W-1:0] decode_index;
  reg [1:0] decode_unit;

  always @* begin
    decode_kind   = KIND_NONE;
    decode_number = R_ID;
    decode_index  = {INDEX_W{1'b0}};
    decode_unit   = GCTP_HOST_MATRIX[1:0];

    // TABLES
    if (addr[19:16] == GCTP_TAB_TERM_SELECT[19:16] || addr[19:16] == GCTP_TAB_TERM_TABLE[19:16] ||
        addr[19:13] == GCTP_TAB_ITEM_TERMS[19:13]) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_MATRIX[1:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_BGMASK[19:12] ||
        addr[19:16] == GCTP_TAB_BUNCH_GROUP[19:16]) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_BGRP[1:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_OUTPUT[19:12]) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_VETO[1:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_PRESCALE[19:12] ||
        addr[19:12] == GCTP_TAB_ITEM_PSMODE[19:12] ||
        addr[19:12] == GCTP_TAB_ITEM_CUT[19:12] || decode_seed) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_PRESCALE[1:0];
    end

    // REGISTERS
    if (in_registers) begin
      case (addr_page)
        4'h0: begin
          decode_kind = KIND_REG;
          case (addr_low)
            GCTP_REG_ID[7:0]: decode_number = R_ID;
            GCTP_REG_BUILD[7:0]: decode_number = R_BUILD;
            GCTP_REG_STATUS[7:0]: decode_number = R_STATUS;
            GCTP_REG_IRQ_MASK[7:0]: decode_number = R_IRQ_MASK;
            GCTP_REG_SCRATCH[7:0]: decode_number = R_SCRATCH;
            default: decode_kind = KIND_NONE;
          endcase
        end

        4'h1: begin
          decode_kind = KIND_REG;
          if (addr_low[7:4] >= GCTP_REG_ECR_CTRL[7:4] && {1'b0, ecr_slot} < PARTS_WORD[4:0]) begin
            decode_index = {2'd0, ecr_slot};
            case (addr_low[3:0])
              GCTP_REG_ECR_CTRL[3:0]: decode_number = R_ECR_CTRL;
              GCTP_REG_ECR_PERIOD[3:0]: decode_number = R_ECR_PERIOD;
              GCTP_REG_ECR_GUARD[3:0]: decode_number = R_ECR_GUARD;
              default: decode_number = R_L1ID;
            endcase
          end else begin
            case (addr_low)
              GCTP_REG_TIM_CTRL[7:0]: decode_number = R_TIM_CTRL;
              GCTP_REG_TIM_STATUS[7:0]: decode_number = R_TIM_STATUS;
              GCTP_REG_ORBIT_NUMBER[7:0]: decode_number = R_ORBIT_NUMBER;
              GCTP_REG_PHASE_ERRORS[7:0]: decode_number = R_PHASE_ERRORS;
              GCTP_REG_EARLY_ORBITS[7:0]: decode_number = R_EARLY_ORBITS;
              GCTP_REG_MISSING_ORBITS[7:0]: decode_number = R_MISSING_ORBITS;
              GCTP_REG_RELOCKS[7:0]: decode_number = R_RELOCKS;
              GCTP_REG_CROSSING[7:0]: decode_number = R_CROSSING;
              GCTP_REG_BCR_CTRL[7:0]: decode_number = R_BCR_CTRL;
              GCTP_REG_LB_CTRL[7:0]: decode_number = R_LB_CTRL;
              GCTP_REG_LB_ORBITS[7:0]: decode_number = R_LB_ORBITS;
              GCTP_REG_LB_CMD[7:0]: decode_number = R_LB_CMD;
              GCTP_REG_LB_ARM[7:0]: decode_number = R_LB_ARM;
              GCTP_REG_LB_STATUS[7:0]: decode_number = R_LB_STATUS;
              GCTP_REG_LB_NUMBER[7:0]: decode_number = R_LB_NUMBER;
              GCTP_REG_LB_CLOSED_NUMBER[7:0]: decode_number = R_LB_CLOSED_NUMBER;
              GCTP_REG_LB_CLOSED_FIRST_ORBIT[7:0]: decode_number = R_LB_CLOSED_FIRST_ORBIT;
              GCTP_REG_LB_CLOSED_ORBITS[7:0]: decode_number = R_LB_CLOSED_ORBITS;
              default: decode_kind = KIND_NONE;
            endcase
          end
        end

        4'h2: begin
          if (addr_low == GCTP_REG_ALIGN_ERRFLAGS[7:0]) begin
            decode_kind   = KIND_REG;
            decode_number = R_ALIGN_ERRFLAGS;
          end else if ({1'b0, addr_low[7:4]} < IN_PORTS_WORD[4:0]) begin
            decode_kind  = KIND_REG;
            decode_index = {2'd0, addr_low[7:4]};
            case (addr_low[3:0])
              GCTP_REG_ALIGN_CFG[3:0]: decode_number = R_ALIGN_CFG;
              GCTP_REG_ALIGN_MASK[3:0]: decode_number = R_ALIGN_MASK;
              GCTP_REG_ALIGN_ERRORS0[3:0]: decode_number = R_ALIGN_ERRORS0;
              default: decode_number = R_ALIGN_ERRORS1;
            endcase
          end
        end

        4'h3: begin
          if (addr_low[7:5] == GCTP_REG_RGEN_SEED[7:5]) begin
            decode_kind   = KIND_REG;
            decode_index  = {4'd0, addr_low[4:3]};
            decode_number = addr_low[2] ? R_RGEN_THRESH : R_RGEN_SEED;
          end else if (addr_low[7:4] == GCTP_REG_PGEN_PERIOD[7:4]) begin
            decode_kind   = KIND_REG;
            decode_index  = {5'd0, addr_low[3]};
            decode_number = addr_low[2] ? R_PGEN_START : R_PGEN_PERIOD;
          end
        end

        4'h4: begin
          if ({1'b0, addr_low[7:6]} < PARTS_WORD[2:0] && addr_low[5] == 1'b0) begin
            decode_kind = KIND_REG;
            if (addr_low[4]) begin
              decode_number = R_PART_BUCKET;
              decode_index  = {2'd0, addr_low[7:6], addr_low[3:2]};
            end else begin
              decode_index = {4'd0, addr_low[7:6]};
              case (addr_low[3:0])
                GCTP_REG_PART_CTRL[3:0]: decode_number = R_PART_CTRL;
                GCTP_REG_PART_BUSY_MASK[3:0]: decode_number = R_PART_BUSY_MASK;
                GCTP_REG_PART_DEADTIME[3:0]: decode_number = R_PART_DEADTIME;
                default: decode_number = R_PART_ONDEMAND;
              endcase
            end
          end
        end

        4'h5: begin
          if ({1'b0, addr_low[7:2]} < PARTITION_WORDS_WORD[6:0]) begin
            decode_kind   = KIND_REG;
            decode_number = R_PORT_PARTITION;
            decode_index  = addr_low[7:2];
          end
        end

        4'h8: begin
          decode_kind = KIND_REG;
          case (addr_low)
            GCTP_REG_CAL_CTRL[7:0]: decode_number = R_CAL_CTRL;
            GCTP_REG_CAL_TURN[7:0]: decode_number = R_CAL_TURN;
            GCTP_REG_CAL_ENABLE[7:0]: decode_number = R_CAL_ENABLE;
            GCTP_REG_RO_CTRL[7:0]: decode_number = R_RO_CTRL;
            GCTP_REG_RO_STATUS[7:0]: decode_number = R_RO_STATUS;
            default: decode_kind = KIND_NONE;
          endcase
        end

        4'h9: begin
          if (addr_low[7] && {1'b0, addr_low[6:2]} < TW_PORTS_WORD[5:0]) begin
            decode_kind   = KIND_REG;
            decode_number = R_BUSY_FRACTION;
            decode_index  = {1'b0, addr_low[6:2]};
          end else begin
            decode_kind = KIND_REG;
            case (addr_low)
              GCTP_REG_FREQ_GATE[7:0]: decode_number = R_FREQ_GATE;
              GCTP_REG_FREQ_COUNT[7:0]: decode_number = R_FREQ_COUNT;
              GCTP_REG_FREQ_STATUS[7:0]: decode_number = R_FREQ_STATUS;
              GCTP_REG_BUSY_MON_CTRL[7:0]: decode_number = R_BUSY_MON_CTRL;
              default: decode_kind = KIND_NONE;
            endcase
          end
        end

        4'hA: begin
          if ({1'b0, addr_low[7:2]} < HIST_CHANNELS_WORD[6:0]) begin
            decode_kind   = KIND_REG;
            decode_number = R_HIST_SEL;
            decode_index  = addr_low[7:2];
          end
        end

        4'hB: begin
          if (addr_low == GCTP_REG_MON_STATUS[7:0]) begin
            decode_kind   = KIND_REG;
            decode_number = R_MON_STATUS;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Read-only registers answer a write with an error.
  reg decode_read_only;
  always @* begin
    case (decode_number)
      R_ID, R_BUILD, R_TIM_STATUS, R_ORBIT_NUMBER, R_PHASE_ERRORS, R_EARLY_ORBITS,
      R_MISSING_ORBITS, R_RELOCKS, R_CROSSING, R_L1ID, R_LB_STATUS, R_LB_NUMBER,
      R_LB_CLOSED_NUMBER, R_LB_CLOSED_FIRST_ORBIT, R_LB_CLOSED_ORBITS, R_ALIGN_ERRORS0,
      R_ALIGN_ERRORS1, R_RO_STATUS, R_FREQ_COUNT, R_FREQ_STATUS, R_BUSY_FRACTION,
      R_MON_STATUS:
      decode_read_only = 1'b1;
      default: decode_read_only = 1'b0;
    endcase
  end

  // Shadowed registers, HIST_SEL, LB_ARM and LB_CMD wait out the host hold window.
  reg decode_held;
  always @* begin
    case (decode_number)
      R_ALIGN_CFG, R_ALIGN_MASK, R_RGEN_SEED, R_RGEN_THRESH, R_PGEN_PERIOD, R_PGEN_START,
      R_PART_CTRL, R_PART_BUSY_MASK, R_PART_DEADTIME, R_PART_BUCKET, R_PORT_PARTITION,
      R_CAL_CTRL, R_CAL_TURN, R_CAL_ENABLE, R_RO_CTRL, R_HIST_SEL, R_LB_ARM, R_LB_CMD:
      decode_held = 1'b1;
      default: decode_held = 1'b0;
    endcase
  end

  // SELECTED ACCESS
  reg [1:0] sel_kind_reg;
  reg [5:0] sel_number_reg;
  reg [INDEX_W-1:0] sel_index_reg;
  reg [1:0] sel_unit_reg;
  reg sel_read_only_reg;
  reg sel_held_reg;
  reg sel_seed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_kind_reg      <= KIND_NONE;
      sel_number_reg    <= R_ID;
      sel_index_reg     <= {INDEX_W{1'b0}};
      sel_unit_reg      <= 2'd0;
      sel_read_only_reg <= 1'b0;
      sel_held_reg      <= 1'b0;
      sel_seed_reg      <= 1'b0;
    end else if (load) begin
      sel_kind_reg      <= decode_kind;
      sel_number_reg    <= decode_number;
      sel_index_reg     <= decode_index;
      sel_unit_reg      <= decode_unit;
      sel_read_only_reg <= (decode_kind == KIND_REG) && decode_read_only;
      sel_held_reg      <= (decode_kind == KIND_REG) && decode_held;
      sel_seed_reg      <= decode_seed;
    end
  end

  assign sel_register = sel_kind_reg == KIND_REG;
  assign sel_table = sel_kind_reg == KIND_TABLE;
  assign sel_read_only = sel_read_only_reg;
  assign sel_held = sel_held_reg;
  assign sel_seed = sel_seed_reg;
  assign sel_unit = sel_unit_reg;

  // STORAGE
  reg [GCTP_STATUS_W-1:0] status_reg;
  reg [GCTP_STATUS_W-1:0] irq_mask_reg;
  reg [31:0] scratch_reg;
  reg [3:0] relock_count_reg;
  reg [11:0] bcr_crossing_reg;
  reg bcr_periodic_reg;
  reg [12*PARTS-1:0] ecr_crossing_reg;
  reg [PARTS-1:0] ecr_periodic_reg;
  reg [16*PARTS-1:0] ecr_period_reg;
  reg [8*PARTS-1:0] ecr_before_reg;
  reg [8*PARTS-1:0] ecr_after_reg;
  reg lb_auto_reg;
  reg [23:0] lb_orbits_reg;
  reg [6:0] lb_arm_reg;
  reg [IN_PORTS-1:0] align_errflags_reg;
  reg [PARTS-1:0] ondemand_reg;
  reg [23:0] freq_gate_reg;
  reg [4:0] busy_mon_k_reg;
  reg cmd_bcr_request_reg;
  reg [PARTS-1:0] cmd_ecr_request_reg;
  reg cmd_lb_close_reg;
  reg cmd_lb_release_reg;
  reg irq_reg;

  // INDEXED ENTRIES
  wire [31:0] index_word = {{(32 - INDEX_W) {1'b0}}, sel_index_reg};
  reg [31:0] ecr_ctrl_word;
  reg [31:0] ecr_period_word;
  reg [31:0] ecr_guard_word;
  reg [31:0] l1id_word;
  reg [31:0] ondemand_word;
  reg [31:0] align_errors0_word;
  reg [31:0] align_errors1_word;
  reg [31:0] busy_fraction_word;
  integer e;

  always @* begin
    ecr_ctrl_word = 32'd0;
    ecr_period_word = 32'd0;
    ecr_guard_word = 32'd0;
    l1id_word = 32'd0;
    ondemand_word = 32'd0;
    for (e = 0; e < PARTS; e = e + 1) begin
      if (index_word == e) begin
        ecr_ctrl_word[17:0] = {
          st_ecr_pending[e], ecr_periodic_reg[e], 4'd0, ecr_crossing_reg[12*e+:12]
        };
        ecr_period_word[15:0] = ecr_period_reg[16*e+:16];
        ecr_guard_word[15:0] = {ecr_after_reg[8*e+:8], ecr_before_reg[8*e+:8]};
        l1id_word = st_l1id[32*e+:32];
        ondemand_word[0] = ondemand_reg[e];
      end
    end

    align_errors0_word = 32'd0;
    align_errors1_word = 32'd0;
    for (e = 0; e < IN_PORTS; e = e + 1) begin
      if (index_word == e) begin
        align_errors0_word = {st_align_parity_errors[16*e+:16], st_align_tag_errors[16*e+:16]};
        align_errors1_word = {st_align_overruns[16*e+:16], st_align_missing_words[16*e+:16]};
      end
    end

    busy_fraction_word = 32'd0;
    for (e = 0; e < TW_PORTS; e = e + 1) begin
      if (index_word == e) begin
        busy_fraction_word = st_busy_fraction[32*e+:32];
      end
    end
  end

  // READ MULTIPLEXER
  reg [31:0] read_word;

  always @* begin
    read_word = 32'd0;
    case (sel_number_reg)
      R_ID: read_word = GCTP_ID_VALUE;
      R_BUILD: read_word = BUILD_VALUE;
      R_STATUS: read_word[GCTP_STATUS_W-1:0] = status_reg;
      R_IRQ_MASK: read_word[GCTP_STATUS_W-1:0] = irq_mask_reg;
      R_SCRATCH: read_word = scratch_reg;
      R_TIM_CTRL: read_word[3:0] = relock_count_reg;
      R_TIM_STATUS: read_word[2:0] = {st_orbit_busy, st_xing_locked, st_phase_locked};
      R_ORBIT_NUMBER: read_word = st_orbit_number;
      R_PHASE_ERRORS: read_word = st_phase_errors;
      R_EARLY_ORBITS: read_word = st_early_orbits;
      R_MISSING_ORBITS: read_word = st_missing_orbits;
      R_RELOCKS: read_word = st_relocks;
      R_CROSSING: read_word[11:0] = st_crossing;
      R_BCR_CTRL: read_word[17:0] = {st_bcr_pending, bcr_periodic_reg, 4'd0, bcr_crossing_reg};
      R_ECR_CTRL: read_word = ecr_ctrl_word;
      R_ECR_PERIOD: read_word = ecr_period_word;
      R_ECR_GUARD: read_word = ecr_guard_word;
      R_L1ID: read_word = l1id_word;
      R_LB_CTRL: read_word[0] = lb_auto_reg;
      R_LB_ORBITS: read_word[23:0] = lb_orbits_reg;
      R_LB_CMD: read_word[0] = st_lb_close_pending;
      R_LB_ARM: read_word[6:0] = lb_arm_reg;
      R_LB_STATUS: read_word[2:0] = {st_lb_decided, st_lb_unreleased, st_lb_waiting};
      R_LB_NUMBER: read_word = st_lb_number;
      R_LB_CLOSED_NUMBER: read_word = st_lb_closed_number;
      R_LB_CLOSED_FIRST_ORBIT: read_word = st_lb_closed_first_orbit;
      R_LB_CLOSED_ORBITS: read_word = st_lb_closed_orbits;
      R_ALIGN_ERRORS0: read_word = align_errors0_word;
      R_ALIGN_ERRORS1: read_word = align_errors1_word;
      R_ALIGN_ERRFLAGS: read_word[IN_PORTS-1:0] = align_errflags_reg;
      R_PART_ONDEMAND: read_word = ondemand_word;
      R_RO_STATUS: read_word = st_ro_status & RO_STATUS_MASK;
      R_FREQ_GATE: read_word[23:0] = freq_gate_reg;
      R_FREQ_COUNT: read_word = st_freq_count;
      R_FREQ_STATUS: read_word[0] = st_freq_valid;
      R_BUSY_MON_CTRL: read_word[4:0] = busy_mon_k_reg;
      R_BUSY_FRACTION: read_word = busy_fraction_word;
      R_MON_STATUS: read_word = st_mon_status & MON_STATUS_MASK;
      R_ALIGN_CFG, R_ALIGN_MASK, R_RGEN_SEED, R_RGEN_THRESH, R_PGEN_PERIOD, R_PGEN_START,
      R_PART_CTRL, R_PART_BUSY_MASK, R_PART_DEADTIME, R_PART_BUCKET, R_PORT_PARTITION,
      R_CAL_CTRL, R_CAL_TURN, R_CAL_ENABLE, R_RO_CTRL, R_HIST_SEL:
      read_word = shadow_rdata;
      default: read_word = 32'd0;
    endcase
  end

  assign rdata = read_word;

  // SHADOWED REGISTERS
  assign shadow_index = sel_index_reg;
  assign select_align_cfg = sel_number_reg == R_ALIGN_CFG;
  assign select_align_mask = sel_number_reg == R_ALIGN_MASK;
  assign select_rgen_seed = sel_number_reg == R_RGEN_SEED;
  assign select_rgen_thresh = sel_number_reg == R_RGEN_THRESH;
  assign select_pgen_period = sel_number_reg == R_PGEN_PERIOD;
  assign select_pgen_start = sel_number_reg == R_PGEN_START;
  assign select_part_ctrl = sel_number_reg == R_PART_CTRL;
  assign select_busy_mask = sel_number_reg == R_PART_BUSY_MASK;
  assign select_deadtime = sel_number_reg == R_PART_DEADTIME;
  assign select_bucket = sel_number_reg == R_PART_BUCKET;
  assign select_port_partition = sel_number_reg == R_PORT_PARTITION;
  assign select_cal_ctrl = sel_number_reg == R_CAL_CTRL;
  assign select_cal_turn = sel_number_reg == R_CAL_TURN;
  assign select_cal_enable = sel_number_reg == R_CAL_ENABLE;
  assign select_ro_ctrl = sel_number_reg == R_RO_CTRL;
  assign select_hist_sel = sel_number_reg == R_HIST_SEL;

  // WRITE DATA
  // Each field takes the enabled byte lanes of the write and keeps its own bits in the others.
  wire [31:0] strobe_bits = {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  wire [31:0] put = wdata & strobe_bits;
  wire [31:0] keep = ~strobe_bits;

  // One write enable per register number.
  wire [63:0] write_enable = {63'd0, commit} << sel_number_reg;

  // STATUS AND INTERRUPT
  wire [GCTP_STATUS_W-1:0] status_events = {
    ev_closed_ready,
    ev_freq_done,
    ev_readout_overflow,
    ev_boundary_waiting,
    ev_block_closed,
    |ev_align_port_error,
    ev_relock,
    ev_missing_orbit,
    ev_early_orbit,
    ev_phase_error
  };
  wire [GCTP_STATUS_W-1:0] status_put = put[GCTP_STATUS_W-1:0];
  wire [GCTP_STATUS_W-1:0] status_clear =
      write_enable[R_STATUS] ? status_put : {GCTP_STATUS_W{1'b0}};

  // An event wins over a clear in the same cycle.
  wire [GCTP_STATUS_W-1:0] status_next = (status_reg & ~status_clear) | status_events;

  wire [GCTP_STATUS_W-1:0] irq_mask_written = status_put | (irq_mask_reg & keep[GCTP_STATUS_W-1:0]);
  wire [GCTP_STATUS_W-1:0] irq_mask_next =
      write_enable[R_IRQ_MASK] ? irq_mask_written : irq_mask_reg;
  wire [IN_PORTS-1:0] errflags_put = put[IN_PORTS-1:0];
  wire [IN_PORTS-1:0] errflags_clear =
      write_enable[R_ALIGN_ERRFLAGS] ? errflags_put : {IN_PORTS{1'b0}};

  // The interrupt flop is fed from the next state, so irq matches STATUS and IRQ_MASK every cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg         <= {GCTP_STATUS_W{1'b0}};
      irq_mask_reg       <= {GCTP_STATUS_W{1'b0}};
      align_errflags_reg <= {IN_PORTS{1'b0}};
      irq_reg            <= 1'b0;
    end else begin
      status_reg         <= status_next;
      irq_mask_reg       <= irq_mask_next;
      align_errflags_reg <= (align_errflags_reg & ~errflags_clear) | ev_align_port_error;
      irq_reg            <= |(status_next & irq_mask_next);
    end
  end

  // COMMON AND TIMING REGISTERS
  wire [6:0] lb_arm_written = put[6:0] | (lb_arm_reg & keep[6:0]);
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      scratch_reg         <= 32'd0;
      relock_count_reg    <= GCTP_RELOCK_RESET;
      bcr_crossing_reg    <= 12'd0;
      bcr_periodic_reg    <= 1'b0;
      ecr_crossing_reg    <= {12 * PARTS{1'b0}};
      ecr_periodic_reg    <= {PARTS{1'b0}};
      ecr_period_reg      <= {16 * PARTS{1'b0}};
      ecr_before_reg      <= {8 * PARTS{1'b0}};
      ecr_after_reg       <= {8 * PARTS{1'b0}};
      lb_auto_reg         <= 1'b0;
      lb_orbits_reg       <= GCTP_LB_ORBITS_RESET;
      lb_arm_reg          <= 7'd0;
      cmd_bcr_request_reg <= 1'b0;
      cmd_ecr_request_reg <= {PARTS{1'b0}};
      cmd_lb_close_reg    <= 1'b0;
      cmd_lb_release_reg  <= 1'b0;
    end else begin
      if (write_enable[R_SCRATCH]) begin
        scratch_reg <= put | (scratch_reg & keep);
      end
      if (write_enable[R_TIM_CTRL]) begin
        relock_count_reg <= put[3:0] | (relock_count_reg & keep[3:0]);
      end
      if (write_enable[R_BCR_CTRL]) begin
        bcr_crossing_reg <= put[11:0] | (bcr_crossing_reg & keep[11:0]);
        bcr_periodic_reg <= put[16] | (bcr_periodic_reg & keep[16]);
      end
      for (q = 0; q < PARTS; q = q + 1) begin
        if (write_enable[R_ECR_CTRL] && index_word == q) begin
          ecr_crossing_reg[12*q+:12] <= put[11:0] | (ecr_crossing_reg[12*q+:12] & keep[11:0]);
          ecr_periodic_reg[q] <= put[16] | (ecr_periodic_reg[q] & keep[16]);
        end
        if (write_enable[R_ECR_PERIOD] && index_word == q) begin
          ecr_period_reg[16*q+:16] <= put[15:0] | (ecr_period_reg[16*q+:16] & keep[15:0]);
        end
        if (write_enable[R_ECR_GUARD] && index_word == q) begin
          ecr_before_reg[8*q+:8] <= put[7:0] | (ecr_before_reg[8*q+:8] & keep[7:0]);
          ecr_after_reg[8*q+:8]  <= put[15:8] | (ecr_after_reg[8*q+:8] & keep[15:8]);
        end
        cmd_ecr_request_reg[q] <= write_enable[R_ECR_CTRL] && index_word == q && put[17];
      end
      if (write_enable[R_LB_CTRL]) begin
        lb_auto_reg <= put[0] | (lb_auto_reg & keep[0]);
      end
      if (write_enable[R_LB_ORBITS]) begin
        lb_orbits_reg <= put[23:0] | (lb_orbits_reg & keep[23:0]);
      end

      // A hardware clear wins over a write in the same cycle.
      lb_arm_reg <= (write_enable[R_LB_ARM] ? lb_arm_written : lb_arm_reg) & ~lb_arm_clear;

      cmd_bcr_request_reg <= write_enable[R_BCR_CTRL] && put[17];
      cmd_lb_close_reg <= write_enable[R_LB_CMD] && put[0];
      cmd_lb_release_reg <= write_enable[R_LB_CMD] && put[1];
    end
  end


  // IMMEDIATE PARTITION AND MONITOR REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      ondemand_reg   <= {PARTS{1'b0}};
      freq_gate_reg  <= GCTP_FREQ_GATE_RESET;
      busy_mon_k_reg <= GCTP_BUSY_MON_RESET;
    end else begin
      for (q = 0; q < PARTS; q = q + 1) begin
        if (write_enable[R_PART_ONDEMAND] && index_word == q) begin
          ondemand_reg[q] <= put[0] | (ondemand_reg[q] & keep[0]);
        end
      end
      if (write_enable[R_FREQ_GATE]) begin
        freq_gate_reg <= put[23:0] | (freq_gate_reg & keep[23:0]);
      end
      if (write_enable[R_BUSY_MON_CTRL]) begin
        busy_mon_k_reg <= put[4:0] | (busy_mon_k_reg & keep[4:0]);
      end
    end
  end

  // OUTPUTS
  assign irq = irq_reg;
  assign cfg_relock_count = relock_count_reg;
  assign cfg_bcr_crossing = bcr_crossing_reg;
  assign cfg_bcr_periodic = bcr_periodic_reg;
  assign cmd_bcr_request = cmd_bcr_request_reg;
  assign cfg_ecr_crossing = ecr_crossing_reg;
  assign cfg_ecr_periodic = ecr_periodic_reg;
  assign cmd_ecr_request = cmd_ecr_request_reg;
  assign cfg_ecr_period = ecr_period_reg;
  assign cfg_ecr_guard_before = ecr_before_reg;
  assign cfg_ecr_guard_after = ecr_after_reg;
  assign cfg_lb_auto = lb_auto_reg;
  assign cfg_lb_orbits = lb_orbits_reg;
  assign cmd_lb_close = cmd_lb_close_reg;
  assign cmd_lb_release = cmd_lb_release_reg;
  assign cfg_lb_arm = lb_arm_reg;
  assign cfg_ondemand = ondemand_reg;
  assign cfg_freq_gate = freq_gate_reg;
  assign cfg_busy_mon_k = busy_mon_k_reg;

endmodule
