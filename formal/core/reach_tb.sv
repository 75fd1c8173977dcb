// Directed run of the formal environment that reaches the behaviour the proofs are about.
module tb;

  `include "gctp_defs.vh"

  localparam int PARTS = 2;
  localparam int TW_PORTS = 2;
  localparam int ORBIT = 12;
  localparam int CYCLES = 2400;

  // HOST KINDS OF THE ENVIRONMENT
  localparam logic [4:0] K_ITEM_ENABLE = 5'd0;
  localparam logic [4:0] K_ITEM_OUTPUT = 5'd1;
  localparam logic [4:0] K_ITEM_PRESCALE = 5'd2;
  localparam logic [4:0] K_ITEM_TERMS = 5'd4;
  localparam logic [4:0] K_TERM_SELECT = 5'd5;
  localparam logic [4:0] K_PART_CTRL = 5'd6;
  localparam logic [4:0] K_PART_BUSY_MASK = 5'd7;
  localparam logic [4:0] K_PART_DEADTIME = 5'd8;
  localparam logic [4:0] K_PART_BUCKET = 5'd9;
  localparam logic [4:0] K_LB_ARM = 5'd11;
  localparam logic [4:0] K_LB_CMD = 5'd12;
  localparam logic [4:0] K_PORT_PARTITION = 5'd13;
  localparam logic [4:0] K_ALIGN = 5'd14;
  localparam logic [4:0] K_TERM_TABLE = 5'd16;
  localparam logic [4:0] K_BUNCH_GROUP = 5'd17;
  localparam logic [4:0] K_ITEM_BGMASK = 5'd18;

  logic clk = 1'b0;
  logic first_strobe = 1'b0;
  logic orbit_choice = 1'b0;
  logic s_in_valid = 1'b0;
  logic [31:0] s_in_data = '0;
  logic [11:0] s_in_tag = '0;
  logic s_in_parity = 1'b0;
  logic [TW_PORTS-1:0] busy_in = '0;
  logic host_go = 1'b0;
  logic [4:0] host_kind = '0;
  logic [7:0] host_index = '0;
  logic [31:0] host_data = '0;
  logic [1:0] pick_l1a;
  event configured;

  always #5 clk = !clk;
  always @(negedge clk) pick_l1a = 2'($urandom);

  gctp_core_formal #(
      .ALIGN_PLAIN(0)
  ) u_env (
      .clk(clk),
      .first_strobe(first_strobe),
      .orbit_pulse(orbit_choice),
      .s_in_valid(s_in_valid),
      .s_in_data(s_in_data),
      .s_in_tag(s_in_tag),
      .s_in_parity(s_in_parity),
      .busy_in(busy_in),
      .cal_req_in('0),
      .m_axis_tready(1'b1),
      .s_axi_awid('0),
      .s_axi_awaddr('0),
      .s_axi_awlen('0),
      .s_axi_awsize('0),
      .s_axi_awburst('0),
      .s_axi_awvalid(1'b0),
      .s_axi_wdata('0),
      .s_axi_wstrb('0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_bready(1'b1),
      .s_axi_arid('0),
      .s_axi_araddr('0),
      .s_axi_arlen('0),
      .s_axi_arsize('0),
      .s_axi_arburst('0),
      .s_axi_arvalid(1'b0),
      .s_axi_rready(1'b1),
      .host_go(host_go),
      .host_kind(host_kind),
      .host_index(host_index),
      .host_data(host_data),
      .host_strb(4'hF),
      .host_bready(1'b1),
      .pick_l1a(pick_l1a)
  );

  // HOST WRITES
  task automatic write(input logic [4:0] kind, input logic [7:0] index, input logic [31:0] data);
    @(negedge clk);
    while (u_env.host_busy_reg) @(negedge clk);
    host_go = 1'b1;
    host_kind = kind;
    host_index = index;
    host_data = data;
    @(negedge clk);
    host_go = 1'b0;
    while (u_env.host_busy_reg) @(negedge clk);
    if (u_env.s_axil_bresp != 2'b00) $error("write kind %0d index %0d refused", kind, index);
  endtask

  // COUNTS OF WHAT WAS REACHED
  int swaps = 0;
  int tav_events = 0;
  int l1a_words[TW_PORTS];
  int deadtime_vetoes = 0;
  int bucket_vetoes = 0;
  int busy_vetoes = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES) $fatal(1, "watchdog");
    if (u_env.u_core.blk_first && u_env.u_core.phase == 4'd0 &&
        u_env.u_core.blk_swap != 7'h00) begin
      swaps <= swaps + 1;
    end
    if (u_env.u_core.tav_valid && u_env.u_core.tav_bits != '0) tav_events <= tav_events + 1;
    if (u_env.u_core.phase == 4'd9) begin
      if (u_env.u_core.res_veto_src[GCTP_VETO_DEADTIME] && u_env.u_core.res_tap_or[0]) begin
        deadtime_vetoes <= deadtime_vetoes + 1;
      end
      if (u_env.u_core.res_veto_src[7+GCTP_VETO_BUCKET] && u_env.u_core.res_tap_or[1]) begin
        bucket_vetoes <= bucket_vetoes + 1;
      end
      if (u_env.u_core.res_veto_src[GCTP_VETO_BUSY] && u_env.u_core.res_tap_or[0]) begin
        busy_vetoes <= busy_vetoes + 1;
      end
    end
    if (u_env.m_tw_valid) begin
      for (int r = 0; r < TW_PORTS; r++) begin
        if (u_env.m_tw_data[16*r+GCTP_TW_L1A]) l1a_words[r] <= l1a_words[r] + 1;
      end
    end
  end

  // INPUT WORDS AND BUSY
  // A word arrives at a varying phase of most crossings. Busy input 0 is raised for a few
  // crossings and busy input 1, masked out of partition 0, often.
  always @(negedge clk) begin
    s_in_valid  <= ($urandom % 8) == 0;
    s_in_data   <= $urandom;
    s_in_tag    <= $urandom;
    s_in_parity <= $urandom;
    busy_in[1] <= ($urandom % 4) != 0;
  end

  initial begin
    for (int r = 0; r < TW_PORTS; r++) l1a_words[r] = 0;
    repeat (3) @(negedge clk);
    first_strobe = 1'b1;
    @(negedge clk);
    first_strobe = 1'b0;

    // term 0 reads eight zero inputs and is set at address 0
    for (int k = 0; k < 8; k++) write(K_TERM_SELECT, 8'(k), 32'd511);
    write(K_TERM_TABLE, 8'd0, 32'h01);
    for (int n = 0; n < ORBIT; n++) write(K_BUNCH_GROUP, 8'(n), 32'h0001);

    // items 0 and 1 fire every crossing, on partitions 0 and 1
    for (int i = 0; i < 2; i++) begin
      write(K_ITEM_TERMS, 8'(i), 32'd0);
      write(K_ITEM_ENABLE, 8'(i), 32'h1);
      write(K_ITEM_BGMASK, 8'(i), 32'h0001);
      write(K_ITEM_PRESCALE, 8'(i), 32'h100);
    end
    write(K_ITEM_OUTPUT, 8'd0, 32'h5A04);
    write(K_ITEM_OUTPUT, 8'd1, 32'h2105);

    // partition 0: dead-time 2, busy input 0; partition 1: bucket 0 with 2 in 6, busy input 1
    write(K_PART_DEADTIME, 8'd0, 32'd2);
    write(K_PART_BUSY_MASK, 8'd0, 32'h1);
    write(K_PART_BUSY_MASK, 8'd1, 32'h2);
    write(K_PART_BUCKET, 8'd1, 32'h0006_0002);
    write(K_PART_CTRL, 8'd1, 32'h10);
    write(K_PORT_PARTITION, 8'd0, 32'h4);
    write(K_ALIGN, 8'd0, 32'h2);
    write(K_LB_ARM, 8'd0, 32'h7F);
    write(K_LB_CMD, 8'd0, 32'h1);
    ->configured;

    // a second block swaps only the registers, for a longer dead-time, while triggers run
    wait (swaps == 1);
    write(K_PART_DEADTIME, 8'd0, 32'd3);
    write(K_LB_ARM, 8'd0, 32'h01);
    write(K_LB_CMD, 8'd0, 32'h3);
  end

  // crossing lock at the next strobe, then a pulse every orbit
  initial begin
    orbit_choice = 1'b0;
    @configured;
    @(negedge clk);
    while (u_env.u_core.phase != 4'd0) @(negedge clk);
    orbit_choice = 1'b1;
    @(negedge clk);
    orbit_choice = 1'b0;
    while (cycle <= 1500) begin
      repeat (ORBIT * 10 - 1) @(negedge clk);
      orbit_choice = 1'b1;
      @(negedge clk);
      orbit_choice = 1'b0;
    end
  end

  initial begin
    busy_in[0] = 1'b0;
    wait (swaps == 1);
    repeat (70) @(negedge clk);
    busy_in[0] = 1'b1;
    repeat (25) @(negedge clk);
    busy_in[0] = 1'b0;
    wait (cycle == 1800);
    $display(
        "swaps %0d, TAV events %0d, L1A words %0d %0d, vetoes: dead-time %0d bucket %0d busy %0d",
        swaps, tav_events, l1a_words[0], l1a_words[1], deadtime_vetoes, bucket_vetoes, busy_vetoes);
    if (swaps < 2 || tav_events == 0 || l1a_words[0] == 0 || l1a_words[1] == 0 ||
        deadtime_vetoes == 0 || bucket_vetoes == 0 || busy_vetoes == 0) begin
      $error("the run did not reach every behaviour");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
