// Control port and host table bus rules of the register block.
module gctp_regs_chk #(
    parameter integer PARTS = 4,
    parameter integer IN_PORTS = 12,
    parameter integer TW_PORTS = 32
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SLAVE
    input wire [19:0] s_axil_awaddr,
    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    input wire s_axil_wready,
    input wire [1:0] s_axil_bresp,
    input wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [19:0] s_axil_araddr,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [1:0] s_axil_rresp,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire irq,

    // HOST TABLE BUS
    input wire host_hold,
    input wire [3:0] phase,
    input wire st_phase_locked,
    input wire [4:0] host_valid,
    input wire host_write,
    input wire [17:0] host_addr,
    input wire [31:0] host_wdata,
    input wire [4:0] host_ack,

    // COMMANDS AND SHADOWS
    input wire cmd_bcr_request,
    input wire [PARTS-1:0] cmd_ecr_request,
    input wire cmd_lb_close,
    input wire cmd_lb_release,
    input wire [6:0] cfg_lb_arm,
    input wire [6:0] lb_arm_clear,
    input wire [6*IN_PORTS-1:0] cfg_align_delay,
    input wire [12*IN_PORTS-1:0] cfg_align_tag_offset,
    input wire [IN_PORTS-1:0] cfg_align_error_mask,
    input wire [32*IN_PORTS-1:0] cfg_align_bit_mask,
    input wire [4*32-1:0] cfg_rgen_seed,
    input wire [4*24-1:0] cfg_rgen_thresh,
    input wire [2*16-1:0] cfg_pgen_period,
    input wire [2*12-1:0] cfg_pgen_start,
    input wire [PARTS-1:0] cfg_readout_busy_en,
    input wire [PARTS-1:0] cfg_orbit_busy_en,
    input wire [PARTS-1:0] cfg_ecr_guard_en,
    input wire [4*PARTS-1:0] cfg_bucket_mask,
    input wire [TW_PORTS*PARTS-1:0] cfg_busy_mask,
    input wire [16*PARTS-1:0] cfg_deadtime,
    input wire [24*PARTS-1:0] cfg_bucket_limit,
    input wire [64*PARTS-1:0] cfg_bucket_window,
    input wire [2*TW_PORTS-1:0] cfg_port_partition,
    input wire [3:0] cfg_cal_group,
    input wire cfg_cal_enable,
    input wire [15:0] cfg_cal_modulus,
    input wire [15:0] cfg_cal_turn,
    input wire [TW_PORTS-1:0] cfg_cal_requesters,
    input wire [1:0] cfg_ro_window,
    input wire [3:0] cfg_ro_enable,
    input wire [48*32-1:0] cfg_hist_sel,
    input wire cfg_hot_enable,
    input wire [3:0] cfg_hot_group,
    input wire [3:0] cfg_hot_shift,
    input wire [3:0] cfg_hot_window,

    // INTERNAL STATE
    input wire [10:0] status,
    input wire [10:0] irq_mask
);

  // OPEN ACCESSES
  // One address and one data beat per direction may be open, from the handshake to the response.
  reg  aw_open;
  reg  w_open;
  reg  ar_open;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire r_take = s_axil_rvalid && s_axil_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_take) aw_open <= 1'b1;
      else if (b_take) aw_open <= 1'b0;
      if (w_take) w_open <= 1'b1;
      else if (b_take) w_open <= 1'b0;
      if (ar_take) ar_open <= 1'b1;
      else if (r_take) ar_open <= 1'b0;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        host_valid,
        host_write,
        host_addr,
        host_wdata,
        irq,
        cmd_bcr_request,
        cmd_ecr_request,
        cmd_lb_close,
        cmd_lb_release,
        cfg_lb_arm
      }
  ));

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) (s_axil_bvalid |-> !$isunknown(
      s_axil_bresp
  )) and(s_axil_rvalid |-> !$isunknown(
      {s_axil_rresp, s_axil_rdata}
  )));

  // MANAGER SIDE OF THE HANDSHAKES
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // SUBORDINATE SIDE OF THE HANDSHAKES
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_one_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_take |-> !aw_open) and (w_take |-> !w_open));

  a_one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_open);

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp != 2'b00 |-> s_axil_rdata == 32'd0);

  // HOST TABLE BUS
  a_host_one_unit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(host_valid));

  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(host_valid & ~host_ack) |=>
      host_valid == $past(
      host_valid
  ) && $stable(
      host_addr
  ) && $stable(
      host_write
  ));

  a_host_wdata_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_write && |(host_valid & ~host_ack) |=> $stable(
      host_wdata
  ));

  a_host_low_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(host_valid & host_ack) |=> host_valid == 5'd0);

  a_host_ack_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (host_ack & ~host_valid) == 5'd0);

  // host_hold is looked at one cycle before a held access starts or takes effect. A PS_SEED read
  // is a register read and is not held, and neither are HOT_FLAG and HOT_MASK accesses.
  localparam [10:0] SEED_REGION = 11'h003;  // PS_SEED, byte addresses 0x00600 to 0x007FF
  localparam [12:0] HOT_FLAG_REGION = 13'h001B;  // byte addresses 0x00D80 to 0x00DFF
  localparam [12:0] HOT_MASK_REGION = 13'h001C;  // byte addresses 0x00E00 to 0x00E7F

  wire seed_read = !host_write && host_addr[17:7] == SEED_REGION;
  wire hot_register = host_addr[17:5] == HOT_FLAG_REGION || host_addr[17:5] == HOT_MASK_REGION;

  a_host_start_outside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      |host_valid
  ) && !seed_read && !hot_register |-> !$past(
      host_hold
  ));

  // A PS_SEED write is a register write, checked in the cycle before BVALID rises. BVALID follows
  // four cycles after the start, and the window changes only at the ends of phases 9 and 0, so
  // the write may start only in phases 1 to 6 once the phase is locked.
  a_seed_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      |host_valid
  ) && host_write && host_addr[17:7] == SEED_REGION |-> !$past(
      st_phase_locked
  ) || ($past(
      phase
  ) >= 4'd1 && $past(
      phase
  ) <= 4'd6));

  // COMMANDS
  wire any_command = cmd_bcr_request || |cmd_ecr_request || cmd_lb_close || cmd_lb_release;

  a_command_with_response :
  assert property (@(posedge clk) disable iff (!rst_n) any_command |-> $rose(s_axil_bvalid));

  a_command_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) any_command |=> !any_command);

  a_lb_command_outside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_lb_close || cmd_lb_release |-> !$past(
      host_hold
  ));

  // SHADOWS
  wire [6*IN_PORTS+12*IN_PORTS+IN_PORTS+32*IN_PORTS-1:0] align_shadow = {
    cfg_align_delay, cfg_align_tag_offset, cfg_align_error_mask, cfg_align_bit_mask
  };
  wire [4*32+4*24+2*16+2*12-1:0] gen_shadow = {
    cfg_rgen_seed, cfg_rgen_thresh, cfg_pgen_period, cfg_pgen_start
  };
  wire [3*PARTS+4*PARTS+TW_PORTS*PARTS+16*PARTS+24*PARTS+64*PARTS-1:0] part_shadow = {
    cfg_readout_busy_en,
    cfg_orbit_busy_en,
    cfg_ecr_guard_en,
    cfg_bucket_mask,
    cfg_busy_mask,
    cfg_deadtime,
    cfg_bucket_limit,
    cfg_bucket_window
  };
  wire [4+1+16+16+TW_PORTS+2+4+2*TW_PORTS-1:0] periphery_shadow = {
    cfg_cal_group,
    cfg_cal_enable,
    cfg_cal_modulus,
    cfg_cal_turn,
    cfg_cal_requesters,
    cfg_ro_window,
    cfg_ro_enable,
    cfg_port_partition
  };

  wire [1+4+4+4-1:0] hot_shadow = {cfg_hot_enable, cfg_hot_group, cfg_hot_shift, cfg_hot_window};

  a_shadows_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {align_shadow, gen_shadow, part_shadow, periphery_shadow, cfg_hist_sel, hot_shadow}
  ));

  // Reset values arrive in the first cycle after a reset and are not writes.
  a_shadow_outside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      {align_shadow, gen_shadow, part_shadow, periphery_shadow, cfg_hist_sel, hot_shadow}
  ) |-> $rose(
      s_axil_bvalid
  ) && !$past(
      host_hold
  ));

  a_arm_changes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      cfg_lb_arm
  ) |-> ($rose(
      s_axil_bvalid
  ) && !$past(
      host_hold
  )) || $past(
      |lb_arm_clear
  ));

  a_arm_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n) |lb_arm_clear |=> (cfg_lb_arm & $past(
      lb_arm_clear
  )) == 7'd0);

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status & irq_mask));

