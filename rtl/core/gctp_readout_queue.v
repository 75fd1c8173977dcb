// Record queue of the readout builder, with the readout busy.
module gctp_readout_queue #(
    parameter integer PARTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire crossing_end,

    // PUSH, ONE RECORD PER CYCLE, EVENT c-3 IN LOCAL CROSSING c
    input wire push_valid,
    input wire [1:0] push_part,
    input wire [1:0] push_window,
    input wire [7:0] push_ttype,
    input wire [39:0] push_slots,
    output wire push_accept,
    output wire push_drop,
    output wire [4:0] push_tag,

    // L1ID OF THE RECORDS PUSHED IN THE PREVIOUS CROSSING
    input wire fill_stage,
    input wire [32*PARTS-1:0] rec_l1id,

    // RECORD BEING READ
    output wire issue_valid,
    output wire [1:0] issue_part,
    output wire [1:0] issue_window,
    output wire [7:0] issue_ttype,
    output wire [31:0] issue_l1id,
    output wire issue_l1id_ok,
    output wire [6:0] issue_age,
    output wire [39:0] issue_slots,
    input wire issue_take,

    // LAST BEAT OF THE OLDEST RECORD TAKEN
    input wire record_done,
    output wire [4:0] head_tag,
    output wire [39:0] head_slots,

    // OCCUPANCY AND BUSY
    input wire busy_stage,
    output wire [4:0] queued,
    output wire busy
);

  localparam integer RECORDS = 16;
  localparam integer INDEX_W = 4;
  localparam integer PTR_W = 5;
  localparam integer AGE_W = 7;
  localparam [AGE_W-1:0] AGE_MAX = 7'd127;
  localparam [AGE_W-1:0] AGE_PUSH = 7'd3;  // the L1A crossing is three crossings old at the push
  localparam integer SLOTS_W = 40;  // store slots of crossings n-2 to n+2

  // POINTERS
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] issue_reg;
  wire [INDEX_W-1:0] head_index = head_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] tail_index = tail_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] issue_index = issue_reg[INDEX_W-1:0];
  wire [PTR_W-1:0] count = tail_reg - head_reg;
  reg full_reg;

  // ENTRIES
  reg [1:0] part_reg[0:RECORDS-1];
  reg [1:0] window_reg[0:RECORDS-1];
  reg [7:0] ttype_reg[0:RECORDS-1];
  reg [31:0] l1id_reg[0:RECORDS-1];
  reg [RECORDS-1:0] l1id_ok_reg;
  reg [SLOTS_W-1:0] slots_reg[0:RECORDS-1];
  reg [AGE_W-1:0] age_reg[0:RECORDS-1];  // crossings since the L1A crossing

  wire push_fits = !full_reg;

  // FULL FLAG
  // A push and a last beat in one cycle leave the count as it was, and a full queue takes no push.
  wire push_to_full = push_accept && !record_done && (count == RECORDS[PTR_W-1:0] - 1'b1);
  wire pop_from_full = record_done && full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= 1'b0;
    end else if (push_to_full) begin
      full_reg <= 1'b1;
    end else if (pop_from_full) begin
      full_reg <= 1'b0;
    end
  end

  // L1ID FILL, ONE ENTRY PER PARTITION
  reg [INDEX_W-1:0] fill_index_reg[0:PARTS-1];
  reg [PARTS-1:0] fill_pending_reg;

  integer i;
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      issue_reg <= {PTR_W{1'b0}};
      l1id_ok_reg <= {RECORDS{1'b0}};
      fill_pending_reg <= {PARTS{1'b0}};
      for (i = 0; i < RECORDS; i = i + 1) begin
        part_reg[i] <= 2'd0;
        window_reg[i] <= 2'd0;
        ttype_reg[i] <= 8'd0;
        l1id_reg[i] <= 32'd0;
        slots_reg[i] <= {SLOTS_W{1'b0}};
        age_reg[i] <= {AGE_W{1'b0}};
      end
      for (p = 0; p < PARTS; p = p + 1) begin
        fill_index_reg[p] <= {INDEX_W{1'b0}};
      end
    end else begin
      // ages
      if (crossing_end) begin
        for (i = 0; i < RECORDS; i = i + 1) begin
          if (age_reg[i] != AGE_MAX) begin
            age_reg[i] <= age_reg[i] + 1'b1;
          end
        end
      end

      // fill, before this crossing's pushes take the fill registers over
      if (fill_stage) begin
        for (p = 0; p < PARTS; p = p + 1) begin
          if (fill_pending_reg[p]) begin
            l1id_reg[fill_index_reg[p]] <= rec_l1id[32*p+:32];
            l1id_ok_reg[fill_index_reg[p]] <= 1'b1;
          end
        end
        fill_pending_reg <= {PARTS{1'b0}};
      end

      // push
      if (push_accept) begin
        part_reg[tail_index] <= push_part;
        window_reg[tail_index] <= push_window;
        ttype_reg[tail_index] <= push_ttype;
        slots_reg[tail_index] <= push_slots;
        age_reg[tail_index] <= AGE_PUSH;
        l1id_ok_reg[tail_index] <= 1'b0;
        tail_reg <= tail_reg + 1'b1;
        for (p = 0; p < PARTS; p = p + 1) begin
          if (push_part == p[1:0]) begin
            fill_index_reg[p]   <= tail_index;
            fill_pending_reg[p] <= 1'b1;
          end
        end
      end

      // issue and pop
      if (issue_take) begin
        issue_reg <= issue_reg + 1'b1;
      end
      if (record_done) begin
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  // READOUT BUSY
  // Taken with the queue as it stands after the edge that ends phase 7 of the decision crossing.
  wire [PTR_W-1:0] free_records = RECORDS[PTR_W-1:0] - count;
  reg busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (busy_stage) begin
      busy_reg <= free_records < PARTS[PTR_W-1:0];
    end
  end

  // OUTPUTS
  assign push_accept = push_valid && push_fits;
  assign push_drop = push_valid && !push_fits;
  assign push_tag = tail_reg;
  assign head_tag = head_reg;
  assign head_slots = slots_reg[head_index];
  assign issue_valid = issue_reg != tail_reg;
  assign issue_part = part_reg[issue_index];
  assign issue_window = window_reg[issue_index];
  assign issue_ttype = ttype_reg[issue_index];
  assign issue_l1id = l1id_reg[issue_index];
  assign issue_l1id_ok = l1id_ok_reg[issue_index];
  assign issue_age = age_reg[issue_index];
  assign issue_slots = slots_reg[issue_index];
  assign queued = count;
  assign busy = busy_reg;

endmodule
