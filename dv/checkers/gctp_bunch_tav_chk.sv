// Assertions bound to the per-bunch TAV unit.
module gctp_bunch_tav_chk #(
    parameter int ITEMS = 1024,
    parameter int ORBIT = 3564,
    localparam int LANES = ITEMS / 8,
    localparam int BINS = (LANES < 4) ? LANES : 4,
    localparam int GROUPS = LANES / BINS,
    localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] phase,
    input logic phase_locked,
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,
    input logic tav_rd_valid,
    input logic tav_rd_ack,
    input logic tav_closed_ready,
    input logic lookup,
    input logic open_set,
    input logic event_set,
    input logic [11:0] event_row,
    input logic count_reg,
    input logic visited_reg,
    input logic closed_reg,
    input logic count_beat,
    input logic [GROUPS-1:0] read_word_reg,
    input logic [1:0] read_bank_reg,
    input logic [GROUPS-1:0] write_word_reg,
    input logic [1:0] write_bank_reg,
    input logic host_go,
    input logic [1:0] host_bank_reg,
    input logic [GROUP_W-1:0] host_group_reg,
    input logic [ORBIT-1:0] written0_reg,
    input logic [ORBIT-1:0] written1_reg
);

  localparam int RD_LATENCY = 3;

  // The first edge samples the flops before the synchronous reset has acted on them.
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  // STREAM SCHEDULE
  // The bank schedule relies on slot s arriving in phase s+1, so a change of the TAV latency
  // upstream needs the bank phases checked again.
  a_tav_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid |-> phase_locked && phase == {1'b0, tav_slot} + 4'd1);
  a_tav_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tav_valid && tav_slot != 3'd7 |=> tav_valid && tav_slot == $past(
      tav_slot
  ) + 3'd1);

  // BANK ACCESSES
  // The accesses of a cycle are checked in the cycle after it, from the registers that the unit
  // loads with them: read_word_reg and read_bank_reg hold the counting reads, host_bank_reg and
  // host_group_reg the host read, and the write stage the write. The 128-wide bank vectors of
  // the full size are left alone, because sampling them costs more simulation time than the
  // unit itself.
  logic host_read_reg;
  logic [GROUPS-1:0] wrote_word_reg;
  logic [1:0] wrote_bank_reg;
  logic was_ready_reg;
  logic was_closed_reg;
  logic was_opened_reg;

  always @(posedge clk) begin
    host_read_reg  <= rst_n && host_go;
    wrote_word_reg <= rst_n ? write_word_reg : '0;
    wrote_bank_reg <= write_bank_reg;
    was_ready_reg  <= tav_closed_ready;
    was_closed_reg <= closed_reg;
    was_opened_reg <= open_set;
  end

  wire count_read_any = read_word_reg != '0;
  wire write_any = wrote_word_reg != '0;
  wire host_group_counted = read_word_reg[host_group_reg];
  wire host_group_written = wrote_word_reg[host_group_reg];

  a_bank_count_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_word_reg & wrote_word_reg) != '0 |-> read_bank_reg != wrote_bank_reg);
  a_bank_count_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_reg && host_group_counted |-> read_bank_reg != host_bank_reg);
  a_bank_write_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_reg && host_group_written |-> host_bank_reg != wrote_bank_reg);
  // The banks of one set and slot parity share a write enable, so none of them is read while
  // another one is written.
  a_shared_write_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_any |-> !(count_read_any && read_bank_reg == wrote_bank_reg) &&
      !(host_read_reg && host_bank_reg == wrote_bank_reg));
  a_host_reads_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_reg |-> was_ready_reg && host_bank_reg[1] == was_closed_reg);
  a_closed_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_read_any && was_ready_reg |-> read_bank_reg[1] != was_closed_reg);
  a_closed_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_any && was_ready_reg |-> wrote_bank_reg[1] != was_closed_reg);
  // The last beat of the old block is written in the cycle after the change-over, which is
  // the only closed-set write.
  a_closed_write_at_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_any && wrote_bank_reg[1] == was_closed_reg |-> $past(
      was_opened_reg
  ));
  a_access_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_beat || write_word_reg != '0 |-> phase_locked);

  // CLOSED SET READS
  // The answer data is not sampled here: at full size that alone doubles the simulation time of
  // the unit, and the port's own checks and the testbenches see every answer that is used.
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) tav_rd_valid |-> ##RD_LATENCY tav_rd_ack);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) tav_rd_ack |-> $past(
      tav_rd_valid, RD_LATENCY
  ));

  // SETS AND FLAGS
  // The row and set of the last opening are kept here, so that no ORBIT-wide value is sampled
  // in every cycle.
  logic opened_set_reg;
  logic [11:0] opened_row_reg;

  always @(posedge clk) begin
    if (open_set) begin
      opened_set_reg <= event_set;
      opened_row_reg <= event_row;
    end
  end

  a_open_clears_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_set |=> (opened_set_reg ? written1_reg : written0_reg) ==
      ({{(ORBIT - 1) {1'b0}}, 1'b1} << opened_row_reg));
  a_open_sets_closed :
  assert property (@(posedge clk) disable iff (!rst_n) open_set |=> closed_reg == !$past(
      event_set
  ));
  a_ready_after_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_set |=> !tav_closed_ready ##1 tav_closed_ready);
  logic looked_set_reg;
  logic [11:0] looked_row_reg;

  always @(posedge clk) begin
    if (lookup) begin
      looked_set_reg <= event_set;
      looked_row_reg <= event_row;
    end
  end

  a_lookup_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup && event_row < ORBIT |=> (looked_set_reg ? written1_reg[looked_row_reg] :
      written0_reg[looked_row_reg]));
  a_counts_open_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup && !open_set && tav_closed_ready |-> event_set != closed_reg);
  a_reset_state :
  assert property (@(posedge clk) clocked && !rst_n |=> written0_reg == '0 && written1_reg == '0 &&
      closed_reg && !tav_closed_ready && !tav_rd_ack);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tav_rd_ack, tav_closed_ready, count_beat, read_word_reg, write_word_reg, host_go}
  ));

  // COVER POINTS
  logic all_set_reg;
  logic last_lookup_reg;
  logic [11:0] last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      all_set_reg <= 1'b0;
      last_lookup_reg <= 1'b0;
      last_row_reg <= '0;
    end else begin
      if (tav_valid) begin
        all_set_reg <= (tav_slot == 3'd0 || all_set_reg) && (&tav_bits);
      end
      if (phase_locked && phase == 4'd0) begin
        last_lookup_reg <= lookup;
        last_row_reg <= event_row;
      end
    end
  end

  c_first_visit :
  cover property (@(posedge clk) disable iff (!rst_n)
      tav_valid && tav_slot == 3'd0 && count_reg && !visited_reg);
  c_later_visit_all_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      tav_valid && tav_slot == 3'd7 && count_reg && visited_reg && all_set_reg && (&tav_bits));
  c_read_while_counting :
  cover property (@(posedge clk) disable iff (!rst_n)
      tav_rd_valid && tav_closed_ready && (count_beat || write_word_reg != '0));
  c_repeat_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && last_lookup_reg && event_row == last_row_reg);

endmodule

bind gctp_bunch_tav gctp_bunch_tav_chk #(
    .ITEMS(ITEMS),
    .ORBIT(ORBIT)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .phase_locked(phase_locked),
    .tav_valid(tav_valid),
    .tav_slot(tav_slot),
    .tav_bits(tav_bits),
    .tav_rd_valid(tav_rd_valid),
    .tav_rd_ack(tav_rd_ack),
    .tav_closed_ready(tav_closed_ready),
    .lookup(lookup),
    .open_set(open_set),
    .event_set(event_set),
    .event_row(event_row),
    .count_reg(count_reg),
    .visited_reg(visited_reg),
    .closed_reg(closed_reg),
    .count_beat(count_beat),
    .read_word_reg(read_word_reg),
    .read_bank_reg(read_bank_reg),
    .write_word_reg(write_word_reg),
    .write_bank_reg(write_bank_reg),
    .host_go(host_go),
    .host_bank_reg(host_bank_reg),
    .host_group_reg(host_group_reg),
    .written0_reg(written0_reg),
    .written1_reg(written1_reg)
);
