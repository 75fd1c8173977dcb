// Timing generator and block sequencer registers of the control port.
module gctp_regs_timing #(
    parameter integer PARTS = 4
) (
    input wire clk,
    input wire rst_n,

    // ACCESS
    input wire commit,  // write takes effect at this edge
    input wire [5:0] number,
    input wire [5:0] index,
    input wire [23:0] wdata,  // every field lies in bits 23:0
    input wire [2:0] wstrb,
    output wire [31:0] rdata,  // zero for registers of other groups

    // TIMING GENERATOR AND SEQUENCER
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
    input wire [31:0] st_lb_closed_orbits
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  `include "gctp_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STORAGE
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
  reg cmd_bcr_request_reg;
  reg [PARTS-1:0] cmd_ecr_request_reg;
  reg cmd_lb_close_reg;
  reg cmd_lb_release_reg;

  // WRITE DATA
  // Each field takes the enabled byte lanes of the write and keeps its own bits in the others.
  wire [23:0] strobe_bits = {{8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  wire [23:0] put = wdata & strobe_bits;
  wire [23:0] keep = ~strobe_bits;
  wire [31:0] index_word = {26'd0, index};

  wire write_tim_ctrl = commit && number == R_TIM_CTRL;
  wire write_bcr_ctrl = commit && number == R_BCR_CTRL;
  wire write_ecr_ctrl = commit && number == R_ECR_CTRL;
  wire write_ecr_period = commit && number == R_ECR_PERIOD;
  wire write_ecr_guard = commit && number == R_ECR_GUARD;
  wire write_lb_ctrl = commit && number == R_LB_CTRL;
  wire write_lb_orbits = commit && number == R_LB_ORBITS;
  wire write_lb_cmd = commit && number == R_LB_CMD;
  wire write_lb_arm = commit && number == R_LB_ARM;

  // REGISTERS AND COMMANDS
  wire [6:0] lb_arm_written = put[6:0] | (lb_arm_reg & keep[6:0]);
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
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
      if (write_tim_ctrl) begin
        relock_count_reg <= put[3:0] | (relock_count_reg & keep[3:0]);
      end
      if (write_bcr_ctrl) begin
        bcr_crossing_reg <= put[11:0] | (bcr_crossing_reg & keep[11:0]);
        bcr_periodic_reg <= put[16] | (bcr_periodic_reg & keep[16]);
      end
      for (q = 0; q < PARTS; q = q + 1) begin
        if (write_ecr_ctrl && index_word == q) begin
          ecr_crossing_reg[12*q+:12] <= put[11:0] | (ecr_crossing_reg[12*q+:12] & keep[11:0]);
          ecr_periodic_reg[q] <= put[16] | (ecr_periodic_reg[q] & keep[16]);
        end
        if (write_ecr_period && index_word == q) begin
          ecr_period_reg[16*q+:16] <= put[15:0] | (ecr_period_reg[16*q+:16] & keep[15:0]);
        end
        if (write_ecr_guard && index_word == q) begin
          ecr_before_reg[8*q+:8] <= put[7:0] | (ecr_before_reg[8*q+:8] & keep[7:0]);
          ecr_after_reg[8*q+:8]  <= put[15:8] | (ecr_after_reg[8*q+:8] & keep[15:8]);
        end
        cmd_ecr_request_reg[q] <= write_ecr_ctrl && index_word == q && put[17];
      end
      if (write_lb_ctrl) begin
        lb_auto_reg <= put[0] | (lb_auto_reg & keep[0]);
      end
      if (write_lb_orbits) begin
        lb_orbits_reg <= put[23:0] | (lb_orbits_reg & keep[23:0]);
      end

      // A hardware clear wins over a write in the same cycle.
      lb_arm_reg <= (write_lb_arm ? lb_arm_written : lb_arm_reg) & ~lb_arm_clear;

      cmd_bcr_request_reg <= write_bcr_ctrl && put[17];
      cmd_lb_close_reg <= write_lb_cmd && put[0];
      cmd_lb_release_reg <= write_lb_cmd && put[1];
    end
  end

  // INDEXED ENTRIES
  reg [31:0] ecr_ctrl_word;
  reg [31:0] ecr_period_word;
  reg [31:0] ecr_guard_word;
  reg [31:0] l1id_word;
  integer e;

  always @* begin
    ecr_ctrl_word = 32'd0;
    ecr_period_word = 32'd0;
    ecr_guard_word = 32'd0;
    l1id_word = 32'd0;
    for (e = 0; e < PARTS; e = e + 1) begin
      if (index_word == e) begin
        ecr_ctrl_word[17:0] = {
          st_ecr_pending[e], ecr_periodic_reg[e], 4'd0, ecr_crossing_reg[12*e+:12]
        };
        ecr_period_word[15:0] = ecr_period_reg[16*e+:16];
        ecr_guard_word[15:0] = {ecr_after_reg[8*e+:8], ecr_before_reg[8*e+:8]};
        l1id_word = st_l1id[32*e+:32];
      end
    end
  end

  // READ MULTIPLEXER
  reg [31:0] read_word;

  always @* begin
    read_word = 32'd0;
    case (number)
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
      default: read_word = 32'd0;
    endcase
  end

  // OUTPUTS
  assign rdata = read_word;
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

endmodule
