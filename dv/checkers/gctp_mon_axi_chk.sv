// Assertions bound to the monitoring port.
module gctp_mon_axi_chk #(
    parameter int ITEMS  = 1024,
    parameter int ORBIT  = 3564,
    parameter int PAIR_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] s_axi_awid,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic [3:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [3:0] s_axi_arid,
    input logic [24:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [3:0] s_axi_rid,
    input logic [63:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic cnt_rd_valid,
    input logic cnt_rd_open,
    input logic [9:0] cnt_rd_group,
    input logic cnt_rd_ack,
    input logic hist_rd_valid,
    input logic [11:0] hist_rd_bin,
    input logic hist_rd_ack,
    input logic tav_rd_valid,
    input logic [PAIR_W-1:0] tav_rd_pair,
    input logic [11:0] tav_rd_bin,
    input logic tav_rd_ack,
    input logic tav_closed_ready,
    input logic [31:0] st_mon_status,

    // INTERNALS
    input logic walk_reg,
    input logic need_counter,
    input logic counter_open,
    input logic group_found,
    input logic [9:0] group,
    input logic closed_ready
);

  localparam logic [1:0] SLVERR = 2'b10;
  localparam int GROUPS = 892;
  localparam int TAV_LATENCY = 3;

  // RESET
  // Checked without disable: nothing may be ready or valid while rst_n is low.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_axi_awready || s_axi_wready || s_axi_bvalid ||
      s_axi_arready || s_axi_rvalid));

  // READ CHANNELS
  logic burst_open;
  int unsigned burst_beats;  // beats still to come
  int unsigned burst_length;
  logic [3:0] burst_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open  <= 1'b0;
      burst_beats <= 0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        burst_open <= 1'b1;
        burst_beats <= s_axi_arlen + 1;
        burst_length <= s_axi_arlen + 1;
        burst_id <= s_axi_arid;
      end else if (s_axi_rvalid && s_axi_rready) begin
        burst_beats <= burst_beats - 1;
        if (burst_beats == 1) burst_open <= 1'b0;
      end
    end
  end

  a_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arready |-> !burst_open);
  a_beat_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> burst_open);
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == (burst_beats == 1));
  a_rid :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rid == burst_id);
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_rid}
  ));
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rresp == SLVERR |-> s_axi_rdata == 64'd0);
  a_r_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> (s_axi_rresp == SLVERR || s_axi_rresp == 2'b00) &&
      !$isunknown(
      {s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  // WRITE CHANNELS
  logic [3:0] write_ids[$];
  int unsigned writes_open;  // addresses taken
  int unsigned writes_done;  // data taken through wlast, not answered
  int unsigned data_bursts;  // wlast handshakes not yet matched to an address

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ids.delete();
      writes_open <= 0;
      writes_done <= 0;
      data_bursts <= 0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) write_ids.push_back(s_axi_awid);
      writes_open <= writes_open + (s_axi_awvalid && s_axi_awready) -
          (s_axi_bvalid && s_axi_bready);
      writes_done <= writes_done + (s_axi_wvalid && s_axi_wready && s_axi_wlast) -
          (s_axi_bvalid && s_axi_bready);
      if (s_axi_bvalid && s_axi_bready) void'(write_ids.pop_front());
    end
  end

  a_b_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> writes_done > 0 && writes_open > 0);
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> write_ids.size() > 0 && s_axi_bid == write_ids[0]);
  a_b_error :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bresp == SLVERR);
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_one_b_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && s_axi_bready |=> !s_axi_bvalid);
  a_w_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> writes_open > writes_done);

  // COUNTER ENGINE REQUESTS
  a_cnt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_valid && !cnt_rd_ack |=> cnt_rd_valid && $stable(
      {cnt_rd_open, cnt_rd_group}
  ));
  a_cnt_drops :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |=> !cnt_rd_valid);
  a_cnt_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |-> cnt_rd_valid);
  a_cnt_group :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_valid |-> cnt_rd_group < GROUPS);

  // An open-set beat that finds no group waits for its own request only, never behind another
  // request that takes the next read slot.
  a_open_demand_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_reg && need_counter && counter_open && !group_found && cnt_rd_valid |->
      cnt_rd_open && cnt_rd_group == group);

  // HISTOGRAMMER REQUESTS
  a_hist_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_rd_valid && !hist_rd_ack |=> hist_rd_valid && $stable(
      hist_rd_bin
  ));
  a_hist_drops :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_ack |=> !hist_rd_valid);
  a_hist_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_ack |-> hist_rd_valid);
  a_hist_bin :
  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_valid |-> hist_rd_bin < ORBIT);

  // PER-BUNCH TAV READS
  logic [TAV_LATENCY-1:0] tav_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) tav_flight <= '0;
    else tav_flight <= {tav_flight[TAV_LATENCY-2:0], tav_rd_valid};
  end

  // The port decides a request in the cycle before it leaves, on closed_ready of that cycle.
  a_tav_request_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tav_rd_valid |-> $past(closed_ready));
  a_tav_answered :
  assert property (@(posedge clk) disable iff (!rst_n) tav_rd_ack == tav_flight[TAV_LATENCY-1]);
  a_tav_request_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_rd_valid |-> tav_rd_bin < ORBIT && 32'(tav_rd_pair) < ITEMS / 2);

  // The unit drops tav_closed_ready in the cycle after its change-over, so no request may be
  // answered then or be on its way.
  a_tav_none_past_changeover :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tav_closed_ready |-> !tav_rd_valid && tav_flight == '0 && !tav_rd_ack);

  // Beat addresses of the burst, to judge the answers of the region.
  logic [24:0] beat_addr;
  logic burst_good;  // size 8, INCR
  logic ready_seen;  // closed_ready was high since the address handshake

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_addr  <= '0;
      burst_good <= 1'b0;
      ready_seen <= 1'b0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      beat_addr  <= {s_axi_araddr[24:3], 3'b000};
      burst_good <= s_axi_arsize == 3'd3 && s_axi_arburst == 2'b01;
      ready_seen <= 1'b0;
    end else begin
      if (closed_ready) ready_seen <= 1'b1;
      if (s_axi_rvalid && s_axi_rready) beat_addr <= beat_addr + 25'd8;
    end
  end

  wire tav_beat = beat_addr[24];
  wire tav_beat_mapped = burst_good && 32'(beat_addr[14:3]) < ORBIT &&
      32'(beat_addr[23:15]) < ITEMS / 2;

  a_tav_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && tav_beat && !tav_beat_mapped |-> s_axi_rresp == SLVERR);
  a_tav_unready_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && tav_beat && !ready_seen && !closed_ready |-> s_axi_rresp == SLVERR);

  // STATUS
  a_records_queued :
  assert property (@(posedge clk) disable iff (!rst_n) st_mon_status[5:1] <= 5'd16);
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {st_mon_status, cnt_rd_valid, hist_rd_valid}
  ));

  // COVERAGE
  c_back_to_back_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rready ##1 s_axi_rvalid && s_axi_rready ##1 s_axi_rvalid && s_axi_rready);
  c_read_after_reset :
  cover property (@(posedge clk) $rose(rst_n) ##0 s_axi_arvalid && s_axi_arready);
  c_tav_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && s_axi_rready && tav_beat && s_axi_rresp != SLVERR) [* 8]);
  // The first mapped beat after unmapped ones waits for its read, so the two are not adjacent.
  c_tav_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rready && tav_beat && !tav_beat_mapped ##[1:8]
      s_axi_rvalid && s_axi_rready && tav_beat && tav_beat_mapped);

