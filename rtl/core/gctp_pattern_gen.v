// SRAM pattern generator that replaces the aligner output of chosen ports.
module gctp_pattern_gen #(
    parameter integer PORTS = 8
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

    // HOST TABLE AND REGISTER ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // INPUT BITS OF EVENT c IN LOCAL CROSSING c
    input  wire [32*PORTS-1:0] align_bits,
    output wire [32*PORTS-1:0] pattern_bits
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_W = 32 * GCTP_PATTERN_PORTS;
  localparam integer DEPTH = 2 * GCTP_PATTERN_ENTRIES;
  localparam integer ADDR_W = 9;

  // Phases of crossing n-1 that prepare event n
  localparam [3:0] PHASE_POINTER = 4'd1;
  localparam [3:0] PHASE_READ = 4'd2;
  localparam [3:0] PHASE_CAPTURE = 4'd3;
  localparam [3:0] PHASE_HOST = 4'd5;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;

  // HOST ADDRESSES (word addresses)
  localparam [17:0] TABLE_BASE = GCTP_TAB_PATTERN[19:2];
  localparam [17:0] CTRL_WORD = GCTP_REG_SA_PATTERN_CTRL[19:2];
  localparam [17:0] RANGE_WORD = GCTP_REG_SA_PATTERN_RANGE[19:2];

  // SCHEDULE STROBES
  wire pointer_stage = phase_locked && (phase == PHASE_POINTER);
  wire read_stage = phase_locked && (phase == PHASE_READ);
  wire capture_stage = phase_locked && (phase == PHASE_CAPTURE);
  wire crossing_end = phase_locked && (phase == PHASE_LAST);
  wire host_phase = !phase_locked || (phase == PHASE_HOST);

  // SHADOW REGISTERS
  reg shadow_enable_reg;
  reg shadow_loop_reg;
  reg [7:0] shadow_ports_reg;
  reg [11:0] shadow_start_reg;
  reg [8:0] shadow_length_reg;

  // ACTIVE COPIES AND BANK
  // Event n starts a block that swaps REGS when the boundary is decided and n is numbered 0.
  reg bank_reg;
  reg enable_reg;
  reg loop_reg;
  reg [7:0] ports_reg;
  reg [11:0] start_reg;
  reg [7:0] last_entry_reg;

  wire swap_now = blk_decided && (xing_bcid_next == 12'd0) && blk_swap[GCTP_GRP_REGS];
  wire [7:0] shadow_last_entry = (shadow_length_reg == 9'd0) ? 8'd0 :
      (shadow_length_reg > 9'd256) ? 8'd255 : shadow_length_reg[7:0] - 8'd1;

  wire use_enable = swap_now ? shadow_enable_reg : enable_reg;
  wire use_loop = swap_now ? shadow_loop_reg : loop_reg;
  wire [7:0] use_ports = swap_now ? shadow_ports_reg : ports_reg;
  wire [11:0] use_start = swap_now ? shadow_start_reg : start_reg;
  wire [7:0] use_last_entry = swap_now ? shadow_last_entry : last_entry_reg;
  wire use_bank = bank_reg ^ swap_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg       <= 1'b0;
      enable_reg     <= 1'b0;
      loop_reg       <= 1'b0;
      ports_reg      <= 8'd0;
      start_reg      <= 12'd0;
      last_entry_reg <= 8'd0;
    end else if (pointer_stage && swap_now) begin
      bank_reg       <= !bank_reg;
      enable_reg     <= shadow_enable_reg;
      loop_reg       <= shadow_loop_reg;
      ports_reg      <= shadow_ports_reg;
      start_reg      <= shadow_start_reg;
      last_entry_reg <= shadow_last_entry;
    end
  end

  // ENTRY POINTER
  reg running_reg;
  reg [7:0] next_entry_reg;
  reg show_reg;
  reg [7:0] entry_reg;
  reg [7:0] event_ports_reg;
  reg read_bank_reg;

  wire start_hit = xing_valid && use_enable && (xing_bcid_next == use_start);
  wire running_now = xing_valid && use_enable && running_reg && !swap_now;
  wire show = start_hit || running_now;
  wire [7:0] entry = start_hit ? 8'd0 : next_entry_reg;
  wire entry_last = entry == use_last_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      next_entry_reg  <= 8'd0;
      show_reg        <= 1'b0;
      entry_reg       <= 8'd0;
      event_ports_reg <= 8'd0;
      read_bank_reg   <= 1'b0;
    end else if (pointer_stage) begin
      running_reg     <= show && (!entry_last || use_loop);
      next_entry_reg  <= entry_last ? 8'd0 : entry + 8'd1;
      show_reg        <= show;
      entry_reg       <= entry;
      event_ports_reg <= (xing_valid && use_enable) ? use_ports : 8'd0;
      read_bank_reg   <= use_bank;
    end
  end

  // HOST DECODE
  wire [7:0] host_entry = host_addr[10:3];
  wire [2:0] host_port = host_addr[2:0];
  wire table_hit = host_addr[17:11] == TABLE_BASE[17:11];
  wire ctrl_hit = host_addr == CTRL_WORD;
  wire range_hit = host_addr == RANGE_WORD;

  reg host_ack_reg;
  reg host_err_reg;
  reg [31:0] host_rdata_reg;
  reg host_pending_reg;

  wire host_go = host_valid && !host_ack_reg && !host_pending_reg;
  wire host_table_go = host_go && table_hit && host_phase;
  wire host_now_go = host_go && !table_hit;
  wire host_row_write = host_pending_reg && host_write;

  // PATTERN RAM
  // Rows are {bank, entry}. The host reads its row in phase 5 and writes it back merged in phase
  // 6, because the macros have no write mask.
  wire trigger_read = read_stage && show_reg;
  wire [ADDR_W-1:0] trigger_addr = {read_bank_reg, entry_reg};
  wire [ADDR_W-1:0] host_row_addr = {!bank_reg, host_entry};
  wire [ROW_W-1:0] ram_rdata;
  reg [ROW_W-1:0] row_merged;
  integer p;

  always @(*) begin
    row_merged = ram_rdata;
    for (p = 0; p < GCTP_PATTERN_PORTS; p = p + 1) begin
      if (host_port == p[2:0]) row_merged[32*p+:32] = host_wdata;
    end
  end

  gctp_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (ROW_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (trigger_read || host_table_go || host_row_write),
      .we   (host_row_write),
      .addr (trigger_read ? trigger_addr : host_row_addr),
      .wdata(row_merged),
      .rdata(ram_rdata)
  );

  // PATTERN OUTPUT
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] out_bits_reg;
  reg [7:0] out_ports_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg       <= {ROW_W{1'b0}};
      out_bits_reg  <= {ROW_W{1'b0}};
      out_ports_reg <= 8'd0;
    end else begin
      if (capture_stage) begin
        row_reg <= show_reg ? ram_rdata : {ROW_W{1'b0}};
      end
      if (crossing_end) begin
        out_bits_reg  <= row_reg;
        out_ports_reg <= event_ports_reg;
      end
    end
  end

  // A build with fewer input ports keeps the entries of the others but presents none of them.
  generate
    if (PORTS < GCTP_PATTERN_PORTS) begin : g_absent_ports
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ports = ^out_ports_reg[GCTP_PATTERN_PORTS-1:PORTS];
      wire unused_bits = ^out_bits_reg[ROW_W-1:32*PORTS];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      assign pattern_bits[32*port+:32] = out_ports_reg[port] ?
          out_bits_reg[32*port+:32] : align_bits[32*port+:32];
    end
  endgenerate

  // HOST RESPONSE
  reg [31:0] register_word;

  always @(*) begin
    register_word = 32'd0;
    if (ctrl_hit) begin
      register_word[15:0] = {shadow_ports_reg, 6'd0, shadow_loop_reg, shadow_enable_reg};
    end
    if (range_hit) begin
      register_word[24:0] = {shadow_length_reg, 4'd0, shadow_start_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_pending_reg  <= 1'b0;
      host_ack_reg      <= 1'b0;
      host_err_reg      <= 1'b0;
      host_rdata_reg    <= 32'd0;
      shadow_enable_reg <= 1'b0;
      shadow_loop_reg   <= 1'b0;
      shadow_ports_reg  <= 8'd0;
      shadow_start_reg  <= 12'd0;
      shadow_length_reg <= 9'd0;
    end else begin
      host_pending_reg <= host_table_go;
      host_ack_reg <= host_pending_reg || host_now_go;
      if (host_pending_reg) begin
        host_err_reg   <= 1'b0;
        host_rdata_reg <= host_write ? 32'd0 : ram_rdata[32*host_port+:32];
      end else if (host_now_go) begin
        host_err_reg   <= !(ctrl_hit || range_hit);
        host_rdata_reg <= host_write ? 32'd0 : register_word;
      end
      if (host_now_go && host_write && ctrl_hit) begin
        shadow_enable_reg <= host_wdata[0];
        shadow_loop_reg   <= host_wdata[1];
        shadow_ports_reg  <= host_wdata[15:8];
      end
      if (host_now_go && host_write && range_hit) begin
        shadow_start_reg  <= host_wdata[11:0];
        shadow_length_reg <= host_wdata[24:16];
      end
    end
  end

  assign host_ack   = host_ack_reg;
  assign host_err   = host_err_reg;
  assign host_rdata = host_rdata_reg;

endmodule
