// Readout builder: crossing store on single-port RAM, record queue and AXI4-Stream master.
module gctp_readout #(
    parameter integer ITEMS = 1024,
    parameter integer PARTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] phase,
    input wire phase_locked,
    input wire xing_valid,
    input wire [11:0] xing_bcid,
    input wire [31:0] orbit_number,
    input wire [31:0] blk_number,
    input wire blk_first,
    input wire [6:0] blk_swap,
    input wire [383:0] align_bits,
    input wire tbp_valid,
    input wire [2:0] tbp_slot,
    input wire [ITEMS/8-1:0] tbp_bits,
    input wire tap_valid,
    input wire [2:0] tap_slot,
    input wire [ITEMS/8-1:0] tap_bits,
    input wire tav_valid,
    input wire [2:0] tav_slot,
    input wire [ITEMS/8-1:0] tav_bits,
    input wire [PARTS-1:0] res_l1a,
    input wire [8*PARTS-1:0] res_ttype,
    input wire [32*PARTS-1:0] rec_l1id,
    input wire [1:0] cfg_ro_window,
    input wire [3:0] cfg_ro_enable,
    output wire [127:0] m_axis_tdata,
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire m_axis_tlast,
    output wire readout_busy,
    output wire [31:0] st_ro_status,
    output wire ev_readout_overflow,
    output wire [4:0] ro_free_records,
    output wire [6:0] ro_free_slots
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gctp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STORE_SLOTS = 96;  // physical slots, for the queued records and recent crossings
  localparam integer SLOT_W = 7;
  localparam integer ROW_W = 4 * GCTP_AXIS_W;
  localparam integer ROW_AW = 3;
  localparam integer ADDR_W = SLOT_W + ROW_AW;
  localparam integer DEPTH = STORE_SLOTS << ROW_AW;
  localparam [0:0] SPLIT = (ITEMS > ROW_W) ? 1'b1 : 1'b0;  // a vector takes two rows
  localparam [0:0] LATE_LOW = (ITEMS > ROW_W && ITEMS < 2 * ROW_W) ? 1'b1 : 1'b0;
  localparam integer VALID_HISTORY = 4;  // crossings c-1 to c-4
  localparam integer CFG_W = 6;  // window and the four enable bits
  localparam integer RECORDS = 16;
  localparam [6:0] QUEUE_SLOTS = 7'd80;  // crossings that the windows of 16 records can hold

  // ROWS OF A CROSSING SLOT
  localparam [ROW_AW-1:0] ROW_INPUTS = 3'd0;
  localparam [ROW_AW-1:0] ROW_TBP_LOW = 3'd1;
  localparam [ROW_AW-1:0] ROW_TBP_HIGH = 3'd2;
  localparam [ROW_AW-1:0] ROW_TAP_LOW = 3'd3;
  localparam [ROW_AW-1:0] ROW_TAP_HIGH = 3'd4;
  localparam [ROW_AW-1:0] ROW_TAV_LOW = 3'd5;
  localparam [ROW_AW-1:0] ROW_TAV_HIGH = 3'd6;

  // WRITE PHASES
  // Each stream row is written in the middle of the ten cycles in which the slot registers hold
  // its event at the present stream latency (TBP slot 0 at phase 4 of n+1, TAP at phase 7 of n+1,
  // TAV at phase 1 of n+3), so a stream may move by two cycles either way. Phases 0, 3 and 6 are
  // left for reads. A build whose vectors fit one row writes them at the upper-row phases and
  // reads in the lower-row phases as well. A build whose row boundary falls inside a slot writes
  // the lower TBP and TAP rows in the same phases a crossing later, from the whole vector.
  localparam [3:0] PH_TBP_LOW = 4'd1;
  localparam [3:0] PH_TAV_HIGH = 4'd2;
  localparam [3:0] PH_TAP_LOW = 4'd4;
  localparam [3:0] PH_TBP_HIGH = 4'd5;
  localparam [3:0] PH_INPUTS = 4'd7;
  localparam [3:0] PH_TAP_HIGH = 4'd8;
  localparam [3:0] PH_TAV_LOW = 4'd9;
  localparam [3:0] PH_LAST = 4'd9;

  // OTHER PHASES
  localparam [3:0] PH_LOAD = 4'd1;  // active RO_CTRL of event c
  localparam [3:0] PH_FILL = 4'd1;  // L1ID of event c-4
  localparam [3:0] PH_PUSH = 4'd2;  // record of partition p at phase 2+p
  localparam [3:0] PH_BUSY = 4'd8;  // readout busy, valid from phase 9

  // ROW SOURCES
  localparam integer SRC_INPUTS = 0;
  localparam integer SRC_TBP_LOW = 1;
  localparam integer SRC_TBP_HIGH = 2;
  localparam integer SRC_TAP_LOW = 3;
  localparam integer SRC_TAP_HIGH = 4;
  localparam integer SRC_TAV_LOW = 5;
  localparam integer SRC_TAV_HIGH = 6;
  localparam integer SOURCES = 7;

  wire crossing_end = phase_locked && (phase == PH_LAST);
  wire [3:0] phase_next = (phase == PH_LAST) ? 4'd0 : phase + 4'd1;

  // EVENT HISTORY
  reg [VALID_HISTORY-1:0] valid_hist_reg;  // bit k: crossing c-1-k is an event
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_hist_reg <= {VALID_HISTORY{1'b0}};
    end else if (crossing_end) begin
      valid_hist_reg <= {valid_hist_reg[VALID_HISTORY-2:0], xing_valid};
    end
  end

  // SLOTS OF THE RECENT CROSSINGS
  // Bits 8k+6:8k hold the slot of crossing c-k and bit 8k+7 is set when that crossing has one.
  wire [8*6-1:0] crossing_slots;
  wire [SLOT_W-1:0] slot_now = crossing_slots[0+:SLOT_W];
  wire [SLOT_W-1:0] slot_back2 = crossing_slots[16+:SLOT_W];
  wire [SLOT_W-1:0] slot_back3 = crossing_slots[24+:SLOT_W];
  wire [SLOT_W-1:0] slot_back4 = crossing_slots[32+:SLOT_W];
  wire has_back2 = crossing_slots[23];
  wire has_back3 = crossing_slots[31];
  wire has_back4 = crossing_slots[39];

  // ACTIVE RO_CTRL
  // The copy of event c is taken at phase 1, when a lock or re-lock has settled, and follows the
  // event to its decision (c-2) and its record (c-3).
  wire regs_load = phase_locked && (phase == PH_LOAD) && blk_first && blk_swap[GCTP_GRP_REGS];
  wire [1:0] window_written = (cfg_ro_window == 2'd3) ? 2'd2 : cfg_ro_window;
  wire [CFG_W-1:0] cfg_shadow = {window_written, cfg_ro_enable};
  reg [CFG_W-1:0] cfg_active_reg;
  reg [CFG_W-1:0] cfg_event_reg[0:3];  // event c-k from phase 2 of crossing c
  wire [CFG_W-1:0] cfg_now = regs_load ? cfg_shadow : cfg_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_active_reg <= {CFG_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        cfg_event_reg[k] <= {CFG_W{1'b0}};
      end
    end else if (phase_locked && phase == PH_LOAD) begin
      cfg_active_reg   <= cfg_now;
      cfg_event_reg[0] <= cfg_now;
      for (k = 1; k < 4; k = k + 1) begin
        cfg_event_reg[k] <= cfg_event_reg[k-1];
      end
    end
  end

  wire [1:0] record_window = cfg_event_reg[3][5:4];
  wire [3:0] record_enable = cfg_event_reg[3][3:0];

  // STREAM SLOTS
  wire [ROW_W-1:0] tbp_low;
  wire [ROW_W-1:0] tbp_high;
  wire [ROW_W-1:0] tap_low;
  wire [ROW_W-1:0] tap_high;
  wire [ROW_W-1:0] tav_low;
  wire [ROW_W-1:0] tav_high;

  gctp_readout_stage #(
      .ITEMS(ITEMS),
      .ROW_W(ROW_W)
  ) u_tbp_stage (
      .clk(clk),
      .rst_n(rst_n),
      .stream_valid(tbp_valid),
      .stream_slot(tbp_slot),
      .stream_bits(tbp_bits),
      .row_low(tbp_low),
      .row_high(tbp_high)
  );

  gctp_readout_stage #(
      .ITEMS(ITEMS),
      .ROW_W(ROW_W)
  ) u_tap_stage (
      .clk(clk),
      .rst_n(rst_n),
      .stream_valid(tap_valid),
      .stream_slot(tap_slot),
      .stream_bits(tap_bits),
      .row_low(tap_low),
      .row_high(tap_high)
  );

  gctp_readout_stage #(
      .ITEMS(ITEMS),
      .ROW_W(ROW_W)
  ) u_tav_stage (
      .clk(clk),
      .rst_n(rst_n),
      .stream_valid(tav_valid),
      .stream_slot(tav_slot),
      .stream_bits(tav_bits),
      .row_low(tav_low),
      .row_high(tav_high)
  );

  // INPUTS ROW
  // The header fields of the crossing ride in the spare bits of its inputs row.
  wire [ROW_W-1:0] inputs_row = {
    {(ROW_W - GCTP_EXT_INPUTS - 76) {1'b0}}, orbit_number, blk_number, xing_bcid, align_bits
  };

  // WRITE SCHEDULE
  // Select, address and enable of each write are registered in the cycle before its phase.
  reg [SOURCES-1:0] write_select_next;
  reg [ROW_AW-1:0] write_row_next;
  reg [SLOT_W-1:0] write_slot_next;
  reg write_valid_next;  // the crossing is an event
  reg write_slot_ok_next;  // the crossing has a slot
  reg read_phase_next;

  always @(*) begin
    write_select_next = {SOURCES{1'b0}};
    write_row_next = ROW_INPUTS;
    write_slot_next = slot_now;
    write_valid_next = 1'b0;
    write_slot_ok_next = 1'b1;
    read_phase_next = 1'b0;
    case (phase_next)
      PH_INPUTS: begin
        write_select_next[SRC_INPUTS] = 1'b1;
        write_valid_next = xing_valid;
      end
      PH_TBP_HIGH: begin
        write_select_next[SPLIT?SRC_TBP_HIGH : SRC_TBP_LOW] = 1'b1;
        write_row_next = SPLIT ? ROW_TBP_HIGH : ROW_TBP_LOW;
        write_slot_next = slot_back2;
        write_valid_next = valid_hist_reg[1];
        write_slot_ok_next = has_back2;
      end
      PH_TAP_HIGH: begin
        write_select_next[SPLIT?SRC_TAP_HIGH : SRC_TAP_LOW] = 1'b1;
        write_row_next = SPLIT ? ROW_TAP_HIGH : ROW_TAP_LOW;
        write_slot_next = slot_back2;
        write_valid_next = valid_hist_reg[1];
        write_slot_ok_next = has_back2;
      end
      PH_TAV_HIGH: begin
        write_select_next[SPLIT?SRC_TAV_HIGH : SRC_TAV_LOW] = 1'b1;
        write_row_next = SPLIT ? ROW_TAV_HIGH : ROW_TAV_LOW;
        write_slot_next = slot_back4;
        write_valid_next = valid_hist_reg[3];
        write_slot_ok_next = has_back4;
      end
      PH_TBP_LOW: begin
        if (SPLIT) begin
          write_select_next[SRC_TBP_LOW] = 1'b1;
          write_row_next = ROW_TBP_LOW;
          write_slot_next = LATE_LOW ? slot_back3 : slot_back2;
          write_valid_next = LATE_LOW ? valid_hist_reg[2] : valid_hist_reg[1];
          write_slot_ok_next = LATE_LOW ? has_back3 : has_back2;
        end else begin
          read_phase_next = 1'b1;
        end
      end
      PH_TAP_LOW: begin
        if (SPLIT) begin
          write_select_next[SRC_TAP_LOW] = 1'b1;
          write_row_next = ROW_TAP_LOW;
          write_slot_next = LATE_LOW ? slot_back3 : slot_back2;
          write_valid_next = LATE_LOW ? valid_hist_reg[2] : valid_hist_reg[1];
          write_slot_ok_next = LATE_LOW ? has_back3 : has_back2;
        end else begin
          read_phase_next = 1'b1;
        end
      end
      PH_TAV_LOW: begin
        if (SPLIT) begin
          write_select_next[SRC_TAV_LOW] = 1'b1;
          write_row_next = ROW_TAV_LOW;
          write_slot_next = slot_back3;
          write_valid_next = valid_hist_reg[2];
          write_slot_ok_next = has_back3;
        end else begin
          read_phase_next = 1'b1;
        end
      end
      default: read_phase_next = 1'b1;
    endcase
  end

  reg [SOURCES-1:0] write_select_reg;  // zero for a crossing that is not an event
  reg write_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg read_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_select_reg <= {SOURCES{1'b0}};
      write_reg <= 1'b0;
      write_addr_reg <= {ADDR_W{1'b0}};
      read_phase_reg <= 1'b0;
    end else begin
      write_select_reg <= write_valid_next ? write_select_next : {SOURCES{1'b0}};
      write_reg <= phase_locked && (write_select_next != {SOURCES{1'b0}}) && write_slot_ok_next;
      write_addr_reg <= {write_slot_next, write_row_next};
      read_phase_reg <= phase_locked && read_phase_next;
    end
  end

  // The inputs of a crossing before the crossing lock are written as zero, like the streams.
  wire [ROW_W-1:0] write_data =
      ({ROW_W{write_select_reg[SRC_INPUTS]}} & inputs_row) |
      ({ROW_W{write_select_reg[SRC_TBP_LOW]}} & tbp_low) |
      ({ROW_W{write_select_reg[SRC_TBP_HIGH]}} & tbp_high) |
      ({ROW_W{write_select_reg[SRC_TAP_LOW]}} & tap_low) |
      ({ROW_W{write_select_reg[SRC_TAP_HIGH]}} & tap_high) |
      ({ROW_W{write_select_reg[SRC_TAV_LOW]}} & tav_low) |
      ({ROW_W{write_select_reg[SRC_TAV_HIGH]}} & tav_high);

  // RECORD PUSH
  // Records of event c-3 enter one partition per phase, so partitions of one crossing keep
  // their order. A record keeps the slots of crossings n-2 to n+2 that lie in its window.
  integer position;
  wire [3:0] push_offset = phase - PH_PUSH;
  wire push_stage = phase_locked && (phase >= PH_PUSH) && (push_offset < PARTS[3:0]);
  wire [1:0] push_part = push_offset[1:0];
  reg [3:0] push_l1a;
  reg [31:0] push_ttypes;  // padded to four partitions, so the select never leaves the vector

  always @(*) begin
    push_l1a = 4'd0;
    push_ttypes = 32'd0;
    for (position = 0; position < PARTS; position = position + 1) begin
      push_l1a[position] = res_l1a[position];
      push_ttypes[8*position+:8] = res_ttype[8*position+:8];
    end
  end

  wire push_valid = push_stage && push_l1a[push_part] && record_enable[push_part];
  reg [39:0] push_slots;

  always @(*) begin
    for (position = 0; position < 5; position = position + 1) begin
      push_slots[8*position+:8] = crossing_slots[8*(5-position)+:8];
      if ((position + {30'd0, record_window} < 2) || (position > 2 + {30'd0, record_window})) begin
        push_slots[8*position+7] = 1'b0;
      end
    end
  end

  wire push_accept;
  wire push_drop;
  wire [4:0] push_tag;

  // RECORD QUEUE
  wire issue_valid;
  wire [1:0] issue_part;
  wire [1:0] issue_window;
  wire [7:0] issue_ttype;
  wire [31:0] issue_l1id;
  wire issue_l1id_ok;
  wire [6:0] issue_age;
  wire [39:0] issue_slots;
  wire issue_take;
  wire record_done;
  wire [4:0] head_tag;
  wire [39:0] head_slots;
  wire [4:0] queued;
  wire [6:0] used_slots;
  wire busy;

  gctp_readout_queue #(
      .PARTS(PARTS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .crossing_end(crossing_end),
      .push_valid(push_valid),
      .push_part(push_part),
      .push_window(record_window),
      .push_ttype(push_ttypes[8*push_part+:8]),
      .push_slots(push_slots),
      .push_accept(push_accept),
      .push_drop(push_drop),
      .push_tag(push_tag),
      .fill_stage(phase_locked && phase == PH_FILL),
      .rec_l1id(rec_l1id),
      .issue_valid(issue_valid),
      .issue_part(issue_part),
      .issue_window(issue_window),
      .issue_ttype(issue_ttype),
      .issue_l1id(issue_l1id),
      .issue_l1id_ok(issue_l1id_ok),
      .issue_age(issue_age),
      .issue_slots(issue_slots),
      .issue_take(issue_take),
      .record_done(record_done),
      .head_tag(head_tag),
      .head_slots(head_slots),
      .busy_stage(phase_locked && phase == PH_BUSY),
      .queued(queued),
      .busy(busy)
  );

  // SLOT ALLOCATION
  // alloc_ok is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire alloc_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  gctp_readout_slots #(
      .SLOTS (STORE_SLOTS),
      .SLOT_W(SLOT_W),
      .TAG_W (5)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .crossing_end(crossing_end),
      .crossing_slots(crossing_slots),
      .claim_valid(push_accept),
      .claim_tag(push_tag),
      .claim_slots(push_slots),
      .release_valid(record_done),
      .release_tag(head_tag),
      .release_slots(head_slots),
      .used_slots(used_slots),
      .alloc_ok(alloc_ok)
  );

  // STORE
  wire ram_read;
  wire [ADDR_W-1:0] ram_read_addr;
  wire [ROW_W-1:0] ram_rdata;

  gctp_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (ROW_W),
      .ADDR_W(ADDR_W)
  ) u_store (
      .clk(clk),
      .en(write_reg || ram_read),
      .we(write_reg),
      .addr(write_reg ? write_addr_reg : ram_read_addr),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

  // READER AND STREAM
  gctp_readout_reader #(
      .SPLIT(SPLIT),
      .LATE_LOW(LATE_LOW)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .read_phase(read_phase_reg),
      .ram_read(ram_read),
      .ram_addr(ram_read_addr),
      .ram_rdata(ram_rdata),
      .issue_valid(issue_valid),
      .issue_part(issue_part),
      .issue_window(issue_window),
      .issue_ttype(issue_ttype),
      .issue_l1id(issue_l1id),
      .issue_l1id_ok(issue_l1id_ok),
      .issue_age(issue_age),
      .issue_slots(issue_slots),
      .issue_take(issue_take),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .record_done(record_done)
  );

  // STATUS
  reg overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
    end else begin
      overflow_reg <= push_drop;
    end
  end

  assign readout_busy = busy;
  assign st_ro_status = {15'd0, busy, 1'b0, used_slots, 3'd0, queued};
  assign ev_readout_overflow = overflow_reg;
  assign ro_free_records = RECORDS[4:0] - queued;
  assign ro_free_slots = QUEUE_SLOTS - used_slots;

endmodule
