// READS UNDER A WRITE
// Registered after the main block, like the hot-item scenarios, in the full-size builds and in the
// layout-size build of the hot-item scenarios.
`ifndef GCTP_NETLIST

typedef struct {
  string name;
  logic [19:0] base;
  int entries;
  bit writable;
} overlap_target_t;

overlap_target_t overlap_targets[$];

// A unit's host access was open in the cycle the write's data was taken. The core's host buses
// are sampled at the edge of the data handshake, as the unit checkers see them.
bit overlap_watch;
bit overlap_unit_open;

always @(posedge clk) begin
  if (overlap_watch && s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1)
    overlap_unit_open = |(`GCTP_TB_CORE_PATH.host_valid & ~`GCTP_TB_CORE_PATH.host_ack) ||
        |(`GCTP_TB_CORE_PATH.sa_host_valid & ~`GCTP_TB_CORE_PATH.sa_host_ack);
end

task automatic overlap_target(string name, logic [19:0] base, int entries, bit writable);
  overlap_target_t target;
  target.name = name;
  target.base = base;
  target.entries = entries;
  target.writable = writable;
  overlap_targets.push_back(target);
endtask

// Every table and register that a unit answers over a host table bus
task automatic overlap_targets_of_build();
  overlap_target("TERM_SELECT", TabTermSelect, 8 * TERMS, 1);
  overlap_target("TERM_TABLE", TabTermTable, 32 * TERMS, 1);
  overlap_target("ITEM_TERMS", TabItemTerms, ITEMS, 1);
  overlap_target("ITEM_ENABLE", TabItemEnable, ITEMS, 1);
  overlap_target("ITEM_BGMASK", TabItemBgmask, ITEMS, 1);
  overlap_target("BUNCH_GROUP", TabBunchGroup, ORBIT, 1);
  overlap_target("ITEM_OUTPUT", TabItemOutput, ITEMS, 1);
  overlap_target("ITEM_PRESCALE", TabItemPrescale, ITEMS, 1);
  overlap_target("ITEM_PSMODE", TabItemPsmode, ITEMS, 1);
  overlap_target("ITEM_CUT", TabItemCut, ITEMS, 0);
  overlap_target("PS_SEED", RegPsSeed, LANES, 1);
  overlap_target("HOT_THRESH", TabHotThresh, ITEMS, 1);
  overlap_target("HOT_FLAG", RegHotFlag, HotFlagWords, 0);
  overlap_target("HOT_MASK", RegHotMask, HotFlagWords, 0);
`ifdef GCTP_STANDALONE
  overlap_target("SA_CTRL", RegSaCtrl, 1, 0);
  overlap_target("SA_UPSTREAM", RegSaUpstream, 1, 1);
  overlap_target("SA_BUSY_THRESH", RegSaBusyThresh, 1, 0);
  overlap_target("SA_STATUS", RegSaStatus, 1, 0);
  overlap_target("SA_UP_ERRORS", RegSaUpErrors, 1, 0);
  overlap_target("SA_UP_DROPPED", RegSaUpDropped, 1, 0);
  overlap_target("SA_PATTERN_CTRL", RegSaPatternCtrl, 1, 1);
  overlap_target("SA_PATTERN_RANGE", RegSaPatternRange, 1, 1);
  overlap_target("PATTERN", TabPattern, 8 * 256, 1);
