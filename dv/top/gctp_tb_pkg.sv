package gctp_tb_pkg;
  localparam int ORBIT = 3564;
`ifdef GCTP_STANDALONE
  localparam string BUILD = "standalone";
  localparam int ITEMS = 256;
  localparam int TERMS = 256;
  localparam int PARTS = 1;
  localparam int IN_PORTS = 8;
  localparam int TW_PORTS = 8;
`else
  localparam string BUILD = "central";
  localparam int ITEMS = 1024;
  localparam int TERMS = 256;
  localparam int PARTS = 4;
  localparam int IN_PORTS = 12;
  localparam int TW_PORTS = 32;
`endif
  localparam int LANES = ITEMS / 8;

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
