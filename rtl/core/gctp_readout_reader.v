// Record reader of the readout builder: store reads, row buffer and AXI4-Stream master.
module gctp_readout_reader #(
    parameter [0:0] SPLIT = 1'b1,
    parameter [0:0] LATE_LOW = 1'b0  // lower TBP and TAP rows written a crossing later
) (
    input wire clk,
    input wire rst_n,

    // STORE PORT, FREE FOR READS IN THIS CYCLE
    input wire read_phase,
    output wire ram_read,
    output wire [9:0] ram_addr,
    input wire [511:0] ram_rdata,

    // RECORD BEING READ
    input wire issue_valid,
    input wire [1:0] issue_part,
    input wire [1:0] issue_window,
    input wire [7:0] issue_ttype,
    input wire [31:0] issue_l1id,
    input wire issue_l1id_ok,
    input wire [6:0] issue_age,
    input wire [39:0] issue_slots,
    output wire issue_take,

    // RECORD STREAM
    output wire [127:0] m_axis_tdata,
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire m_axis_tlast,
    output wire record_done
);

  localparam integer BEAT_W = 128;
  localparam integer ROW_W = 4 * BEAT_W;
  localparam [2:0] BUFFER_ROWS = 3'd3;

  // ROWS OF A CROSSING SLOT
  localparam [2:0] ROW_INPUTS = 3'd0;
  localparam [2:0] ROW_TBP_LOW = 3'd1;
  localparam [2:0] ROW_TBP_HIGH = 3'd2;
  localparam [2:0] ROW_TAP_LOW = 3'd3;
  localparam [2:0] ROW_TAP_HIGH = 3'd4;
  localparam [2:0] ROW_TAV_LOW = 3'd5;
  localparam [2:0] ROW_TAV_HIGH = 3'd6;

  // FIELDS OF THE INPUTS ROW
  localparam integer META_BCID = 384;
  localparam integer META_BLOCK = 396;
  localparam integer META_ORBIT = 428;

  localparam [2:0] BEATS_HEADER = 3'd1;
  localparam [2:0] BEATS_INPUTS = 3'd3;
  localparam [2:0] BEATS_ROW = 3'd4;

  // ISSUE STATE
  reg active_reg;  // header issued, rows of the window in progress
  reg [2:0] crossing_reg;  // crossing of the window, 0 is n-W
  reg [2:0] row_reg;

  // ROW BUFFER OCCUPANCY, WITH THE READ IN FLIGHT
  reg [1:0] count_reg;
  reg flight_valid_reg;
  wire buffer_space = ({1'b0, count_reg} + {2'd0, flight_valid_reg}) < BUFFER_ROWS;

  // STEP
  // The upper rows of the vectors are zero when a vector fits one row, and cost no store read.
  wire header_step = !active_reg;
  wire step_valid = active_reg || issue_valid;
  wire zero_row = !SPLIT &&
      (row_reg == ROW_TBP_HIGH || row_reg == ROW_TAP_HIGH || row_reg == ROW_TAV_HIGH);
  wire last_step = active_reg && (crossing_reg == {issue_window, 1'b0}) && (row_reg == ROW_TAV_HIGH);

  // Each row is readable from the crossing after its write. The rows of crossing x are written at
  // local crossing x (inputs), x+2 (TBP and TAP), x+3 (lower TAV) and x+4 (upper TAV).
  reg [2:0] ready_age;

  always @(*) begin
    case (row_reg)
      ROW_INPUTS: ready_age = 3'd1;
      ROW_TBP_LOW, ROW_TAP_LOW: ready_age = LATE_LOW ? 3'd4 : 3'd3;
      ROW_TAV_LOW: ready_age = SPLIT ? 3'd4 : 3'd5;
      ROW_TAV_HIGH: ready_age = 3'd5;
      default: ready_age = 3'd3;
    endcase
  end

  wire [7:0] crossing_age = {1'b0, issue_age} + {6'd0, issue_window} - {5'd0, crossing_reg};
  wire row_ready = crossing_age >= {5'd0, ready_age};
  wire step_ready = header_step ? (read_phase && issue_l1id_ok) :
      (zero_row || (read_phase && row_ready));
  wire issue_now = step_valid && buffer_space && step_ready;

  // STORE SLOT OF THE STEP
  // The record keeps the slots of crossings n-2 to n+2, and a crossing without one (before the
  // phase lock) reads zero.
  wire [2:0] position = header_step ? 3'd2 : crossing_reg + 3'd2 - {1'b0, issue_window};
  reg [7:0] position_slot;
  integer j;

  always @(*) begin
    position_slot = 8'd0;
    for (j = 0; j < 5; j = j + 1) begin
      if (position == j[2:0]) begin
        position_slot = issue_slots[8*j+:8];
      end
    end
  end

  wire slot_valid = position_slot[7];

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      crossing_reg <= 3'd0;
      row_reg <= 3'd0;
    end else if (issue_now) begin
      if (header_step) begin
        active_reg <= 1'b1;
        crossing_reg <= 3'd0;
        row_reg <= ROW_INPUTS;
      end else if (row_reg == ROW_TAV_HIGH) begin
        row_reg <= ROW_INPUTS;
        crossing_reg <= crossing_reg + 3'd1;
        if (last_step) begin
          active_reg <= 1'b0;
        end
      end else begin
        row_reg <= row_reg + 3'd1;
      end
    end
  end

  // READ IN FLIGHT
  reg flight_header_reg;
  reg flight_zero_reg;
  reg flight_last_reg;
  reg [2:0] flight_beats_reg;
  reg [1:0] flight_part_reg;
  reg [1:0] flight_window_reg;
  reg [7:0] flight_ttype_reg;
  reg [31:0] flight_l1id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_valid_reg  <= 1'b0;
      flight_header_reg <= 1'b0;
      flight_zero_reg   <= 1'b0;
      flight_last_reg   <= 1'b0;
      flight_beats_reg  <= 3'd0;
      flight_part_reg   <= 2'd0;
      flight_window_reg <= 2'd0;
      flight_ttype_reg  <= 8'd0;
      flight_l1id_reg   <= 32'd0;
    end else begin
      flight_valid_reg <= issue_now;
      if (issue_now) begin
        flight_header_reg <= header_step;
        flight_zero_reg <= !header_step && (zero_row || !slot_valid);
        flight_last_reg <= last_step;
        flight_beats_reg <= header_step ? BEATS_HEADER :
            (row_reg == ROW_INPUTS) ? BEATS_INPUTS : BEATS_ROW;
        flight_part_reg <= issue_part;
        flight_window_reg <= issue_window;
        flight_ttype_reg <= issue_ttype;
        flight_l1id_reg <= issue_l1id;
      end
    end
  end

  // HEADER BEAT
  wire [BEAT_W-1:0] header_beat = {
    ram_rdata[META_ORBIT+:32],
    ram_rdata[META_BLOCK+:32],
    flight_ttype_reg,
    4'd0,
    flight_window_reg,
    flight_part_reg,
    4'd0,
    ram_rdata[META_BCID+:12],
    flight_l1id_reg
  };

  wire [ROW_W-1:0] row_in = flight_header_reg ? {{(ROW_W - BEAT_W) {1'b0}}, header_beat} :
      flight_zero_reg ? {ROW_W{1'b0}} : ram_rdata;

  // ROW BUFFER
  reg [ROW_W-1:0] buffer_data_reg[0:BUFFER_ROWS-1];
  reg [2:0] buffer_beats_reg[0:BUFFER_ROWS-1];
  reg [BUFFER_ROWS-1:0] buffer_last_reg;
  reg [1:0] write_ptr_reg;
  reg [1:0] read_ptr_reg;
  reg [1:0] lane_reg;

  // STREAM OUTPUT REGISTER
  reg out_valid_reg;
  reg out_last_reg;
  reg [BEAT_W-1:0] out_data_reg;

  reg [ROW_W-1:0] head_row;
  reg [2:0] head_beats;
  reg head_last;
  integer r;

  always @(*) begin
    head_row   = {ROW_W{1'b0}};
    head_beats = 3'd0;
    head_last  = 1'b0;
    for (r = 0; r < BUFFER_ROWS; r = r + 1) begin
      if (read_ptr_reg == r[1:0]) begin
        head_row   = buffer_data_reg[r];
        head_beats = buffer_beats_reg[r];
        head_last  = buffer_last_reg[r];
      end
    end
  end

  wire head_final_lane = ({1'b0, lane_reg} + 3'd1) == head_beats;
  wire out_load = (count_reg != 2'd0) && (!out_valid_reg || m_axis_tready);
  wire row_pop = out_load && head_final_lane;

  function [1:0] ptr_step;
    input [1:0] ptr;
    begin
      ptr_step = (ptr == BUFFER_ROWS[1:0] - 2'd1) ? 2'd0 : ptr + 2'd1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= 2'd0;
      read_ptr_reg <= 2'd0;
      count_reg <= 2'd0;
      lane_reg <= 2'd0;
      buffer_last_reg <= {BUFFER_ROWS{1'b0}};
      for (r = 0; r < BUFFER_ROWS; r = r + 1) begin
        buffer_beats_reg[r] <= 3'd0;
      end
    end else begin
      if (flight_valid_reg) begin
        buffer_beats_reg[write_ptr_reg] <= flight_beats_reg;
        buffer_last_reg[write_ptr_reg] <= flight_last_reg;
        write_ptr_reg <= ptr_step(write_ptr_reg);
      end
      if (out_load) begin
        lane_reg <= head_final_lane ? 2'd0 : lane_reg + 2'd1;
      end
      if (row_pop) begin
        read_ptr_reg <= ptr_step(read_ptr_reg);
      end
      count_reg <= count_reg + {1'b0, flight_valid_reg} - {1'b0, row_pop};
    end
  end

  // Row data carries no control, so it is not reset.
  always @(posedge clk) begin
    if (flight_valid_reg) begin
      buffer_data_reg[write_ptr_reg] <= row_in;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_data_reg  <= {BEAT_W{1'b0}};
    end else if (out_load) begin
      out_valid_reg <= 1'b1;
      out_last_reg  <= head_last && head_final_lane;
      out_data_reg  <= head_row[BEAT_W*lane_reg+:BEAT_W];
    end else if (m_axis_tready) begin
      out_valid_reg <= 1'b0;
    end
  end

  // OUTPUTS
  assign ram_read = issue_now && (header_step || (!zero_row && slot_valid));
  assign ram_addr = {position_slot[6:0], header_step ? ROW_INPUTS : row_reg};
  assign issue_take = issue_now && last_step;
  assign m_axis_tdata = out_data_reg;
  assign m_axis_tvalid = out_valid_reg && rst_n;
  assign m_axis_tlast = out_last_reg;
  assign record_done = out_valid_reg && m_axis_tready && out_last_reg;

endmodule
