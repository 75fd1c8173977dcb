// Queue of closed-block records read through the monitoring port.
module gctp_mon_axi_records (
    input wire clk,
    input wire rst_n,

    // BLOCK SEQUENCER
    input wire ev_block_closed,
    input wire [31:0] st_lb_closed_number,
    input wire [31:0] st_lb_closed_first_orbit,
    input wire [31:0] st_lb_closed_orbits,
    input wire st_lb_closed_raised,

    // OLDEST RECORD
    output wire head_valid,
    output wire [31:0] head_number,
    output wire [31:0] head_first_orbit,
    output wire [31:0] head_orbits,
    output wire head_raised,
    input wire pop,

    // STATUS
    output wire [4:0] queued,
    output wire record_lost
);

  localparam integer DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam integer RECORD_W = 97;
  localparam [PTR_W:0] FULL = DEPTH[PTR_W:0];

  reg [RECORD_W-1:0] records_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W:0] count_reg;
  reg lost_reg;

  wire take_pop = pop && (count_reg != {(PTR_W + 1) {1'b0}});

  // A record that meets a full queue is dropped, unless a record leaves in the same cycle.
  wire full = (count_reg == FULL) && !take_pop;
  wire push = ev_block_closed && !full;

  always @(posedge clk) begin
    if (push) begin
      records_reg[tail_reg] <= {
        st_lb_closed_raised, st_lb_closed_orbits, st_lb_closed_first_orbit, st_lb_closed_number
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
      lost_reg  <= 1'b0;
    end else begin
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (take_pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push && !take_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (take_pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
      if (ev_block_closed && full) begin
        lost_reg <= 1'b1;
      end
    end
  end

  wire [RECORD_W-1:0] head_record = records_reg[head_reg];

  assign head_valid = count_reg != {(PTR_W + 1) {1'b0}};
  assign head_number = head_record[31:0];
  assign head_first_orbit = head_record[63:32];
  assign head_orbits = head_record[95:64];
  assign head_raised = head_record[96];
  assign queued = count_reg;
  assign record_lost = lost_reg;

endmodule
