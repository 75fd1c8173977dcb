localparam int ModeSparse = 6;
localparam int ModeOnes = 7;
localparam int ModeDirect = 8;

// RANDOM IMAGES
function automatic logic [255:0] random_table(int density);
  logic [255:0] value;
  for (int w = 0; w < 8; w++) begin
    logic [31:0] word;
    case (density)
      0: word = $urandom() & $urandom();
      1: word = $urandom();
      2: word = $urandom() | $urandom();
      default: word = $urandom() | $urandom() | $urandom();
    endcase
    value[32*w+:32] = word;
  end
  return value;
endfunction

function automatic int random_input();
  case ($urandom_range(
      19, 0
  ))
    0, 1: return 384 + $urandom_range(9, 0);  // generators and calibration
    2: return 394 + $urandom_range(117, 0);  // reserved and unused selects read zero
    default: return $urandom_range(383, 0);
  endcase
endfunction

function automatic int random_prescale();
  case ($urandom_range(
      11, 0
  ))
    0: return 0;
    1: return $urandom_range(255, 1);
    2, 3: return 256;
    4: return 384;
    5: return 1856;
    6: return 256 * $urandom_range(20, 2) + $urandom_range(255, 0);
    7: return 256 * 1000;
    8: return $urandom_range(3000, 257);
    default: return 512;
  endcase
endfunction

