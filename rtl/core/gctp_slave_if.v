// Slave mode on the upstream timing word, with busy_out and the stand-alone control registers.
module gctp_slave_if #(
    parameter integer PARTS = 1,
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid,
    input wire blk_first,
    input wire [6:0] blk_swap,

    // ORBIT PULSE
    input  wire orbit_pulse,
    output wire orbit_pulse_sel,

    // UPSTREAM TIMING WORD
    input wire s_tw_in_valid,
    input wire [15:0] s_tw_in_data,

    // DECISION, EVENT c-2 IN LOCAL CROSSING c
    output wire slave_dec_active,
    output wire slave_dec_l1a,
    output wire [7:0] slave_dec_ttype,

    // TIMING WORD FIELDS, EVENT c-3 IN LOCAL CROSSING c
    output wire slave_res_active,
    output wire slave_res_bcr,
    output wire slave_res_ecr,

    // BUSY
    input wire [PARTS-1:0] res_veto,
    input wire [4:0] ro_free_records,
    input wire [6:0] ro_free_slots,
    output wire busy_out,

    // HOST REGISTER ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] PHASE_STEP = 4'd1;
  localparam [3:0] PHASE_LAST = GCTP_PHASES[3:0] - 4'd1;
  localparam [11:0] ORBIT_LEN = ORBIT[11:0];
  localparam integer ERRORS_W = 16;
  localparam integer DROPPED_W = 32;

  // HOST REGISTER NUMBERS (word offsets from SA_CTRL)
  localparam [17:0] REG_BASE = GCTP_REG_SA_CTRL[19:2];
  localparam [2:0] R_CTRL = 3'd0;
  localparam [2:0] R_UPSTREAM = 3'd1;
  localparam [2:0] R_BUSY_THRESH = 3'd2;
  localparam [2:0] R_STATUS = 3'd3;
  localparam [2:0] R_UP_ERRORS = 3'd4;
  localparam [2:0] R_UP_DROPPED = 3'd5;

  // SCHEDULE STROBES
  wire tick = phase_locked && (phase == 4'd0);
  wire step = phase_locked && (phase == PHASE_STEP);
  wire crossing_end = phase_locked && (phase == PHASE_LAST);

  // CONFIGURATION
  reg slave_shadow_reg;
  reg [11:0] bcr_crossing_reg;
  reg [4:0] thresh_records_reg;
  reg [6:0] thresh_slots_reg;

  // UPSTREAM WORD CAPTURE
  // Words before the phase lock and in the cycle of the first strobe are ignored. A word in phase
  // 9 goes straight to the presented stage with the words captured earlier in the crossing.
  reg capture_valid_reg;
  reg [15:0] capture_data_reg;
  reg capture_overrun_reg;
  reg present_valid_reg;
  reg [15:0] present_data_reg;
  reg present_overrun_reg;

  wire word_in = phase_locked && s_tw_in_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg   <= 1'b0;
      capture_data_reg    <= 16'd0;
      capture_overrun_reg <= 1'b0;
      present_valid_reg   <= 1'b0;
      present_data_reg    <= 16'd0;
      present_overrun_reg <= 1'b0;
    end else if (crossing_end) begin
      present_valid_reg   <= capture_valid_reg || word_in;
      present_data_reg    <= capture_valid_reg ? capture_data_reg : s_tw_in_data;
      present_overrun_reg <= capture_overrun_reg || (capture_valid_reg && word_in);
      capture_valid_reg   <= 1'b0;
      capture_overrun_reg <= 1'b0;
    end else if (word_in) begin
      if (capture_valid_reg) begin
        capture_overrun_reg <= 1'b1;
      end else begin
        capture_valid_reg <= 1'b1;
        capture_data_reg  <= s_tw_in_data;
      end
    end
  end

  wire present_l1a = present_data_reg[GCTP_TW_L1A];
  wire [7:0] present_ttype = present_data_reg[GCTP_TW_TTYPE_LO+:GCTP_TTYPE_W];
  wire present_bcr = present_data_reg[GCTP_TW_BCR];
  wire present_ecr = present_data_reg[GCTP_TW_ECR];
  wire word_ignored = present_valid_reg && !present_l1a && (present_ttype != 8'd0);
  wire word_ok = present_valid_reg && !word_ignored;
  wire word_missing = !present_valid_reg;
  wire word_malformed = word_ignored || present_overrun_reg;

  // MODE
  // The active mode of event c is set at phase 1 of crossing c. Until the crossing lock the
  // written mode is used at once.
  reg mode_active_reg;

  wire mode_load = blk_first && blk_swap[GCTP_GRP_REGS];
  wire mode_event = (!xing_valid || mode_load) ? slave_shadow_reg : mode_active_reg;
  wire slave_now = xing_valid ? mode_active_reg : slave_shadow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_active_reg <= 1'b0;
    end else if (step || !xing_valid) begin
      mode_active_reg <= mode_event;
    end
  end

  // EVENT PIPELINE
  // Stage 0 holds event c from phase 2 of crossing c, stages 1 and 2 hold events c-1 and c-2 for
  // all of crossing c.
  reg [ 2:0] event_valid_reg;
  reg [ 2:0] event_mode_reg;
  reg [11:0] event_number_reg[0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 3'd0;
      event_mode_reg <= 3'd0;
      event_number_reg[0] <= 12'd0;
      event_number_reg[1] <= 12'd0;
      event_number_reg[2] <= 12'd0;
    end else begin
      if (step) begin
        event_valid_reg[0]  <= xing_valid;
        event_mode_reg[0]   <= mode_event;
        event_number_reg[0] <= xing_bcid;
      end
      if (crossing_end) begin
        event_valid_reg[2:1] <= event_valid_reg[1:0];
        event_mode_reg[2:1]  <= event_mode_reg[1:0];
        event_number_reg[1]  <= event_number_reg[0];
        event_number_reg[2]  <= event_number_reg[1];
      end
    end
  end

  wire dec_valid = event_valid_reg[2];
  wire dec_mode = event_mode_reg[2];
  wire [11:0] dec_number = event_number_reg[2];

  // UPSTREAM LOCK
  wire [11:0] bcr_crossing = (bcr_crossing_reg >= ORBIT_LEN) ? 12'd0 : bcr_crossing_reg;
  wire bcr_word = word_ok && present_bcr;
  wire bcr_match = dec_valid && (dec_number == bcr_crossing);
  reg locked_reg;

  wire locked_next = word_missing ? 1'b0 : (bcr_word ? bcr_match : locked_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg <= 1'b0;
    end else if (step) begin
      locked_reg <= locked_next;
    end
  end

  // DECISION FIELDS
  wire word_used = dec_valid && dec_mode && locked_next && word_ok;
  wire l1a_used = word_used && present_l1a;
  wire l1a_dropped = dec_mode && word_ok && present_l1a && !(dec_valid && locked_next);

  reg dec_active_reg;
  reg dec_l1a_reg;
  reg [7:0] dec_ttype_reg;
  reg dec_bcr_reg;
  reg dec_ecr_reg;
  reg res_active_reg;
  reg res_bcr_reg;
  reg res_ecr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_active_reg <= 1'b0;
      dec_l1a_reg    <= 1'b0;
      dec_ttype_reg  <= 8'd0;
      dec_bcr_reg    <= 1'b0;
      dec_ecr_reg    <= 1'b0;
      res_active_reg <= 1'b0;
      res_bcr_reg    <= 1'b0;
      res_ecr_reg    <= 1'b0;
    end else begin
      if (step) begin
        dec_active_reg <= dec_mode;
        dec_l1a_reg    <= l1a_used;
        dec_ttype_reg  <= l1a_used ? present_ttype : 8'd0;
        dec_bcr_reg    <= word_used && present_bcr;
        dec_ecr_reg    <= word_used && present_ecr;
      end
      if (crossing_end) begin
        res_active_reg <= dec_active_reg;
        res_bcr_reg    <= dec_bcr_reg;
        res_ecr_reg    <= dec_ecr_reg;
      end
    end
  end

  // ORBIT PULSE FROM THE UPSTREAM BCR
  // The BCR word of event n numbers n as B, so crossing 0 comes d crossings after the crossing
  // n+2 that presents the word, with d = (ORBIT - 2 - B) mod ORBIT and ORBIT for 0.
  wire [11:0] distance_raw = ORBIT_LEN - 12'd2 - bcr_crossing;
  wire [11:0] distance = (bcr_crossing == ORBIT_LEN - 12'd2) ? ORBIT_LEN :
      (bcr_crossing == ORBIT_LEN - 12'd1) ? ORBIT_LEN - 12'd1 : distance_raw;
  reg [11:0] distance_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      distance_reg <= 12'd0;
    end else begin
      distance_reg <= distance;
    end
  end

  // PENDING PULSES
  // Bit k of the line is a pulse due k+1 crossing ends from now. A word sets its own bit and keeps
  // every pulse still pending, and two pulses due in one crossing make one.
  reg [ORBIT-1:0] pending_reg;
  reg pulse_due_reg;

  wire [ORBIT-1:0] pending_shifted = {1'b0, pending_reg[ORBIT-1:1]};
  wire [ORBIT-1:0] pending_hit;

  genvar position;
  generate
    for (position = 0; position < ORBIT; position = position + 1) begin : g_hit
      localparam [11:0] DUE = position + 1;
      assign pending_hit[position] = distance_reg == DUE;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {ORBIT{1'b0}};
    end else if (crossing_end) begin
      pending_reg <= pending_shifted;
    end else if (step && bcr_word) begin
      pending_reg <= pending_reg | pending_hit;
    end
  end

  // The pulse leaves the line at the crossing end before it is due, so that only a flop feeds the
  // orbit counter's increment.
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_due_reg <= 1'b0;
    end else if (crossing_end) begin
      pulse_due_reg <= pending_reg[0];
    end
  end

  wire upstream_pulse = tick && pulse_due_reg;

  assign orbit_pulse_sel = slave_now ? upstream_pulse : orbit_pulse;

  // ERRORS AND STATUS
  wire slave_event = dec_valid && dec_mode;
  wire event_missing = step && slave_event && word_missing;
  wire event_malformed = step && slave_event && word_malformed;
  wire event_lock_lost = step && locked_reg && !locked_next;
  wire event_dropped = step && l1a_dropped;

  wire [ERRORS_W-1:0] missing_count;
  wire [ERRORS_W-1:0] malformed_count;
  wire [DROPPED_W-1:0] dropped_count;
  reg [3:0] status_reg;

  wire [3:0] status_events = {event_dropped, event_lock_lost, event_malformed, event_missing};

  gctp_event_count #(
      .WIDTH(ERRORS_W),
      .SATURATE(1)
  ) u_missing_count (
      .clk(clk),
      .rst_n(rst_n),
      .count_en(event_missing),
      .count(missing_count)
  );

  gctp_event_count #(
      .WIDTH(ERRORS_W),
      .SATURATE(1)
  ) u_malformed_count (
      .clk(clk),
      .rst_n(rst_n),
      .count_en(event_malformed),
      .count(malformed_count)
  );

  gctp_event_count #(
      .WIDTH(DROPPED_W)
  ) u_dropped_count (
      .clk(clk),
      .rst_n(rst_n),
      .count_en(event_dropped),
      .count(dropped_count)
  );

  // BUSY OUT
  reg busy_out_reg;
  reg threshold_busy_reg;

  wire threshold_busy = (ro_free_records < thresh_records_reg) ||
      (ro_free_slots < thresh_slots_reg);
  wire busy_next = !phase_locked || (|res_veto) || threshold_busy || (slave_now && !locked_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_out_reg <= 1'b1;
      threshold_busy_reg <= 1'b0;
    end else begin
      busy_out_reg <= busy_next;
      threshold_busy_reg <= threshold_busy;
    end
  end

  // HOST ACCESS
  wire [2:0] reg_number = host_addr[2:0];
  wire reg_hit = (host_addr[17:3] == REG_BASE[17:3]) && (reg_number <= R_UP_DROPPED);
  wire reg_read_only = (reg_number == R_UP_ERRORS) || (reg_number == R_UP_DROPPED);
  reg host_ack_reg;
  reg host_err_reg;
  reg [31:0] host_rdata_reg;
  reg [31:0] read_word;

  wire host_go = host_valid && !host_ack_reg;
  wire host_bad = !reg_hit || (host_write && reg_read_only);

  // A write lands with the acknowledge, so that it takes effect in the cycle the write response
  // is first presented, as the registers of the register block do.
  wire commit = host_valid && host_ack_reg && host_write && !host_bad;
  wire [3:0] status_clear = (commit && reg_number == R_STATUS) ? host_wdata[3:0] : 4'd0;

  // Register fields end at bit 14.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wdata = ^host_wdata[31:15];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    read_word = 32'd0;
    case (reg_number)
      R_CTRL: read_word[0] = slave_shadow_reg;
      R_UPSTREAM: read_word[11:0] = bcr_crossing_reg;
      R_BUSY_THRESH: read_word[14:0] = {thresh_slots_reg, 3'd0, thresh_records_reg};
      R_STATUS:
      read_word[11:0] = {threshold_busy_reg, busy_out_reg, locked_reg, slave_now, 4'd0, status_reg};
      R_UP_ERRORS: read_word = {malformed_count, missing_count};
      R_UP_DROPPED: read_word = dropped_count;
      default: read_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_ack_reg <= 1'b0;
      host_err_reg <= 1'b0;
      host_rdata_reg <= 32'd0;
      slave_shadow_reg <= 1'b0;
      bcr_crossing_reg <= 12'd0;
      thresh_records_reg <= GCTP_SA_BUSY_THRESH_RESET[4:0];
      thresh_slots_reg <= GCTP_SA_BUSY_THRESH_RESET[14:8];
      status_reg <= 4'd0;
    end else begin
      host_ack_reg <= host_go;
      if (host_go) begin
        host_err_reg   <= host_bad;
        host_rdata_reg <= (host_write || host_bad) ? 32'd0 : read_word;
      end
      if (commit && reg_number == R_CTRL) begin
        slave_shadow_reg <= host_wdata[0];
      end
      if (commit && reg_number == R_UPSTREAM) begin
        bcr_crossing_reg <= host_wdata[11:0];
      end
      if (commit && reg_number == R_BUSY_THRESH) begin
        thresh_records_reg <= host_wdata[4:0];
        thresh_slots_reg   <= host_wdata[14:8];
      end

      // An event wins over a clear in the same cycle.
      status_reg <= (status_reg & ~status_clear) | status_events;
    end
  end

  // OUTPUTS
  assign slave_dec_active = dec_active_reg;
  assign slave_dec_l1a = dec_l1a_reg;
  assign slave_dec_ttype = dec_ttype_reg;
  assign slave_res_active = res_active_reg;
  assign slave_res_bcr = res_bcr_reg;
  assign slave_res_ecr = res_ecr_reg;
  assign busy_out = busy_out_reg;
  assign host_ack = host_ack_reg;
  assign host_err = host_err_reg;
  assign host_rdata = host_rdata_reg;

endmodule
