// Conservation proof harness of the per-bunch TAV unit at the formal build size.
module gctp_bunch_tav_formal #(
    parameter int ITEMS = 16,
    parameter int ORBIT = 12
) (
    input logic clk,

    // FREE SCHEDULE CHOICES
    input logic any_reset,
    input logic any_event,
    input logic any_first,
    input logic [11:0] any_bcid,
    input logic [2:0] any_other,  // schedule inputs outside phase 9
    input logic [11:0] any_other_bcid,
    input logic [2:0] any_other_slot,

    // FREE EVENT DATA
    input logic [ITEMS/8-1:0] any_tav_bits,

    // FREE CLOSED-SET READS
    input logic any_rd_valid,
    input logic [$clog2(ITEMS/2)-1:0] any_rd_pair,
    input logic [11:0] any_rd_bin
);

  `include "gctp_defs.vh"

  localparam int LANES = ITEMS / 8;
  localparam int PAIR_W = $clog2(ITEMS / 2);
  localparam int HIST = 4;  // crossings of event history

  // RESET IN THE FIRST CYCLE AND AT FREE TIMES, PHASE LOCK FROM THE NEXT
  logic boot_reg = 1'b0;
  always_ff @(posedge clk) boot_reg <= 1'b1;
  wire rst_n = boot_reg && !any_reset;

  logic [3:0] phase;
  wire xend = rst_n && phase == 4'd9;

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= 4'd0;
    else phase <= xend ? 4'd0 : phase + 4'd1;
  end

  // EVENTS, BLOCKS AND CROSSING NUMBERS
  // Every crossing is an event or not by a free choice, so the crossing lock, a re-lock and a
  // core reset all come down to a gap in the events. An event starts a block by a free choice, so
  // blocks of any length, one event included, are covered, and the block parity changes exactly
  // there. The crossing number of every crossing is free below ORBIT, which covers early and
  // missing orbit pulses and a re-lock that repeats or skips numbers. The unit takes each value at
  // phase 9 alone, so in the other phases the inputs are free.
  logic event_reg;
  logic first_reg;
  logic parity_reg;
  logic [11:0] bcid_reg;
  logic [HIST:1] valid_hist;
  logic [HIST:1] first_hist;
  logic [HIST:1] parity_hist;
  logic [HIST:1][11:0] bcid_hist;

  always_comb assume (any_bcid < 12'(ORBIT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_reg <= 1'b0;
      first_reg <= 1'b0;
      parity_reg <= 1'b0;
      bcid_reg <= 12'd0;
      valid_hist <= '0;
      first_hist <= '0;
      parity_hist <= '0;
      bcid_hist <= '0;
    end else if (xend) begin
      event_reg <= any_event;
      first_reg <= any_event && any_first;
      parity_reg <= parity_reg ^ (any_event && any_first);
      bcid_reg <= any_bcid;
      valid_hist <= {valid_hist[HIST-1:1], event_reg};
      first_hist <= {first_hist[HIST-1:1], first_reg};
      parity_hist <= {parity_hist[HIST-1:1], parity_reg};
      bcid_hist <= {bcid_hist[HIST-1:1], bcid_reg};
    end
  end

  wire take = phase == 4'd9;
  wire [11:0] xing_bcid = take ? bcid_reg : any_other_bcid;
  wire blk_parity = take ? parity_reg : any_other[0];
  wire dec_valid = take ? valid_hist[2] : any_other[1];
  wire dec_blk_first = take ? first_hist[2] : any_other[2];

  // TAV STREAM
  // Slot s of event c-3 in phase s+1 of local crossing c. The bits are free in every cycle, also
  // for a crossing that is not an event, and the unit must not count them there.
  wire tav_valid = rst_n && phase >= 4'd1 && phase <= 4'd8;
  wire [2:0] tav_slot = tav_valid ? 3'(phase - 4'd1) : any_other_slot;
  wire [LANES-1:0] tav_bits = any_tav_bits;

  // DUT
  wire tav_rd_valid = rst_n && any_rd_valid;
  wire tav_rd_ack;
  wire [63:0] tav_rd_data;
  wire tav_closed_ready;

  gctp_bunch_tav #(
      .ITEMS(ITEMS),
      .ORBIT(ORBIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .phase_locked(rst_n),
      .xing_bcid(xing_bcid),
      .blk_parity(blk_parity),
      .dec_valid(dec_valid),
      .dec_blk_first(dec_blk_first),
      .tav_valid(tav_valid),
      .tav_slot(tav_slot),
      .tav_bits(tav_bits),
      .tav_rd_valid(tav_rd_valid),
      .tav_rd_pair(any_rd_pair),
      .tav_rd_bin(any_rd_bin),
      .tav_rd_ack(tav_rd_ack),
      .tav_rd_data(tav_rd_data),
      .tav_closed_ready(tav_closed_ready)
  );

  // TRACKED BIN
  // One free item and one free crossing number stand for every bin. The crossing number may be at
  // or above ORBIT, where no event counts and every read must return zero.
  logic [3:0] track_item;
  logic [11:0] track_bin;

  always_ff @(posedge clk) begin
    track_item <= track_item;
    track_bin  <= track_bin;
  end

  always_comb assume (32'(track_item) < ITEMS);

  wire [2:0] track_slot = 3'(track_item / LANES);
  wire [3:0] track_lane = 4'(track_item % LANES);
  wire [PAIR_W-1:0] track_pair = PAIR_W'(track_item / 2);

  // The bank models keep the tracked word exactly and read free values from every other word.
  localparam int ROW_W = $clog2(ORBIT);
  wire [ROW_W+1:0] track_addr = {track_bin[ROW_W-1:0], track_slot[2:1]};

  always_comb begin
    assume (dut.g_group[0].u_group.g_bank[0].u_ram.watch_reg == track_addr);
    assume (dut.g_group[0].u_group.g_bank[1].u_ram.watch_reg == track_addr);
    assume (dut.g_group[0].u_group.g_bank[2].u_ram.watch_reg == track_addr);
    assume (dut.g_group[0].u_group.g_bank[3].u_ram.watch_reg == track_addr);
  end

  // GHOST COUNTS
  // The count of the tracked bin in the latest block of each parity, kept from the unit's inputs
  // alone. A block's set opens in phase 0 of local crossing n0+3, when its first event n0 reaches
  // the TAV stream, and the ghost of its parity starts from zero there. A TAV counts when its beat
  // arrives. A core reset empties both.
  logic [1:0][31:0] ghost;
  logic open_reg;  // parity of the open set

  wire changeover = rst_n && phase == 4'd0 && valid_hist[3] && first_hist[3];
  wire hit = tav_valid && valid_hist[3] && tav_slot == track_slot && tav_bits[track_lane] &&
      bcid_hist[3] == track_bin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost[0] <= 32'd0;
      ghost[1] <= 32'd0;
      open_reg <= 1'b0;
    end else begin
      if (changeover) begin
        ghost[parity_hist[3]] <= 32'd0;
        open_reg <= parity_hist[3];
      end
      if (hit) ghost[parity_hist[3]] <= ghost[parity_hist[3]] + 32'd1;
    end
  end

  wire closed_parity = !open_reg;
  wire [31:0] closed_ghost = ghost[closed_parity];

  // CLOSED-SET READS
  // Every read is answered exactly GCTP_TAV_RD_LATENCY cycles later. An answer is checked when
  // tav_closed_ready was high from the request to the answer; a change-over in between lowers it.
  logic [3:1] rq_valid;
  logic [3:1] rq_track;
  logic [3:1] rq_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_valid <= '0;
      rq_track <= '0;
      rq_ready <= '0;
    end else begin
      rq_valid <= {rq_valid[2:1], tav_rd_valid};
      rq_track <= {rq_track[2:1], tav_rd_valid && any_rd_pair == track_pair &&
          any_rd_bin == track_bin};
      rq_ready <= {rq_ready[2:1] & {2{tav_closed_ready}}, tav_closed_ready};
    end
  end

  wire [31:0] answer = track_item[0] ? tav_rd_data[63:32] : tav_rd_data[31:0];
  wire answer_checked = rst_n && rq_valid[3] && rq_track[3] && rq_ready[3] && tav_closed_ready;

  // PROPERTIES
  a_tav_rd_latency :
  assert property (@(posedge clk) !rst_n || tav_rd_ack == rq_valid[3]);

  a_tav_closed_read :
  assert property (@(posedge clk) !answer_checked || answer == closed_ghost);

  // Every word the unit writes holds the count of the tracked bin in the block of the written
  // set, read from the bank-write nets that the testbench also watches. Bank (0, p) of set k is
  // bit 2k + p, and the word of bank (0, p) starts at bit 64p.
  wire [ROW_W+1:0] write_addr = track_slot[0] ? dut.bank_write_addr_odd : dut.bank_write_addr_even;
  wire [31:0] write_word = dut.bank_write_data[64*track_slot[0]+32*(track_item%LANES)+:32];
  wire [1:0] write_tracked = {dut.bank_write[2+track_slot[0]], dut.bank_write[track_slot[0]]} &
      {2{rst_n && write_addr == track_addr && track_bin < 12'(ORBIT)}};

  a_tav_write_conserves :
  assert property (@(posedge clk)
      (!write_tracked[0] || write_word == ghost[0]) && (!write_tracked[1] || write_word == ghost[1]));

  // The closed set is ready from the first change-over after reset on, except in the cycle after
  // each change-over.
  logic opened_reg;
  logic changeover_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened_reg <= 1'b0;
      changeover_reg <= 1'b0;
    end else begin
      changeover_reg <= changeover;
      if (changeover) opened_reg <= 1'b1;
    end
  end

  a_tav_closed_ready :
  assert property (@(posedge clk)
      !rst_n || tav_closed_ready == (opened_reg && !changeover_reg));

  // REACHABILITY
  c_closed_read :
  cover property (@(posedge clk) answer_checked && closed_ghost == 32'd2);

  // INVARIANTS
  // These tie the unit's stages, written flags and the tracked word of each set to the ghost
  // counts in every reachable state, so that the properties hold by induction and not only to a
  // depth. They take one word group per slot and the formal orbit's row width.
  localparam int BINS = (LANES < 4) ? LANES : 4;

  initial begin
    if (LANES / BINS != 1) $error("the invariants take one word group");
  end

  wire [1:0] track_j = 2'(track_lane % BINS);
  wire track_in = track_bin < 12'(ORBIT);
  wire track_p = track_slot[0];

  // Tracked word of each bank (bank 2k + p for set k and slot parity p)
  logic [3:0][31:0] word_bank;
  logic [3:0][31:0] rdata_bank;

  generate
    for (genvar b = 0; b < 4; b++) begin : g_bank_view
      assign word_bank[b] = dut.g_group[0].u_group.g_bank[b].u_ram.word_reg[32*track_j+:32];
      assign rdata_bank[b] = dut.g_group[0].u_group.g_bank[b].u_ram.rdata_reg[32*track_j+:32];
    end
  endgenerate

  wire [31:0] old_word = dut.g_group[0].u_group.old_reg[32*track_j+:32];
  wire [31:0] sum_word = dut.g_group[0].u_group.sum_reg[32*track_j+:32];
  wire [31:0] host_word = dut.word_reg[32*track_j+:32];
  wire [1:0] flag = {dut.written1_reg[track_bin[3:0]], dut.written0_reg[track_bin[3:0]]};

  // Beat stages of the tracked word, by set
  wire [1:0] s2 = {2{dut.read_valid_reg && dut.read_addr_reg == track_addr &&
      dut.read_bank_reg[0] == track_p}} & {dut.read_bank_reg[1], !dut.read_bank_reg[1]};
  wire [1:0] s3 = {2{dut.add_word_reg[0] && dut.add_addr_reg == track_addr &&
      dut.add_bank_reg[0] == track_p}} & {dut.add_bank_reg[1], !dut.add_bank_reg[1]};
  wire [1:0] s4 = {2{dut.write_word_reg[0] && dut.write_addr_reg == track_addr &&
      dut.write_bank_reg[0] == track_p}} & {dut.write_bank_reg[1], !dut.write_bank_reg[1]};

  // The event in the TAV stage has the tracked row and has not yet passed the tracked beat
  wire [3:0] beat_phase = 4'(track_slot) + 4'd1;
  wire before_beat = dut.count_reg && dut.row2_reg == track_bin && phase >= 4'd1 &&
      phase <= beat_phase;
  wire [3:0] phase_less2 = (phase >= 4'd2) ? phase - 4'd2 : phase + 4'd8;
  wire [3:0] phase_less3 = (phase >= 4'd3) ? phase - 4'd3 : phase + 4'd7;
  wire [3:0] phase_less4 = (phase >= 4'd4) ? phase - 4'd4 : phase + 4'd6;
  wire [2:0] read_slot = {dut.read_addr_reg[1:0], dut.read_bank_reg[0]};
  wire [2:0] add_slot = {dut.add_addr_reg[1:0], dut.add_bank_reg[0]};
  wire [2:0] write_slot = {dut.write_addr_reg[1:0], dut.write_bank_reg[0]};

  // HARNESS HISTORY
  always_comb begin
    if (rst_n) begin
      assert (phase <= 4'd9);
      assert (!first_reg || event_reg);
      assert (parity_reg == (parity_hist[1] ^ first_reg));
      for (int i = 1; i < HIST; i++) begin
        assert (!first_hist[i] || valid_hist[i]);
        assert (parity_hist[i] == (parity_hist[i+1] ^ first_hist[i]));
      end
      assert (!first_hist[HIST] || valid_hist[HIST]);
      assert (bcid_reg < 12'(ORBIT));
      for (int i = 1; i <= HIST; i++) assert (bcid_hist[i] < 12'(ORBIT));
      assert (open_reg == (parity_hist[3] ^ (phase == 4'd0 && first_hist[3])));
    end
  end

  // UNIT CONTROL
  always_comb begin
    if (rst_n) begin
      assert (dut.row0_reg == bcid_hist[1] && dut.row1_reg == bcid_hist[2] &&
              dut.row2_reg == bcid_hist[3]);
      assert (dut.set_reg == {parity_hist[3], parity_hist[2], parity_hist[1]});
      assert (dut.event_valid_reg == valid_hist[3]);
      assert (dut.event_first_reg == first_hist[3]);
      assert (dut.closed_reg == !open_reg);
      assert (dut.opened_reg == changeover_reg);
      assert (dut.ready_reg == (opened_reg && !changeover_reg));
      assert (dut.count_reg == (phase == 4'd0 ? valid_hist[4] : valid_hist[3]));
      assert (!dut.visited_reg || dut.count_reg);
      if (phase != 4'd0 && dut.visited_reg)
        assert (dut.set_reg[2] ? dut.written1_reg[dut.row2_reg[3:0]] :
                                 dut.written0_reg[dut.row2_reg[3:0]]);
      assert (dut.read_valid_reg == (phase >= 4'd2 && phase <= 4'd9 && valid_hist[3]));
      if (dut.read_valid_reg) begin
        assert (read_slot == phase_less2[2:0]);
        assert (dut.read_addr_reg[5:2] == bcid_hist[3][3:0]);
        assert (dut.read_bank_reg[1] == parity_hist[3]);
        assert (dut.read_visited_reg == dut.visited_reg);
        assert (!dut.read_word_reg[0] || dut.read_visited_reg);
      end
      assert (!dut.read_word_reg[0] || dut.read_valid_reg);
      if (dut.add_word_reg[0]) begin
        assert (phase >= 4'd3 || phase == 4'd0);
        assert (add_slot == phase_less3[2:0]);
        assert (dut.add_addr_reg[5:2] == (phase == 4'd0 ? bcid_hist[4][3:0] : bcid_hist[3][3:0]));
        assert (dut.add_bank_reg[1] == (phase == 4'd0 ? parity_hist[4] : parity_hist[3]));
      end
      if (dut.write_word_reg[0]) begin
        assert (phase >= 4'd4 || phase <= 4'd1);
        assert (write_slot == phase_less4[2:0]);
        assert (dut.write_addr_reg[5:2] ==
                (phase <= 4'd1 ? bcid_hist[4][3:0] : bcid_hist[3][3:0]));
        assert (dut.write_bank_reg[1] == (phase <= 4'd1 ? parity_hist[4] : parity_hist[3]));
      end
      // the closed set is never written while it is ready
      if (tav_closed_ready) assert (!s2[closed_parity] && !s3[closed_parity] && !s4[closed_parity]);
    end
  end

  // TRACKED WORD IN EACH SET
  generate
    for (genvar k = 0; k < 2; k++) begin : g_set_inv
      wire [31:0] word = word_bank[2*k+track_p];
      wire [31:0] rdata = rdata_bank[2*k+track_p];
      wire fresh = before_beat && dut.set_reg[2] == 1'(k) && !dut.visited_reg;
      wire seen = before_beat && dut.set_reg[2] == 1'(k) && dut.visited_reg;

      always_comb begin
        if (rst_n && track_in) begin
          if (s4[k]) begin
            assert (flag[k] && sum_word == ghost[k]);
          end else if (s3[k]) begin
            assert (flag[k]);
            assert (ghost[k] == old_word + 32'(dut.add_bits_reg[track_lane]));
          end else if (s2[k]) begin
            assert (flag[k]);
            if (dut.read_visited_reg) begin
              assert (ghost[k] == word + 32'(dut.read_bits_reg[track_lane]));
              assert (!dut.read_word_reg[0] || rdata == word);
              assert (dut.read_word_reg[0] || !dut.read_bits_reg[track_lane]);
            end else begin
              assert (ghost[k] == 32'(dut.read_bits_reg[track_lane]));
            end
          end else if (fresh) begin
            assert (flag[k] && ghost[k] == 32'd0);
          end else begin
            assert (flag[k] ? word == ghost[k] : ghost[k] == 32'd0);
          end
          if (seen) assert (flag[k]);
        end
        if (rst_n && !track_in) assert (ghost[k] == 32'd0);
      end
    end
  endgenerate

  // CLOSED-SET READ IN FLIGHT
  wire closed_flag = flag[closed_parity];
  wire [31:0] closed_rdata = rdata_bank[2*closed_parity+track_p];

  always_comb begin
    if (rst_n) begin
      assert (dut.host_valid_reg == rq_valid[1]);
      assert (dut.word_valid_reg == rq_valid[2]);
      assert (dut.answer_valid_reg == rq_valid[3]);
      if (rq_track[1] && rq_ready[1] && tav_closed_ready) begin
        assert (dut.host_ok_reg == (track_in && closed_flag));
        if (track_in) begin
          assert (dut.host_bank_reg == {closed_parity, track_p});
          assert (!closed_flag || closed_rdata == closed_ghost);
        end
      end
      if (rq_track[2] && rq_ready[2] && tav_closed_ready) begin
        assert (dut.word_ok_reg == (track_in && closed_flag));
        assert (!dut.word_ok_reg || host_word == closed_ghost);
      end
    end
  end

endmodule