endmodule

bind gctp_mon_axi gctp_mon_axi_chk #(
    .ITEMS (ITEMS),
    .ORBIT (ORBIT),
    .PAIR_W(PAIR_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .cnt_rd_valid(cnt_rd_valid),
    .cnt_rd_open(cnt_rd_open),
    .cnt_rd_group(cnt_rd_group),
    .cnt_rd_ack(cnt_rd_ack),
    .hist_rd_valid(hist_rd_valid),
    .hist_rd_bin(hist_rd_bin),
    .hist_rd_ack(hist_rd_ack),
    .tav_rd_valid(tav_rd_valid),
    .tav_rd_pair(tav_rd_pair),
    .tav_rd_bin(tav_rd_bin),
    .tav_rd_ack(tav_rd_ack),
    .tav_closed_ready(tav_closed_ready),
    .st_mon_status(st_mon_status),
    .walk_reg(walk_reg),
    .need_counter(need_counter),
    .counter_open(counter_open),
    .group_found(group_found),
    .group(group),
    .closed_ready(closed_ready)
);

// Assertions bound to the TAV reader of the monitoring port.
module gctp_mon_axi_tav_chk #(
    parameter int DEPTH   = 6,
    parameter int PTR_W   = 3,
    parameter int LATENCY = 3
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic beat_take,
    input logic beat_ready,
    input logic tav_rd_valid,
    input logic tav_rd_ack,
    input logic allocate,
    input logic [PTR_W:0] held_reg,
    input logic [DEPTH-1:0] done_reg,
    input logic [LATENCY-1:0] flight_reg,
    input logic answer,
    input logic [PTR_W-1:0] answer_entry
);

  // ENTRIES
  a_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_reg) <= DEPTH);
  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> 32'(held_reg) < DEPTH);
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beat_ready && held_reg != '0);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(done_reg)) <= 32'(held_reg));

  // ANSWERS
  // Every request comes back exactly LATENCY cycles later, into an entry still waiting for it.
  a_answer_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tav_rd_ack == answer);
  a_answer_entry_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer |-> 32'(answer_entry) < DEPTH && !done_reg[answer_entry]);
  a_burst_starts_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> held_reg == '0 && flight_reg == '0 && !tav_rd_valid);

  // COVERAGE
  c_entries_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(held_reg) == DEPTH);

endmodule

bind gctp_mon_axi_tav gctp_mon_axi_tav_chk #(
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .LATENCY(LATENCY)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .beat_take(beat_take),
    .beat_ready(beat_ready),
    .tav_rd_valid(tav_rd_valid),
    .tav_rd_ack(tav_rd_ack),
    .allocate(allocate),
    .held_reg(held_reg),
    .done_reg(done_reg),
    .flight_reg(flight_reg),
    .answer(answer),
    .answer_entry(answer_entry)
);
