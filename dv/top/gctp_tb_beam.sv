module gctp_tb_beam
  import gctp_tb_pkg::*;
(
    input  logic                   clk,
    output logic                   bc_strobe,
    output logic                   orbit_pulse,
    output logic [   IN_PORTS-1:0] s_in_valid,
    output logic [32*IN_PORTS-1:0] s_in_data,
    output logic [12*IN_PORTS-1:0] s_in_tag,
    output logic [   IN_PORTS-1:0] s_in_parity
);

  // LINK DATA MODES
  localparam int ModeZero = 0;  // levels 1 to 5: AND of that many random words
  localparam int ModeSparse = 6;  // one random bit, every other crossing
  localparam int ModeOnes = 7;
  localparam int ModeDirect = 8;  // direct[p], set by the scenario
  localparam int ModeQuiet = 9;  // no word at all

  // CLOCK RECOVERY STATE (describes the current edge)
  int phase_q = 9;
  int number_q = 0;
  bit running;
  int pulse_at;  // beam crossing number that carries the orbit pulse
  int early_at = -1;  // one extra pulse at this beam number
  bit miss_next;  // drop the next regular pulse
  int strobe_skip;  // phase-0 strobes left out (phase errors)
  int stray_phase = -1;  // one strobe at this phase of the next crossing (phase error)

  // LINK SETTINGS
  int mode[IN_PORTS];
  int delay[IN_PORTS];
  int tag_offset[IN_PORTS];
  logic [31:0] direct[IN_PORTS];
  int tag_rate;  // errors per 65,536 words
  int parity_rate;
  int missing_rate;
  int overrun_rate;

  // PLAN OF THE CURRENT CROSSING
  int send_phase[IN_PORTS];
  int second_phase[IN_PORTS];
  logic [31:0] plan_data[IN_PORTS];
  logic [11:0] plan_tag[IN_PORTS];
  logic plan_parity[IN_PORTS];
  logic [31:0] second_data[IN_PORTS];

  function automatic int aligned_of(int number);
    return (number - pulse_at + ORBIT) % ORBIT;
  endfunction

  // Crossing number the core will give the current edge once locked.
  function automatic int aligned();
    return aligned_of(number_q);
  endfunction

  function automatic bit chance(int rate);
    return rate > 0 && $urandom_range(65535, 0) < rate;
  endfunction

  function automatic logic [31:0] link_data(int p);
    logic [31:0] value;
    case (mode[p])
      ModeZero:   value = '0;
      ModeSparse: value = ($urandom_range(1, 0) == 1) ? (32'h1 << $urandom_range(31, 0)) : '0;
      ModeOnes:   value = '1;
      ModeDirect: value = direct[p];
      default: begin
        value = $urandom();
        for (int n = 1; n < mode[p]; n++) value &= $urandom();
      end
    endcase
    return value;
  endfunction

  // The clock state is set by a process of this module, not by the caller. Verilator refuses the
  // blocking writes next to the clocked ones when the caller is a scenario's class.
  int start_number;
  event start_request;

  task automatic start(int first_aligned);
    start_number = (first_aligned - 1 + ORBIT) % ORBIT;
    -> start_request;
  endtask

  always @(start_request) begin
    pulse_at = 0;
    number_q = start_number;
    phase_q  = 9;
    running  = 1;
  end

  initial begin
    bc_strobe = 0;
    orbit_pulse = 0;
    s_in_valid = '0;
    s_in_data = '0;
    s_in_tag = '0;
    s_in_parity = '0;
    for (int p = 0; p < IN_PORTS; p++) begin
      mode[p] = 2;
      delay[p] = 0;
      tag_offset[p] = 0;
      direct[p] = '0;
      send_phase[p] = -1;
      second_phase[p] = -1;
    end
  end

  always @(posedge clk) begin
    int ph;
    int nb;
    bit pulse;
    logic [IN_PORTS-1:0] valid;
    if (running) begin
      ph = (phase_q + 1) % 10;
      nb = (ph == 0) ? (number_q + 1) % ORBIT : number_q;
      phase_q  <= ph;
      number_q <= nb;

      // STROBE AND ORBIT PULSE
      pulse = 0;
      if (ph == 0) begin
        if (nb == pulse_at) begin
          pulse = !miss_next;
          miss_next = 0;
        end
        if (nb == early_at) begin
          pulse = 1;
          early_at = -1;
        end
      end
      if (ph == 0 && strobe_skip > 0) begin
        strobe_skip--;
        bc_strobe <= 0;
      end else if (ph == 0) begin
        bc_strobe <= 1;
        $fdisplay(stim_fd, "S %0d", cycle + 1);
      end else if (ph == stray_phase) begin
        bc_strobe <= 1;
        stray_phase = -1;
        $fdisplay(stim_fd, "S %0d", cycle + 1);
      end else begin
        bc_strobe <= 0;
      end
      orbit_pulse <= pulse;
      if (pulse) $fdisplay(stim_fd, "O %0d", cycle + 1);

      // PLAN THE WORDS OF THIS CROSSING
      if (ph == 0) begin
        for (int p = 0; p < IN_PORTS; p++) begin
          int tag;
          logic [31:0] data;
          send_phase[p]   = -1;
          second_phase[p] = -1;
          if (mode[p] == ModeQuiet || chance(missing_rate)) continue;
          data = link_data(p);
          tag  = (aligned_of(nb) + 1 + delay[p] + tag_offset[p]) % ORBIT;
          if (chance(tag_rate)) tag = (tag + 1 + $urandom_range(ORBIT - 2, 0)) % ORBIT;
          plan_data[p] = data;
          plan_tag[p] = tag[11:0];
          plan_parity[p] = ^{data, tag[11:0]} ^ chance(parity_rate);
          send_phase[p] = $urandom_range(9, 0);
          if (send_phase[p] < 9 && chance(overrun_rate)) begin
            second_phase[p] = $urandom_range(9, send_phase[p] + 1);
            second_data[p]  = $urandom();
          end
        end
      end

      // DRIVE
      valid = '0;
      for (int p = 0; p < IN_PORTS; p++) begin
        if (send_phase[p] == ph || second_phase[p] == ph) begin
          logic [31:0] data;
          data = (second_phase[p] == ph) ? second_data[p] : plan_data[p];
          valid[p] = 1'b1;
          s_in_data[32*p+:32] <= data;
          s_in_tag[12*p+:12] <= plan_tag[p];
          s_in_parity[p] <= plan_parity[p];
          $fdisplay(stim_fd, "I %0d %0d %08h %03h %0d", cycle + 1, p, data, plan_tag[p],
                    plan_parity[p]);
        end
      end
      s_in_valid <= valid;
    end
  end
endmodule
