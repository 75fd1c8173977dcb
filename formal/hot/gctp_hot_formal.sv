// Formal environment of the core for the hot-item mask proofs, at the formal build size.
module gctp_hot_formal #(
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
    input logic [3:0] s_axi_awid,
    input logic [24:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awvalid,
    input logic [63:0] s_axi_wdata,
    input logic [7:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    input logic s_axi_bready,
    input logic [3:0] s_axi_arid,
    input logic [24:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    input logic s_axi_rready,

    // HOST CHOICES
    input logic host_go,
    input logic [2:0] host_kind,
    input logic [3:0] host_index,
    input logic [31:0] host_data,
    input logic [3:0] host_strb,
    input logic host_bready
);

  `include "gctp_defs.vh"

  // HOST CHOICES
  // Writes go to the registers that start blocks, arm their groups and set the rule, and to the
  // flags that the host clears. Other registers and tables keep their reset values, which the
  // properties do not depend on.
  logic [19:0] pick_addr;

  always_comb begin
    case (host_kind)
      3'd0: pick_addr = GCTP_REG_HOT_FLAG + {17'd0, host_index[0], 2'd0};
      3'd1: pick_addr = GCTP_REG_HOT_CTRL;
      3'd2: pick_addr = GCTP_REG_LB_ARM;
      3'd3: pick_addr = GCTP_REG_LB_CMD;
      3'd4: pick_addr = GCTP_REG_LB_CTRL;
      3'd5: pick_addr = GCTP_REG_LB_ORBITS;
      3'd6: pick_addr = GCTP_REG_HOT_MASK;
      default: pick_addr = GCTP_TAB_HOT_THRESH + {14'd0, host_index[3:0], 2'd0};
    endcase
  end

  wire [31:0] pick_data = host_data;

  `include "gctp_core_env.svh"

  // MASK INVARIANTS
  // The unit latches its mask in the cycle in which the checker takes its expected mask, and both
  // take the enable in the same cycle.

  always_comb
    if (boot_reg && u_core.u_hot_props_chk.armed_reg == 2'b11)
      a_inv_hot_mask :
      assert final (u_core.u_hot_items.mask_next_reg == u_core.u_hot_props_chk.expected_reg);

  always_comb
    if (boot_reg && u_core.u_hot_props_chk.armed_reg == 2'b11)
      a_inv_hot_enable :
      assert final (u_core.u_hot_items.enable_reg == u_core.u_hot_props_chk.enable_active_reg);

endmodule
