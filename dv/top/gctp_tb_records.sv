module gctp_tb_records (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [127:0] m_axis_tdata,
    input  logic         m_axis_tvalid,
    output logic         m_axis_tready,
    input  logic         m_axis_tlast
);
  import gctp_tb_pkg::*;

  // TREADY MODES
  localparam int ReadyRandom = 0;
  localparam int ReadyLongLow = 1;  // long stretches low, shorter ones high
  localparam int ReadyHigh = 2;
  localparam int ReadyHoldLast = 3;  // high until the current record has hold_beats beats taken
  localparam int ReadyDriven = 4;  // follows ready_drive

  int ready_mode = ReadyRandom;
  int hold_beats;
  bit ready_drive;
  int ready_percent = 75;  // random mode
  int low_min = 300;
  int low_max = 3000;
  int high_min = 20;
  int high_max = 400;

  int stream_beats;
  int records_seen;
  int beat_in_record;  // beats of the current record taken so far
  int run_left;
  bit waiting;  // TVALID was high without TREADY at the last edge
  logic [127:0] waiting_data;
  logic waiting_last;

  initial m_axis_tready = 0;

  // STREAM SINK
  // Every handshake is logged for the model as R <cycle> <tlast> <tdata>.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (m_axis_tvalid !== 1'b0 && m_axis_tvalid !== 1'b1) tb_error("m_axis_tvalid is unknown");
      if (waiting && m_axis_tvalid !== 1'b1) tb_error("m_axis_tvalid dropped before m_axis_tready");
      else if (waiting && (m_axis_tdata !== waiting_data || m_axis_tlast !== waiting_last))
        tb_error("m_axis_tdata or m_axis_tlast changed while waiting for m_axis_tready");
      if (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tdata, m_axis_tlast}))
        tb_error("m_axis_tdata or m_axis_tlast unknown with m_axis_tvalid");
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        stream_beats++;
        $fdisplay(out_fd, "R %0d %0d %032h", cycle, m_axis_tlast, m_axis_tdata);
        if (m_axis_tlast === 1'b1) begin
          records_seen++;
          beat_in_record = 0;
        end else begin
          beat_in_record++;
        end
      end
      waiting = m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1;
      waiting_data = m_axis_tdata;
      waiting_last = m_axis_tlast;
    end else begin
      if (m_axis_tvalid === 1'b1 && cycle > 0) tb_error("m_axis_tvalid high while rst_n is low");
      waiting = 0;
      beat_in_record = 0;
    end

    case (ready_mode)
      ReadyHigh: m_axis_tready <= 1;
      ReadyHoldLast: m_axis_tready <= beat_in_record < hold_beats;
      ReadyDriven: m_axis_tready <= ready_drive;
      ReadyLongLow: begin
        if (run_left <= 0) begin
          m_axis_tready <= !m_axis_tready;
          run_left = m_axis_tready ? $urandom_range(low_max, low_min) :
              $urandom_range(high_max, high_min);
        end
        run_left--;
      end
      default: m_axis_tready <= $urandom_range(99, 0) < ready_percent;
    endcase
  end
endmodule
