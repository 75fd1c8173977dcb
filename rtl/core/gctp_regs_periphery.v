// Aligner status, on-demand busy, readout and monitor registers of the control port.
module gctp_regs_periphery #(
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
    input wire [23:0] wdata,  // every field lies in bits 23:0
    input wire [2:0] wstrb,
    output wire [31:0] rdata,  // zero for registers of other groups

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
    output wire [23:0] cfg_freq_gate,
    input wire [31:0] st_freq_count,
    input wire st_freq_valid,
    output wire [4:0] cfg_busy_mon_k,
    input wire [32*TW_PORTS-1:0] st_busy_fraction,
    input wire [31:0] st_mon_status
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  `include "gctp_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELD MASKS
  localparam [31:0] RO_STATUS_MASK = 32'h0001_7F1F;
  localparam [31:0] MON_STATUS_MASK = 32'h0000_007F;

  // STORAGE
  reg [IN_PORTS-1:0] align_errflags_reg;
  reg [PARTS-1:0] ondemand_reg;
  reg [23:0] freq_gate_reg;
  reg [4:0] busy_mon_k_reg;

  // WRITE DATA
  // Each field takes the enabled byte lanes of the write and keeps its own bits in the others.
  wire [23:0] strobe_bits = {{8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  wire [23:0] put = wdata & strobe_bits;
  wire [23:0] keep = ~strobe_bits;
  wire [31:0] index_word = {26'd0, index};

  wire write_errflags = commit && number == R_ALIGN_ERRFLAGS;
  wire write_ondemand = commit && number == R_PART_ONDEMAND;
  wire write_freq_gate = commit && number == R_FREQ_GATE;
  wire write_busy_mon = commit && number == R_BUSY_MON_CTRL;

  // ALIGNER ERROR FLAGS
  // An error in the same cycle as a write of 1 to clear its flag leaves the flag set.
  wire [IN_PORTS-1:0] errflags_clear = write_errflags ? put[IN_PORTS-1:0] : {IN_PORTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      align_errflags_reg <= {IN_PORTS{1'b0}};
    end else begin
      align_errflags_reg <= (align_errflags_reg & ~errflags_clear) | ev_align_port_error;
    end
  end

  // IMMEDIATE PARTITION AND MONITOR REGISTERS
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ondemand_reg   <= {PARTS{1'b0}};
      freq_gate_reg  <= GCTP_FREQ_GATE_RESET;
      busy_mon_k_reg <= GCTP_BUSY_MON_RESET;
    end else begin
      for (q = 0; q < PARTS; q = q + 1) begin
        if (write_ondemand && index_word == q) begin
          ondemand_reg[q] <= put[0] | (ondemand_reg[q] & keep[0]);
        end
      end
      if (write_freq_gate) begin
        freq_gate_reg <= put[23:0] | (freq_gate_reg & keep[23:0]);
      end
      if (write_busy_mon) begin
        busy_mon_k_reg <= put[4:0] | (busy_mon_k_reg & keep[4:0]);
      end
    end
  end

  // INDEXED ENTRIES
  reg [31:0] ondemand_word;
  reg [31:0] align_errors0_word;
  reg [31:0] align_errors1_word;
  reg [31:0] busy_fraction_word;
  integer e;

  always @* begin
    ondemand_word = 32'd0;
    for (e = 0; e < PARTS; e = e + 1) begin
      if (index_word == e) begin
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
    case (number)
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
      default: read_word = 32'd0;
    endcase
  end

  // OUTPUTS
  assign rdata = read_word;
  assign cfg_ondemand = ondemand_reg;
  assign cfg_freq_gate = freq_gate_reg;
  assign cfg_busy_mon_k = busy_mon_k_reg;

endmodule
