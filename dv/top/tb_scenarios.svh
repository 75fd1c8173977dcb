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
  u_axil.read(RegId, value);
  u_axil.read(RegBuild, value);
  u_axil.write(RegScratch, $urandom());
  u_axil.write(RegScratch, $urandom(), 4'($urandom_range(15, 0)));
  u_axil.read(RegScratch, value);
  u_axil.write_and_read(RegScratch, $urandom(), value);
  u_axil.write(RegIrqMask, $urandom(), 4'b0011);
  u_axil.read(RegIrqMask, value);
  u_axil.write(RegLbOrbits, $urandom_range(3, 1));
  u_axil.read(RegLbOrbits, value);
  u_axil.write(RegEcrPeriod + 20'h10 * $urandom_range(3, 0), $urandom());
  u_axil.read(RegEcrPeriod, value);
  u_axil.read(RegEcrGuard + 20'h30, value);
  u_axil.read(20'h00014, value);  // unmapped
  u_axil.read(20'h0FFFC, value);
  u_axil.read(20'h12000, value);  // beyond the terms
  u_axil.read(20'h437B0, value);  // beyond the orbit
  u_axil.read(20'h50000, value);  // pattern generator, stand-alone only
  u_axil.write(20'h00014, $urandom());
  u_axil.write(RegId, $urandom());
  u_axil.write(RegOrbitNumber, $urandom());
  u_axil.write(TabItemCut + 4 * $urandom_range(ITEMS - 1, 0), $urandom());
  u_axil.read(RegAlignCfg + 20'h10 * $urandom_range(IN_PORTS - 1, 0), value);
  u_axil.read(RegPartBucket + 20'h40 * $urandom_range(3, 0) + 4 * $urandom_range(3, 0), value);
  u_axil.read(RegPortPartition + 4, value);
  u_axil.read(RegCalTurn, value);

  // seeds and histogram selects read back as written, also after a swap
  for (int n = 0; n < 3; n++) u_axil.read(RegPsSeed + 4 * $urandom_range(LANES - 1, 0), value);
  u_axil.write(RegHistSel + 4 * $urandom_range(47, 0), $urandom());
  for (int n = 0; n < 3; n++) u_axil.read(RegHistSel + 4 * $urandom_range(47, 0), value);
endtask

task automatic status_checks();
  logic [31:0] value;
  u_axil.read(RegOrbitNumber, value);
  u_axil.read(RegLbNumber, value);
  u_axil.read(RegLbStatus, value);
  u_axil.read(RegTimStatus, value);
  u_axil.read(RegEarlyOrbits, value);
  u_axil.read(RegMissingOrbits, value);
  u_axil.read(RegRelocks, value);
  u_axil.read(RegCrossing, value);
  for (int q = 0; q < PARTS; q++) u_axil.read(RegL1id + 20'h10 * q, value);
endtask

task automatic align_error_checks();
  logic [31:0] value;
  for (int p = 0; p < IN_PORTS; p++) begin
    u_axil.read(RegAlignErrors0 + 20'h10 * p, value);
    u_axil.read(RegAlignErrors1 + 20'h10 * p, value);
  end
endtask

// Reads the sticky flags and the aligner counters, clears some flags and reads them again.
task automatic flag_checks(logic [31:0] status_clear, logic [31:0] errflags_clear);
  logic [31:0] value;
  u_axil.read(RegStatus, value);
  u_axil.read(RegAlignErrflags, value);
  align_error_checks();
  u_axil.write(RegStatus, status_clear);
  u_axil.write(RegAlignErrflags, errflags_clear);
  u_axil.read(RegStatus, value);
  u_axil.read(RegAlignErrflags, value);
endtask

// One access of a kind the hold window holds: a seed, a histogram select, a map word, a table read.
task automatic held_kind_access(int kind);
  logic [31:0] value;
  case (kind % 4)
    0: u_axil.write(RegPsSeed + 4 * $urandom_range(LANES - 1, 0), $urandom());
    1: u_axil.write(RegHistSel + 4 * $urandom_range(47, 0), $urandom());
    2: u_axil.write(TabBunchGroup + 4 * $urandom_range(ORBIT - 1, 0), $urandom());
    default: u_axil.read(TabItemEnable + 4 * $urandom_range(ITEMS - 1, 0), value);
  endcase
endtask

// Accesses back to back across the start and the end of the hold window, at a random phase.
task automatic window_edge_accesses(int orbits);
  for (int n = 0; n < orbits; n++) begin
    wait_crossing(ORBIT - 5, $urandom_range(9, 0));
    for (int k = 0; k < 4; k++) held_kind_access(k);
    wait_crossing(5, $urandom_range(9, 0));
    for (int k = 0; k < 3; k++) held_kind_access(k + 1);
  end
endtask

task automatic link_errors(int rate);
  u_beam.tag_rate = rate;
  u_beam.parity_rate = rate;
  u_beam.missing_rate = rate;
  u_beam.overrun_rate = rate;
endtask

// SCENARIOS
task automatic scenario_latency();
  // Item i is the AND of terms i mod 32 and 32 + i div 32; each term reads one input.
  bring_up();
  all_links(5);
  for (int t = 0; t < 64; t++) image_wire_term(t, (t * 6) % 384);
  for (int i = 0; i < ITEMS; i++) begin
    image_item(i, (i % 32) | (32 + i / 32) << 8, i / 256, (i * 37) % 256);
    item_en[i] = 3;
  end
  for (int p = 0; p < IN_PORTS; p++)
    align_cfg[p] = $urandom_range(63, 0) | $urandom_range(ORBIT - 1, 0) << 8;
  for (int r = 0; r < TW_PORTS; r++) set_port_partition(r, $urandom_range(3, 0));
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

task automatic scenario_bunch_groups();
  bring_up();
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
  load(GrpAll);
  wait_orbits(1);
  for (int n = 0; n < ORBIT; n++) bg_map[n] = ~bg_map[n];
  load(GrpBunchGroup);
  wait_orbits(1);
endtask

task automatic scenario_prescale();
  int values[8] = '{256, 384, 1856, 256000, 128, 257, 2560, 0};
  bring_up();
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
  load(GrpAll);
  wait_orbits(2);
endtask

task automatic scenario_prescale_switch();
  int sets[3][4] = '{'{384, 256, 1856, 2560}, '{1000, 256000, 257, 300}, '{256, 700, 384, 512}};
  bring_up();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(4);
  for (int q = 0; q < PARTS; q++) for (int n = 0; n < 4; n++) item_mode[q*64+n] = n % 2;
  ports_round_robin();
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

task automatic scenario_deadtime();
  bring_up();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(2);
  part_deadtime[0] = 0;
  part_deadtime[1] = 1;
  part_deadtime[2] = 65535;
  part_deadtime[3] = 5;
  ports_round_robin();
  load(GrpAll);
  wait_orbits(1);
  part_deadtime[3] = 1;
  part_deadtime[0] = 2;
  load(GrpRegs);
  wait_orbits(1);
endtask

task automatic scenario_buckets();
  bring_up();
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
  load(GrpAll);
  wait_orbits(2);
  part_ctrl[0] = 3 << 4;  // a second bucket joins, tokens kept
  load(GrpRegs);
  wait_orbits(1);
endtask

// Dead-time and bucket windows of 65,535 crossings, run until they end (about 18.4 orbits).
task automatic scenario_long_windows();
  bring_up();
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
  load(GrpAll, 0, 1);
  wait_orbits(20);
endtask

task automatic scenario_busy_mask();
  bring_up();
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
  load(GrpAll);
  wait_orbits(1);
  part_busy[3] = 32'h8000_0001;
  part_busy[0] = 32'h0;
  load(GrpRegs);
  wait_orbits(1);
endtask

task automatic scenario_busy_edge();
  bring_up();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_busy[0] = 32'h1;
  part_busy[1] = 32'h2;
  ports_round_robin();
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

task automatic scenario_ecr_guard();
  logic [31:0] value;
  bring_up();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  for (int q = 0; q < 3; q++) part_ctrl[q] = 1 << 2;
  ports_round_robin();
  load(GrpAll);
  u_axil.write(RegEcrGuard, 5 | 7 << 8);
  u_axil.write(RegEcrPeriod, 1);
  u_axil.write(RegEcrGuard + 20'h10, 3 | 4 << 8);
  u_axil.write(RegEcrGuard + 20'h20, 10 | 255 << 8);
  u_axil.write(RegEcrPeriod + 20'h20, 2);
  wait_crossing(1000);
  write_timed(RegEcrCtrl, 100 | 1 << 16);
  write_timed(RegEcrCtrl + 20'h20, 3400 | 1 << 16);
  write_timed(RegEcrCtrl + 20'h10, 1 | 1 << 17);
  for (int o = 0; o < 3; o++) begin
    wait_crossing(90);
    for (int n = 0; n < 6; n++) begin
      for (int q = 0; q < PARTS; q++) u_axil.read(RegL1id + 20'h10 * q, value);
    end
    wait_crossing(1500);
    write_timed(RegEcrCtrl + 20'h10, 2 | 1 << 17);
    status_checks();
  end
  write_timed(RegEcrCtrl, 0);
  wait_orbits(1);
endtask

task automatic scenario_l1a_ecr_boundary();
  logic [31:0] value;
  bring_up();
  all_links(0);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  ports_round_robin();
  load(GrpAll);
  u_axil.write(RegLbOrbits, 1);
  u_axil.write(RegLbCtrl, 1);
  for (int q = 0; q < PARTS; q++) begin
    u_axil.write(RegEcrPeriod + 20'h10 * q, 1);
    write_timed(RegEcrCtrl + 20'h10 * q, 0 | 1 << 16);
  end
  for (int o = 0; o < 3; o++) begin
    for (int q = 0; q < PARTS; q++) item_out[q*64] = q | 4 | (o + 2) << 8;
    push_items();
    issue();
    u_axil.write(RegLbArm, GrpItem);
    wait_crossing(100);
    status_checks();
    wait_crossing(2000);
  end
  wait_orbits(1);
endtask

task automatic scenario_orbit_errors();
  logic [31:0] value;
  bring_up();
  all_links(1);
  u_beam.mode[0] = ModeOnes;
  always_on_items(1);
  part_ctrl[0] = 1 << 1;
  part_ctrl[2] = 1 << 1;
  ports_round_robin();
  load(GrpAll);
  u_axil.write(RegTimCtrl, 2);
  u_axil.write(RegIrqMask, 32'h0FF);
  wait_crossing(100);
  flag_checks(32'h1FF, 32'hFFF);

  // a strobe left out and a stray strobe; irq follows the mask
  wait_crossing(1200);
  u_beam.strobe_skip = 1;
  wait_crossing(1300);
  u_beam.stray_phase = 4;
  wait_crossing(1400);
  u_axil.read(20'h0010C, value);
  u_axil.write(RegIrqMask, 32'h0FE);
  wait_cycles(200);
  u_axil.write(RegIrqMask, 32'h0FF);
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
  u_axil.write(RegTimCtrl, 1);
  u_axil.write(RegLbCtrl, 1);
  wait_crossing(1000);
  u_beam.early_at = (u_beam.pulse_at + ORBIT - 2) % ORBIT;
  wait_orbits(1);
  status_checks();
  flag_checks(32'h020, 32'hFFF);
  u_axil.write(RegLbCtrl, 0);
  wait_orbits(1);
  status_checks();
  flag_checks(32'h1FF, 32'hFFF);
endtask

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
  wait_orbits(1);
endtask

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
  u_axil.write(RegLbCmd, 2);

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
  u_axil.write(RegLbArm, GrpBunchGroup);
  u_axil.write(RegLbCmd, 1);
  u_axil.read(RegLbStatus, value);

  // The release lands after the decision point, so the boundary waits one orbit.
  wait_crossing(ORBIT - 2, 5);
  u_axil.write(RegLbCmd, 2);
  u_axil.read(RegLbStatus, value);
  wait_crossing(100);
  u_axil.read(RegLbStatus, value);
  status_checks();
  wait_orbits(2);
  u_axil.read(RegLbStatus, value);
  u_axil.write(RegLbCmd, 2);
  wait_orbits(1);
endtask

task automatic scenario_aligner();
  bring_up();
  all_links(2);
  for (int t = 0; t < 24; t++) image_wire_term(t, t * 16 + (t % 7));
  for (int t = 0; t < 24; t++) image_item(t * 8, t, t % 4, t);
  for (int p = 0; p < IN_PORTS; p++) begin
    align_cfg[p] = $urandom_range(63, 0) | $urandom_range(ORBIT - 1, 0) << 8 | (p % 2) << 24;
    if (p % 3 == 0) align_mask[p] = $urandom();
  end
  ports_round_robin();
  load(GrpAll);
  u_axil.write(RegIrqMask, 32'h010);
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

task automatic scenario_random(bit calibration);
  int reconfigs;
  bring_up();
  random_links(1);
  u_sources.busy_random_mask = $urandom();
  u_sources.busy_rate = 3000;
  u_sources.cal_random_mask = $urandom();
  u_sources.cal_rate = 2000;
  random_image(48, 32);
  if (!calibration) cal_ctrl = 0;
  load(GrpAll);
  register_checks();
  u_axil.write(RegLbOrbits, $urandom_range(2, 1));
  u_axil.write(RegLbCtrl, 1);
  for (int q = 0; q < PARTS; q++) begin
    u_axil.write(RegEcrGuard + 20'h10 * q, $urandom_range(16'hFFFF, 0));
    u_axil.write(RegEcrPeriod + 20'h10 * q, $urandom_range(3, 0));
    write_timed(RegEcrCtrl + 20'h10 * q, $urandom_range(ORBIT - 300, 0) | $urandom_range(1, 0
                ) << 16);
  end
  reconfigs = 3;
  for (int n = 0; n < reconfigs; n++) begin
    int groups;
    groups = $urandom_range(GrpAll, 1);
    random_image(48, 32);
    if (!calibration) cal_ctrl = 0;
    push_term_selects(1);
    if (groups & (GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable))
      groups |= GrpItem | GrpPrescale | GrpTermSelect | GrpTermTable;
    push_groups(groups);
    issue($urandom_range(1, 0), $urandom_range(1, 0));
    table_checks(10);
    writes_issued.delete();
    u_axil.write(RegLbArm, groups);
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
      u_axil.write(RegBcrCtrl, 32'h0001_0000);
      random_image(48, 32);
      if (!calibration) cal_ctrl = 0;
      load(GrpAll);
      u_axil.write(RegLbCtrl, 1);
      for (int q = 0; q < PARTS; q++) write_timed(RegEcrCtrl + 20'h10 * q, 5 | 1 << 16);
    end
    wait_orbits(1);
  end
endtask

task automatic run_scenario(string name);
  case (name)
    "latency": scenario_latency();
    "bunch_groups": scenario_bunch_groups();
    "prescale": scenario_prescale();
    "prescale_switch": scenario_prescale_switch();
    "deadtime": scenario_deadtime();
    "buckets": scenario_buckets();
    "long_windows": scenario_long_windows();
    "busy_mask": scenario_busy_mask();
    "busy_edge": scenario_busy_edge();
    "ecr_guard": scenario_ecr_guard();
    "l1a_ecr_boundary": scenario_l1a_ecr_boundary();
    "orbit_errors": scenario_orbit_errors();
    "swap_all": scenario_swap_all();
    "shadow_rewrite": scenario_shadow_rewrite();
    "late_release": scenario_late_release();
    "aligner": scenario_aligner();
    "random": scenario_random(0);
    "random_cal": scenario_random(1);
    default: $fatal(1, "unknown scenario %s", name);
  endcase
endtask
