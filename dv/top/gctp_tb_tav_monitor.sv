module gctp_tb_tav_monitor #(
    parameter int ITEMS = 1024,
    parameter int ORBIT = 3564,
    parameter int LANES = ITEMS / 8,
    parameter int WIDTH = (LANES < 4) ? LANES : 4,  // bins per word
    parameter int GROUPS = LANES / WIDTH,  // words per slot
    parameter int ADDR_W = $clog2(4 * ORBIT)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [          4*GROUPS-1:0]   bank_write,
    input logic [            ADDR_W-1:0]   bank_write_addr_even,
    input logic [            ADDR_W-1:0]   bank_write_addr_odd,
    input logic [2*GROUPS*32*WIDTH-1:0]    bank_write_data,
    input logic [             ORBIT-1:0]   written0_reg,
    input logic [             ORBIT-1:0]   written1_reg
);
  import gctp_tb_pkg::*;

  typedef logic [32*WIDTH-1:0] word_t;

  // SPARSE COPY OF BOTH SETS
  // Only words written non-zero are kept, under bank * 4 * ORBIT + address, so the copy follows
  // the TAV rate and not the size of a set.
  word_t words0[int];
  word_t words1[int];
  int open_set;
  longint changeover;  // cycle of the first write of the open set
  longint writes;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && |bank_write === 1'b1) begin
      for (int set = 0; set < 2; set++)
      for (int bank = 0; bank < 2 * GROUPS; bank++)
      if (bank_write[2*GROUPS*set+bank]) begin
        int key;
        word_t data;
        key = bank * 4 * ORBIT + int'((bank % 2) ? bank_write_addr_odd : bank_write_addr_even);
        data = bank_write_data[32*WIDTH*bank+:32*WIDTH];
        if (set == 0) begin
          if (data == '0) words0.delete(key);
          else words0[key] = data;
        end else begin
          if (data == '0) words1.delete(key);
          else words1[key] = data;
        end
        if (set != open_set) changeover = cycle;
        open_set = set;
        writes++;
      end
    end
  end

  // KEY DECODE
  function automatic int item_of(int key, int lane);
    int bank, address, slot;
    bank = key / (4 * ORBIT);
    address = key % (4 * ORBIT);
    slot = 2 * (address % 4) + bank % 2;
    return slot * LANES + WIDTH * (bank / 2) + lane;
  endfunction

  function automatic int bin_of(int key);
    return (key % (4 * ORBIT)) / 4;
  endfunction

  function automatic int key_of(int item, int bin);
    int slot, lane;
    slot = item / LANES;
    lane = item % LANES;
    return (2 * (lane / WIDTH) + slot % 2) * 4 * ORBIT + 4 * bin + slot / 2;
  endfunction

  function automatic bit written(int set, int bin);
    return (set == 0) ? written0_reg[bin] : written1_reg[bin];
  endfunction

  function automatic int closed_set();
    return 1 - open_set;
  endfunction

  // The bin as the closed set holds it: zero in a row whose flag is clear.
  function automatic logic [31:0] bin_value(int set, int item, int bin);
    int key;
    word_t data;
    if (item >= ITEMS || bin >= ORBIT || !written(set, bin)) return 0;
    key = key_of(item, bin);
    data = '0;
    if (set == 0 && words0.exists(key)) data = words0[key];
    if (set == 1 && words1.exists(key)) data = words1[key];
    return data[32*((item%LANES)%WIDTH)+:32];
  endfunction

  // The beat of item pair `pair` at crossing `bin`, as the monitoring port must return it.
  function automatic logic [63:0] pair_value(int set, int pair, int bin);
    return {bin_value(set, 2 * pair + 1, bin), bin_value(set, 2 * pair, bin)};
  endfunction

  // DUMP
  // Writes TVD <cycle> <item> <bin> <value> for every non-zero bin of the closed set and TVE
  // <cycle> <lines>, and returns each item's sum over its bins and the rows holding a count.
  task automatic dump(output longint unsigned sums[ITEMS], output bit row_counted[ORBIT],
                      output int lines);
    int set;
    set   = closed_set();
    lines = 0;
    for (int i = 0; i < ITEMS; i++) sums[i] = 0;
    for (int b = 0; b < ORBIT; b++) row_counted[b] = 0;
    if (set == 0) begin
      foreach (words0[key]) dump_word(set, key, words0[key], sums, row_counted, lines);
    end else begin
      foreach (words1[key]) dump_word(set, key, words1[key], sums, row_counted, lines);
    end
    $fdisplay(out_fd, "TVE %0d %0d", cycle, lines);
  endtask

  task automatic dump_word(int set, int key, word_t data, ref longint unsigned sums[ITEMS],
                           ref bit row_counted[ORBIT], ref int lines);
    int bin;
    bin = bin_of(key);
    if (!written(set, bin)) return;
    for (int j = 0; j < WIDTH; j++) begin
      logic [31:0] value;
      int item;
      value = data[32*j+:32];
      if (value == 0) continue;
      item = item_of(key, j);
      $fdisplay(out_fd, "TVD %0d %0d %0d %08h", cycle, item, bin, value);
      sums[item] += value;
      row_counted[bin] = 1;
      lines++;
    end
  endtask
endmodule

`ifndef GCTP_NETLIST
bind gctp_bunch_tav gctp_tb_tav_monitor #(
    .ITEMS(gctp_tb_pkg::ITEMS),
    .ORBIT(gctp_tb_pkg::ORBIT)
) u_tb_tav_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .bank_write(bank_write),
    .bank_write_addr_even(bank_write_addr_even),
    .bank_write_addr_odd(bank_write_addr_odd),
    .bank_write_data(bank_write_data),
    .written0_reg(written0_reg),
    .written1_reg(written1_reg)
);
`endif
