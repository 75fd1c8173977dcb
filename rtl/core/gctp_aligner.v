// Input aligner with a delay buffer and checks per port.
module gctp_aligner #(
    parameter integer IN_PORTS = 12,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid_next,
    input wire blk_decided,
    input wire [6:0] blk_swap,

    // INPUT PORTS
    input wire [IN_PORTS-1:0] s_in_valid,
    input wire [32*IN_PORTS-1:0] s_in_data,
    input wire [12*IN_PORTS-1:0] s_in_tag,
    input wire [IN_PORTS-1:0] s_in_parity,

    // SHADOW CONFIGURATION
    input wire [6*IN_PORTS-1:0] cfg_delay,
    input wire [12*IN_PORTS-1:0] cfg_tag_offset,
    input wire [IN_PORTS-1:0] cfg_error_mask,
    input wire [32*IN_PORTS-1:0] cfg_bit_mask,

    // ALIGNED INPUTS, EVENT n IN LOCAL CROSSING n
    output wire [383:0] align_bits,

    // ERRORS
    output wire [16*IN_PORTS-1:0] st_tag_errors,
    output wire [16*IN_PORTS-1:0] st_parity_errors,
    output wire [16*IN_PORTS-1:0] st_missing_words,
    output wire [16*IN_PORTS-1:0] st_overruns,
    output wire [IN_PORTS-1:0] ev_port_error
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORT_W = GCTP_PORT_BITS * IN_PORTS;
  localparam [3:0] PHASE_LOAD = 4'd0;
  localparam [3:0] PHASE_READ = 4'd1;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;

  // SCHEDULE STROBES
  // Crossing n - 1 prepares event n. Shadow copies load in phase 0 of the crossing before the first
  // event of a block, and the buffer is read in phase 1. Each port registers its word at the pins,
  // so crossing n - 1 closes in phase 0 of crossing n, one cycle after its last phase. The buffer
  // is written and event n presented in that cycle. The errors of event n are counted in phase 1
  // of crossing n, when a lock in phase 0 has made it an event.
  wire step_load = phase_locked && (phase == PHASE_LOAD);
  wire step_read = phase_locked && (phase == PHASE_READ);
  wire step_last = phase_locked && (phase == PHASE_LAST);
  wire cfg_swap = blk_decided && (xing_bcid_next == 12'd0) && blk_swap[GCTP_GRP_REGS];
  wire count_en = step_read && xing_valid;
  wire overrun_en = phase_locked && xing_valid;

  // Strobes of the cycle in which the registered words arrived
  reg  step_close_reg;
  reg  capture_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_close_reg <= 1'b0;
      capture_en_reg <= 1'b0;
    end else begin
      step_close_reg <= step_last;
      capture_en_reg <= phase_locked;
    end
  end

  // Before the crossing lock the next crossing can only be an event as the lock crossing, numbered 0.
  wire [11:0] event_bcid = xing_valid ? xing_bcid_next : 12'd0;

  // BUFFER POINTERS
  reg  [ 5:0] wr_ptr_reg;
  reg  [ 6:0] fill_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= 6'd0;
      fill_reg   <= 7'd0;
    end else if (step_close_reg) begin
      wr_ptr_reg <= wr_ptr_reg + 6'd1;
      if (!fill_reg[6]) begin
        fill_reg <= fill_reg + 7'd1;
      end
    end
  end

  // PORTS
  wire [PORT_W-1:0] port_bits;

  genvar p;
  generate
    for (p = 0; p < IN_PORTS; p = p + 1) begin : g_port
      gctp_aligner_port #(
          .ORBIT(ORBIT)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .capture_en(capture_en_reg),
          .step_load(step_load),
          .step_read(step_read),
          .step_close(step_close_reg),
          .cfg_swap(cfg_swap),
          .count_en(count_en),
          .overrun_en(overrun_en),
          .event_bcid(event_bcid),
          .wr_ptr(wr_ptr_reg),
          .fill(fill_reg),
          .s_valid(s_in_valid[p]),
          .s_data(s_in_data[32*p+:32]),
          .s_tag(s_in_tag[12*p+:12]),
          .s_parity(s_in_parity[p]),
          .cfg_delay(cfg_delay[6*p+:6]),
          .cfg_tag_offset(cfg_tag_offset[12*p+:12]),
          .cfg_error_mask(cfg_error_mask[p]),
          .cfg_bit_mask(cfg_bit_mask[32*p+:32]),
          .bits(port_bits[32*p+:32]),
          .tag_errors(st_tag_errors[16*p+:16]),
          .parity_errors(st_parity_errors[16*p+:16]),
          .missing_words(st_missing_words[16*p+:16]),
          .overruns(st_overruns[16*p+:16]),
          .port_error(ev_port_error[p])
      );
    end
  endgenerate

  generate
    if (PORT_W < GCTP_EXT_INPUTS) begin : g_pad
      assign align_bits = {{(GCTP_EXT_INPUTS - PORT_W) {1'b0}}, port_bits};
    end else begin : g_full
      assign align_bits = port_bits;
    end
  endgenerate

endmodule