`endif
endtask

function automatic logic [19:0] overlap_entry(overlap_target_t target);
  return target.base + 20'(4 * $urandom_range(target.entries - 1, 0));
endfunction

// One of the first eight entries, which the scenario writes before it reads them
function automatic logic [19:0] overlap_known_entry(overlap_target_t target);
  return target.base + 20'(4 * $urandom_range(target.entries < 8 ? target.entries - 1 : 7, 0));
endfunction

// Table accesses are held in the hold window, so every pair starts well clear of it.
task automatic overlap_clear_of_window();
  int x;
  x = u_beam.aligned();
  if (x < 8 || x > ORBIT - 12) wait_crossing(8);
endtask

int overlap_pairs;
int overlap_unit_pairs;
int overlap_unit_of[string];  // pairs of each target with its unit's access open

// One read under a write that is taken `lag` cycles after the read's address handshake. The read
// must still be open at the control port then, and is answered first. The unit's own access
// starts a few cycles after the handshake, so only the later writes are taken while it is open.
task automatic overlap_pair(string name, logic [19:0] read_addr, logic [19:0] write_addr,
                            logic [31:0] data, int lag);
  logic [31:0] value;
  int aw_at, w_at, r_at, b_at;
  overlap_clear_of_window();
  overlap_unit_open = 0;
  overlap_watch = 1;
  u_axil.read_under_write(read_addr, value, write_addr, data, lag, aw_at, w_at, r_at, b_at);
  overlap_watch = 0;
  overlap_pairs++;
  if (!overlap_unit_of.exists(name)) overlap_unit_of[name] = 0;
  if (overlap_unit_open) begin
    overlap_unit_pairs++;
    overlap_unit_of[name]++;
  end
  if (aw_at != lag || w_at != lag)
    tb_error($sformatf("%s read %05h: write handshakes at +%0d and +%0d, expected +%0d", name,
                       read_addr, aw_at, w_at, lag));
  if (r_at <= lag)
    tb_error($sformatf("%s read %05h: RVALID at +%0d, before the write was taken at +%0d", name,
                       read_addr, r_at, lag));
  if (b_at <= r_at)
    tb_error($sformatf("%s read %05h: BVALID at +%0d, not after RVALID at +%0d", name,
                       read_addr, b_at, r_at));
endtask

// Brings the core up and writes the first eight entries of every writable target, so that every
// read has a known answer. Pairs start from crossing 8, past the window of the crossing lock.
task automatic overlap_setup();
  bring_up();
  overlap_targets_of_build();
  u_axil.random_delays = 0;
  wait_crossing(8);
  foreach (overlap_targets[n]) begin
    if (!overlap_targets[n].writable) continue;
    for (int k = 0; k < overlap_targets[n].entries && k < 8; k++)
      host.write(overlap_targets[n].base + 20'(4 * k), $urandom());
  end
endtask

task automatic overlap_finish();
  foreach (overlap_unit_of[name])
    if (overlap_unit_of[name] == 0)
      tb_error($sformatf("no write was taken while a unit read of %s was open", name));
  $display("testbench: %0d reads under a write, %0d with a unit access open as the write was taken",
           overlap_pairs, overlap_unit_pairs);
  u_axil.random_delays = 1;
endtask

// Each unit register and table entry is read with a SCRATCH write taken 1 to 4 cycles after its
// address handshake. The model checks every read, and SCRATCH is read back after each pair.
task automatic scenario_host_overlap();
  logic [31:0] value;
  overlap_setup();
  foreach (overlap_targets[n]) begin
    for (int lag = 1; lag <= 4; lag++) begin
      overlap_pair(overlap_targets[n].name, overlap_known_entry(overlap_targets[n]), RegScratch,
                   $urandom(), lag);
      host.read(RegScratch, value);
    end
  end
  overlap_finish();
endtask
`GCTP_HOT_SCENARIO(host_overlap)

// The same with the write to another entry of the table that is read, so that the unit's next
// access is that write. The written entries are read back at the end.
task automatic scenario_host_overlap_tables();
  logic [31:0] value;
  logic [19:0] written[$];
  overlap_setup();
  foreach (overlap_targets[n]) begin
    if (!overlap_targets[n].writable || overlap_targets[n].entries < 2) continue;
    for (int lag = 1; lag <= 4; lag++) begin
      logic [19:0] read_addr, write_addr;
      read_addr  = overlap_targets[n].base + 20'(4 * (lag % 2));
      write_addr = overlap_entry(overlap_targets[n]);
      if (write_addr == read_addr) write_addr = overlap_targets[n].base + 20'(4 * (1 - lag % 2));
      overlap_pair(overlap_targets[n].name, read_addr, write_addr, $urandom(), lag);
      written.push_back(write_addr);
    end
  end
  foreach (written[n]) begin
    overlap_clear_of_window();
    host.read(written[n], value);
  end
  overlap_finish();
endtask
`GCTP_HOT_SCENARIO(host_overlap_tables)

`endif
