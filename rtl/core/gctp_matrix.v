// Term crossbar and lookup tables, and items as the AND of up to four terms.
module gctp_matrix #(
    parameter integer ITEMS = 1024,
    parameter integer TERMS = 256
) (
    input wire clk,
    input wire rst_n,

    // SCHEDULE
    input wire [3:0] phase,
    input wire phase_locked,
    input wire blk_first,
    input wire [6:0] blk_swap,

    // SOURCES, EVENT n IN LOCAL CROSSING n
    input wire [399:0] in_bits,

    // HOST TABLE ACCESS
    input wire host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    output wire host_ack,
    output wire host_err,
    output wire [31:0] host_rdata,

    // ITEM STREAM, ONE SLOT A BEAT
    output wire item_valid,
    output wire [2:0] item_slot,
    output wire [ITEMS/8-1:0] item_bits,
    output wire item_blk_first
);

  `include "gctp_defs.vh"

  localparam integer TERM_LANES = TERMS / GCTP_SLOTS;
  localparam integer ITEM_LANES = ITEMS / GCTP_SLOTS;
  localparam integer TERM_LANE_W = (TERM_LANES > 1) ? $clog2(TERM_LANES) : 1;
  localparam integer ITEM_LANE_W = (ITEM_LANES > 1) ? $clog2(ITEM_LANES) : 1;
  localparam integer LANE_W = (TERM_LANE_W > ITEM_LANE_W) ? TERM_LANE_W : ITEM_LANE_W;
  localparam integer LANE_SELECT_W = GCTP_TERM_SELS * GCTP_SEL_W;
  localparam integer SELECT_FIELDS = TERM_LANES * GCTP_TERM_SELS;
  localparam integer SELECT_INDEX_W = TERM_LANE_W + 3;
  localparam integer REFS_W = GCTP_ITEM_TERMS * GCTP_TERM_IDX_W;
  localparam integer WORD_W = 5;  // lookup-table word of 8 entries
  localparam integer HOST_INDEX_W = 11;  // term or item index of a host address
  localparam integer TERM_SPAN = 1 << GCTP_TERM_IDX_W;

  // HOST REGIONS
  localparam [3:0] REGION_SELECT = GCTP_TAB_TERM_SELECT[19:16];
  localparam [3:0] REGION_TABLE = GCTP_TAB_TERM_TABLE[19:16];
  localparam [3:0] REGION_ITEM = GCTP_TAB_ITEM_TERMS[19:16];
  localparam [3:0] REGION_ITEM_TERMS = GCTP_TAB_ITEM_TERMS[15:12];
  localparam [3:0] REGION_ITEM_ENABLE = GCTP_TAB_ITEM_ENABLE[15:12];

  localparam [1:0] KIND_SELECT = 2'd0;
  localparam [1:0] KIND_TABLE = 2'd1;
  localparam [1:0] KIND_ITEM_TERMS = 2'd2;
  localparam [1:0] KIND_ITEM_ENABLE = 2'd3;

  localparam [2:0] FIRST_SLOT = 3'd0;
  localparam [2:0] LAST_SLOT = 3'd7;
  localparam [3:0] PHASE_FIRST = 4'd0;
  localparam [3:0] PHASE_HOST_LAST = 4'd1;  // term tables: host phases 0 and 1

  // INDEX TO SLOT AND LANE
  function [2:0] slot_of;
    input [HOST_INDEX_W-1:0] index;
    input integer lanes;
    integer slot;
    begin
      slot_of = FIRST_SLOT;
      for (slot = 1; slot < GCTP_SLOTS; slot = slot + 1) begin
        if ({21'd0, index} >= slot * lanes) begin
          slot_of = slot[2:0];
        end
      end
    end
  endfunction

  // The lane is below 2^LANE_W, so the difference is taken on the low bits alone.
  /* verilator lint_off UNUSEDSIGNAL */
  function [LANE_W-1:0] lane_of;
    input [HOST_INDEX_W-1:0] index;
    input integer lanes;
    integer slot;
    integer base;
    begin
      base = 0;
      for (slot = 1; slot < GCTP_SLOTS; slot = slot + 1) begin
        if ({21'd0, index} >= slot * lanes) begin
          base = slot * lanes;
        end
      end
      lane_of = index[LANE_W-1:0] - base[LANE_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SCHEDULE
  reg started_reg;
  wire active = phase_locked && (started_reg || phase == PHASE_FIRST);
  wire select_read = active && !phase[3];
  wire [2:0] select_slot = phase[2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
    end else if (active) begin
      started_reg <= 1'b1;
    end
  end

  // SOURCES OF THE EVENT
  reg [GCTP_SOURCES-1:0] sources_reg;

  always @(posedge clk) begin
    if (active && phase == PHASE_FIRST) begin
      sources_reg <= in_bits;
    end
  end

  // SELECT STAGE
  reg select_bank_reg;
  reg cross_valid_reg;
  reg [2:0] cross_slot_reg;
  reg cross_flip_table_reg;
  reg cross_flip_item_reg;
  reg cross_first_reg;
  reg [TERM_LANES*LANE_SELECT_W-1:0] selects_reg;

  wire select_flip = select_read && phase == PHASE_FIRST && blk_first &&
      blk_swap[GCTP_GRP_TERM_SELECT];
  wire select_bank = select_bank_reg ^ select_flip;
  wire host_select_read;
  wire [3:0] host_select_page;
  wire [TERM_LANES*LANE_SELECT_W-1:0] select_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_bank_reg <= 1'b0;
      cross_valid_reg <= 1'b0;
      cross_slot_reg <= FIRST_SLOT;
      cross_flip_table_reg <= 1'b0;
      cross_flip_item_reg <= 1'b0;
      cross_first_reg <= 1'b0;
    end else begin
      select_bank_reg <= select_bank;
      cross_valid_reg <= select_read;
      if (select_read) begin
        cross_slot_reg <= select_slot;
        cross_flip_table_reg <= blk_first && blk_swap[GCTP_GRP_TERM_TABLE];
        cross_flip_item_reg <= blk_first && blk_swap[GCTP_GRP_ITEM];
        cross_first_reg <= blk_first;
      end
    end
  end

  always @(posedge clk) begin
    if (select_read || host_select_read) begin
      selects_reg <= select_rdata;
    end
  end

  // CROSSBAR STAGE
  reg lookup_valid_reg;
  reg [2:0] lookup_slot_reg;
  reg lookup_flip_table_reg;
  reg lookup_flip_item_reg;
  reg lookup_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
      lookup_slot_reg <= FIRST_SLOT;
      lookup_flip_table_reg <= 1'b0;
      lookup_flip_item_reg <= 1'b0;
      lookup_first_reg <= 1'b0;
    end else begin
      lookup_valid_reg <= cross_valid_reg;
      if (cross_valid_reg) begin
        lookup_slot_reg <= cross_slot_reg;
        lookup_flip_table_reg <= cross_flip_table_reg;
        lookup_flip_item_reg <= cross_flip_item_reg;
        lookup_first_reg <= cross_first_reg;
      end
    end
  end

  // LOOKUP STAGE
  reg table_bank_reg;
  reg pick_valid_reg;
  reg [2:0] pick_slot_reg;
  reg pick_flip_item_reg;
  reg pick_first_reg;

  wire table_flip = lookup_valid_reg && lookup_slot_reg == FIRST_SLOT && lookup_flip_table_reg;
  wire table_bank = table_bank_reg ^ table_flip;
  wire [3:0] lookup_page = {table_bank, lookup_slot_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      table_bank_reg <= 1'b0;
      pick_valid_reg <= 1'b0;
      pick_slot_reg <= FIRST_SLOT;
      pick_flip_item_reg <= 1'b0;
      pick_first_reg <= 1'b0;
    end else begin
      table_bank_reg <= table_bank;
      pick_valid_reg <= lookup_valid_reg;
      if (lookup_valid_reg) begin
        pick_slot_reg <= lookup_slot_reg;
        pick_flip_item_reg <= lookup_flip_item_reg;
        pick_first_reg <= lookup_first_reg;
      end
    end
  end

  // PICK STAGE
  reg event_done_reg;
  reg event_flip_item_reg;
  reg event_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_done_reg <= 1'b0;
      event_flip_item_reg <= 1'b0;
      event_first_reg <= 1'b0;
    end else begin
      event_done_reg <= pick_valid_reg && pick_slot_reg == LAST_SLOT;
      if (pick_valid_reg) begin
        event_flip_item_reg <= pick_flip_item_reg;
        event_first_reg <= pick_first_reg;
      end
    end
  end

  // TERM LANES
  wire host_table_en;
  wire [TERM_LANES-1:0] lane_host_en;
  wire [8:0] host_table_addr;
  wire [TERM_LANES*GCTP_SLOTS-1:0] lane_terms;
  wire [TERM_LANES*8-1:0] lane_host_rdata;
  wire [TERMS-1:0] terms;
  reg [LANE_W-1:0] req_lane_reg;
  reg [31:0] req_wdata_reg;
  reg req_write_reg;

  genvar lane;
  genvar term_slot;
  generate
    for (lane = 0; lane < TERM_LANES; lane = lane + 1) begin : g_term_lane
      assign lane_host_en[lane] = host_table_en && req_lane_reg == lane;

      gctp_matrix_term_lane u_lane (
          .clk(clk),
          .sources(sources_reg),
          .selects(selects_reg[lane*LANE_SELECT_W+:LANE_SELECT_W]),
          .route(cross_valid_reg),
          .lookup(lookup_valid_reg),
          .lookup_page(lookup_page),
          .pick(pick_valid_reg),
          .pick_slot(pick_slot_reg),
          .host_en(lane_host_en[lane]),
          .host_we(req_write_reg),
          .host_addr(host_table_addr),
          .host_wdata(req_wdata_reg[7:0]),
          .terms(lane_terms[lane*GCTP_SLOTS+:GCTP_SLOTS]),
          .host_rdata(lane_host_rdata[lane*8+:8])
      );

      for (term_slot = 0; term_slot < GCTP_SLOTS; term_slot = term_slot + 1) begin : g_slot
        assign terms[term_slot*TERM_LANES+lane] = lane_terms[lane*GCTP_SLOTS+term_slot];
      end
    end
  endgenerate

  // TERM HOLD
  reg [TERMS-1:0] terms_hold_reg;
  wire [TERM_SPAN-1:0] term_span;

  always @(posedge clk) begin
    if (event_done_reg) begin
      terms_hold_reg <= terms;
    end
  end

  // Term references past the build's terms read 0.
  generate
    if (TERMS < TERM_SPAN) begin : g_term_pad
      assign term_span = {{(TERM_SPAN - TERMS) {1'b0}}, terms_hold_reg};
    end else begin : g_term_full
      assign term_span = terms_hold_reg;
    end
  endgenerate

  // ITEM CONFIG STAGE
  reg item_bank_reg;
  reg config_busy_reg;
  reg [2:0] config_next_reg;
  reg form_valid_reg;
  reg [2:0] form_slot_reg;
  reg form_first_reg;
  reg [ITEM_LANES*REFS_W-1:0] refs_reg;
  reg [ITEM_LANES*GCTP_ITEM_TERMS-1:0] enables_reg;

  wire config_read = event_done_reg || config_busy_reg;
  wire [2:0] config_slot = event_done_reg ? FIRST_SLOT : config_next_reg;
  wire item_flip = event_done_reg && event_flip_item_reg;
  wire item_bank = item_bank_reg ^ item_flip;
  wire host_item_read;
  wire [3:0] host_item_page;
  wire [ITEM_LANES*REFS_W-1:0] refs_rdata;
  wire [ITEM_LANES*GCTP_ITEM_TERMS-1:0] enables_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_bank_reg   <= 1'b0;
      config_busy_reg <= 1'b0;
      config_next_reg <= FIRST_SLOT;
      form_valid_reg  <= 1'b0;
      form_slot_reg   <= FIRST_SLOT;
      form_first_reg  <= 1'b0;
    end else begin
      item_bank_reg   <= item_bank;
      config_busy_reg <= config_read && config_slot != LAST_SLOT;
      config_next_reg <= config_slot + 3'd1;
      form_valid_reg  <= config_read;
      if (config_read) begin
        form_slot_reg <= config_slot;
      end
      if (event_done_reg) begin
        form_first_reg <= event_first_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (config_read || host_item_read) begin
      refs_reg <= refs_rdata;
      enables_reg <= enables_rdata;
    end
  end

  // ITEM LANES
  wire [ITEM_LANES-1:0] items;

  generate
    for (lane = 0; lane < ITEM_LANES; lane = lane + 1) begin : g_item_lane
      gctp_matrix_item_lane u_lane (
          .clk(clk),
          .form(form_valid_reg),
          .terms(term_span),
          .refs(refs_reg[lane*REFS_W+:REFS_W]),
          .enables(enables_reg[lane*GCTP_ITEM_TERMS+:GCTP_ITEM_TERMS]),
          .item(items[lane])
      );
    end
  endgenerate

  // ITEM STREAM
  reg item_valid_reg;
  reg [2:0] item_slot_reg;
  reg item_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid_reg <= 1'b0;
      item_slot_reg  <= FIRST_SLOT;
      item_first_reg <= 1'b0;
    end else begin
      item_valid_reg <= form_valid_reg;
      if (form_valid_reg) begin
        item_slot_reg  <= form_slot_reg;
        item_first_reg <= form_first_reg;
      end
    end
  end

  assign item_valid = item_valid_reg;
  assign item_slot = item_slot_reg;
  assign item_bits = items;
  assign item_blk_first = item_first_reg;

  // HOST DECODE
  wire [3:0] host_region = host_addr[17:14];
  wire [3:0] host_item_region = host_addr[13:10];
  wire [HOST_INDEX_W-1:0] select_term = host_addr[13:3];
  wire [HOST_INDEX_W-1:0] table_term = {2'd0, host_addr[13:5]};
  wire [HOST_INDEX_W-1:0] item_index = {1'b0, host_addr[9:0]};
  wire is_select = host_region == REGION_SELECT;
  wire is_table = host_region == REGION_TABLE;
  wire is_item_terms = host_region == REGION_ITEM && host_item_region == REGION_ITEM_TERMS;
  wire is_item_enable = host_region == REGION_ITEM && host_item_region == REGION_ITEM_ENABLE;
  wire is_item = is_item_terms || is_item_enable;
  wire [HOST_INDEX_W-1:0] host_term = is_select ? select_term : table_term;
  wire term_in_build = {21'd0, host_term} < TERMS;
  wire item_in_build = {21'd0, item_index} < ITEMS;
  wire host_bad = !(((is_select || is_table) && term_in_build) || (is_item && item_in_build));
  wire [1:0] host_kind = is_select ? KIND_SELECT :
      is_table ? KIND_TABLE : is_item_terms ? KIND_ITEM_TERMS : KIND_ITEM_ENABLE;
  wire [2:0] host_slot = is_item ? slot_of(item_index, ITEM_LANES) : slot_of(host_term, TERM_LANES);
  wire [LANE_W-1:0] host_lane = is_item ? lane_of(
      item_index, ITEM_LANES
  ) : lane_of(
      host_term, TERM_LANES
  );
  wire [WORD_W-1:0] host_word = is_select ? {2'd0, host_addr[2:0]} : host_addr[4:0];

  // HOST REQUEST
  reg host_busy_reg;
  reg host_pick_reg;
  reg host_ack_reg;
  reg host_err_reg;
  reg [31:0] host_rdata_reg;
  reg [1:0] req_kind_reg;
  reg req_err_reg;
  reg [2:0] req_slot_reg;
  reg [WORD_W-1:0] req_word_reg;
  reg [31:0] pick_data;

  wire host_start = host_valid && !host_busy_reg && !host_pick_reg && !host_ack_reg;
  wire req_ok = host_busy_reg && !req_err_reg;
  wire req_select = req_ok && req_kind_reg == KIND_SELECT;
  wire req_table = req_ok && req_kind_reg == KIND_TABLE;
  wire req_item_terms = req_ok && req_kind_reg == KIND_ITEM_TERMS;
  wire req_item_enable = req_ok && req_kind_reg == KIND_ITEM_ENABLE;
  wire req_item = req_item_terms || req_item_enable;

  // The term RAMs are read by the trigger path in phases 2 to 9, so the host takes 0 and 1.
  wire table_window = !active || phase <= PHASE_HOST_LAST;

  wire select_write = req_select && req_write_reg;
  wire refs_write = req_item_terms && req_write_reg;
  wire enables_write = req_item_enable && req_write_reg;
  assign host_select_read = req_select && !req_write_reg && !select_read;
  assign host_item_read = req_item && !req_write_reg && !config_read;
  assign host_table_en = req_table && table_window;

  wire host_done = (host_busy_reg && req_err_reg) || select_write || refs_write ||
      enables_write || (host_table_en && req_write_reg);
  wire host_read = host_select_read || host_item_read || (host_table_en && !req_write_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      host_busy_reg <= 1'b0;
      host_pick_reg <= 1'b0;
      host_ack_reg <= 1'b0;
      host_err_reg <= 1'b0;
      host_rdata_reg <= 32'd0;
      req_kind_reg <= KIND_SELECT;
      req_write_reg <= 1'b0;
      req_err_reg <= 1'b0;
    end else begin
      host_ack_reg   <= host_done || host_pick_reg;
      host_err_reg   <= host_busy_reg && req_err_reg;
      host_rdata_reg <= 32'd0;
      if (host_start) begin
        host_busy_reg <= 1'b1;
        req_kind_reg  <= host_kind;
        req_write_reg <= host_write;
        req_err_reg   <= host_bad;
      end else if (host_done || host_read) begin
        host_busy_reg <= 1'b0;
      end
      host_pick_reg <= host_read;
      if (host_pick_reg) begin
        host_rdata_reg <= pick_data;
      end
    end
  end

  always @(posedge clk) begin
    if (host_start) begin
      req_slot_reg  <= host_slot;
      req_lane_reg  <= host_lane;
      req_word_reg  <= host_word;
      req_wdata_reg <= host_wdata;
    end
  end

  assign host_ack   = host_ack_reg;
  assign host_err   = host_err_reg;
  assign host_rdata = host_rdata_reg;

  // HOST READ DATA
  wire [TERM_LANE_W-1:0] req_term_lane = req_lane_reg[TERM_LANE_W-1:0];
  wire [ITEM_LANE_W-1:0] req_item_lane = req_lane_reg[ITEM_LANE_W-1:0];
  wire [LANE_SELECT_W-1:0] pick_lane_selects = selects_reg[req_term_lane*LANE_SELECT_W+:LANE_SELECT_W];
  wire [GCTP_SEL_W-1:0] pick_select = pick_lane_selects[req_word_reg[2:0]*GCTP_SEL_W+:GCTP_SEL_W];
  wire [7:0] pick_table = lane_host_rdata[req_term_lane*8+:8];
  wire [REFS_W-1:0] pick_refs = refs_reg[req_item_lane*REFS_W+:REFS_W];
  wire [GCTP_ITEM_TERMS-1:0] pick_enables =
      enables_reg[req_item_lane*GCTP_ITEM_TERMS+:GCTP_ITEM_TERMS];

  always @(*) begin
    case (req_kind_reg)
      KIND_SELECT: pick_data = {{(32 - GCTP_SEL_W) {1'b0}}, pick_select};
      KIND_TABLE: pick_data = {24'd0, pick_table};
      KIND_ITEM_TERMS: pick_data = pick_refs;
      default: pick_data = {{(32 - GCTP_ITEM_TERMS) {1'b0}}, pick_enables};
    endcase
  end

  // HOST TABLE ADDRESSES
  assign host_select_page = {!select_bank_reg, req_slot_reg};
  assign host_item_page   = {!item_bank_reg, req_slot_reg};
  assign host_table_addr  = {!table_bank_reg, req_slot_reg, req_word_reg};

  // FLOP TABLES
  wire [3:0] select_page = select_read ? {select_bank, select_slot} : host_select_page;
  wire [3:0] item_page = config_read ? {item_bank, config_slot} : host_item_page;

  gctp_matrix_table #(
      .FIELDS (SELECT_FIELDS),
      .FIELD_W(GCTP_SEL_W),
      .INDEX_W(SELECT_INDEX_W),
      .RESET  (0)
  ) u_select_table (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(select_write),
      .write_page(host_select_page),
      .write_field({req_term_lane, req_word_reg[2:0]}),
      .write_data(req_wdata_reg[GCTP_SEL_W-1:0]),
      .read_page(select_page),
      .read_data(select_rdata)
  );

  gctp_matrix_table #(
      .FIELDS (ITEM_LANES),
      .FIELD_W(REFS_W),
      .INDEX_W(ITEM_LANE_W),
      .RESET  (0)
  ) u_refs_table (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(refs_write),
      .write_page(host_item_page),
      .write_field(req_item_lane),
      .write_data(req_wdata_reg[REFS_W-1:0]),
      .read_page(item_page),
      .read_data(refs_rdata)
  );

  // Item enables of both banks are cleared by reset, so no item fires before it is configured.
  gctp_matrix_table #(
      .FIELDS (ITEM_LANES),
      .FIELD_W(GCTP_ITEM_TERMS),
      .INDEX_W(ITEM_LANE_W),
      .RESET  (1)
  ) u_enables_table (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(enables_write),
      .write_page(host_item_page),
      .write_field(req_item_lane),
      .write_data(req_wdata_reg[GCTP_ITEM_TERMS-1:0]),
      .read_page(item_page),
      .read_data(enables_rdata)
  );

endmodule