endmodule

bind gctp_regs gctp_regs_chk #(
    .PARTS(PARTS),
    .IN_PORTS(IN_PORTS),
    .TW_PORTS(TW_PORTS)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq),
    .host_hold(host_hold),
    .phase(phase),
    .st_phase_locked(st_phase_locked),
    .host_valid(host_valid),
    .host_write(host_write),
    .host_addr(host_addr),
    .host_wdata(host_wdata),
    .host_ack(host_ack),
    .cmd_bcr_request(cmd_bcr_request),
    .cmd_ecr_request(cmd_ecr_request),
    .cmd_lb_close(cmd_lb_close),
    .cmd_lb_release(cmd_lb_release),
    .cfg_lb_arm(cfg_lb_arm),
    .lb_arm_clear(lb_arm_clear),
    .cfg_align_delay(cfg_align_delay),
    .cfg_align_tag_offset(cfg_align_tag_offset),
    .cfg_align_error_mask(cfg_align_error_mask),
    .cfg_align_bit_mask(cfg_align_bit_mask),
    .cfg_rgen_seed(cfg_rgen_seed),
    .cfg_rgen_thresh(cfg_rgen_thresh),
    .cfg_pgen_period(cfg_pgen_period),
    .cfg_pgen_start(cfg_pgen_start),
    .cfg_readout_busy_en(cfg_readout_busy_en),
    .cfg_orbit_busy_en(cfg_orbit_busy_en),
    .cfg_ecr_guard_en(cfg_ecr_guard_en),
    .cfg_bucket_mask(cfg_bucket_mask),
    .cfg_busy_mask(cfg_busy_mask),
    .cfg_deadtime(cfg_deadtime),
    .cfg_bucket_limit(cfg_bucket_limit),
    .cfg_bucket_window(cfg_bucket_window),
    .cfg_port_partition(cfg_port_partition),
    .cfg_cal_group(cfg_cal_group),
    .cfg_cal_enable(cfg_cal_enable),
    .cfg_cal_modulus(cfg_cal_modulus),
    .cfg_cal_turn(cfg_cal_turn),
    .cfg_cal_requesters(cfg_cal_requesters),
    .cfg_ro_window(cfg_ro_window),
    .cfg_ro_enable(cfg_ro_enable),
    .cfg_hist_sel(cfg_hist_sel),
    .cfg_hot_enable(cfg_hot_enable),
    .cfg_hot_group(cfg_hot_group),
    .cfg_hot_shift(cfg_hot_shift),
    .cfg_hot_window(cfg_hot_window),
    .status(u_file.status_reg),
    .irq_mask(u_file.irq_mask_reg)
);
