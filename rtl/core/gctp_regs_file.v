// Register decode, storage and read multiplexer of the control port.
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
    output wire [1:0] sel_unit,
    input wire commit,  // write takes effect at this edge
    input wire [31:0] wdata,
    input wire [3:0] wstrb,
    output wire [31:0] rdata,
    output wire irq,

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
    output wire [2*TW_PORTS-1:0] cfg_port_partition,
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
    output wire [6*IN_PORTS-1:0] cfg_align_delay,
    output wire [12*IN_PORTS-1:0] cfg_align_tag_offset,
    output wire [IN_PORTS-1:0] cfg_align_error_mask,
    output wire [32*IN_PORTS-1:0] cfg_align_bit_mask,
    input wire [16*IN_PORTS-1:0] st_align_tag_errors,
    input wire [16*IN_PORTS-1:0] st_align_parity_errors,
    input wire [16*IN_PORTS-1:0] st_align_missing_words,
    input wire [16*IN_PORTS-1:0] st_align_overruns,
    input wire [IN_PORTS-1:0] ev_align_port_error,

    // GENERATORS
    output wire [4*32-1:0] cfg_rgen_seed,
    output wire [4*24-1:0] cfg_rgen_thresh,
    output wire [2*16-1:0] cfg_pgen_period,
    output wire [2*12-1:0] cfg_pgen_start,

    // VETO
    output wire [PARTS-1:0] cfg_readout_busy_en,
    output wire [PARTS-1:0] cfg_orbit_busy_en,
    output wire [PARTS-1:0] cfg_ecr_guard_en,
    output wire [4*PARTS-1:0] cfg_bucket_mask,
    output wire [TW_PORTS*PARTS-1:0] cfg_busy_mask,
    output wire [16*PARTS-1:0] cfg_deadtime,
    output wire [24*PARTS-1:0] cfg_bucket_limit,
    output wire [64*PARTS-1:0] cfg_bucket_window,
    output wire [PARTS-1:0] cfg_ondemand,

    // CALIBRATION, READOUT, MONITORS, HISTOGRAMS
    output wire [3:0] cfg_cal_group,
    output wire cfg_cal_enable,
    output wire [15:0] cfg_cal_modulus,
    output wire [15:0] cfg_cal_turn,
    output wire [TW_PORTS-1:0] cfg_cal_requesters,
    output wire [1:0] cfg_ro_window,
    output wire [3:0] cfg_ro_enable,
    input wire [31:0] st_ro_status,
    input wire ev_readout_overflow,
    output wire [23:0] cfg_freq_gate,
    input wire [31:0] st_freq_count,
    input wire st_freq_valid,
    input wire ev_freq_done,
    output wire [4:0] cfg_busy_mon_k,
    input wire [32*TW_PORTS-1:0] st_busy_fraction,
    output wire [48*32-1:0] cfg_hist_sel,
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
  localparam integer PP_WORDS = (TW_PORTS + 15) / 16;  // PORT_PARTITION words
  localparam integer IDX_W = 6;
  localparam [31:0] ITEMS_WORD = ITEMS;
  localparam [31:0] PARTS_WORD = PARTS;
  localparam [31:0] IN_PORTS_WORD = IN_PORTS;
  localparam [31:0] TW_PORTS_WORD = TW_PORTS;
  localparam [31:0] PP_WORDS_WORD = PP_WORDS;
  localparam [31:0] HIST_WORD = HIST_CHANNELS;
  localparam [11:0] BUILD_ITEMS = ITEMS_WORD[11:0];
  localparam [3:0] BUILD_PARTS = PARTS_WORD[3:0];
  localparam [5:0] BUILD_TW_PORTS = TW_PORTS_WORD[5:0];
  localparam [3:0] BUILD_IN_PORTS = IN_PORTS_WORD[3:0];
  localparam BUILD_STANDALONE = (STANDALONE != 0);
  localparam [31:0] BUILD_VALUE = {
    3'd0, BUILD_STANDALONE, BUILD_IN_PORTS, 2'd0, BUILD_TW_PORTS, BUILD_PARTS, BUILD_ITEMS
  };

  // FIELD MASKS
  localparam [31:0] HIST_SEL_MASK = 32'h007F_3FF7;
  localparam [31:0] RO_STATUS_MASK = 32'h0001_7F1F;
  localparam [31:0] MON_STATUS_MASK = 32'h0000_003F;

  // ADDRESS DECODE
  wire [19:0] addr = {load_addr, 2'b00};
  wire [3:0] addr_page = addr[11:8];
  wire [7:0] addr_low = addr[7:0];
  wire in_registers = (addr[19:12] == 8'h00);
  wire [3:0] ecr_slot = addr[7:4] - GCTP_REG_ECR_CTRL[7:4];

  reg [1:0] dec_kind;
  reg [5:0] dec_reg;
  reg [IDX_W-1:0] dec_index;
  reg [1:0] dec_unit;

  always @* begin
    dec_kind  = KIND_NONE;
    dec_reg   = R_ID;
    dec_index = {IDX_W{1'b0}};
    dec_unit  = GCTP_HOST_MATRIX[1:0];

    // TABLES
    if (addr[19:16] == GCTP_TAB_TERM_SELECT[19:16] || addr[19:16] == GCTP_TAB_TERM_TABLE[19:16] ||
        addr[19:13] == GCTP_TAB_ITEM_TERMS[19:13]) begin
      dec_kind = KIND_TABLE;
      dec_unit = GCTP_HOST_MATRIX[1:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_BGMASK[19:12] ||
        addr[19:16] == GCTP_TAB_BUNCH_GROUP[19:16]) begin
      dec_kind = KIND_TABLE;
      dec_unit = GCTP_HOST_BGRP[1:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_OUTPUT[19:12]) begin
      dec_kind = KIND_TABLE;
      dec_unit = GCTP_HOST_VETO[1:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_PRESCALE[19:12] ||
        addr[19:12] == GCTP_TAB_ITEM_PSMODE[19:12] ||
        addr[19:12] == GCTP_TAB_ITEM_CUT[19:12] ||
        (in_registers && addr[11:9] == GCTP_REG_PS_SEED[11:9])) begin
      dec_kind = KIND_TABLE;
      dec_unit = GCTP_HOST_PRESCALE[1:0];
    end

    // REGISTERS
    if (in_registers) begin
      case (addr_page)
        4'h0: begin
          dec_kind = KIND_REG;
          case (addr_low)
            GCTP_REG_ID[7:0]: dec_reg = R_ID;
            GCTP_REG_BUILD[7:0]: dec_reg = R_BUILD;
            GCTP_REG_STATUS[7:0]: dec_reg = R_STATUS;
            GCTP_REG_IRQ_MASK[7:0]: dec_reg = R_IRQ_MASK;
            GCTP_REG_SCRATCH[7:0]: dec_reg = R_SCRATCH;
            default: dec_kind = KIND_NONE;
          endcase
        end

        4'h1: begin
          dec_kind = KIND_REG;
          if (addr_low[7:4] >= GCTP_REG_ECR_CTRL[7:4] && {1'b0, ecr_slot} < PARTS_WORD[4:0]) begin
            dec_index = {2'd0, ecr_slot};
            case (addr_low[3:0])
              GCTP_REG_ECR_CTRL[3:0]: dec_reg = R_ECR_CTRL;
              GCTP_REG_ECR_PERIOD[3:0]: dec_reg = R_ECR_PERIOD;
              GCTP_REG_ECR_GUARD[3:0]: dec_reg = R_ECR_GUARD;
              default: dec_reg = R_L1ID;
            endcase
          end else begin
            case (addr_low)
              GCTP_REG_TIM_CTRL[7:0]: dec_reg = R_TIM_CTRL;
              GCTP_REG_TIM_STATUS[7:0]: dec_reg = R_TIM_STATUS;
              GCTP_REG_ORBIT_NUMBER[7:0]: dec_reg = R_ORBIT_NUMBER;
              GCTP_REG_PHASE_ERRORS[7:0]: dec_reg = R_PHASE_ERRORS;
              GCTP_REG_EARLY_ORBITS[7:0]: dec_reg = R_EARLY_ORBITS;
              GCTP_REG_MISSING_ORBITS[7:0]: dec_reg = R_MISSING_ORBITS;
              GCTP_REG_RELOCKS[7:0]: dec_reg = R_RELOCKS;
              GCTP_REG_CROSSING[7:0]: dec_reg = R_CROSSING;
              GCTP_REG_BCR_CTRL[7:0]: dec_reg = R_BCR_CTRL;
              GCTP_REG_LB_CTRL[7:0]: dec_reg = R_LB_CTRL;
              GCTP_REG_LB_ORBITS[7:0]: dec_reg = R_LB_ORBITS;
              GCTP_REG_LB_CMD[7:0]: dec_reg = R_LB_CMD;
              GCTP_REG_LB_ARM[7:0]: dec_reg = R_LB_ARM;
              GCTP_REG_LB_STATUS[7:0]: dec_reg = R_LB_STATUS;
              GCTP_REG_LB_NUMBER[7:0]: dec_reg = R_LB_NUMBER;
              GCTP_REG_LB_CLOSED_NUMBER[7:0]: dec_reg = R_LB_CLOSED_NUMBER;
              GCTP_REG_LB_CLOSED_FIRST_ORBIT[7:0]: dec_reg = R_LB_CLOSED_FIRST_ORBIT;
              GCTP_REG_LB_CLOSED_ORBITS[7:0]: dec_reg = R_LB_CLOSED_ORBITS;
              default: dec_kind = KIND_NONE;
            endcase
          end
        end

        4'h2: begin
          if (addr_low == GCTP_REG_ALIGN_ERRFLAGS[7:0]) begin
            dec_kind = KIND_REG;
            dec_reg  = R_ALIGN_ERRFLAGS;
          end else if ({1'b0, addr_low[7:4]} < IN_PORTS_WORD[4:0]) begin
            dec_kind  = KIND_REG;
            dec_index = {2'd0, addr_low[7:4]};
            case (addr_low[3:0])
              GCTP_REG_ALIGN_CFG[3:0]: dec_reg = R_ALIGN_CFG;
              GCTP_REG_ALIGN_MASK[3:0]: dec_reg = R_ALIGN_MASK;
              GCTP_REG_ALIGN_ERRORS0[3:0]: dec_reg = R_ALIGN_ERRORS0;
              default: dec_reg = R_ALIGN_ERRORS1;
            endcase
          end
        end

        4'h3: begin
          if (addr_low[7:5] == GCTP_REG_RGEN_SEED[7:5]) begin
            dec_kind  = KIND_REG;
            dec_index = {4'd0, addr_low[4:3]};
            dec_reg   = addr_low[2] ? R_RGEN_THRESH : R_RGEN_SEED;
          end else if (addr_low[7:4] == GCTP_REG_PGEN_PERIOD[7:4]) begin
            dec_kind  = KIND_REG;
            dec_index = {5'd0, addr_low[3]};
            dec_reg   = addr_low[2] ? R_PGEN_START : R_PGEN_PERIOD;
          end
        end

        4'h4: begin
          if ({1'b0, addr_low[7:6]} < PARTS_WORD[2:0] && addr_low[5] == 1'b0) begin
            dec_kind = KIND_REG;
            if (addr_low[4]) begin
              dec_reg   = R_PART_BUCKET;
              dec_index = {2'd0, addr_low[7:6], addr_low[3:2]};
            end else begin
              dec_index = {4'd0, addr_low[7:6]};
              case (addr_low[3:0])
                GCTP_REG_PART_CTRL[3:0]: dec_reg = R_PART_CTRL;
                GCTP_REG_PART_BUSY_MASK[3:0]: dec_reg = R_PART_BUSY_MASK;
                GCTP_REG_PART_DEADTIME[3:0]: dec_reg = R_PART_DEADTIME;
                default: dec_reg = R_PART_ONDEMAND;
              endcase
            end
          end
        end

        4'h5: begin
          if ({1'b0, addr_low[7:2]} < PP_WORDS_WORD[6:0]) begin
            dec_kind  = KIND_REG;
            dec_reg   = R_PORT_PARTITION;
            dec_index = addr_low[7:2];
          end
        end

        4'h8: begin
          dec_kind = KIND_REG;
          case (addr_low)
            GCTP_REG_CAL_CTRL[7:0]: dec_reg = R_CAL_CTRL;
            GCTP_REG_CAL_TURN[7:0]: dec_reg = R_CAL_TURN;
            GCTP_REG_CAL_ENABLE[7:0]: dec_reg = R_CAL_ENABLE;
            GCTP_REG_RO_CTRL[7:0]: dec_reg = R_RO_CTRL;
            GCTP_REG_RO_STATUS[7:0]: dec_reg = R_RO_STATUS;
            default: dec_kind = KIND_NONE;
          endcase
        end

        4'h9: begin
          if (addr_low[7] && {1'b0, addr_low[6:2]} < TW_PORTS_WORD[5:0]) begin
            dec_kind  = KIND_REG;
            dec_reg   = R_BUSY_FRACTION;
            dec_index = {1'b0, addr_low[6:2]};
          end else begin
            dec_kind = KIND_REG;
            case (addr_low)
              GCTP_REG_FREQ_GATE[7:0]: dec_reg = R_FREQ_GATE;
              GCTP_REG_FREQ_COUNT[7:0]: dec_reg = R_FREQ_COUNT;
              GCTP_REG_FREQ_STATUS[7:0]: dec_reg = R_FREQ_STATUS;
              GCTP_REG_BUSY_MON_CTRL[7:0]: dec_reg = R_BUSY_MON_CTRL;
              default: dec_kind = KIND_NONE;
            endcase
          end
        end

        4'hA: begin
          if ({1'b0, addr_low[7:2]} < HIST_WORD[6:0]) begin
            dec_kind  = KIND_REG;
            dec_reg   = R_HIST_SEL;
            dec_index = addr_low[7:2];
          end
        end

        4'hB: begin
          if (addr_low == GCTP_REG_MON_STATUS[7:0]) begin
            dec_kind = KIND_REG;
            dec_reg  = R_MON_STATUS;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Read-only registers answer a write with an error.
  reg dec_read_only;
  always @* begin
    case (dec_reg)
      R_ID, R_BUILD, R_TIM_STATUS, R_ORBIT_NUMBER, R_PHASE_ERRORS, R_EARLY_ORBITS,
      R_MISSING_ORBITS, R_RELOCKS, R_CROSSING, R_L1ID, R_LB_STATUS, R_LB_NUMBER,
      R_LB_CLOSED_NUMBER, R_LB_CLOSED_FIRST_ORBIT, R_LB_CLOSED_ORBITS, R_ALIGN_ERRORS0,
      R_ALIGN_ERRORS1, R_RO_STATUS, R_FREQ_COUNT, R_FREQ_STATUS, R_BUSY_FRACTION,
      R_MON_STATUS:
      dec_read_only = 1'b1;
      default: dec_read_only = 1'b0;
    endcase
  end

  // Shadowed registers, HIST_SEL, LB_ARM and LB_CMD wait out the host hold window.
  reg dec_held;
  always @* begin
    case (dec_reg)
      R_ALIGN_CFG, R_ALIGN_MASK, R_RGEN_SEED, R_RGEN_THRESH, R_PGEN_PERIOD, R_PGEN_START,
      R_PART_CTRL, R_PART_BUSY_MASK, R_PART_DEADTIME, R_PART_BUCKET, R_PORT_PARTITION,
      R_CAL_CTRL, R_CAL_TURN, R_CAL_ENABLE, R_RO_CTRL, R_HIST_SEL, R_LB_ARM, R_LB_CMD:
      dec_held = 1'b1;
      default: dec_held = 1'b0;
    endcase
  end

  // SELECTED ACCESS
  reg [1:0] sel_kind_reg;
  reg [5:0] sel_reg_reg;
  reg [IDX_W-1:0] sel_index_reg;
  reg [1:0] sel_unit_reg;
  reg sel_read_only_reg;
  reg sel_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_kind_reg      <= KIND_NONE;
      sel_reg_reg       <= R_ID;
      sel_index_reg     <= {IDX_W{1'b0}};
      sel_unit_reg      <= 2'd0;
      sel_read_only_reg <= 1'b0;
      sel_held_reg      <= 1'b0;
    end else if (load) begin
      sel_kind_reg      <= dec_kind;
      sel_reg_reg       <= dec_reg;
      sel_index_reg     <= dec_index;
      sel_unit_reg      <= dec_unit;
      sel_read_only_reg <= (dec_kind == KIND_REG) && dec_read_only;
      sel_held_reg      <= (dec_kind == KIND_REG) && dec_held;
    end
  end

  assign sel_register = sel_kind_reg == KIND_REG;
  assign sel_table = sel_kind_reg == KIND_TABLE;
  assign sel_read_only = sel_read_only_reg;
  assign sel_held = sel_held_reg;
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
  reg [6*IN_PORTS-1:0] align_delay_reg;
  reg [12*IN_PORTS-1:0] align_tag_offset_reg;
  reg [IN_PORTS-1:0] align_error_mask_reg;
  reg [32*IN_PORTS-1:0] align_bit_mask_reg;
  reg [IN_PORTS-1:0] align_errflags_reg;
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
  reg [PARTS-1:0] ondemand_reg;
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
  reg [23:0] freq_gate_reg;
  reg [4:0] busy_mon_k_reg;
  reg [48*32-1:0] hist_sel_reg;
  reg cmd_bcr_request_reg;
  reg [PARTS-1:0] cmd_ecr_request_reg;
  reg cmd_lb_close_reg;
  reg cmd_lb_release_reg;
  reg irq_reg;

  // INDEXED ENTRIES
  wire [31:0] index_word = {{(32 - IDX_W) {1'b0}}, sel_index_reg};
  reg [31:0] ecr_ctrl_word;
  reg [31:0] ecr_period_word;
  reg [31:0] ecr_guard_word;
  reg [31:0] l1id_word;
  reg [31:0] align_cfg_word;
  reg [31:0] align_mask_word;
  reg [31:0] align_errors0_word;
  reg [31:0] align_errors1_word;
  reg [31:0] rgen_seed_word;
  reg [31:0] rgen_thresh_word;
  reg [31:0] pgen_period_word;
  reg [31:0] pgen_start_word;
  reg [31:0] part_ctrl_word;
  reg [31:0] busy_mask_word;
  reg [31:0] deadtime_word;
  reg [31:0] ondemand_word;
  reg [31:0] bucket_word;
  reg [31:0] port_partition_word;
  reg [31:0] busy_fraction_word;
  reg [31:0] hist_sel_word;
  integer e;

  always @* begin
    ecr_ctrl_word = 32'd0;
    ecr_period_word = 32'd0;
    ecr_guard_word = 32'd0;
    l1id_word = 32'd0;
    part_ctrl_word = 32'd0;
    busy_mask_word = 32'd0;
    deadtime_word = 32'd0;
    ondemand_word = 32'd0;
    for (e = 0; e < PARTS; e = e + 1) begin
      if (index_word == e) begin
        ecr_ctrl_word[17:0] = {
          st_ecr_pending[e], ecr_periodic_reg[e], 4'd0, ecr_crossing_reg[12*e+:12]
        };
        ecr_period_word[15:0] = ecr_period_reg[16*e+:16];
        ecr_guard_word[15:0] = {ecr_after_reg[8*e+:8], ecr_before_reg[8*e+:8]};
        l1id_word = st_l1id[32*e+:32];
        part_ctrl_word[7:0] = {
          bucket_mask_reg[4*e+:4],
          1'b0,
          ecr_guard_en_reg[e],
          orbit_busy_en_reg[e],
          readout_busy_en_reg[e]
        };
        busy_mask_word[TW_PORTS-1:0] = busy_mask_reg[TW_PORTS*e+:TW_PORTS];
        deadtime_word[15:0] = deadtime_reg[16*e+:16];
        ondemand_word[0] = ondemand_reg[e];
      end
    end

    bucket_word = 32'd0;
    for (e = 0; e < GCTP_BUCKETS * PARTS; e = e + 1) begin
      if (index_word == e) begin
        bucket_word = {bucket_window_reg[16*e+:16], 10'd0, bucket_limit_reg[6*e+:6]};
      end
    end

    align_cfg_word = 32'd0;
    align_mask_word = 32'd0;
    align_errors0_word = 32'd0;
    align_errors1_word = 32'd0;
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
        align_errors0_word = {st_align_parity_errors[16*e+:16], st_align_tag_errors[16*e+:16]};
        align_errors1_word = {st_align_overruns[16*e+:16], st_align_missing_words[16*e+:16]};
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

    port_partition_word = 32'd0;
    for (e = 0; e < TW_PORTS; e = e + 1) begin
      if (index_word == (e >> 4)) begin
        port_partition_word[2*(e&15)+:2] = port_partition_reg[2*e+:2];
      end
    end

    busy_fraction_word = 32'd0;
    for (e = 0; e < TW_PORTS; e = e + 1) begin
      if (index_word == e) begin
        busy_fraction_word = st_busy_fraction[32*e+:32];
      end
    end

    hist_sel_word = 32'd0;
    for (e = 0; e < HIST_CHANNELS; e = e + 1) begin
      if (index_word == e) begin
        hist_sel_word = hist_sel_reg[32*e+:32];
      end
    end
  end

  // READ MULTIPLEXER
  reg [31:0] read_word;

  always @* begin
    read_word = 32'd0;
    case (sel_reg_reg)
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
      R_ALIGN_CFG: read_word = align_cfg_word;
      R_ALIGN_MASK: read_word = align_mask_word;
      R_ALIGN_ERRORS0: read_word = align_errors0_word;
      R_ALIGN_ERRORS1: read_word = align_errors1_word;
      R_ALIGN_ERRFLAGS: read_word[IN_PORTS-1:0] = align_errflags_reg;
      R_RGEN_SEED: read_word = rgen_seed_word;
      R_RGEN_THRESH: read_word = rgen_thresh_word;
      R_PGEN_PERIOD: read_word = pgen_period_word;
      R_PGEN_START: read_word = pgen_start_word;
      R_PART_CTRL: read_word = part_ctrl_word;
      R_PART_BUSY_MASK: read_word = busy_mask_word;
      R_PART_DEADTIME: read_word = deadtime_word;
      R_PART_ONDEMAND: read_word = ondemand_word;
      R_PART_BUCKET: read_word = bucket_word;
      R_PORT_PARTITION: read_word = port_partition_word;
      R_CAL_CTRL: read_word[8:0] = {cal_enable_reg, 4'd0, cal_group_reg};
      R_CAL_TURN: read_word = {cal_turn_reg, cal_modulus_reg};
      R_CAL_ENABLE: read_word[TW_PORTS-1:0] = cal_requesters_reg;
      R_RO_CTRL: read_word[7:0] = {ro_enable_reg, 2'd0, ro_window_reg};
      R_RO_STATUS: read_word = st_ro_status & RO_STATUS_MASK;
      R_FREQ_GATE: read_word[23:0] = freq_gate_reg;
      R_FREQ_COUNT: read_word = st_freq_count;
      R_FREQ_STATUS: read_word[0] = st_freq_valid;
      R_BUSY_MON_CTRL: read_word[4:0] = busy_mon_k_reg;
      R_BUSY_FRACTION: read_word = busy_fraction_word;
      R_HIST_SEL: read_word = hist_sel_word;
      R_MON_STATUS: read_word = st_mon_status & MON_STATUS_MASK;
      default: read_word = 32'd0;
    endcase
  end

  assign rdata = read_word;

  // WRITE DATA
  // Each field takes the enabled byte lanes of the write and keeps its own bits in the others.
  wire [31:0] strobe_bits = {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  wire [31:0] put = wdata & strobe_bits;
  wire [31:0] keep = ~strobe_bits;

  // One write enable per register number.
  wire [63:0] write_enable = {63'd0, commit} << sel_reg_reg;

  // STATUS AND INTERRUPT
  wire [GCTP_STATUS_W-1:0] status_events = {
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
  wire [GCTP_STATUS_W-1:0] status_clear = write_enable[R_STATUS] ? status_put : 9'd0;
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
        if (write_enable[R_ALIGN_CFG] && index_word == p) begin
          align_delay_reg[6*p+:6] <= put[5:0] | (align_delay_reg[6*p+:6] & keep[5:0]);
          align_tag_offset_reg[12*p+:12] <=
              put[19:8] | (align_tag_offset_reg[12*p+:12] & keep[19:8]);
          align_error_mask_reg[p] <= put[24] | (align_error_mask_reg[p] & keep[24]);
        end
        if (write_enable[R_ALIGN_MASK] && index_word == p) begin
          align_bit_mask_reg[32*p+:32] <= put | (align_bit_mask_reg[32*p+:32] & keep);
        end
      end
      for (g = 0; g < GCTP_RGENS; g = g + 1) begin
        if (write_enable[R_RGEN_SEED] && index_word == g) begin
          rgen_seed_reg[32*g+:32] <= put | (rgen_seed_reg[32*g+:32] & keep);
        end
        if (write_enable[R_RGEN_THRESH] && index_word == g) begin
          rgen_thresh_reg[24*g+:24] <= put[23:0] | (rgen_thresh_reg[24*g+:24] & keep[23:0]);
        end
      end
      for (g = 0; g < GCTP_PGENS; g = g + 1) begin
        if (write_enable[R_PGEN_PERIOD] && index_word == g) begin
          pgen_period_reg[16*g+:16] <= put[15:0] | (pgen_period_reg[16*g+:16] & keep[15:0]);
        end
        if (write_enable[R_PGEN_START] && index_word == g) begin
          pgen_start_reg[12*g+:12] <= put[11:0] | (pgen_start_reg[12*g+:12] & keep[11:0]);
        end
      end
    end
  end

  // PARTITION REGISTERS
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
      ondemand_reg        <= {PARTS{1'b0}};
      bucket_limit_reg    <= {24 * PARTS{1'b0}};
      bucket_window_reg   <= {64 * PARTS{1'b0}};
      port_partition_reg  <= {2 * TW_PORTS{1'b0}};
    end else begin
      for (q = 0; q < PARTS; q = q + 1) begin
        if (write_enable[R_PART_CTRL] && index_word == q) begin
          readout_busy_en_reg[q] <= put[0] | (readout_busy_en_reg[q] & keep[0]);
          orbit_busy_en_reg[q] <= put[1] | (orbit_busy_en_reg[q] & keep[1]);
          ecr_guard_en_reg[q] <= put[2] | (ecr_guard_en_reg[q] & keep[2]);
          bucket_mask_reg[4*q+:4] <= put[7:4] | (bucket_mask_reg[4*q+:4] & keep[7:4]);
        end
        if (write_enable[R_PART_BUSY_MASK] && index_word == q) begin
          busy_mask_reg[TW_PORTS*q+:TW_PORTS] <=
              put[TW_PORTS-1:0] | (busy_mask_reg[TW_PORTS*q+:TW_PORTS] & keep[TW_PORTS-1:0]);
        end
        if (write_enable[R_PART_DEADTIME] && index_word == q) begin
          deadtime_reg[16*q+:16] <= put[15:0] | (deadtime_reg[16*q+:16] & keep[15:0]);
        end
        if (write_enable[R_PART_ONDEMAND] && index_word == q) begin
          ondemand_reg[q] <= put[0] | (ondemand_reg[q] & keep[0]);
        end
      end
      for (b = 0; b < GCTP_BUCKETS * PARTS; b = b + 1) begin
        if (write_enable[R_PART_BUCKET] && index_word == b) begin
          bucket_limit_reg[6*b+:6] <= put[5:0] | (bucket_limit_reg[6*b+:6] & keep[5:0]);
          bucket_window_reg[16*b+:16] <= put[31:16] | (bucket_window_reg[16*b+:16] & keep[31:16]);
        end
      end
      for (r = 0; r < TW_PORTS; r = r + 1) begin
        if (write_enable[R_PORT_PARTITION] && index_word == (r >> 4)) begin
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
      freq_gate_reg      <= GCTP_FREQ_GATE_RESET;
      busy_mon_k_reg     <= GCTP_BUSY_MON_RESET;
      hist_sel_reg       <= {48 * 32{1'b0}};
    end else begin
      if (write_enable[R_CAL_CTRL]) begin
        cal_group_reg  <= put[3:0] | (cal_group_reg & keep[3:0]);
        cal_enable_reg <= put[8] | (cal_enable_reg & keep[8]);
      end
      if (write_enable[R_CAL_TURN]) begin
        cal_modulus_reg <= put[15:0] | (cal_modulus_reg & keep[15:0]);
        cal_turn_reg <= put[31:16] | (cal_turn_reg & keep[31:16]);
      end
      if (write_enable[R_CAL_ENABLE]) begin
        cal_requesters_reg <= put[TW_PORTS-1:0] | (cal_requesters_reg & keep[TW_PORTS-1:0]);
      end
      if (write_enable[R_RO_CTRL]) begin
        ro_window_reg <= put[1:0] | (ro_window_reg & keep[1:0]);
        ro_enable_reg <= put[7:4] | (ro_enable_reg & keep[7:4]);
      end
      if (write_enable[R_FREQ_GATE]) begin
        freq_gate_reg <= put[23:0] | (freq_gate_reg & keep[23:0]);
      end
      if (write_enable[R_BUSY_MON_CTRL]) begin
        busy_mon_k_reg <= put[4:0] | (busy_mon_k_reg & keep[4:0]);
      end
      for (c = 0; c < HIST_CHANNELS; c = c + 1) begin
        if (write_enable[R_HIST_SEL] && index_word == c) begin
          hist_sel_reg[32*c+:32] <= (put | (hist_sel_reg[32*c+:32] & keep)) & HIST_SEL_MASK;
        end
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
  assign cfg_port_partition = port_partition_reg;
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
  assign cfg_ondemand = ondemand_reg;
  assign cfg_cal_group = cal_group_reg;
  assign cfg_cal_enable = cal_enable_reg;
  assign cfg_cal_modulus = cal_modulus_reg;
  assign cfg_cal_turn = cal_turn_reg;
  assign cfg_cal_requesters = cal_requesters_reg;
  assign cfg_ro_window = ro_window_reg;
  assign cfg_ro_enable = ro_enable_reg;
  assign cfg_freq_gate = freq_gate_reg;
  assign cfg_busy_mon_k = busy_mon_k_reg;
  assign cfg_hist_sel = hist_sel_reg;

endmodule
