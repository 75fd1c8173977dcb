// Partition isolation of busy inputs and calibration grants through the core at the formal size.
module gctp_isolation_formal #(
    parameter int ITEMS = 16,
    parameter int TERMS = 8,
    parameter int PARTS = 2,
    parameter int IN_PORTS = 1,
    parameter int TW_PORTS = 2,
    parameter int ORBIT = 12
) (
    input logic clk,

    // FREE INPUTS, NEW EVERY CYCLE
    input logic first_strobe,
    input logic orbit_pulse,
    input logic [IN_PORTS-1:0] s_in_valid,
    input logic [32*IN_PORTS-1:0] s_in_data,
    input logic [12*IN_PORTS-1:0] s_in_tag,
    input logic [IN_PORTS-1:0] s_in_parity,
    input logic [TW_PORTS-1:0] busy_in,
    input logic [3*TW_PORTS-1:0] cal_req_in,
    input logic m_axis_tready,

    // HOST CHOICES
    input logic host_go,
    input logic [3:0] host_kind,
    input logic host_index,
    input logic [31:0] host_data,
    input logic [3:0] host_strb,
    input logic host_bready
);

  `include "gctp_defs.vh"

  localparam int SRCS = 7;
  localparam int TW_DELAY = 8;  // crossings from an event to its timing word

  // HOST CHOICES
  // Writes go to the busy masks, the port map, the calibration settings and the block controls.
  logic [19:0] pick_addr;

  always_comb begin
    case (host_kind)
      4'd0: pick_addr = GCTP_REG_PART_BUSY_MASK + {13'd0, host_index, 6'd0};
      4'd1: pick_addr = GCTP_REG_PORT_PARTITION;
      4'd2: pick_addr = GCTP_REG_CAL_CTRL;
      4'd3: pick_addr = GCTP_REG_CAL_TURN;
      4'd4: pick_addr = GCTP_REG_CAL_ENABLE;
      4'd5: pick_addr = GCTP_REG_LB_ARM;
      4'd6: pick_addr = GCTP_REG_LB_CMD;
      4'd7: pick_addr = GCTP_REG_LB_CTRL;
      default: pick_addr = GCTP_TAB_BUNCH_GROUP + {15'd0, host_data[20:16], 2'd0};
    endcase
  end

  wire [31:0] pick_data = host_data;

  // The monitoring port is idle.
  wire [3:0] s_axi_awid = 4'd0;
  wire [24:0] s_axi_awaddr = 25'd0;
  wire [7:0] s_axi_awlen = 8'd0;
  wire [2:0] s_axi_awsize = 3'd0;
  wire [1:0] s_axi_awburst = 2'd0;
  wire s_axi_awvalid = 1'b0;
  wire [63:0] s_axi_wdata = 64'd0;
  wire [7:0] s_axi_wstrb = 8'd0;
  wire s_axi_wlast = 1'b0;
  wire s_axi_wvalid = 1'b0;
  wire s_axi_bready = 1'b1;
  wire [3:0] s_axi_arid = 4'd0;
  wire [24:0] s_axi_araddr = 25'd0;
  wire [7:0] s_axi_arlen = 8'd0;
  wire [2:0] s_axi_arsize = 3'd0;
  wire [1:0] s_axi_arburst = 2'd0;
  wire s_axi_arvalid = 1'b0;
  wire s_axi_rready = 1'b1;

  `include "gctp_core_env.svh"

  // CROSSING FRAME
  // Per-crossing signals are compared in phase 9, the last cycle of their crossing.
  wire xend = rst_n && u_core.phase_locked && u_core.phase == 4'd9;

  // ACTIVE SETTINGS OF EACH EVENT
  // The REGS group takes the shadow at the first crossing of a block that swaps it. The shadows are
  // the register block's outputs, which the hold window keeps still around every boundary.
  wire regs_swap = u_core.blk_first && u_core.blk_swap[GCTP_GRP_REGS];
  logic [TW_PORTS*PARTS-1:0] mask_active_reg;
  logic [2*TW_PORTS-1:0] map_active_reg;
  wire [TW_PORTS*PARTS-1:0] mask_now = regs_swap ? u_core.cfg_busy_mask : mask_active_reg;
  wire [2*TW_PORTS-1:0] map_now = regs_swap ? u_core.cfg_port_partition : map_active_reg;

  // Masks of events c-1 to c-3, and events among them
  logic [TW_PORTS*PARTS-1:0] mask_hist_reg[3];
  logic [3:0] event_hist_reg;  // bit k: crossing c-1-k was an event

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_active_reg <= '0;
      map_active_reg  <= '0;
      event_hist_reg  <= '0;
      for (int k = 0; k < 3; k++) mask_hist_reg[k] <= '0;
    end else if (xend) begin
      mask_active_reg  <= mask_now;
      map_active_reg   <= map_now;
      event_hist_reg   <= {event_hist_reg[2:0], u_core.xing_valid};
      mask_hist_reg[0] <= mask_now;
      mask_hist_reg[1] <= mask_hist_reg[0];
      mask_hist_reg[2] <= mask_hist_reg[1];
    end
  end

  // BUSY SAMPLES
  // Two synchronizer flops, then the sample at phase 0 of every locked crossing. The sample of
  // local crossing c-1 belongs to the decision of event c-3, whose results are held in crossing c.
  logic [TW_PORTS-1:0] busy_meta_reg;
  logic [TW_PORTS-1:0] busy_sync_reg;
  logic [TW_PORTS-1:0] sample_reg;
  logic [TW_PORTS-1:0] sample_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_meta_reg <= '0;
      busy_sync_reg <= '0;
      sample_reg <= '0;
      sample_prev_reg <= '0;
    end else begin
      busy_meta_reg <= busy_in;
      busy_sync_reg <= busy_meta_reg;
      if (u_core.phase_locked && u_core.phase == 4'd0) sample_reg <= busy_sync_reg;
      if (xend) sample_prev_reg <= sample_reg;
    end
  end

  // TIMING WORDS OF THE LAST EIGHT EVENTS
  // Calibration types and partitions of event c-k for k = 1 to 8.
  logic [3*TW_PORTS-1:0] type_hist_reg[TW_DELAY];
  logic [2*TW_PORTS-1:0] map_hist_reg[TW_DELAY];
  logic [TW_DELAY-1:0] tw_event_reg;
  wire [3*TW_PORTS-1:0] type_oldest = type_hist_reg[TW_DELAY-1];
  wire [2*TW_PORTS-1:0] map_oldest = map_hist_reg[TW_DELAY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_event_reg <= '0;
      for (int k = 0; k < TW_DELAY; k++) begin
        type_hist_reg[k] <= '0;
        map_hist_reg[k]  <= '0;
      end
    end else if (xend) begin
      tw_event_reg <= {tw_event_reg[TW_DELAY-2:0], u_core.xing_valid};
      type_hist_reg[0] <= u_core.cal_type;
      map_hist_reg[0] <= map_now;
      for (int k = 1; k < TW_DELAY; k++) begin
        type_hist_reg[k] <= type_hist_reg[k-1];
        map_hist_reg[k]  <= map_hist_reg[k-1];
      end
    end
  end

  // PROPERTIES
  logic [PARTS-1:0] busy_expected;
  logic [3:0] cal_expected;
  logic [3:0] cal_local;
  logic [2:0] granted;

  // Port map the arbiter used for the grants of event c, taken at the end of crossing c-1
  logic [2*TW_PORTS-1:0] arbiter_map_reg;

  always_ff @(posedge clk) if (xend) arbiter_map_reg <= u_core.u_cal_arbiter.partition_reg;

  always_comb begin
    for (int q = 0; q < PARTS; q++) begin
      busy_expected[q] = event_hist_reg[2] &&
          |(sample_prev_reg & mask_hist_reg[2][TW_PORTS*q+:TW_PORTS]);
    end
    cal_expected = 4'd0;
    cal_local = 4'd0;
    granted = 3'd0;
    for (int r = 0; r < TW_PORTS; r++) begin
      if (u_core.cal_type[3*r+:3] != 3'd0) begin
        granted = granted + 3'd1;
        if (int'(map_now[2*r+:2]) < PARTS) cal_expected[map_now[2*r+:2]] = 1'b1;
        if (int'(arbiter_map_reg[2*r+:2]) < PARTS) cal_local[arbiter_map_reg[2*r+:2]] = 1'b1;
      end
    end
  end

  generate
    for (genvar q = 0; q < PARTS; q++) begin : g_part
      // A busy input masked out of q never sets q's busy veto, and a masked-in one always does.
      a_busy_masked :
      assert property (@(posedge clk) !xend || u_core.res_veto_src[SRCS*q] == busy_expected[q]);

      // The veto of q is set only by its own sources.
      a_veto_sources :
      assert property (@(posedge clk)
          !xend || u_core.res_veto[q] == |u_core.res_veto_src[SRCS*q+:SRCS]);
    end

    for (genvar r = 0; r < TW_PORTS; r++) begin : g_port
      // The word of event c-8 on port r shows its own grant and the partition of the port.
      wire [15:0] word = m_tw_data[16*r+:16];
      wire [ 2:0] cal_field = word[15:13];
      wire [ 1:0] part_field = word[2:1];

      a_tw_calibration :
      assert property (@(posedge clk)
          !(xend && tw_event_reg[TW_DELAY-1]) ||
          cal_field == type_oldest[3*r+:3]);

      a_tw_partition :
      assert property (@(posedge clk)
          !(xend && tw_event_reg[TW_DELAY-1]) ||
          part_field == map_oldest[2*r+:2]);
    end
  endgenerate

  // A grant sets exactly the calibration input of its port's partition and no other.
  a_cal_input :
  assert property (@(posedge clk) !xend || u_core.in_bits[393:390] == cal_expected);

  // The same split in two: the grant sets only the input of the partition in the arbiter's own
  // copy of the port map, and that copy is the port map of the event's block.
  a_cal_local :
  assert property (@(posedge clk) !xend || u_core.in_bits[393:390] == cal_local);

  a_cal_map :
  assert property (@(posedge clk) !(xend && u_core.xing_valid) || arbiter_map_reg == map_now);

  // At most one requester is granted for an event, and only for an event.
  a_cal_one_grant :
  assert property (@(posedge clk) !xend || granted <= 3'd1);

  a_cal_events_only :
  assert property (@(posedge clk) !xend || u_core.xing_valid || granted == 3'd0);

`ifdef GCTP_ISOLATION_FREE_MAP
  // SHADOW PORT MAP
  // The calibration tasks free the shadow port map and hold it still from the third cycle of the
  // hold window on, which is what the register block guarantees to every unit.
  logic [1:0] hold_prev_reg;
  logic [2*TW_PORTS-1:0] map_prev_reg;

  always_ff @(posedge clk) begin
    hold_prev_reg <= {hold_prev_reg[0], rst_n && u_core.host_hold};
    map_prev_reg  <= u_core.cfg_port_partition;
  end

  always_comb begin
    if (rst_n && u_core.host_hold && hold_prev_reg == 2'b11) begin
      assume (u_core.cfg_port_partition == map_prev_reg);
    end
  end
`endif

endmodule
