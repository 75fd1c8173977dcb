package gctp_tb_pkg;
  localparam int ORBIT = 3564;
  localparam int ITEMS = 1024;
  localparam int TERMS = 256;
  localparam int PARTS = 4;
  localparam int IN_PORTS = 12;
  localparam int TW_PORTS = 32;
  localparam int LANES = 128;

  // LOGS AND TIME
  // cycle is the index of the current clock edge; a value driven now is sampled at cycle + 1.
  int stim_fd;
  int out_fd;
  longint cycle;
  int tb_errors;

  function automatic void tb_error(string text);
    tb_errors++;
    $display("TB_ERROR at cycle %0d: %s", cycle, text);
  endfunction
endpackage
