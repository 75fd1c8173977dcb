module gctp_tb_sources
  import gctp_tb_pkg::*;
(
    input  logic                  clk,
    output logic [  TW_PORTS-1:0] busy_in,
    output logic [3*TW_PORTS-1:0] cal_req_in
);
  logic [TW_PORTS-1:0] busy_random_mask;  // busy inputs that toggle by themselves
  int busy_rate;  // toggles per 65,536 cycles
  logic [TW_PORTS-1:0] cal_random_mask;  // requesters that raise and drop requests by themselves
  int cal_rate;
  logic [3*TW_PORTS-1:0] cal_asked;  // last value handed to set_cal, ahead of the nonblocking update

  initial begin
    busy_in = '0;
    cal_req_in = '0;
    cal_asked = '0;
    busy_random_mask = '0;
    cal_random_mask = '0;
  end

  task automatic set_busy(logic [TW_PORTS-1:0] value);
    busy_in <= value;
    $fdisplay(stim_fd, "B %0d %h", cycle + 1, value);
  endtask

  task automatic set_cal(logic [3*TW_PORTS-1:0] value);
    cal_asked = value;
    cal_req_in <= value;
    $fdisplay(stim_fd, "C %0d %h", cycle + 1, value);
  endtask

  // One requester changes; the others keep their levels.
  task automatic set_request(int r, logic [2:0] value);
    logic [3*TW_PORTS-1:0] next;
    next = cal_asked;
    next[3*r+:3] = value;
    set_cal(next);
  endtask

  // The three bits of a request change one at a time, a cycle apart, to mimic skew.
  task automatic set_request_skewed(int r, logic [2:0] value);
    for (int b = 0; b < 3; b++) begin
      logic [3*TW_PORTS-1:0] next;
      next = cal_asked;
      next[3*r+b] = value[b];
      if (next != cal_asked) begin
        set_cal(next);
        @(posedge clk);
      end
    end
  endtask

  always @(posedge clk) begin
    logic [  TW_PORTS-1:0] busy_next;
    logic [3*TW_PORTS-1:0] cal_next;
    busy_next = busy_in;
    cal_next  = cal_req_in;
    if (busy_random_mask != 0 && $urandom_range(65535, 0) < busy_rate) begin
      int r;
      r = $urandom_range(TW_PORTS - 1, 0);
      if (busy_random_mask[r]) busy_next[r] = !busy_next[r];
    end
    if (cal_random_mask != 0 && $urandom_range(65535, 0) < cal_rate) begin
      int r;
      r = $urandom_range(TW_PORTS - 1, 0);
      if (cal_random_mask[r])
        cal_next[3*r+:3] = (cal_next[3*r+:3] != 0) ? 3'd0 : 3'($urandom_range(7, 1));
    end
    if (busy_next != busy_in) set_busy(busy_next);
    if (cal_next != cal_req_in) set_cal(cal_next);
  end
endmodule
