module gctp_tb_upstream
  import gctp_tb_pkg::*;
(
    input  logic        clk,
    input  logic        busy_out,
    output logic        s_tw_in_valid,
    output logic [15:0] s_tw_in_data
);
  // SETTINGS
  int link_tw = 0;  // cycles from its m_tw_valid to s_tw_in_valid
  int link_busy = 0;  // cycles from busy_out to its busy_in
  int bcr_crossing = 0;
  int ecr_crossing = 100;
  int l1a_rate = 0;  // L1As wanted per 65,536 crossings
  int deadtime = 0;
  bit obey_busy = 1;
  logic [7:0] type_mask = 8'hFF;  // trigger types are random nonzero values under this mask

  // COMMANDS
  bit ecr_request;  // an ECR on the next event numbered ecr_crossing
  int drop_words;  // words left out on the link
  int bad_type_words;  // words without L1A sent with a nonzero trigger type
  int double_words;  // words followed by another 2 to 6 cycles later, in this crossing or the next
  int stray_bcr_crossing = -1;  // a second BCR on the event of this number
  int stray_bcrs;  // stray BCRs left to send, one per orbit
  bit stopped;

  // STATE
  // Event m leaves as a word at phase 0 of its crossing m + 8, which the link delivers at edge
  // origin + 10 (m + 8) + link_tw. Its decision uses the busy level of the edge that ends phase 8
  // of crossing m + 1 behind the busy link, which is busy_out at edge origin + 10 m + 19 - link_busy.
  bit running;
  longint origin;
  int first_number;  // crossing number of event 0
  longint last_l1a = -(longint'(1) << 40);
  logic [15:0] decided[longint];
  longint second_at = -1;
  logic [15:0] second_word;
  logic valid_logged;
  logic [15:0] data_logged;

  // STATISTICS
  int l1as;
  int busy_vetoes;
  int deadtime_vetoes;
  int ecrs;
  int bcrs;
  int dropped;
  int malformed;

  initial begin
    s_tw_in_valid = 0;
    s_tw_in_data  = '0;
    valid_logged  = 0;
    data_logged   = '0;
  end

  task automatic log_start();
    $fdisplay(stim_fd, "U 0 0 0000");
  endtask

  // Starts the upstream clock so that event 0 is numbered `number` and its phase 0 is at `at_edge`.
  task automatic start(longint at_edge, int number);
    origin = at_edge;
    first_number = number;
    decided.delete();
    last_l1a = -(longint'(1) << 40);
    running  = 1;
  endtask

  function automatic int number_of(longint m);
    return int'((longint'(first_number) + m) % ORBIT);
  endfunction

  function automatic logic [15:0] decide(longint m);
    logic [15:0] word;
    bit wanted;
    int x;
    x = number_of(m);
    word = '0;
    wanted = l1a_rate >= 65536 || (l1a_rate > 0 && $urandom_range(65535, 0) < l1a_rate);
    if (wanted && obey_busy && busy_out !== 1'b0) begin
      busy_vetoes++;
    end else if (wanted && m - last_l1a <= deadtime) begin
      deadtime_vetoes++;
    end else if (wanted) begin
      logic [7:0] kind;
      do kind = 8'($urandom()) & type_mask; while (kind == 0 && type_mask != 0);
      word[0] = 1'b1;
      word[10:3] = kind;
      last_l1a = m;
      l1as++;
    end
    if (x == bcr_crossing) begin
      word[11] = 1'b1;
      bcrs++;
    end
    if (stray_bcrs > 0 && x == stray_bcr_crossing) begin
      word[11] = 1'b1;
      stray_bcrs--;
    end
    if (ecr_request && x == ecr_crossing) begin
      word[12] = 1'b1;
      ecr_request = 0;
      ecrs++;
    end
    return word;
  endfunction

  always @(posedge clk) begin
    logic valid_next;
    logic [15:0] data_next;
    longint edge_next, slot;
    valid_next = 1'b0;
    data_next  = s_tw_in_data;
    edge_next  = cycle + 1;

    // DECISION
    if (running) begin
      slot = cycle - origin - 19 + link_busy;
      if (slot >= 0 && slot % 10 == 0) decided[slot/10] = decide(slot / 10);
    end

    // WORD OUT OF THE LINK
    if (running) begin
      slot = edge_next - origin - link_tw;
      if (slot >= 0 && slot % 10 == 0) begin
        longint m;
        logic [15:0] word;
        m = slot / 10 - 8;
        word = '0;
        if (m >= 0) begin
          if (decided.exists(m)) word = decided[m];
          decided.delete(m);
        end
        if (bad_type_words > 0 && !word[0]) begin
          word[10:3] = 8'($urandom_range(255, 1));
          bad_type_words--;
          malformed++;
        end
        if (stopped) begin
        end else if (drop_words > 0) begin
          drop_words--;
          dropped++;
        end else begin
          valid_next = 1'b1;
          data_next  = word;
          if (double_words > 0) begin
            double_words--;
            malformed++;
            second_at   = edge_next + $urandom_range(6, 2);
            second_word = $urandom_range(1, 0) ? word : 16'($urandom()) & 16'hF8FE;
          end
        end
      end
      if (edge_next == second_at) begin
        valid_next = 1'b1;
        data_next  = second_word;
        second_at  = -1;
      end
    end

    s_tw_in_valid <= valid_next;
    s_tw_in_data  <= data_next;
    if (valid_next !== valid_logged || data_next !== data_logged)
      $fdisplay(stim_fd, "U %0d %0d %h", edge_next, valid_next, data_next);
    valid_logged = valid_next;
    data_logged  = data_next;
  end
endmodule
