// Deterministic prescales near 2^32, run until their accumulators pass 2^32.
module tb;

  localparam int ITEMS = 16;
  localparam int LANES = ITEMS / 8;
  localparam int LATENCY = 3;
  localparam int GRP_PRESCALE = 4;
  localparam bit [17:0] WORD_PRESCALE = 18'h0D000;
  localparam bit [17:0] WORD_MODE = 18'h0D400;
  localparam longint FULL_EVENTS = 64'd16_777_220;  // 2^24 TBPs and a few more

  logic clk = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic rst_n = 1'b0;
  logic [6:0] blk_swap = '0;
  logic host_valid = 1'b0;
  logic host_write = 1'b0;
  logic [17:0] host_addr = '0;
  logic [31:0] host_wdata = '0;
  wire host_ack;
  wire host_err;
  wire [31:0] host_rdata;
  logic tbp_valid = 1'b0;
  logic [2:0] tbp_slot = '0;
  logic [LANES-1:0] tbp_bits = '0;
  logic tbp_blk_first = 1'b0;
  wire tap_valid;
  wire [2:0] tap_slot;
  wire [LANES-1:0] tap_bits;
  wire tap_blk_first;

  gctp_prescaler #(
      .ITEMS(ITEMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(4'd0),
      .phase_locked(1'b1),
      .blk_swap(blk_swap),
      .host_valid(host_valid),
      .host_write(host_write),
      .host_addr(host_addr),
      .host_wdata(host_wdata),
      .host_ack(host_ack),
      .host_err(host_err),
      .host_rdata(host_rdata),
      .tbp_valid(tbp_valid),
      .tbp_slot(tbp_slot),
      .tbp_bits(tbp_bits),
      .tbp_blk_first(tbp_blk_first),
      .hot_mask_next({ITEMS{1'b0}}),
      .cfg_hot_shift(4'd0),
      .tap_valid(tap_valid),
      .tap_slot(tap_slot),
      .tap_bits(tap_bits),
      .tap_blk_first(tap_blk_first)
  );

  // PRESCALES
  // Q of 2^32 - 1 and 2^32 - 255 first accept on TBP 2^24, where the sum reaches 2^32.
  bit [31:0] prescale[ITEMS];
  bit [32:0] acc[ITEMS];
  longint accepted[ITEMS];
  longint tbps = 0;
  int errors = 0;
  longint events = FULL_EVENTS;

  function automatic void choose_prescales();
    bit [31:0] fixed[8] = '{
        32'hFFFF_FFFF,
        32'hFFFF_FF01,
        32'hFFFF_FF00,
        32'hFFFF_FEFF,
        32'hFFFF_FF80,
        32'h8000_0001,
        32'h8000_0000,
        32'hFFFF_FFFE
    };
    for (int i = 0; i < 8; i++) prescale[i] = fixed[i];
    for (int i = 8; i < ITEMS; i++) prescale[i] = 32'hFFFF_FFFF - $urandom_range(32'h3FF);
  endfunction

  // HOST WRITE
  task automatic host_write_word(bit [17:0] address, bit [31:0] data);
    @(negedge clk);
    host_valid = 1'b1;
    host_write = 1'b1;
    host_addr  = address;
    host_wdata = data;
    do @(posedge clk); while (host_ack !== 1'b1);
    if (host_err !== 1'b0) begin
      $error("host write %h: err %b", address, host_err);
      errors++;
    end
    @(negedge clk);
    host_valid = 1'b0;
  endtask

  // STREAM AND SCOREBOARD
  typedef struct {
    longint stamp;
    int slot;
    bit [LANES-1:0] bits;
  } beat_t;
  beat_t expected[$];
  longint cycle = 0;
  longint beats_checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tap_valid) begin
      if (expected.size() == 0) begin
        $error("TAP beat with none expected");
        errors++;
      end else begin
        automatic beat_t e = expected.pop_front();
        if (cycle - e.stamp != LATENCY || tap_slot != e.slot || tap_bits !== e.bits) begin
          $error("TAP beat slot %0d bits %b after %0d cycles, expected slot %0d bits %b (TBP %0d)",
                 tap_slot, tap_bits, cycle - e.stamp, e.slot, e.bits, tbps);
          errors++;
        end
        beats_checked++;
      end
    end
  end

  // One event of eight beats and an idle cycle. Every item has a TBP.
  task automatic event_beats(bit first);
    if (first) for (int j = 0; j < ITEMS; j++) acc[j] = 0;
    for (int s = 0; s < 8; s++) begin
      bit [LANES-1:0] tap = '0;
      for (int l = 0; l < LANES; l++) begin
        int i = s * LANES + l;
        acc[i] = acc[i] + 33'd256;
        if (acc[i] >= {1'b0, prescale[i]}) begin
          acc[i] = acc[i] - {1'b0, prescale[i]};
          tap[l] = 1'b1;
          accepted[i]++;
        end
      end
      @(negedge clk);
      tbp_valid = 1'b1;
      tbp_slot = 3'(s);
      tbp_bits = '1;
      tbp_blk_first = first;
      expected.push_back('{cycle, s, tap});
    end
    tbps++;
    @(negedge clk);
    tbp_valid = 1'b0;
    tbp_bits  = '0;
  endtask

  initial begin
    void'($value$plusargs("events=%d", events));
    choose_prescales();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < ITEMS; i++) begin
      host_write_word(WORD_PRESCALE + 18'(i), prescale[i]);
      host_write_word(WORD_MODE + 18'(i), 32'd1);
    end

    // the new bank takes effect on the first event of a block
    @(negedge clk);
    blk_swap = 7'd1 << GRP_PRESCALE;
    repeat (4) @(negedge clk);
    event_beats(1);
    blk_swap = '0;
    tbps = 1;
    for (longint n = 1; n < events; n++) begin
      event_beats(0);
      if (n % 2_000_000 == 0) $display("[prescaler] %0d TBPs per item", n);
    end
    repeat (LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%0d TAP beats never came", expected.size());
      errors++;
    end

    // after K TBPs exactly floor(K / P) with P = Q / 256
    for (int i = 0; i < ITEMS; i++) begin
      automatic longint want = (events * 256) / longint'(prescale[i]);
      $display("[prescaler] item %0d prescale %h: %0d of %0d TBPs accepted, accumulator %h", i,
               prescale[i], accepted[i], events, acc[i]);
      if (accepted[i] != want) begin
        $error("item %0d: %0d accepted, floor(K/P) is %0d", i, accepted[i], want);
        errors++;
      end
    end
    if (events >= FULL_EVENTS && accepted[0] == 0) begin
      $error("no accumulator passed 2^32");
      errors++;
    end
    $display("[prescaler] %0d TBPs per item, %0d TAP beats checked, %0d errors", events,
             beats_checked, errors);
    if (errors == 0 && beats_checked > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
