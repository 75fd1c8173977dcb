// Address decode of the control port, registered when an access starts.
module gctp_regs_decode #(
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire load,  // latch the decode of load_addr
    input wire [17:0] load_addr,
    output wire sel_register,
    output wire sel_table,  // served on the host table bus
    output wire sel_read_only,
    output wire sel_held,
    output wire sel_seed,
    output wire sel_free,  // host table bus access that the hold window never holds
    output wire [2:0] sel_unit,
    output wire [5:0] sel_number,
    output wire [5:0] sel_index
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  `include "gctp_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ACCESS KINDS
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_REG = 2'd1;
  localparam [1:0] KIND_TABLE = 2'd2;

  // BUILD SIZES
  localparam integer HIST_CHANNELS = 48;
  localparam integer PARTITION_WORDS = (TW_PORTS + 15) / 16;  // PORT_PARTITION words
  localparam integer INDEX_W = 6;
  localparam [31:0] PARTS_WORD = PARTS;
  localparam [31:0] IN_PORTS_WORD = IN_PORTS;
  localparam [31:0] TW_PORTS_WORD = TW_PORTS;
  localparam [31:0] PARTITION_WORDS_WORD = PARTITION_WORDS;
  localparam [31:0] HIST_CHANNELS_WORD = HIST_CHANNELS;

  // ADDRESS DECODE
  wire [19:0] addr = {load_addr, 2'b00};
  wire [3:0] addr_page = addr[11:8];
  wire [7:0] addr_low = addr[7:0];
  wire in_registers = (addr[19:12] == 8'h00);
  wire [3:0] ecr_slot = addr[7:4] - GCTP_REG_ECR_CTRL[7:4];
  wire decode_seed = in_registers && (addr[11:9] == GCTP_REG_PS_SEED[11:9]);

  // HOT_FLAG and HOT_MASK are registers that the hot-item unit serves. Words beyond the build's
  // items go to the unit too, which answers them with an error.
  wire decode_free = in_registers && (addr[11:7] == GCTP_REG_HOT_FLAG[11:7] ||
      addr[11:7] == GCTP_REG_HOT_MASK[11:7]);

  reg [1:0] decode_kind;
  reg [5:0] decode_number;
  reg [INDEX_W-1:0] decode_index;
  reg [2:0] decode_unit;

  always @* begin
    decode_kind   = KIND_NONE;
    decode_number = R_ID;
    decode_index  = {INDEX_W{1'b0}};
    decode_unit   = GCTP_HOST_MATRIX[2:0];

    // TABLES
    if (addr[19:16] == GCTP_TAB_TERM_SELECT[19:16] || addr[19:16] == GCTP_TAB_TERM_TABLE[19:16] ||
        addr[19:13] == GCTP_TAB_ITEM_TERMS[19:13]) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_MATRIX[2:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_BGMASK[19:12] ||
        addr[19:16] == GCTP_TAB_BUNCH_GROUP[19:16]) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_BGRP[2:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_OUTPUT[19:12]) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_VETO[2:0];
    end
    if (addr[19:12] == GCTP_TAB_ITEM_PRESCALE[19:12] ||
        addr[19:12] == GCTP_TAB_ITEM_PSMODE[19:12] ||
        addr[19:12] == GCTP_TAB_ITEM_CUT[19:12] || decode_seed) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_PRESCALE[2:0];
    end
    if (addr[19:12] == GCTP_TAB_HOT_THRESH[19:12] || decode_free) begin
      decode_kind = KIND_TABLE;
      decode_unit = GCTP_HOST_HOT[2:0];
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

        4'hD: begin
          if (addr_low == GCTP_REG_HOT_CTRL[7:0]) begin
            decode_kind   = KIND_REG;
            decode_number = R_HOT_CTRL;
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
      R_CAL_CTRL, R_CAL_TURN, R_CAL_ENABLE, R_RO_CTRL, R_HIST_SEL, R_HOT_CTRL, R_LB_ARM, R_LB_CMD:
      decode_held = 1'b1;
      default: decode_held = 1'b0;
    endcase
  end

  // SELECTED ACCESS
  reg [1:0] sel_kind_reg;
  reg [5:0] sel_number_reg;
  reg [INDEX_W-1:0] sel_index_reg;
  reg [2:0] sel_unit_reg;
  reg sel_read_only_reg;
  reg sel_held_reg;
  reg sel_seed_reg;
  reg sel_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_kind_reg      <= KIND_NONE;
      sel_number_reg    <= R_ID;
      sel_index_reg     <= {INDEX_W{1'b0}};
      sel_unit_reg      <= 3'd0;
      sel_read_only_reg <= 1'b0;
      sel_held_reg      <= 1'b0;
      sel_seed_reg      <= 1'b0;
      sel_free_reg      <= 1'b0;
    end else if (load) begin
      sel_kind_reg      <= decode_kind;
      sel_number_reg    <= decode_number;
      sel_index_reg     <= decode_index;
      sel_unit_reg      <= decode_unit;
      sel_read_only_reg <= (decode_kind == KIND_REG) && decode_read_only;
      sel_held_reg      <= (decode_kind == KIND_REG) && decode_held;
      sel_seed_reg      <= decode_seed;
      sel_free_reg      <= decode_free;
    end
  end

  assign sel_register = sel_kind_reg == KIND_REG;
  assign sel_table = sel_kind_reg == KIND_TABLE;
  assign sel_read_only = sel_read_only_reg;
  assign sel_held = sel_held_reg;
  assign sel_seed = sel_seed_reg;
  assign sel_free = sel_free_reg;
  assign sel_unit = sel_unit_reg;
  assign sel_number = sel_number_reg;
  assign sel_index = sel_index_reg;

endmodule