// A random trigger menu of `items` items over `terms` terms, with random registers.
task automatic random_image(int items, int terms, bit errors_masked = 0);
  int term_ids[$];
  if (terms > TERMS) terms = TERMS;
  if (items > ITEMS) items = ITEMS;
  image_clear();
  for (int n = 0; n < terms; n++) begin
    int t;
    do t = $urandom_range(TERMS - 1, 0); while (t inside {term_ids});
    term_ids.push_back(t);
    for (int k = 0; k < 8; k++) term_sel[t][k] = ($urandom_range(3, 0) == 0) ? 511 : random_input();
    term_tab[t] = random_table($urandom_range(3, 1));
  end
  for (int n = 0; n < items; n++) begin
    int i, used;
    do i = $urandom_range(ITEMS - 1, 0); while (item_en[i] != 0);
    item_en[i] = $urandom_range(15, 1);
    used = 0;
    for (int k = 0; k < 4; k++) item_terms[i] |= term_ids[$urandom_range(terms-1, 0)] << (8 * k);
    item_bg[i] = ($urandom_range(9, 0) == 0) ? 0 : (1 | ($urandom() & 16'hFFFE));
    item_out[i] = $urandom_range(3, 0) | (($urandom_range(9, 0) != 0) << 2) |
        ($urandom_range(255, 0) << 8);
    item_ps[i] = random_prescale();
    item_mode[i] = $urandom_range(1, 0);
  end
  for (int l = 0; l < LANES; l++) ps_seed[l] = ($urandom_range(15, 0) == 0) ? 0 : $urandom();
  for (int n = 0; n < ORBIT; n++) bg_map[n] = 1 | ($urandom() & $urandom() & 16'hFFFE);
  for (int p = 0; p < IN_PORTS; p++) begin
    align_cfg[p] = $urandom_range(63, 0) | ($urandom_range(ORBIT - 1, 0) << 8) |
        ((errors_masked | $urandom_range(1, 0)) << 24);
    align_mask[p] = ($urandom_range(3, 0) == 0) ? $urandom() : 32'hFFFF_FFFF;
  end
  for (int g = 0; g < 4; g++) begin
    rgen_seed[g]   = ($urandom_range(7, 0) == 0) ? 0 : $urandom();
    rgen_thresh[g] = $urandom_range(24'h3FFFFF, 0);
  end
  for (int j = 0; j < 2; j++) begin
    pgen_period[j] = ($urandom_range(5, 0) == 0) ? 0 : $urandom_range(400, 1);
    pgen_start[j]  = $urandom_range(ORBIT - 1, 0);
  end
  for (int q = 0; q < PARTS; q++) begin
    part_ctrl[q] = ($urandom_range(1, 0) << 1) | ($urandom_range(1, 0) << 2) |
        ($urandom_range(15, 0) << 4);
    part_busy[q] = $urandom() & $urandom();
    part_deadtime[q] = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(8, 1);
    for (int b = 0; b < 4; b++)
    part_bucket[q][b] = $urandom_range(8, 1) | ($urandom_range(400, 1) << 16);
  end
  port_part[0] = $urandom();
  port_part[1] = $urandom();
  cal_ctrl = $urandom_range(15, 0) | ($urandom_range(1, 0) << 8);
  cal_turn = $urandom_range(2, 1);
  cal_turn |= $urandom_range(cal_turn - 1, 0) << 16;
  cal_enable = $urandom();
  for (int n = 0; n < ORBIT; n++) if ($urandom_range(7, 0) == 0) bg_map[n][cal_ctrl&15] = 1;
endtask

task automatic random_links(bit with_errors);
  for (int p = 0; p < IN_PORTS; p++) begin
    case ($urandom_range(
        5, 0
    ))
      0: u_beam.mode[p] = ModeOnes;
      1: u_beam.mode[p] = ModeSparse;
      default: u_beam.mode[p] = $urandom_range(3, 1);
    endcase
  end
  if (with_errors) begin
    u_beam.tag_rate = 300;
    u_beam.parity_rate = 300;
    u_beam.missing_rate = 300;
    u_beam.overrun_rate = 300;
  end
endtask

task automatic all_links(int mode);
  for (int p = 0; p < IN_PORTS; p++) u_beam.mode[p] = mode;
endtask

// Item i of partition q fires on every crossing through input 0 (port 0 is all ones).
task automatic always_on_items(int per_partition, int prescale = 256);
  image_wire_term(0, 0);
  for (int q = 0; q < PARTS; q++)
    for (int n = 0; n < per_partition; n++) image_item(q * 64 + n, 0, q, 1 << n, prescale);
endtask

task automatic ports_round_robin();
  for (int r = 0; r < TW_PORTS; r++) set_port_partition(r, r % PARTS);
endtask

// REGISTER ACCESS CHECKS
task automatic register_checks();
  logic [31:0] value;
  host.read(RegId, value);
  host.read(RegBuild, value);
  host.write(RegScratch, $urandom());
  host.write(RegScratch, $urandom(), 4'($urandom_range(15, 0)));
  host.read(RegScratch, value);
  host.write_and_read(RegScratch, $urandom(), value);
  host.write(RegIrqMask, $urandom(), 4'b0011);
  host.read(RegIrqMask, value);
  host.write(RegLbOrbits, $urandom_range(3, 1));
  host.read(RegLbOrbits, value);
  host.write(RegEcrPeriod + 20'h10 * $urandom_range(3, 0), $urandom());
  host.read(RegEcrPeriod, value);
  host.read(RegEcrGuard + 20'h30, value);
  host.read(20'h00014, value);  // unmapped
  host.read(20'h0FFFC, value);
  host.read(20'h12000, value);  // beyond the terms
  host.read(20'h437B0, value);  // beyond the orbit
  host.read(20'h50000, value);  // pattern generator, stand-alone only
  host.write(20'h00014, $urandom());
  host.write(RegId, $urandom());
  host.write(RegOrbitNumber, $urandom());
  host.write(TabItemCut + 4 * $urandom_range(ITEMS - 1, 0), $urandom());
  host.read(RegAlignCfg + 20'h10 * $urandom_range(IN_PORTS - 1, 0), value);
  host.read(RegPartBucket + 20'h40 * $urandom_range(3, 0) + 4 * $urandom_range(3, 0), value);
  host.read(RegPortPartition + 4, value);
  host.read(RegCalTurn, value);

  // seeds and histogram selects read back as written, also after a swap
  for (int n = 0; n < 3; n++) host.read(RegPsSeed + 4 * $urandom_range(LANES - 1, 0), value);
  host.write(RegHistSel + 4 * $urandom_range(47, 0), $urandom());
  for (int n = 0; n < 3; n++) host.read(RegHistSel + 4 * $urandom_range(47, 0), value);
endtask

task automatic status_checks();
  logic [31:0] value;
  host.read(RegOrbitNumber, value);
  host.read(RegLbNumber, value);
  host.read(RegLbStatus, value);
  host.read(RegTimStatus, value);
  host.read(RegEarlyOrbits, value);
  host.read(RegMissingOrbits, value);
  host.read(RegRelocks, value);
  host.read(RegCrossing, value);
  for (int q = 0; q < PARTS; q++) host.read(RegL1id + 20'h10 * q, value);
endtask

task automatic align_error_checks();
  logic [31:0] value;
  for (int p = 0; p < IN_PORTS; p++) begin
    host.read(RegAlignErrors0 + 20'h10 * p, value);
    host.read(RegAlignErrors1 + 20'h10 * p, value);
  end
endtask

// Reads the sticky flags and the aligner counters, clears some flags and reads them again.
task automatic flag_checks(logic [31:0] status_clear, logic [31:0] errflags_clear);
  logic [31:0] value;
  host.read(RegStatus, value);
  host.read(RegAlignErrflags, value);
  align_error_checks();
  host.write(RegStatus, status_clear);
  host.write(RegAlignErrflags, errflags_clear);
  host.read(RegStatus, value);
  host.read(RegAlignErrflags, value);
endtask

// One access of a kind the hold window holds: a seed, a histogram select, a map word, a table read.
task automatic held_kind_access(int kind);
  logic [31:0] value;
  case (kind % 4)
    0: host.write(RegPsSeed + 4 * $urandom_range(LANES - 1, 0), $urandom());
    1: host.write(RegHistSel + 4 * $urandom_range(47, 0), $urandom());
    2: host.write(TabBunchGroup + 4 * $urandom_range(ORBIT - 1, 0), $urandom());
    default: host.read(TabItemEnable + 4 * $urandom_range(ITEMS - 1, 0), value);
  endcase
endtask

// Accesses back to back across the start and the end of the hold window, at a random phase. The
// first access at the end is taken in two cycles after its phase, so inside crossing 5 at the
// latest, and the ones after it meet the end of the window. The random bus delays are off to keep
// that timing.
task automatic window_edge_accesses(int orbits);
  bit keep;
  keep = u_axil.random_delays;
  u_axil.random_delays = 0;
  for (int n = 0; n < orbits; n++) begin
    wait_crossing(ORBIT - 5, $urandom_range(9, 0));
    for (int k = 0; k < 4; k++) held_kind_access(k);
    wait_crossing(5, $urandom_range(7, 0));
    for (int k = 0; k < 3; k++) held_kind_access(k + 1);
  end
  u_axil.random_delays = keep;
endtask

task automatic link_errors(int rate);
  u_beam.tag_rate = rate;
  u_beam.parity_rate = rate;
  u_beam.missing_rate = rate;
  u_beam.overrun_rate = rate;
endtask

`ifndef GCTP_STANDALONE
// SCENARIOS
// Scenarios that test host table writes (swap_all, shadow_rewrite, late_release, sa_random) start
// with bring_up() and write every table through the control port. The others build their image
// first and start with bring_up_preloaded(), which puts the RAM tables in through the back door.
task automatic scenario_latency();
  // Item i is the AND of terms i mod 32 and 32 + i div 32; each term reads one input.
  image_clear();
  all_links(5);
  for (int t = 0; t < 64; t++) image_wire_term(t, (t * 6) % 384);
  for (int i = 0; i < ITEMS; i++) begin
    image_item(i, (i % 32) | (32 + i / 32) << 8, i / 256, (i * 37) % 256);
    item_en[i] = 3;
  end
  for (int p = 0; p < IN_PORTS; p++)
    align_cfg[p] = $urandom_range(63, 0) | $urandom_range(ORBIT - 1, 0) << 8;
  for (int r = 0; r < TW_PORTS; r++) set_port_partition(r, $urandom_range(3, 0));
  bring_up_preloaded();
  load(GrpAll);
  wait_orbits(1);

  // new delays, port partitions and inputs
  for (int t = 0; t < 64; t++) image_wire_term(t, (t * 6 + 129) % 384);
  for (int p = 0; p < IN_PORTS; p++)
    align_cfg[p] = $urandom_range(63, 0) | $urandom_range(ORBIT - 1, 0) << 8;
  align_cfg[0] = 0;
  align_cfg[1] = 63;
  for (int r = 0; r < TW_PORTS; r++) set_port_partition(r, (r + 1) % 4);
  push_term_selects(1);
  load(GrpRegs | GrpTermSelect);
  wait_orbits(1);

  // items move to other partitions with new trigger types
  for (int i = 0; i < ITEMS; i++) item_out[i] = ((i / 256 + 1) % 4) | 4 | ((i * 53 + 7) % 256) << 8;
  for (int p = 0; p < IN_PORTS; p++) align_cfg[p] = $urandom_range(63, 0);
  load(GrpRegs | GrpItem);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(latency)

task automatic scenario_bunch_groups();
  image_clear();
  all_links(1);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  image_wire_term(1, 40);
  for (int i = 0; i < 64; i++) begin
    image_item(i * 16, i % 2, i % 4, 1 << (i % 8));
    case (i % 8)
      0: item_bg[i*16] = 0;
      1: item_bg[i*16] = 1 << $urandom_range(15, 0);
      2: item_bg[i*16] = 16'hFFFF;
      default: item_bg[i*16] = $urandom();
    endcase
  end
  for (int n = 0; n < ORBIT; n++) begin
    bg_map[n] = $urandom();
    bg_map[n][0] = (n % 7) == 0;
    bg_map[n][1] = (n >= 100 && n < 148);
    bg_map[n][2] = 0;
    bg_map[n][15] = (n == 0 || n == 1 || n == ORBIT - 1);
  end
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  wait_orbits(1);
  for (int n = 0; n < ORBIT; n++) bg_map[n] = ~bg_map[n];
  load(GrpBunchGroup);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(bunch_groups)

task automatic scenario_prescale();
  int values[8] = '{256, 384, 1856, 256000, 128, 257, 2560, 0};
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  for (int q = 0; q < PARTS; q++)
    for (int n = 0; n < 8; n++) begin
      int i;
      i = n * 128 + q * 17 + n;  // one item in every slot
      image_item(i, 0, q, 1 << n, values[n], q % 2);
    end
  ps_seed[17] = 0;
  ps_seed[18] = 0;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  wait_orbits(2);
endtask
`GCTP_SCENARIO(prescale)

task automatic scenario_prescale_switch();
  int sets[3][4] = '{'{384, 256, 1856, 2560}, '{1000, 256000, 257, 300}, '{256, 700, 384, 512}};
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(4);
  for (int q = 0; q < PARTS; q++) for (int n = 0; n < 4; n++) item_mode[q*64+n] = n % 2;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  for (int s = 0; s < 3; s++) begin
    wait_cycles($urandom_range(20000, 1000));
    for (int q = 0; q < PARTS; q++)
    for (int n = 0; n < 4; n++) begin
      item_ps[q*64+n]   = sets[s][(n+q)%4];
      item_mode[q*64+n] = (n + s) % 2;
    end
    for (int l = 0; l < LANES; l++) ps_seed[l] = $urandom();
    load(GrpPrescale);
  end
  wait_orbits(1);
endtask
`GCTP_SCENARIO(prescale_switch)

task automatic scenario_deadtime();
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(2);
  part_deadtime[0] = 0;
  part_deadtime[1] = 1;
  part_deadtime[2] = 65535;
  part_deadtime[3] = 5;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  wait_orbits(1);
  part_deadtime[3] = 1;
  part_deadtime[0] = 2;
  load(GrpRegs);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(deadtime)

task automatic scenario_buckets();
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_bucket[0][0] = 1 | 4000 << 16;
  part_bucket[1][1] = 2 | 4000 << 16;
  part_bucket[2][2] = 1 | 65535 << 16;
  part_bucket[3][3] = 2 | 65535 << 16;
  part_bucket[0][1] = 3 | 20 << 16;  // not selected
  part_bucket[1][0] = 32 | 65535 << 16;  // not selected
  for (int q = 0; q < PARTS; q++) part_ctrl[q] = 1 << (4 + q);
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  wait_orbits(2);
  part_ctrl[0] = 3 << 4;  // a second bucket joins, tokens kept
  load(GrpRegs);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(buckets)

// Dead-time and bucket windows of 65,535 crossings, run until they end (about 18.4 orbits, near
// crossing 1,400 of the nineteenth) and 200 crossings more for the L1As after them.
task automatic scenario_long_windows();
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_deadtime[0] = 65535;
  part_bucket[1][0] = 1 | 65535 << 16;
  part_bucket[2][3] = 2 | 65535 << 16;
  part_bucket[3][1] = 1 | 65535 << 16;
  part_deadtime[3] = 65535;
  part_ctrl[1] = 1 << 4;
  part_ctrl[2] = 1 << 7;
  part_ctrl[3] = 1 << 5;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll, 0, 1);
  wait_orbits(19);
  wait_crossing(1600);
endtask
`GCTP_SCENARIO(long_windows)

task automatic scenario_busy_mask();
  image_clear();
  all_links(2);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_busy[0] = 32'h0000_00FF;
  part_busy[1] = 32'h0000_FF00;
  part_busy[2] = 32'hFFFF_0000;
  part_busy[3] = 32'h0000_0000;
  ports_round_robin();
  u_sources.busy_random_mask = '1;
  u_sources.busy_rate = 20000;
  bring_up_preloaded();
  load(GrpAll);
  wait_orbits(1);
  part_busy[3] = 32'h8000_0001;
  part_busy[0] = 32'h0;
  load(GrpRegs);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(busy_mask)

task automatic scenario_busy_edge();
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_busy[0] = 32'h1;
  part_busy[1] = 32'h2;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  for (int n = 0; n < 120; n++) begin
    int phase, length;
    phase  = n % 10;
    length = 1 + (n / 10) % 12;
    wait_crossing(200 + 25 * n, phase);
    u_sources.set_busy(32'h3);
    wait_cycles(length);
    u_sources.set_busy(32'h0);
  end
  wait_orbits(1);
endtask
`GCTP_SCENARIO(busy_edge)

task automatic scenario_ecr_guard();
  logic [31:0] value;
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  for (int q = 0; q < 3; q++) part_ctrl[q] = 1 << 2;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  host.write(RegEcrGuard, 5 | 7 << 8);
  host.write(RegEcrPeriod, 1);
  host.write(RegEcrGuard + 20'h10, 3 | 4 << 8);
  host.write(RegEcrGuard + 20'h20, 10 | 255 << 8);
  host.write(RegEcrPeriod + 20'h20, 2);
  wait_crossing(1000);
  write_timed(RegEcrCtrl, 100 | 1 << 16);
  write_timed(RegEcrCtrl + 20'h20, 3400 | 1 << 16);
  write_timed(RegEcrCtrl + 20'h10, 1 | 1 << 17);
  for (int o = 0; o < 3; o++) begin
    wait_crossing(90);
    for (int n = 0; n < 6; n++) begin
      for (int q = 0; q < PARTS; q++) host.read(RegL1id + 20'h10 * q, value);
    end
    wait_crossing(1500);
    write_timed(RegEcrCtrl + 20'h10, 2 | 1 << 17);
    status_checks();
  end
  write_timed(RegEcrCtrl, 0);
  wait_orbits(1);

  // A re-lock at ORBIT-2 cancels a requested ECR at ORBIT-1 whose guard window has begun. The
  // window ends at the re-lock, and the request goes out in the next orbit.
  host.write(RegTimCtrl, 1);
  host.write(RegEcrCtrl, (ORBIT - 1) | 1 << 17);
  wait_orbits(1);
  wait_crossing(100);
  u_beam.pulse_at = (u_beam.pulse_at + ORBIT - 2) % ORBIT;
  wait_orbits(3);
  host.read(RegRelocks, value);
  if (value != 1) tb_error($sformatf("RELOCKS %0d after one moved pulse, expected 1", value));
  status_checks();
endtask
`GCTP_SCENARIO(ecr_guard)

task automatic scenario_l1a_ecr_boundary();
  logic [31:0] value;
  image_clear();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  host.write(RegLbOrbits, 1);
  host.write(RegLbCtrl, 1);
  for (int q = 0; q < PARTS; q++) begin
    host.write(RegEcrPeriod + 20'h10 * q, 1);
    write_timed(RegEcrCtrl + 20'h10 * q, 0 | 1 << 16);
  end
  for (int o = 0; o < 3; o++) begin
    for (int q = 0; q < PARTS; q++) item_out[q*64] = q | 4 | (o + 2) << 8;
    push_items();
    issue();
    host.write(RegLbArm, GrpItem);
    wait_crossing(100);
    status_checks();
    wait_crossing(2000);
  end
  wait_orbits(1);
endtask
`GCTP_SCENARIO(l1a_ecr_boundary)

task automatic scenario_orbit_errors();
  logic [31:0] value;
  image_clear();
  all_links(1);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_ctrl[0] = 1 << 1;
  part_ctrl[2] = 1 << 1;
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  host.write(RegTimCtrl, 2);
  host.write(RegIrqMask, 32'h0FF);
  wait_crossing(100);
  flag_checks(32'h1FF, 32'hFFF);

  // a strobe left out and a stray strobe; irq follows the mask
  wait_crossing(1200);
  u_beam.strobe_skip = 1;
  wait_crossing(1300);
  u_beam.stray_phase = 4;
  wait_crossing(1400);
  host.read(20'h0010C, value);
  host.write(RegIrqMask, 32'h0FE);
  wait_cycles(200);
  host.write(RegIrqMask, 32'h0FF);
  flag_checks(32'h001, 32'hFFF);

  // a missing pulse, then an early one
  wait_crossing(2000);
  u_beam.miss_next = 1;
  wait_crossing(100);
  status_checks();
  flag_checks(32'h004, 32'hFFF);
  wait_crossing(1000);
  u_beam.early_at = 1500;
  wait_crossing(1600);
  status_checks();
  flag_checks(32'h002, 32'hFFF);

  // the pulse moves by 700 crossings and the counter re-locks after two orbits
  wait_crossing(3000);
  u_beam.pulse_at = 700;
  wait_orbits(3);
  status_checks();
  flag_checks(32'h00A, 32'h0F0);
  wait_cycles(300);
  flag_checks(32'h1FF, 32'hFFF);

  // an early pulse while a boundary is decided is not taken as a re-lock
  host.write(RegTimCtrl, 1);
  host.write(RegLbCtrl, 1);
  wait_crossing(1000);
  u_beam.early_at = (u_beam.pulse_at + ORBIT - 2) % ORBIT;
  wait_orbits(1);
  status_checks();
  flag_checks(32'h020, 32'hFFF);
  host.write(RegLbCtrl, 0);
  wait_orbits(1);
  status_checks();
  flag_checks(32'h1FF, 32'hFFF);
endtask
`GCTP_SCENARIO(orbit_errors)

task automatic scenario_swap_all();
  bring_up();
  random_links(0);
  random_image(48, 24);
  load(GrpAll, 0, 0, 20);
  register_checks();
  wait_orbits(1);
  random_image(48, 24);
  push_term_selects(1);
  load(GrpAll, 0, 0, 20);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(swap_all)

task automatic scenario_shadow_rewrite();
  bring_up();
  random_links(0);
  random_image(48, 24);
  load(GrpAll);
  random_image(64, 32);
  // every table rewritten back to back, in random order, while the triggers run
  push_groups(GrpAll);
  push_term_selects(1);
  for (int c = 0; c < 48; c++) push(RegHistSel + 4 * c, $urandom());
  for (int n = 0; n < 400; n++) begin
    int i;
    i = $urandom_range(ITEMS - 1, 0);
    if (item_en[i] == 0) begin
      push(TabItemTerms + 4 * i, $urandom());
      push(TabItemOutput + 4 * i, $urandom());
    end
  end
  issue(1, 1);
  table_checks(30);
  window_edge_accesses(2);
  swap(GrpAll);

  // the swap ends in the window, so this access is held
  held_kind_access($urandom_range(3, 0));
  wait_orbits(1);
endtask
`GCTP_SCENARIO(shadow_rewrite)

task automatic scenario_late_release();
  logic [31:0] value;
  bring_up();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  for (int q = 0; q < PARTS; q++) item_bg[q*64] = 2;
  for (int n = 0; n < ORBIT; n++) bg_map[n] = 1 | ((n % 2) << 1);
  ports_round_robin();
  load(GrpAll);
  releaser_on = 0;
  wait_crossing(100);
  host.write(RegLbCmd, 2);

  // a swapped map opens a block that stays unreleased
  for (int n = 0; n < ORBIT; n++) bg_map[n] = 1 | (((n + 1) % 2) << 1);
  push_bunch_groups();
  issue();
  swap(GrpBunchGroup);

  // the old map goes back into the shadow bank, armed with a close request
  for (int n = 0; n < ORBIT; n++) bg_map[n] = 1 | ((n % 2) << 1);
  push_bunch_groups();
  issue();
  wait_crossing(200);
  host.write(RegLbArm, GrpBunchGroup);
  host.write(RegLbCmd, 1);
  host.read(RegLbStatus, value);

  // The release lands after the decision point, so the boundary waits one orbit.
  wait_crossing(ORBIT - 2, 5);
  host.write(RegLbCmd, 2);
  host.read(RegLbStatus, value);
  wait_crossing(100);
  host.read(RegLbStatus, value);
  status_checks();
  wait_orbits(2);
  host.read(RegLbStatus, value);
  host.write(RegLbCmd, 2);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(late_release)

task automatic scenario_aligner();
  image_clear();
  all_links(2);
  for (int t = 0; t < 24; t++) image_wire_term(t, t * 16 + (t % 7));
  for (int t = 0; t < 24; t++) image_item(t * 8, t, t % 4, t);
  for (int p = 0; p < IN_PORTS; p++) begin
    align_cfg[p] = $urandom_range(63, 0) | $urandom_range(ORBIT - 1, 0) << 8 | (p % 2) << 24;
    if (p % 3 == 0) align_mask[p] = $urandom();
  end
  ports_round_robin();
  bring_up_preloaded();
  load(GrpAll);
  host.write(RegIrqMask, 32'h010);
  link_errors(1000);

  // The errors stop long enough for every word in the delay buffers to be presented, so the
  // counters and flags are exact when they are read.
  for (int n = 0; n < 4; n++) begin
    wait_cycles(6000);
    align_error_checks();
    link_errors(0);
    wait_cycles(800);
    flag_checks((n == 0) ? 32'h1FF : 32'h010, (n % 2 == 0) ? 32'h5A5 : 32'hFFF);
    wait_cycles(400);
    link_errors(1000);
  end
  for (int p = 0; p < IN_PORTS; p++) align_cfg[p] = $urandom_range(63, 0) | (p % 2 == 0) << 24;
  load(GrpRegs);
  wait_cycles(8000);
  align_error_checks();
  link_errors(0);
  wait_cycles(800);
  flag_checks(32'h1FF, 32'hFFF);
endtask
`GCTP_SCENARIO(aligner)

task automatic random_run(bit calibration);
  int reconfigs;
  image_clear();
  random_links(1);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 3000;
  u_sources.cal_random_mask = $urandom();
  u_sources.cal_rate = 2000;
  random_image(48, 32);
  cal_ctrl = calibration ? cal_ctrl | 32'h100 : 0;  // calibration on in every image
  bring_up_preloaded();
  load(GrpAll);
  register_checks();
  host.write(RegLbOrbits, $urandom_range(2, 1));
  host.write(RegLbCtrl, 1);
  for (int q = 0; q < PARTS; q++) begin
    host.write(RegEcrGuard + 20'h10 * q, $urandom_range(16'hFFFF, 0));
    host.write(RegEcrPeriod + 20'h10 * q, $urandom_range(3, 0));
    write_timed(RegEcrCtrl + 20'h10 * q, $urandom_range(ORBIT - 300, 0) | $urandom_range(1, 0
                ) << 16);
  end
  reconfigs = 3;
  for (int n = 0; n < reconfigs; n++) begin
    int groups;
    groups = $urandom_range(GrpAll, 1);
    random_image(48, 32);
    cal_ctrl = calibration ? cal_ctrl | 32'h100 : 0;  // calibration on in every image
    if (groups & (GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable))
      groups |= GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable;
    push_groups(groups);
    issue($urandom_range(1, 0), $urandom_range(1, 0));
    table_checks(10);
    writes_issued.delete();
    host.write(RegLbArm, groups);
    fork
      begin
        wait_orbits(1);
        if (groups & GrpRegs) apply_link_settings();
      end
      begin
        for (int k = 0; k < 6; k++) begin
          wait_cycles($urandom_range(3000, 100));
          write_timed(RegPartOndemand + 20'h40 * $urandom_range(3, 0), $urandom_range(1, 0));
        end
      end
    join
    status_checks();
    align_error_checks();
    if (n == 1) begin
      // both resets land on table writes in flight
      fork
        begin
          for (int w = 0; w < 300; w++)
          push(TabBunchGroup + 4 * $urandom_range(ORBIT - 1, 0), $urandom());
          issue(0, 1);
        end
        begin
          wait_cycles($urandom_range(800, 100));
          ref_reset($urandom_range(20, 2));
          wait_cycles($urandom_range(800, 100));
          core_reset($urandom_range(30, 2));
        end
      join
      host.write(RegBcrCtrl, 32'h0001_0000);
      random_image(48, 32);
      cal_ctrl = calibration ? cal_ctrl | 32'h100 : 0;  // calibration on in every image

      // The core reset cleared every item enable, so only the used items are written.
      push_groups(GrpAll & ~(GrpItem | GrpBunchGroup));
      push_used_items();
      issue();
      push_bunch_groups();
      issue(0, 1);
      swap(GrpAll);
      writes_issued.delete();
      host.write(RegLbCtrl, 1);
      for (int q = 0; q < PARTS; q++) write_timed(RegEcrCtrl + 20'h10 * q, 5 | 1 << 16);
    end
    wait_orbits(1);
  end
endtask

task automatic scenario_random();
  random_run(0);
endtask
`GCTP_SCENARIO(random)

task automatic scenario_random_cal();
  random_run(1);
endtask
`GCTP_SCENARIO(random_cal)
`endif

// COUNTING AND MONITORING
localparam int Counters = 3568;
localparam int Channels = 48;
localparam logic [24:0] MonClosed = 25'h000000;
localparam logic [24:0] MonOpen = 25'h010000;
localparam logic [24:0] MonRecords = 25'h020000;
localparam logic [24:0] MonHist = 25'h100000;
localparam logic [24:0] MonPacked = 25'h200000;
localparam int HistOff = 0;
localparam int HistTbp = 1;
localparam int HistTap = 2;
localparam int HistTav = 3;
localparam int HistVeto = 4;
localparam int HistBusy = 5;

int unsigned hist_sel[Channels];
int lumi_item[PARTS] = '{default: -1};
int lumi_tap_channel[PARTS];
int lumi_veto_channel[PARTS];
longint unsigned closed_counts[Counters];
int unsigned packed_bins[ORBIT*Channels];
logic [31:0] last_lb_number;
int blocks_read;
bit closed_irq;  // wait for the closed_ready interrupt instead of polling MON_STATUS

function automatic int unsigned hist_select(int kind, int index, int mask = 0);
  return kind | index << 4 | mask << 16;
endfunction

function automatic int unsigned random_hist_select();
  case ($urandom_range(
      9, 0
  ))
    0: return hist_select(HistOff, 0);
    1: return hist_select(HistTbp, $urandom_range(ITEMS - 1, 0));
    2: return hist_select(HistTap, $urandom_range(ITEMS - 1, 0));
    3: return hist_select(HistTav, $urandom_range(ITEMS - 1, 0));
    4, 5: return hist_select(HistVeto, $urandom_range(PARTS - 1, 0), $urandom_range(127, 0));
    6: return hist_select(HistVeto, $urandom_range(PARTS - 1, 0), 0);
    7: return hist_select(HistBusy, $urandom_range(TW_PORTS - 1, 0));
    default: return hist_select($urandom_range(7, 6), $urandom_range(1023, 0));
  endcase
endfunction

task automatic push_hist_sel();
  for (int c = 0; c < Channels; c++) push(RegHistSel + 4 * c, hist_sel[c]);
endtask

// Channels 2q and 2q + 1 hold the TAP of partition q's luminosity item and the veto of q with
// every source, the inputs of the per-bunch correction factor.
task automatic lumi_channels();
  for (int q = 0; q < PARTS; q++) begin
    if (lumi_item[q] < 0) continue;
    lumi_tap_channel[q] = 2 * q;
    lumi_veto_channel[q] = 2 * q + 1;
    hist_sel[2*q] = hist_select(HistTap, lumi_item[q]);
    hist_sel[2*q+1] = hist_select(HistVeto, q, 127);
  end
endtask

// A luminosity item per partition fires at random on its own random generator, unprescaled.
task automatic lumi_items(int thresh = 24'h300000);
  for (int q = 0; q < PARTS; q++) begin
    lumi_item[q] = ITEMS - 8 + q;
    image_wire_term(TERMS - 4 + q, 384 + q);
    image_item(lumi_item[q], TERMS - 4 + q, q, 8'h80);
    rgen_thresh[q] = thresh;
  end
endtask

// Waits until LB_NUMBER moves on.
task automatic wait_boundary(int max_orbits);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    wait_cycles(100);
    host.read(RegLbNumber, value);
  end while (value == last_lb_number && cycle - start < longint'(max_orbits) * ORBIT * 10);
  if (value == last_lb_number) $display("testbench: no boundary in %0d orbits", max_orbits);
  last_lb_number = value;
endtask

// PER-BUNCH TAV COUNTS
localparam logic [24:0] MonTav = 25'h1000000;
localparam int TavPairs = ITEMS / 2;

longint unsigned tav_sums[ITEMS];  // each item's sum over the bins of the last dump
bit tav_row_counted[ORBIT];  // rows of the last dump with a count
int tav_lines;
bit tav_dumped;  // the last dump belongs to the closed set that software reads next
longint tav_dump_changeover;
int tav_dumps;
bit tav_reads;  // the counting tests also read item pairs and a row of every closed set
bit tav_row_read;
int tav_beats_checked;

function automatic logic [24:0] tav_address(int pair, int bin);
  return MonTav + 25'(8 * (4096 * pair + bin));
endfunction

// The closed set as the monitor bound into the unit rebuilt it from the bank writes, logged as
// TVD and TVE lines. A netlist has no such nets.
task automatic tav_dump();
`ifndef GCTP_NETLIST
  `GCTP_TB_TAV.dump(tav_sums, tav_row_counted, tav_lines);
  tav_dump_changeover = `GCTP_TB_TAV.changeover;
  tav_dumped = 1;
  tav_dumps++;
`endif
endtask

// The closed set has not changed since the last dump.
function automatic bit tav_same_set();
`ifndef GCTP_NETLIST
  return tav_dumped && `GCTP_TB_TAV.changeover == tav_dump_changeover;
`else
  return 0;
`endif
endfunction

// Compares the beats of the last burst from `addr` that fall in the region with the monitor's
// copy of the closed set: the bins of a mapped beat, SLVERR and zero for an unmapped one. Only for
// bursts that no change-over can meet.
task automatic tav_check_last_burst(logic [24:0] addr);
`ifndef GCTP_NETLIST
  int set;
  set = `GCTP_TB_TAV.closed_set();
  foreach (u_monitor.last_data[n]) begin
    logic [24:0] beat;
    logic [63:0] expected;
    logic [ 1:0] response;
    int word;
    beat = addr + 25'(8 * n);
    if (beat < MonTav) continue;
    word = int'(beat - MonTav) / 8;
    response = (word / 4096 < TavPairs && word % 4096 < ORBIT) ? 2'b00 : 2'b10;
    expected = (response == 2'b00) ? `GCTP_TB_TAV.pair_value(set, word / 4096, word % 4096) : '0;
    tav_beats_checked++;
    if (u_monitor.last_data[n] !== expected || u_monitor.last_resp[n] !== response)
      tb_error($sformatf("TAV beat at %07h reads %016h with RRESP %0d, expected %016h with %0d",
                         beat, u_monitor.last_data[n], u_monitor.last_resp[n], expected,
                         response));
  end
`endif
endtask

// Reads `beats` beats from `addr` in bursts of up to 256 beats, some shorter.
task automatic tav_read_range(logic [24:0] addr, int beats, bit check);
  while (beats > 0) begin
    int len;
    len = (beats < 256) ? beats : 256;
    if ($urandom_range(9, 0) < 3) len = $urandom_range(len, 1);
    host.read_burst(addr, len - 1, 4'($urandom()));
    if (check) tav_check_last_burst(addr);
    addr += 25'(8 * len);
    beats -= len;
  end
endtask

// One crossing of every item pair, a beat per burst. A row that no TAV reached is taken when
// there is one.
task automatic tav_read_row();
  int rows[$];
  int bin;
  for (int b = 0; b < ORBIT; b++) if (!tav_row_counted[b]) rows.push_back(b);
  bin = (rows.size() > 0) ? rows[$urandom_range(rows.size() - 1, 0)] : $urandom_range(ORBIT - 1, 0);
  $display("testbench: TAV row %0d read through the port (%0d rows without a count)", bin,
           rows.size());
  for (int c = 0; c < TavPairs; c++) begin
    host.read_burst(tav_address(c, bin), 0, 4'($urandom()));
    tav_check_last_burst(tav_address(c, bin));
  end
endtask

// Each item's bins of the last dump against its TAV counter in the closed set.
task automatic tav_check_sums();
  for (int i = 0; i < ITEMS; i++)
    if (tav_sums[i] != closed_counts[2048+i])
      tb_error($sformatf("item %0d: the TAV bins of the closed set add up to %0d, its counter %0d",
                         i, tav_sums[i], closed_counts[2048+i]));
endtask

// After a dump, in the same closed set: the sums against the counters, one pair that counted read
// whole along the crossings, a burst of a pair that did not, and once per run a row.
task automatic tav_closed_reads();
  int fired[$], quiet[$];
  int pair, last_fired;
  if (!tav_same_set()) return;
  tav_check_sums();
  last_fired = -1;
  for (int c = 0; c < TavPairs; c++) begin
    if (tav_sums[2*c] != 0 || tav_sums[2*c+1] != 0) begin
      fired.push_back(c);
      last_fired = c;
    end else begin
      quiet.push_back(c);
    end
  end
  if (fired.size() > 0) begin
    pair = fired[$urandom_range(fired.size() - 1, 0)];
    tav_read_range(tav_address(pair, 0), ORBIT, 1);
  end
  if (quiet.size() > 0) begin
    pair = quiet[$urandom_range(quiet.size() - 1, 0)];
    if (last_fired + 1 < TavPairs && $urandom_range(1, 0) == 0) pair = last_fired + 1;
    tav_read_range(tav_address(pair, $urandom_range(ORBIT - 256, 0)), 256, 1);
  end
  if (!tav_row_read && fired.size() > 0) begin
    tav_read_row();
    tav_row_read = 1;
  end
  tav_dumped = 0;
endtask

// Waits for the drain of the set that closed at the boundary just seen. The changeover comes
// three crossings after the boundary, so a ready bit seen before it belongs to the block before.
task automatic wait_closed_ready();
  logic [31:0] value;
  longint start;
  tav_dumped = 0;
  wait_cycles(60);
  start = cycle;
  if (closed_irq) begin
    while (irq !== 1'b1 && cycle - start < 300 * 10) @(posedge clk);
    host.read(RegMonStatus, value);
    host.write(RegStatus, 1 << 9);
  end else begin
    do begin
      wait_cycles(40);
      host.read(RegMonStatus, value);
    end while (!value[0] && cycle - start < 300 * 10);
  end
  if (!value[0]) $display("testbench: MON_STATUS.closed_ready still 0 at cycle %0d", cycle);
  else tav_dump();
endtask

task automatic read_closed_counters();
  logic [63:0] data[$];
  host.read_range(MonClosed, Counters, data);
  foreach (data[k]) closed_counts[k] = data[k][47:0];
endtask

task automatic read_packed_histogram();
  logic [63:0] data[$];
  host.read_range(MonPacked, 12 * ORBIT, data);
  foreach (data[w])
    for (int j = 0; j < 4; j++) packed_bins[(w/12)*Channels+4*(w%12)+j] = data[w][16*j+:16];
endtask

// Both correction factors of every luminosity item, from the counts and bins just read.
task automatic log_factors(logic [31:0] number, logic [31:0] orbits);
  for (int q = 0; q < PARTS; q++) begin
    real taps, tavs, from_items, from_bunches, sum, weight;
    int i;
    i = lumi_item[q];
    if (i < 0) continue;
    taps = real'(closed_counts[1024+i]);
    tavs = real'(closed_counts[2048+i]);
    from_items = (taps > 0) ? tavs / taps : -1.0;
    sum = 0.0;
    weight = 0.0;
    for (int b = 0; b < ORBIT; b++) begin
      real a, v;
      a = real'(packed_bins[b*Channels+lumi_tap_channel[q]]);
      v = real'(packed_bins[b*Channels+lumi_veto_channel[q]]);
      if (orbits != 0) sum += a * (1.0 - v / real'(orbits));
      weight += a;
    end
    from_bunches = (weight > 0 && orbits != 0) ? sum / weight : -1.0;
    $fdisplay(out_fd, "F %0d %0d %0d %.17e %.17e", cycle, number, i, from_items, from_bunches);
  end
endtask

// Reads the closed set (counters and packed bins, the 32-bit bins when asked), takes the block
// record, logs the correction factors and releases the block.
task automatic read_closed_block(bit full_bins, bit release_block = 1);
  logic [63:0] data[$];
  logic [31:0] number, orbits, status;
  read_closed_counters();
  if (tav_reads) tav_closed_reads();
  read_packed_histogram();
  if (full_bins) host.read_range(MonHist, 24 * ORBIT, data);
  host.read_burst(MonRecords, 1, 4'($urandom()));
  number = u_monitor.last_data[0][31:0];
  orbits = u_monitor.last_data[1][31:0];
  if (u_monitor.last_data[1][63]) $display("testbench: no block record after a boundary");
  else log_factors(number, orbits);
  host.read(RegMonStatus, status);
  blocks_read++;
  if (release_block) host.write(RegLbCmd, 2);
endtask

task automatic close_and_read(bit full_bins);
  wait_closed_ready();
  read_closed_block(full_bins);
endtask

// Single-beat reads of the open set, back to back, for `cycles` cycles.
task automatic poll_open_set(int cycles, int first, int last);
  longint start;
  int keep_ready, keep_delay;
  keep_ready = u_monitor.rready_percent;
  keep_delay = u_monitor.arvalid_delay_max;
  u_monitor.rready_percent = 100;
  u_monitor.arvalid_delay_max = 0;
  start = cycle;
  while (cycle - start < cycles)
    host.read_burst(MonOpen + 24'(8 * $urandom_range(last, first)), 0, 4'($urandom()));
  u_monitor.rready_percent = keep_ready;
  u_monitor.arvalid_delay_max = keep_delay;
endtask

// Reads the closed set, the records and MON_STATUS while the boundary goes past.
task automatic reads_across_boundary();
  logic [31:0] value;
  wait_crossing(ORBIT - 4, $urandom_range(9, 0));
  fork
    for (int n = 0; n < 6; n++) begin
      host.read_burst(MonClosed + 24'(8 * (Counters - 40)), 39, 4'($urandom()));
      host.read_burst(MonPacked + 24'(8 * 12 * $urandom_range(ORBIT - 20, 0)), 15, 4'(n));
    end
    for (int n = 0; n < 12; n++) host.read(RegMonStatus, value);
  join
endtask

`ifndef GCTP_STANDALONE
// The image is built next, then bring_up_preloaded().
task automatic count_setup(int gap_min = 300, int gap_max = 2000);
  image_clear();
  releaser_on = 0;
  blocks_read = 0;
  last_lb_number = 0;
  u_monitor.background_records = 0;
  u_monitor.background_gap_min = gap_min;
  u_monitor.background_gap_max = gap_max;
  u_monitor.background_tav = 1;
  tav_reads = 1;
  for (int c = 0; c < Channels; c++) hist_sel[c] = 0;
  for (int q = 0; q < PARTS; q++) lumi_item[q] = -1;
endtask

// First configuration: the boundary closes block 0, which is read like any other.
task automatic count_load(int groups, bit full_bins = 0);
  push_hist_sel();
  load(groups | GrpHistogram);
  last_lb_number = 1;
  close_and_read(full_bins);
endtask

task automatic count_random_reconfig();
  int groups;
  groups = $urandom_range(GrpAll, 1);
  random_image(48, 32);
  cal_ctrl = 0;
  lumi_items($urandom_range(24'h600000, 24'h080000));
  if (groups & (GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable))
    groups |= GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable;
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();
  push_term_selects(1);
  push_groups(groups);
  if (groups & GrpHistogram) push_hist_sel();
  issue($urandom_range(1, 0), $urandom_range(1, 0));
  hot_random_settings();
  host.write(RegLbArm, groups);
endtask

task automatic scenario_count_random();
  count_setup(200, 1500);
  random_links(1);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 3000;
  random_image(48, 32);
  cal_ctrl = 0;
  lumi_items();
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();
  bring_up_preloaded();
  hot_random_settings(1);
  count_load(GrpAll, 0);
  host.write(RegLbOrbits, $urandom_range(10, 2));
  host.write(RegLbCtrl, 1);
  for (int q = 0; q < PARTS; q++) begin
    host.write(RegEcrGuard + 20'h10 * q, $urandom_range(16'h0F0F, 0));
    host.write(RegEcrPeriod + 20'h10 * q, $urandom_range(3, 0));
    write_timed(RegEcrCtrl + 20'h10 * q, $urandom_range(ORBIT - 300, 0) | 1 << 16);
  end
  while (blocks_read < 6) begin
    logic [31:0] armed;
    u_monitor.rready_percent = $urandom_range(100, 50);

    // A new image goes into the shadow banks only once the last arm has been taken.
    host.read(RegLbArm, armed);
    if (armed == 0 && $urandom_range(2, 0) == 0) count_random_reconfig();
    host.write(RegLbOrbits, $urandom_range(10, 2));
    if ($urandom_range(1, 0) == 0) host.write(RegLbCmd, 1);
    fork
      wait_boundary(14);
      begin
        for (int k = 0; k < 4; k++) begin
          wait_cycles($urandom_range(20000, 2000));
          case ($urandom_range(
              3, 0
          ))
            0: write_timed(RegPartOndemand + 20'h40 * $urandom_range(3, 0), $urandom_range(1, 0));
            1:
            write_timed(RegEcrCtrl + 20'h10 * $urandom_range(3, 0), $urandom_range(ORBIT, 0
                        ) | $urandom_range(1, 0) << 16 | 1 << 17);
            2: if ($urandom_range(2, 0) == 0) host.write(RegLbCmd, 1);
            default: poll_open_set(300, 0, Counters + 8);
          endcase
          hot_random_access();
        end
      end
    join_any
    wait fork;
    close_and_read(0);
  end
  host.write(RegLbCtrl, 0);
  wait_cycles(1000);
endtask
`GCTP_SCENARIO(count_random)

// Items that fire on every crossing, with their counters last in the flush order: item 1023
// (TBP, TAP and TAV 1023, 2047 and 3071), busy input 31 (3503) and partitions 2 and 3 (3536 to
// 3567). Slots 0 to 6 each have one item on every crossing and one prescaled, and busy inputs 0
// to 30 toggle, so that counts of every slot also arrive in the cycles where their front counters
// are flushed and where the sets change over. Blocks end by software close commands with early,
// late and racing releases.
task automatic scenario_count_flush();
  logic [31:0] value;
  count_setup(400, 2500);
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  image_item(1023, 0, 3, 8'h01);
  image_item(1022, 0, 2, 8'h02);
  image_item(1021, 0, 2, 8'h04, 1856);
  image_item(1019, 0, 1, 8'h08, 384, 1);
  for (int s = 0; s < 7; s++) begin
    image_item(128 * s + 127 - s, 0, (s % 2) ? 3 : 0, 8'h10);
    image_item(128 * s + 64 + s, 0, 1 + s % 2, 8'h20, 293 + 37 * s, s % 2);
  end
  part_busy[2] = 32'h8000_0000;
  part_deadtime[1] = 2;
  ports_round_robin();
  hist_sel[0] = hist_select(HistTbp, 1023);
  hist_sel[1] = hist_select(HistTap, 1023);
  hist_sel[2] = hist_select(HistTav, 1023);
  hist_sel[3] = hist_select(HistVeto, 2, 1);
  hist_sel[4] = hist_select(HistVeto, 3, 127);
  hist_sel[5] = hist_select(HistBusy, 31);
  hist_sel[6] = hist_select(HistTav, 1019);
  hist_sel[7] = hist_select(HistVeto, 1, 4);
  for (int c = 8; c < Channels; c++) hist_sel[c] = random_hist_select();
  bring_up_preloaded();
  u_sources.set_busy(32'h8000_0000);
  u_sources.busy_random_mask = 32'h7FFF_FFFF;
  u_sources.busy_rate = 3000;
  for (int q = 0; q < PARTS; q++) host.write(RegEcrPeriod + 20'h10 * q, 1);
  for (int q = 0; q < PARTS; q++) write_timed(RegEcrCtrl + 20'h10 * q, 0 | 1 << 16);

  // Block 0 holds inputs and busy 31 from the bring-up, block 1 the items for a few orbits. The
  // open reads right after the next boundary must show neither.
  count_load(GrpAll, 0);
  host.write(RegLbCmd, 1);
  wait_boundary(4);
  poll_open_set(300, Counters - 65, Counters - 1);
  poll_open_set(100, 3072, 3072);
  poll_open_set(100, 1023, 1023);
  poll_open_set(100, 3071, 3071);
  wait_closed_ready();
  read_closed_block(1, 0);

  // A late release: the due block waits one orbit while open reads run back to back.
  host.write(RegLbCmd, 1);
  wait_crossing(ORBIT - 2, 5);
  host.write(RegLbCmd, 2);
  host.read(RegLbStatus, value);
  poll_open_set(ORBIT * 10 - 500, Counters - 16, Counters - 1);
  wait_boundary(3);

  // A release written while the drain runs; the next boundary still waits for the drain.
  host.write(RegLbCmd, 2);
  host.read(RegLbStatus, value);
  host.read(RegMonStatus, value);
  wait_closed_ready();
  read_closed_block(0, 0);

  // HIST_SEL rewritten without an arm: the next block keeps the old selection.
  for (int c = 8; c < Channels; c++) host.write(RegHistSel + 4 * c, random_hist_select());
  host.write(RegLbCmd, 1);
  reads_across_boundary();
  wait_boundary(3);
  close_and_read(0);

  // ... and armed: the block after it takes the new one.
  for (int c = 8; c < Channels; c++) host.write(RegHistSel + 4 * c, random_hist_select());
  host.write(RegLbArm, GrpHistogram);
  host.write(RegLbCmd, 1);
  wait_boundary(3);
  close_and_read(0);
  host.write(RegLbCmd, 1);
  reads_across_boundary();
  wait_boundary(3);
  close_and_read(0);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(count_flush)

// Orbit errors inside blocks, a re-lock in the first orbit of a block and a core reset inside a
// block, with one-orbit automatic blocks that wait for software to read them.
task automatic count_errors_setup();
  all_links(2);
  u_beam.mode[0] = ModeOnes;
  image_wire_term(0, 0);
  image_item(1023, 0, 3, 8'h01);
  image_item(5, 0, 0, 8'h01, 700);
  lumi_items(24'h400000);
  lumi_item[3] = -1;
  part_ctrl[0] = 1 << 1;
  part_ctrl[1] = 1 << 1;
  part_deadtime[2] = 3;
  ports_round_robin();
  for (int c = 0; c < Channels; c++) hist_sel[c] = random_hist_select();
  lumi_channels();
  hist_sel[40] = hist_select(HistTbp, 1023);
  hist_sel[41] = hist_select(HistVeto, 0, 64);
  hist_sel[42] = hist_select(HistTap, 5);
endtask

task automatic scenario_count_orbit_errors();
  count_setup(600, 3000);
  closed_irq = 1;
  count_errors_setup();
  bring_up_preloaded();
  host.write(RegIrqMask, 1 << 9);
  count_load(GrpAll, 0);
  host.write(RegLbCtrl, 1);

  // an early pulse and a missing one, each inside a block
  u_beam.early_at = (u_beam.pulse_at + 1500) % ORBIT;
  wait_boundary(4);
  close_and_read(0);
  u_beam.miss_next = 1;
  wait_boundary(4);
  close_and_read(0);

  // the pulse moves to crossing 2000 of the first orbit of a block: a re-lock at once
  host.write(RegTimCtrl, 1);
  wait_boundary(4);
  u_beam.pulse_at = (u_beam.pulse_at + 2000) % ORBIT;
  close_and_read(1);
  wait_boundary(4);
  close_and_read(0);

  // a core reset inside a block, then the same configuration again
  wait_crossing(1200);
  core_reset($urandom_range(30, 2));
  tables_preloaded = 1;  // bank 0 of the RAM tables still holds the back-door image
  host.write(RegBcrCtrl, 32'h0001_0000);
  host.write(RegIrqMask, 1 << 9);
  host.write(RegTimCtrl, 1);
  count_load(GrpAll, 0);
  host.write(RegLbCtrl, 1);
  wait_boundary(4);
  close_and_read(0);
  wait_orbits(1);
endtask
`GCTP_SCENARIO(count_orbit_errors)

// A prescale set switched at every boundary while items fire on every crossing, and busy edges
// at every phase of the decision crossings of partitions 0 and 1.
task automatic scenario_count_switch();
  int sets[3][4] = '{'{384, 256, 1856, 2560}, '{1000, 256000, 257, 300}, '{256, 700, 384, 512}};
  count_setup(500, 3000);
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(4);
  for (int q = 0; q < PARTS; q++) for (int n = 0; n < 4; n++) item_mode[q*64+n] = n % 2;
  part_busy[0] = 32'h1;
  part_busy[1] = 32'h2;
  ports_round_robin();
  for (int c = 0; c < 16; c++) hist_sel[c] = hist_select(HistTap, (c / 4) * 64 + c % 4);
  for (int c = 16; c < 20; c++) hist_sel[c] = hist_select(HistTbp, (c - 16) * 64);
  hist_sel[20] = hist_select(HistBusy, 0);
  hist_sel[21] = hist_select(HistBusy, 1);
  hist_sel[22] = hist_select(HistVeto, 0, 1);
  hist_sel[23] = hist_select(HistVeto, 1, 127);
  for (int c = 24; c < Channels; c++) hist_sel[c] = random_hist_select();
  bring_up_preloaded();
  count_load(GrpAll, 0);
  for (int s = 0; s < 3; s++) begin
    for (int q = 0; q < PARTS; q++)
    for (int n = 0; n < 4; n++) begin
      item_ps[q*64+n]   = sets[s][(n+q)%4];
      item_mode[q*64+n] = (n + s) % 2;
    end
    for (int l = 0; l < LANES; l++) ps_seed[l] = $urandom();
    push_prescales();
    issue();
    host.write(RegLbArm, GrpPrescale);
    host.write(RegLbCmd, 1);
    fork
      for (int n = 0; n < 40; n++) begin
        wait_crossing(300 + 60 * n, n % 10);
        u_sources.set_busy(32'h3);
        wait_cycles(1 + (n / 10) % 4);
        u_sources.set_busy(32'h0);
      end
      wait_boundary(3);
    join
    close_and_read(s == 1);
  end
  wait_orbits(1);
endtask
`GCTP_SCENARIO(count_switch)
`endif
