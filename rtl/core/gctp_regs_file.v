// Common registers, status, interrupt and read multiplexer of the control port.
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
    input wire commit,  // write takes effect at this edge
    input wire [5:0] number,
    input wire [31:0] wdata,
    input wire [3:0] wstrb,
    input wire [31:0] timing_rdata,
    input wire [31:0] periphery_rdata,
    input wire [31:0] shadow_rdata,
    output wire [31:0] rdata,
    output wire irq,

    // STATUS EVENTS
    input wire ev_phase_error,
    input wire ev_early_orbit,
    input wire ev_missing_orbit,
    input wire ev_relock,
    input wire [IN_PORTS-1:0] ev_align_port_error,
    input wire ev_block_closed,
    input wire ev_boundary_waiting,
    input wire ev_readout_overflow,
    input wire ev_freq_done,
    input wire ev_closed_ready,
    input wire ev_hot_item
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  `include "gctp_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUILD SIZES
  localparam [31:0] ITEMS_WORD = ITEMS;
  localparam [31:0] PARTS_WORD = PARTS;
  localparam [31:0] IN_PORTS_WORD = IN_PORTS;
  localparam [31:0] TW_PORTS_WORD = TW_PORTS;
  localparam [11:0] BUILD_ITEMS = ITEMS_WORD[11:0];
  localparam [3:0] BUILD_PARTS = PARTS_WORD[3:0];
  localparam [5:0] BUILD_TW_PORTS = TW_PORTS_WORD[5:0];
  localparam [3:0] BUILD_IN_PORTS = IN_PORTS_WORD[3:0];
  localparam BUILD_STANDALONE = (STANDALONE != 0);
  localparam [31:0] BUILD_VALUE = {
    3'd0, BUILD_STANDALONE, BUILD_IN_PORTS, 2'd0, BUILD_TW_PORTS, BUILD_PARTS, BUILD_ITEMS
  };

  // STORAGE
  reg [GCTP_STATUS_W-1:0] status_reg;
  reg [GCTP_STATUS_W-1:0] irq_mask_reg;
  reg [31:0] scratch_reg;
  reg irq_reg;

  // WRITE DATA
  // Each field takes the enabled byte lanes of the write and keeps its own bits in the others.
  wire [31:0] strobe_bits = {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  wire [31:0] put = wdata & strobe_bits;
  wire [31:0] keep = ~strobe_bits;

  wire write_status = commit && number == R_STATUS;
  wire write_irq_mask = commit && number == R_IRQ_MASK;
  wire write_scratch = commit && number == R_SCRATCH;

  // STATUS AND INTERRUPT
  wire [GCTP_STATUS_W-1:0] status_events = {
    ev_hot_item,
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
  wire [GCTP_STATUS_W-1:0] status_clear = write_status ? status_put : {GCTP_STATUS_W{1'b0}};

  // An event wins over a clear in the same cycle.
  wire [GCTP_STATUS_W-1:0] status_next = (status_reg & ~status_clear) | status_events;

  wire [GCTP_STATUS_W-1:0] irq_mask_written = status_put | (irq_mask_reg & keep[GCTP_STATUS_W-1:0]);
  wire [GCTP_STATUS_W-1:0] irq_mask_next = write_irq_mask ? irq_mask_written : irq_mask_reg;

  // The interrupt flop is fed from the next state, so irq matches STATUS and IRQ_MASK every cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg   <= {GCTP_STATUS_W{1'b0}};
      irq_mask_reg <= {GCTP_STATUS_W{1'b0}};
      irq_reg      <= 1'b0;
    end else begin
      status_reg   <= status_next;
      irq_mask_reg <= irq_mask_next;
      irq_reg      <= |(status_next & irq_mask_next);
    end
  end

  // SCRATCH
  always @(posedge clk) begin
    if (!rst_n) begin
      scratch_reg <= 32'd0;
    end else if (write_scratch) begin
      scratch_reg <= put | (scratch_reg & keep);
    end
  end

  // READ MULTIPLEXER
  // Every group answers zero for the numbers of the other groups.
  reg [31:0] common_word;

  always @* begin
    common_word = 32'd0;
    case (number)
      R_ID: common_word = GCTP_ID_VALUE;
      R_BUILD: common_word = BUILD_VALUE;
      R_STATUS: common_word[GCTP_STATUS_W-1:0] = status_reg;
      R_IRQ_MASK: common_word[GCTP_STATUS_W-1:0] = irq_mask_reg;
      R_SCRATCH: common_word = scratch_reg;
      default: common_word = 32'd0;
    endcase
  end

  assign rdata = common_word | timing_rdata | periphery_rdata | shadow_rdata;
  assign irq   = irq_reg;

endmodule
