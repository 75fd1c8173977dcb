// Per-bunch TAV assertions of the conservation proof, for simulation.
module gctp_bunch_tav_props_chk #(
    parameter int ITEMS = 1024,
    parameter int ORBIT = 3564
) (
    input logic clk,
    input logic rst_n,

    // SCHEDULE AND EVENTS
    input logic [3:0] phase,
    input logic phase_locked,
    input logic [11:0] xing_bcid,
    input logic blk_parity,
    input logic dec_valid,
    input logic dec_blk_first,

    // TAV STREAM
    input logic tav_valid,
    input logic [2:0] tav_slot,
    input logic [ITEMS/8-1:0] tav_bits,

    // CLOSED-SET READS
    input logic tav_rd_valid,
    input logic [$clog2(ITEMS/2)-1:0] tav_rd_pair,
    input logic [11:0] tav_rd_bin,
    input logic tav_rd_ack,
    input logic [63:0] tav_rd_data,
    input logic tav_closed_ready,

    // BANK WRITES
    input logic [4*(ITEMS/8)/((ITEMS/8 < 4) ? ITEMS/8 : 4)-1:0] bank_write,
    input logic [$clog2(4*ORBIT)-1:0] bank_write_addr_even,
    input logic [$clog2(4*ORBIT)-1:0] bank_write_addr_odd,
    input logic [8*ITEMS-1:0] bank_write_data
);

  `include "gctp_defs.vh"

  localparam int LANES = ITEMS / 8;
  localparam int BINS = (LANES < 4) ? LANES : 4;  // bins per word
  localparam int GROUPS = LANES / BINS;  // words per slot
  localparam int BANKS = 2 * GROUPS;  // banks per set
  localparam int PAIRS = ITEMS / 2;
  localparam int PAIR_W = $clog2(PAIRS);

  // Checks start two cycles after reset.
  logic [1:0] armed_reg;

  always_ff @(posedge clk) armed_reg <= {armed_reg[0], rst_n};

  wire checks_off = !rst_n || armed_reg != 2'b11;

  // EVENT FRAME
  // Crossing number and parity of event c are taken at phase 9 of crossing c, its event flags at
  // phase 9 of crossing c+2, and its TAV beats arrive in crossing c+3.
  wire xend = phase_locked && phase == 4'd9;

  logic [3:1] parity_hist;
  logic [3:1][11:0] bcid_hist;
  logic valid_reg;  // event c-3 in crossing c
  logic first_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_hist <= '0;
      bcid_hist   <= '0;
      valid_reg   <= 1'b0;
      first_reg   <= 1'b0;
    end else if (xend) begin
      parity_hist <= {parity_hist[2:1], blk_parity};
      bcid_hist   <= {bcid_hist[2:1], xing_bcid};
      valid_reg   <= dec_valid;
      first_reg   <= dec_valid && dec_blk_first;
    end
  end

  wire event_parity = parity_hist[3];
  wire [11:0] event_bcid = bcid_hist[3];
  wire changeover = phase_locked && phase == 4'd0 && valid_reg && first_reg;

  // REFERENCE BINS
  // Every bin of the latest block of each parity. A row that no event of the block has visited
  // holds zero, which its flag stands for, so a new block clears only the flags. A new block's
  // set opens in phase 0 of local crossing n0+3, ahead of the beats of event n0.
  int unsigned ref_bin[2][ORBIT][ITEMS];
  bit visited[2][ORBIT];
  bit open_set;

  function automatic int unsigned expected(bit set, int bcid, int item);
    if (bcid >= ORBIT || item >= ITEMS || !visited[set][bcid]) return 0;
    return ref_bin[set][bcid][item];
  endfunction

  // Closed-set reads in flight
  logic [GCTP_TAV_RD_LATENCY:1] rq_valid;
  logic [GCTP_TAV_RD_LATENCY:1] rq_ready;
  logic [GCTP_TAV_RD_LATENCY:1][PAIR_W-1:0] rq_pair;
  logic [GCTP_TAV_RD_LATENCY:1][11:0] rq_bin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_valid <= '0;
      rq_ready <= '0;
    end else begin
      rq_valid <= {rq_valid[GCTP_TAV_RD_LATENCY-1:1], tav_rd_valid};
      rq_ready <= {
        rq_ready[GCTP_TAV_RD_LATENCY-1:1] & {(GCTP_TAV_RD_LATENCY - 1) {tav_closed_ready}},
        tav_closed_ready
      };
      rq_pair <= {rq_pair[GCTP_TAV_RD_LATENCY-1:1], tav_rd_pair};
      rq_bin <= {rq_bin[GCTP_TAV_RD_LATENCY-1:1], tav_rd_bin};
    end
  end

  wire answer_checked = rq_valid[GCTP_TAV_RD_LATENCY] && rq_ready[GCTP_TAV_RD_LATENCY] &&
      tav_closed_ready;

  // A cycle's writes and answer are compared with the bins before its own beat is counted, because
  // they carry the beats of earlier cycles only. The comparison is made at the edge that ends the
  // cycle and checked at the next edge.
  bit write_ok;
  bit read_ok;
  int write_item;
  int write_bcid;
  int unsigned write_got;
  int unsigned write_want;
  int unsigned read_want[2];
  int read_pair;
  int read_bcid;
  logic [63:0] read_got;

  always @(posedge clk) begin
    write_ok = 1'b1;
    read_ok  = 1'b1;
    if (!rst_n) begin
      open_set   = 1'b0;
      visited[0] = '{default: 0};
      visited[1] = '{default: 0};
    end else begin
      // BANK WRITES
      // Every word written holds, for each of its bins, the count of the bin in the set's block
      // up to the beat it carries. A TAV that reaches another bin or set, a lost TAV and a stale
      // start all show here, before any read.
      for (int bank = 0; bank < 2 * BANKS && bank_write != '0; bank++) begin
        if (bank_write[bank]) begin
          bit set;
          int group;
          int slot_parity;
          int addr;
          set = 1'(bank / BANKS);
          group = (bank % BANKS) / 2;
          slot_parity = bank % 2;
          addr = slot_parity ? int'(bank_write_addr_odd) : int'(bank_write_addr_even);
          for (int j = 0; j < BINS; j++) begin
            int item;
            int unsigned got;
            item = (2 * (addr % 4) + slot_parity) * LANES + BINS * group + j;
            got  = bank_write_data[32*(BINS*(2*group+slot_parity)+j)+:32];
            if (addr / 4 >= ORBIT || got != expected(set, addr / 4, item)) begin
              if (write_ok) begin
                write_item = item;
                write_bcid = addr / 4;
                write_got  = got;
                write_want = expected(set, addr / 4, item);
              end
              write_ok = 1'b0;
            end
          end
        end
      end

      // ANSWERS
      if (answer_checked) begin
        int pair;
        int bcid;
        int unsigned want[2];
        pair = int'(rq_pair[GCTP_TAV_RD_LATENCY]);
        bcid = int'(rq_bin[GCTP_TAV_RD_LATENCY]);
        for (int h = 0; h < 2; h++) begin
          want[h] = (pair >= PAIRS) ? 0 : expected(!open_set, bcid, 2 * pair + h);
        end
        if (tav_rd_data != {want[1], want[0]}) begin
          read_ok   = 1'b0;
          read_pair = pair;
          read_bcid = bcid;
          read_got  = tav_rd_data;
          read_want = want;
        end
      end

      // COUNTING
      if (changeover) begin
        open_set = event_parity;
        visited[event_parity] = '{default: 0};
      end
      if (phase_locked && tav_valid && valid_reg && event_bcid < ORBIT) begin
        if (!visited[event_parity][event_bcid]) begin
          ref_bin[event_parity][event_bcid] = '{default: 0};
          visited[event_parity][event_bcid] = 1'b1;
        end
        for (int l = 0; l < LANES && tav_bits != '0; l++) begin
          if (tav_bits[l]) ref_bin[event_parity][event_bcid][tav_slot*LANES+l]++;
        end
      end
    end
  end

  a_tav_write_conserves :
  assert property (@(posedge clk) disable iff (checks_off) write_ok)
  else
    $error(
        "a_tav_write_conserves: bin of item %0d at crossing %0d written as %0d, its block counted %0d",
        write_item,
        write_bcid,
        write_got,
        write_want
    );

  // CLOSED-SET READS
  // The answer of a read comes exactly GCTP_TAV_RD_LATENCY cycles after it and, while the closed
  // set stays ready from the request to the answer, returns the closed block's counts.
  a_tav_rd_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      tav_rd_valid |-> ##GCTP_TAV_RD_LATENCY tav_rd_ack)
  else $error("a_tav_rd_latency: no answer %0d cycles after a read", GCTP_TAV_RD_LATENCY);

  a_tav_rd_unasked :
  assert property (@(posedge clk) disable iff (checks_off) tav_rd_ack |-> $past(
      tav_rd_valid, GCTP_TAV_RD_LATENCY
  ))
  else $error("a_tav_rd_unasked: an answer without a read");

  a_tav_closed_read :
  assert property (@(posedge clk) disable iff (checks_off) read_ok)
  else
    $error(
        "a_tav_closed_read: pair %0d at crossing %0d reads %h, the closed block counted %h",
        read_pair,
        read_bcid,
        read_got,
        {
          read_want[1], read_want[0]
        }
    );

  // The closed set is ready from the first change-over after reset, except in the cycle after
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
  assert property (@(posedge clk) disable iff (checks_off)
      tav_closed_ready == (opened_reg && !changeover_reg))
  else $error("a_tav_closed_ready: ready is %0d", tav_closed_ready);

endmodule

bind gctp_bunch_tav gctp_bunch_tav_props_chk #(
    .ITEMS(ITEMS),
    .ORBIT(ORBIT)
) u_bunch_tav_props_chk (.*);
