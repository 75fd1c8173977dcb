// One aligner port with its delay buffer, checks and error counters.
module gctp_aligner_port #(
    parameter integer ORBIT = 3564
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE STROBES
    input wire capture_en,
    input wire step_load,
    input wire step_read,
    input wire step_close,
    input wire cfg_swap,
    input wire count_en,
    input wire overrun_en,
    input wire [11:0] event_bcid,

    // BUFFER POINTERS
    input wire [5:0] wr_ptr,
    input wire [6:0] fill,

    // INPUT PORT
    input wire s_valid,
    input wire [31:0] s_data,
    input wire [11:0] s_tag,
    input wire s_parity,

    // SHADOW CONFIGURATION
    input wire [5:0] cfg_delay,
    input wire [11:0] cfg_tag_offset,
    input wire cfg_error_mask,
    input wire [31:0] cfg_bit_mask,

    // RESULTS
    output wire [31:0] bits,
    output wire [15:0] tag_errors,
    output wire [15:0] parity_errors,
    output wire [15:0] missing_words,
    output wire [15:0] overruns,
    output wire port_error
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BUFFER ENTRY FIELDS
  localparam integer ENTRY_W = 46;
  localparam integer DATA_LO = 0;
  localparam integer TAG_LO = 32;
  localparam integer PARITY_BIT = 44;
  localparam integer CAPTURED_BIT = 45;
  localparam [12:0] ORBIT_LEN = ORBIT[12:0];
  localparam integer COUNT_W = 16;

  // ACTIVE CONFIGURATION
  // An offset of ORBIT or more has ORBIT subtracted once as it is loaded.
  wire [12:0] offset_less = {1'b0, cfg_tag_offset} - ORBIT_LEN;
  wire [11:0] offset_used = offset_less[12] ? cfg_tag_offset : offset_less[11:0];

  reg [5:0] delay_reg;
  reg [11:0] offset_reg;
  reg error_mask_reg;
  reg [31:0] bit_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg <= 6'd0;
      offset_reg <= 12'd0;
      error_mask_reg <= 1'b0;
      bit_mask_reg <= 32'hFFFFFFFF;
    end else if (step_load && cfg_swap) begin
      delay_reg <= cfg_delay;
      offset_reg <= offset_used;
      error_mask_reg <= cfg_error_mask;
      bit_mask_reg <= cfg_bit_mask;
    end
  end

  // PORT REGISTER
  // The word is registered at the pins before its checks, so that the hold buffers which the clock
  // tree's insertion delay calls for on every input sit on a short path. The capture and closing
  // strobes come one cycle late to match, and only the overrun test takes the strobe at the pins.
  reg word_valid_reg;
  reg [31:0] word_data_reg;
  reg [11:0] word_tag_reg;
  reg word_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    word_data_reg <= s_data;
    word_tag_reg <= s_tag;
    word_parity_reg <= s_parity;
  end

  // CAPTURE
  reg capture_valid_reg;
  reg [31:0] capture_data_reg;
  reg [11:0] capture_tag_reg;
  reg capture_parity_reg;

  wire in_word = capture_en && word_valid_reg;
  wire in_take = in_word && !capture_valid_reg;
  wire in_parity_error = ^{word_data_reg, word_tag_reg, word_parity_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
    end else if (step_close) begin
      capture_valid_reg <= 1'b0;
    end else if (in_take) begin
      capture_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      capture_data_reg <= word_data_reg;
      capture_tag_reg <= word_tag_reg;
      capture_parity_reg <= in_parity_error;
    end
  end

  // Words of the closing crossing, including one that arrived in its last phase.
  wire closing_valid = capture_valid_reg || in_take;
  wire [31:0] closing_data = capture_valid_reg ? capture_data_reg : word_data_reg;
  wire [11:0] closing_tag = capture_valid_reg ? capture_tag_reg : word_tag_reg;
  wire closing_parity_error = capture_valid_reg ? capture_parity_reg : in_parity_error;
  wire [ENTRY_W-1:0] closing_fields = {1'b1, closing_parity_error, closing_tag, closing_data};
  wire [ENTRY_W-1:0] closing_entry = closing_valid ? closing_fields : {ENTRY_W{1'b0}};

  // DELAY BUFFER
  wire [5:0] read_addr = wr_ptr - delay_reg;
  wire read_en = step_read && (delay_reg != 6'd0);
  wire [ENTRY_W-1:0] read_entry;

  gctp_ram_sp #(
      .DEPTH (GCTP_DELAY_DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(GCTP_DELAY_W)
  ) u_buffer (
      .clk  (clk),
      .en   (step_close || read_en),
      .we   (step_close),
      .addr (step_close ? wr_ptr : read_addr),
      .wdata(closing_entry),
      .rdata(read_entry)
  );

  // Entries older than the last reset or phase lock read as not captured.
  reg read_filled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_filled_reg <= 1'b0;
    end else if (step_read) begin
      read_filled_reg <= ({1'b0, delay_reg} <= fill);
    end
  end

  // EXPECTED TAG
  wire [12:0] tag_sum = {1'b0, event_bcid} + {1'b0, offset_reg};
  wire tag_wrap = tag_sum >= ORBIT_LEN;
  wire [11:0] tag_wrapped = tag_sum[11:0] - ORBIT_LEN[11:0];
  reg [11:0] expected_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_tag_reg <= 12'd0;
    end else if (step_read) begin
      expected_tag_reg <= tag_wrap ? tag_wrapped : tag_sum[11:0];
    end
  end

  // CHECKS AND MASKS
  wire direct = (delay_reg == 6'd0);
  wire chosen_captured = direct ? closing_valid : (read_filled_reg && read_entry[CAPTURED_BIT]);
  wire chosen_parity_error = direct ? closing_parity_error : read_entry[PARITY_BIT];
  wire [11:0] chosen_tag = direct ? closing_tag : read_entry[TAG_LO+:GCTP_TAG_W];
  wire [31:0] chosen_data = direct ? closing_data : read_entry[DATA_LO+:GCTP_PORT_BITS];

  wire missing_next = !chosen_captured;
  wire tag_err_next = chosen_captured && (chosen_tag != expected_tag_reg);
  wire parity_err_next = chosen_captured && chosen_parity_error;
  wire any_err_next = missing_next || tag_err_next || parity_err_next;
  wire data_used = chosen_captured && !(error_mask_reg && any_err_next);
  wire [31:0] bits_next = data_used ? (chosen_data & bit_mask_reg) : 32'd0;

  reg [31:0] bits_reg;
  reg missing_reg;
  reg tag_err_reg;
  reg parity_err_reg;

  // The reset state presents a missing word, for an event in the first locked crossing.
  always @(posedge clk) begin
    if (!rst_n) begin
      bits_reg <= 32'd0;
      missing_reg <= 1'b1;
      tag_err_reg <= 1'b0;
      parity_err_reg <= 1'b0;
    end else if (step_close) begin
      bits_reg <= bits_next;
      missing_reg <= missing_next;
      tag_err_reg <= tag_err_next;
      parity_err_reg <= parity_err_next;
    end
  end

  // OVERRUNS
  // A second word is counted in the cycle it arrives at the pins. The words before it in the same
  // crossing are captured or still in the port register, except in the closing cycle, where the
  // register holds the last word of the crossing before.
  wire earlier_word = !step_close && (capture_valid_reg || in_word);
  wire count_overrun = overrun_en && s_valid && earlier_word;

  // ERROR COUNTERS
  gctp_event_count #(
      .WIDTH   (COUNT_W),
      .SATURATE(1)
  ) u_tag_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(count_en && tag_err_reg),
      .count   (tag_errors)
  );

  gctp_event_count #(
      .WIDTH   (COUNT_W),
      .SATURATE(1)
  ) u_parity_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(count_en && parity_err_reg),
      .count   (parity_errors)
  );

  gctp_event_count #(
      .WIDTH   (COUNT_W),
      .SATURATE(1)
  ) u_missing_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(count_en && missing_reg),
      .count   (missing_words)
  );

  gctp_event_count #(
      .WIDTH   (COUNT_W),
      .SATURATE(1)
  ) u_overrun_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .count_en(count_overrun),
      .count   (overruns)
  );

  reg port_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_error_reg <= 1'b0;
    end else begin
      port_error_reg <= (count_en && (missing_reg || tag_err_reg || parity_err_reg)) || count_overrun;
    end
  end

  // The bits are held from phase 0, where they come straight from the closing.
  assign bits = step_close ? bits_next : bits_reg;
  assign port_error = port_error_reg;

endmodule
