package gctp_tb_pkg;
  // The two reduced builds are those of the layout, for the gate-level test.
`ifdef GCTP_PNR_STANDALONE
  localparam string BUILD = "standalone_pnr";
  localparam int ORBIT = 256;
  localparam int ITEMS = 64;
  localparam int TERMS = 8;
  localparam int PARTS = 1;
  localparam int IN_PORTS = 4;
  localparam int TW_PORTS = 4;
`elsif GCTP_PNR_CENTRAL
  localparam string BUILD = "central_pnr";
  localparam int ORBIT = 256;
  localparam int ITEMS = 64;
  localparam int TERMS = 8;
  localparam int PARTS = 4;
  localparam int IN_PORTS = 2;
  localparam int TW_PORTS = 4;
`elsif GCTP_STANDALONE
  localparam string BUILD = "standalone";
  localparam int ORBIT = 3564;
  localparam int ITEMS = 256;
  localparam int TERMS = 256;
  localparam int PARTS = 1;
  localparam int IN_PORTS = 8;
  localparam int TW_PORTS = 8;
`else
  localparam string BUILD = "central";
  localparam int ORBIT = 3564;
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
