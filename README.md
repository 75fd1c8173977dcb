# Grimstad-CTP

Release 1.0 with the hot-item rule and per-bunch TAV counts.

Grimstad-CTP is a central trigger processor IP block. On every bunch crossing it decides which
collisions are kept, applies all dead-time, sends a 16-bit timing word to each of 32 ports and counts
what it did per luminosity block. It is written in Verilog-2005 with assertions in bound
SystemVerilog checkers, and runs on one 400 MHz core clock at ten cycles per crossing.

```
                      +---------------------------------------------------------------+
 12 input ports ----->| aligner -> term matrix -> items -> bunch groups -> prescaler |
 (32 bits + tag)      |    ^          ^                                   |         |
                      | generators  calibration arbiter <- cal_req_in    TAP        |
 bc_strobe,           |                                                   v         |
 orbit_pulse -------->| timing generator <--- L1A, trigger type ----- veto unit <---+--- busy_in[31:0]
                      |  (crossing, orbit,                            (4 partitions)|
                      |   BCR, ECR, L1ID,                                  |        |
                      |   block sequencer) --------------------------------+------->+---> 32 timing words
                      |                                                    v        |
 AXI4-Lite control -->| register block        counter engine, histogrammer,        |
 AXI4 monitoring <--->| monitoring port  <---  per-bunch TAV unit, readout builder, |
                      |                        monitors                             |
 AXI4-Stream records<-|                                                             |
                      +---------------------------------------------------------------+
```

## Features

Built and tested in this release, central build:

- Input aligner for 12 ports: per-port delay of 0 to 63 crossings, crossing-tag check, parity,
  missing-word and overrun detection, per-port error masks and per-bit masks.
- Four random and two periodic trigger generators on internal inputs.
- Term and item matrix: 256 terms from an 8-input crossbar and a 256-entry table each, 1,024 items as
  the AND of up to four terms, eight time slots per crossing, double-buffered tables.
- 16 bunch groups over the 3,564-crossing orbit with a 16-bit mask per item.
- Prescaler per item with a 24-bit integer and 8-bit fraction, in pseudo-random or deterministic
  mode.
- Veto unit for four partitions: busy masks, simple dead-time, four leaky buckets, ECR guard,
  on-demand, orbit-error and readout busy; L1A, TAV and trigger type.
- Timing generator: crossing and orbit counters with flywheel and re-lock, BCR and ECR, L1ID per
  partition, luminosity-block sequencer with armed table swaps at orbit boundaries, timing words for
  32 ports at a fixed latency of 8 crossings.
- Counter engine: 3,568 counters of 48 bits per block (TBP, TAP and TAV per item, inputs, busy
  inputs, per-partition L1A, TAP, veto and veto sources), 8-bit front counters flushed into four
  RAM banks per set, with a drain at each boundary and open-set reads.
- Per-bunch histogrammer: 48 channels of 3,564 32-bit bins per block with written-this-block flags,
  selections shadowed in the HISTOGRAM group.
- Per-bunch TAV counts: a 32-bit bin per item and crossing number in every block, counting every
  TAV of every event, in single-port banks split by word group and slot parity, with a
  written-this-block flag per crossing number, so a bin that no event of the block visited reads
  zero.
- AXI4 monitoring port with a 25-bit address: closed and open counter sets, the block-record
  queue, the closed histogram set in a 32-bit and a packed 16-bit view, the closed per-bunch TAV
  set item-major at 0x1000000 at about one beat per cycle, INCR bursts of up to 256 beats.
- Calibration arbiter: round robin over 32 requesters into the calibration bunch group on selected
  turns, one calibration input per partition.
- Readout builder: records of up to five crossings around each L1A, a 16-record queue over an
  80-crossing store, AXI4-Stream master. Readout busy follows the queue entries really held, with a
  reserve for the records of the decision in flight, so the queue absorbs sink stalls as well as
  bursts of L1As.
- Frequency meter against the 100 MHz reference and busy monitor per port.
- AXI4-Lite register block with shadow copies and host access to every table.
- Hot-item rule: each item is counted in a chosen empty bunch group over windows of 2^m orbits
  against a 16-bit threshold of its own. A window that reaches it sets the item's sticky flag one
  orbit later, unless an orbit error touched the window or that orbit, and from the next block on
  the item runs at its prescale times 2^k. The mask of raised items is fixed per block, kept with
  the block's counter set and flagged in its block record, and a new menu clears the rule.

Stand-alone build (`gctp_standalone`: 256 items, one partition, 8 input and 8 timing ports) from
the same core, the hot-item rule and the per-bunch TAV counts included, with:

- an SRAM pattern generator of 256 crossings that replaces the aligner output of chosen ports, once
  per orbit or in a loop from a start crossing;
- a slave mode that takes the crossing number, BCR, ECR, L1A and trigger type from an upstream
  processor's timing word, with upstream lock, missing and malformed word detection;
- `busy_out`, the OR of the local veto, a programmable readout threshold that covers the round trip
  to the upstream processor, and the unlocked upstream in slave mode.

It is tested at the top level against the same reference model as the central build, and by unit
tests and a second testbench whose expectations are computed from the specification.

## Documents

- `doc/interface.rst`: what is seen at the ports and registers; the specification tests are written
  from.
- `doc/design.rst`: the split into units and the contract between them.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/test_plan.rst`: the tests and what each checks.
- `sw/gctp_regs.h`: the register header for software.
- `tools/README.rst`: which tool runs each step.

## Building and testing

The test command is `.ci/run`, which installs what it needs and runs `make lint test elab coverage
formal mutants`, printing the wall and CPU minutes of each target and of the whole run.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the central and stand-alone builds, and the formatter check |
| `make test` | every test in `dv/tests.list`, unit and top level, on the seeds that CI takes (`seed=`), each from a random start state of its design drawn from the seed |
| `make test-NAME` | one registered test on its CI seeds |
| `make test-long`, `make test-long-NAME` | every seed (`seed=` and `long=`) of every test or of one test, logs in `build/test-long` |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | line, branch and user coverage in Verilator on the runs of `dv/coverage/runs.list` (one CI seed of every registered testbench and the top-level scenarios that the per-file figures need; the full-size central and stand-alone top-level testbenches, the prescaler unit testbench and the formal-size core testbench with user coverage alone), each from a random start state; lines and branches of every file of `rtl/` and of the whole against 90%; the test plan's cover goals, those of the model read from the last `make test`, which must run first |
| `make formal` | every SymbiYosys task at the formal size in one run; each task's result, engine, depth or induction length and CPU time in `build/formal/formal.log` |
| `make planted` | the deliberate test bugs of `formal/planted.tsv`, each on a copy of the RTL, against its proof and its assertion (outside CI) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, with the equivalence proofs of surviving rows |
| `make mutants-equivalence` | the equivalence proofs alone |
| `make mutants-draw` | adds drawn rows to the mutant table (`MUTANT_FILES` limits the draw to some sources) |
| `make prescale-accuracy` | the prescale accuracy measurement |
| `make synth` | full-size synthesis of both builds at 400.8 MHz, slow corner, one after the other |
| `make synth-central`, `make synth-standalone` | the same for one build |
| `make synth-MODULE` | synthesis of one module with `syn/unit.sdc` |
| `make pnr`, `make pnr-standalone`, `make pnr-central` | synthesis, place and route on ASAP7 at reduced sizes, equivalence, start from unknown values and a top-level test of the netlist (outside CI) |

The tools used for each step are listed in `tools/README.rst`.

### Long runs

CI takes one seed of every top-level scenario and the unit-test seeds. `make test-long` adds seed
2 of `top_random`, `top_count_random`, `top_readout_window_change`, `top_cal_partitions`,
`top_cal_round_robin`, `top_cal_relock`, `top_mon_freq`, `top_mon_busy`, `regs`, `timing`,
`aligner`, `histogram_small` and `prescaler_accumulator`, seeds 2 and 3 of `counters`, seeds 3 to
5 of `histogram` and 3 and 5 of `monitor`, and the long scenarios `sa_random_long` and
`sa_count_random_long` (blocks of 2 to 10 orbits), `sa_mon_record_queue` (the block-record queue
filled and read at ten boundaries) and `top_ro_window_boundary_long` (22 window changes at block
boundaries). For the per-bunch TAV counts it adds seeds 4 to 8 of `bunch_tav`, `bunch_tav_full`
(the unit at full size), `bunch_tav_items96` (96 items, so that item pairs past ITEMS/2 can be
addressed), `top_tav_every_item` (every item on every crossing at full size) and
`top_tav_whole_sets` (two whole central sets of 1,824,768 beats read through the port, about 28 CPU
minutes). We run it before a release and after changes to the core or the top-level testbench.

## Measured results

Measured on this release with the make target named in each row.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, aligner output to timing word | exactly 8 crossings for every item, port and configuration | 8 crossings on every port for all 1,024 items over three configurations, and in every other top-level test | `make test-top_latency` |
| counting, every counter and per-bunch bin of every block against the model | zero mismatches | 0 mismatches in `top_count_random`, `top_count_flush`, `top_count_orbit_errors` and `top_count_switch`, each block read whole through the monitoring port in both histogram views; every per-bunch TAV bin of every block compared from a dump of the closed set, which the testbench rebuilds from the unit's bank writes, with port reads of a whole item pair that counted, a 256-beat burst of one that did not and a crossing row, and each item's bin sum equal to its TAV counter | `make test-top_count_random` and likewise |
| counting in the stand-alone build, the same check | zero mismatches | 0 mismatches in `sa_count_random` (three blocks of 2 to 3 orbits), per-bunch TAV bins included | `make test-sa_count_random` |
| per-bunch TAV counts with every item's TAV on every crossing | every bin of every block equal to the block's orbit count | 0 mismatches: at 64 items on a 256-crossing orbit every bin of three blocks dumped and read through the port; at 256 items (stand-alone) every bin dumped, with two item pairs and a crossing row read through the port; at 1,024 items in the long run | `make test-tav_every_item`, `make test-sa_tav_every_item`, `make test-long-top_tav_every_item` |
| per-bunch TAV region of the monitoring port, sequential beats with `rready` high | about one beat per cycle | 256 beats in 262 cycles from the address handshake (1.023 cycles a beat); whole sets with the release handshake at 1.031 cycles a beat, gaps between bursts included | `make test-tav_port`, `make test-tav_whole_sets` |
| hot-item rule against the model: counts, candidates, flags, masks and the raised TAPs | zero mismatches | 0 mismatches in `hot_trip`, `hot_threshold_max`, `hot_orbit_errors`, `hot_commit_clear`, `hot_menu` and `hot_windows` (layout size), `top_hot_trip` (full size), `sa_hot_slave`, and in `top_count_random` and `sa_count_random` with random hot-item settings, every counter and bin of every block read whole | `make test-hot_trip` and likewise |
| slave-mode readout: upstream dead-time 0, an upstream L1A on every crossing, `tready` low | no record lost or duplicated with `SA_BUSY_THRESH` set for the round trip | 0 lost, 0 duplicated, `readout_overflow` clear, with links of 7 and 5 cycles, of 18 and 12 cycles, and of 0 and 30 cycles at the upstream phase that needs the most entries; with too small a threshold records are lost and `readout_overflow` is set, as the specification allows | `make test-sa_slave_readout`, `make test-sa_slave_readout_links`, `make test-standalone_slave_readout_links_max`, `make test-sa_slave_readout_small`, `make test-sa_slave_busy_drops` |
| dead-time correction factors from counts and from per-bunch dead-time | reproduced exactly from the hardware counts, and agreeing within the test plan's binomial tolerance | both factors of every luminosity item reproduced to 1e-9; blocks cut by a re-lock are not checked for agreement | `make test-top_count_orbit_errors`, `make test-top_count_switch` |
| prescale accuracy, random mode, 100,000 TBPs | within 3 sigma of 1/P | P = 1: exact; 1.5: -0.98 sigma; 7.25: -1.01 sigma; 1,000: -1.10 sigma | `make prescale-accuracy` |
| prescale accuracy, deterministic mode | exact | floor(K/P) exactly for P = 1, 1.5, 7.25 and 1,000, and over 2^24 TBPs per item with the accumulators past 2^32 | `make prescale-accuracy`, `make test-prescaler_accumulator` |
| prescale accuracy of raised items, random mode, 100,000 TBPs | within 3 sigma of 1/(P·2^k) | shift 1: P = 1: -0.04 sigma; 1.5: +1.78 sigma; 7.25: -1.95 sigma; 1,000: -0.42 sigma. Shift 3: -0.31, +0.18, -0.37 and +0.71 sigma; deterministic mode exactly floor(K/(P·2^k)) in both segments | `make prescale-accuracy` |
| readout: no readout busy over 2,000 L1As, every 4 crossings with a zero-width window and every 16 crossings with the five-crossing window, `tready` high | no readout busy | 2,000 of 2,000 records sent in both cases, 0 decisions with readout busy, 0 records dropped | `make test-top_readout_target` |
| readout busy by occupancy | one record held 500 crossings raises no busy; 16 records queued do, before any record is lost | no readout-busy decision of any partition while one record waited 500 crossings; the queue reached 16 with readout busy and no record lost | `make test-top_ro_occupancy` |
| proofs at 16 items, 8 terms, 2 partitions, 12-crossing orbit | the six properties proved; a bounded proof states its depth | all 32 tasks pass in 22.6 CPU minutes and 5.0 minutes wall in the `.ci/run` of this release. Unbounded: TAV implies TAP and TAP implies TBP (PDR); no L1A inside simple dead-time or beyond a bucket limit, on the decision by induction strengthened with the count since the last L1A and the bucket stamps, and on the timing word by two-step induction with invariants on the picked event's results (bucket limits 1 to 4 directly, 5 to 32 through the word-carries-the-decision proof); a masked busy never vetoes; configuration only at an orbit boundary; the timing word of event n in crossing n+8 with its results; every counter kind (item TBP, TAP, TAV, input, busy input, partition) counted in exactly one block, induction length 3; records neither lost nor duplicated, induction length 1; the hot-item mask changes only on the first event of a block and a raised item's TAP implies its TBP (PDR); flags held at a decision are in the next block's mask unless a new menu empties it or the enable is off, induction length 3; each TAV of an event reaches exactly one per-bunch bin, of its block's set, and a closed-set read returns that block's count, induction length 2, in a harness of the per-bunch TAV unit alone that assumes its documented input schedule. Bounded: L1A implies TAV at 200 cycles (20 crossings). Each task's engine, depth and CPU time are in `build/formal/formal.log` | `make formal` |
| deliberate test bugs, one or more per property | each fails its proof and its assertion | p1 (TAP implies TBP), p3 (busy mask), p4 (configuration), p5 and p5b (conservation), p6 (records) hot1 to hot3 (hot-item mask, raised TAP, latched mask; hot3 through a bounded search of 200 cycles) and tav1 and tav2 (a first visit that adds to a stale word, the last event of a block counted in the next block's set; through a bounded search of 60 cycles) each fail their proof with a counterexample and their assertion in a top-level test; p2 and p2b (dead-time, bucket) fail their assertions and the induction of the unbounded proof, but the bounded search from reset found no counterexample in 164 and 149 cycles (see known issues) | `make planted` |
| line and branch coverage of `rtl/` | 90% of lines and of branches, cover goals reached | lines 99.7% (3,719 of 3,730) and branches 99.9% (1,488 of 1,490) over the 37 runs of `dv/coverage/runs.list`, one of every registered testbench (7 of them top-level scenarios; the full-size central and stand-alone top-level testbenches, the prescaler unit testbench and the formal-size core testbench, whose runs reach no line or branch point that the others miss, are built without line coverage and run for their assertions and cover properties); lowest files `gctp_bunch_tav.v` at 94.9% of lines and 95.8% of branches, `gctp_prescaler.v` at 98.2% and `gctp_hot_items.v` at 99.0% of lines; every model goal reached in the runs of `make test`, and all 31 cover properties of the test plan, each in the run that it names; 187 line points and 42 branches excluded by the two entries of the exclusion list, each with its reason; 40.4 CPU minutes and 6.8 minutes wall in the `.ci/run` of this release | `make coverage` |
| mutants | every row killed, proved equivalent or waived (at most two) | 68 rows of 18 units: 50 killed, 16 proved equivalent, 2 waived (m030 and m031, whose proofs pass but take about 7 and 22 CPU minutes), each mutant run against the shortest registered test that kills it; 10.3 CPU minutes in the `.ci/run` of this release | `make mutants` |
| CI time | about 20 minutes on 8 cores and at most 120 CPU minutes | missed: 33.0 minutes wall and 213.6 CPU minutes for the six targets on a clean clone with an empty HOME, all six passing: lint 1.1, test 138.9 (114 tests), elab 0.1, coverage 40.4, formal 22.6, mutants 10.3. See known issues | `.ci/run` |
| synthesis of `gctp_central` at 400.8 MHz (2,495 ps), ASAP7 slow corner | no negative slack | worst slack +301.0 ps by the synthesis estimate, 2,936,393 cells, 7,458 RAM macros holding 246,988,800 bits (234,881,024 of them in the per-bunch TAV sets); the 32 Gray paths at +2,373.5 ps | `make synth` |
| synthesis of `gctp_standalone` at 400.8 MHz (2,495 ps), ASAP7 slow corner | no negative slack | worst slack +57.7 ps by the synthesis estimate, from an aligner port's capture flag through the crossing's closing in phase 0 into the write data of the readout store, 1,120,826 cells, 2,052 RAM macros holding 70,696,960 bits (58,720,256 in the per-bunch TAV sets); the 32 Gray paths at +2,373.5 ps | `make synth` |
| unit synthesis at 400.8 MHz (2,495 ps), ASAP7 slow corner | no negative slack | per-bunch TAV unit at full size +687.1 ps (595,613 cells, 7,168 RAM macros), monitoring port +190.3 ps (24,817 cells), hot-item unit +829.0 ps (152,859 cells), prescaler +455.1 ps (691,971 cells), register block +913.9 ps (18,070 cells), readout builder +461.9 ps (32,940 cells, 6 RAM macros), calibration arbiter +852.0 ps (3,001 cells), prescaler divider +470.8 ps (1,115 cells), pattern generator +834.4 ps (3,542 cells, 2 RAM macros), monitors +530.8 ps (10,855 cells, the 32 Gray paths at +2,377.8 ps), counter engine +302.6 ps (288,864 cells, 56 RAM macros), histogrammer +564.8 ps (101,515 cells, 168 RAM macros) | `make synth-gctp_bunch_tav` and likewise |

### Layout

Both builds are laid out on ASAP7 at reduced sizes from the same RTL, set by core parameters in
`syn/pnr/sizes.mk`: 64 items, 8 terms, a 256-crossing orbit and 4 timing ports, with one partition
and 4 input ports in the stand-alone build and four partitions and 2 input ports in the central
one. Each keeps every unit, both counter sets with their four banks, the histogrammer, both
per-bunch TAV sets (four banks of 1,024 words of 128 bits each), the readout store and every RAM
macro kind of its full size. The settings are in `syn/pnr/config.mk` and the
constraints in `syn/pnr/gctp_pnr.sdc` (core clock 2,495 ps or 400.8 MHz, reference clock 10 ns,
separate minimum and maximum delays on every port). Of the three paths from the reference clock
into the core clock, all in the frequency meter, the 32 bits of the Gray-coded reference count are
held to one core period from their source flops to the first synchronizer flops, with clock latency
left out and no hold check, and the two single-bit reset levels are not timed. The sign-off report
lists the Gray paths at each corner, and `make pnr` fails unless all 32 are timed under that limit
with positive slack. `make pnr` runs outside CI.

The sign-off report also reads the constraints that the timer holds after routing. `make pnr` fails
unless both clocks have their stated periods, every port but the clocks has a minimum and a maximum
delay on both edges, every input but the asynchronous busy and calibration requests and every
output is timed for setup and hold, no endpoint is left untimed once the reset paths are set aside
(the first flops of the synchronizers excepted), and the only timing exceptions are the four of
`syn/pnr/gctp_pnr.sdc` described above.

Synthesis for the layout keeps every register of the RTL and keeps the core's units apart with
their RTL ports, so that the netlist is proved against the RTL unit by unit, each unit with the
others as boxes compared at their pins. The layout flattens the units, and the routed netlist is
proved equal to that synthesized netlist register by register. The synthesized netlist of each
build also runs the `gate_level` scenario of the top-level testbench against the model, in four
states from unknown values. The same scenario runs on the RTL at both sizes in CI
(`top_pnr_gate_level`, `sa_pnr_gate_level`).

Figures of `make pnr`, run as one command in a clean checkout of this release's RTL, 28 minutes for both builds with four cores for the router while other jobs ran:

| figure | stand-alone | central |
| --- | --- | --- |
| cells after synthesis | 301,712 | 294,118 |
| worst setup slack after synthesis, WC (ps) | +155.7 | -189.5 |
| cells after routing (no taps or fillers) | 383,713 | 330,677 |
| cell and macro area (um2) | 155,188 | 144,330 |
| RAM macros | 63 | 61 |
| worst setup / hold slack, WC (ps) | +188.4 / +51.9 | +320.8 / +53.8 |
| worst setup / hold slack, BC (ps) | +904.9 / +16.0 | +928.0 / +13.4 |
| Gray paths of the reference count timed under their limit, worst slack WC / BC (ps) | 32 of 32, +2,388.6 / +2,448.0 | 32 of 32, +2,388.0 / +2,448.2 |
| unrouted nets, router DRC violations | 0, 0 | 0, 0 |
| clock periods, ports without both delays, untimed endpoints other than the synchronizers, timing exceptions other than the four listed | 2,495 and 10,000 ps, 0, 0, 0 | 2,495 and 10,000 ps, 0, 0, 0 |
| synthesized netlist equal to RTL, unit by unit | 21 of 21 units proved | 19 of 19 units proved |
| routed netlist equal to synthesized netlist | proved | proved |
| control outputs known after reset from an unknown start | yes | yes |
| `gate_level` test of the synthesized netlist against the model | passed, 40,846 cycles, 0 mismatches | passed, 42,084 cycles, 0 mismatches |

The negative slack after synthesis is the synthesis estimate with every register kept, before
placement. Both routed builds meet setup and hold at both corners. The worst setup paths of both
run from input ports, whose paths carry the buffers that hold repair adds behind every input pin
(the clock tree reaches the flops about 500 ps after the ideal edge at WC, while the minimum input
delay of 50 ps counts from that edge). Each aligner port therefore registers its word at the pins
before its checks. Hold is repaired to 20 ps above zero (`syn/pnr/config.mk`); at the BC corner
both builds end above zero but short of that margin (see known issues). The equivalence jobs do not
judge clock-domain crossings or glitches, because both clocks are listed.

## Known issues

- CI time: the `.ci/run` of this release used 213.6 CPU minutes against the 120 allowed, and
  33.0 minutes wall. Nearly the same test set has taken 115.4 CPU minutes here on a faster run,
  because the machine's speed varies by about 1.9 times between runs, but even that run left only
  4.6 CPU minutes. The event counter's checker, bound to every counter instance, adds to every
  top-level test; its share was not measured. The six tests of the
  re-lock deferral (`relock_decision`, `sa_pnr_relock_decision`), the stray upstream BCR
  (`sa_stray_bcr`) and reads under a write (`host_overlap`, `sa_host_overlap`,
  `host_overlap_tables`) take 1.0 CPU minute of it, and the re-lock parts of `top_ecr_guard`,
  `timing` and `slave_if` add to that; no cut elsewhere pays for them. The largest cost is the
  bound checkers, about 43% of the CPU time of a full-size top-level simulation; about a quarter of
  `top_deadtime` is the simulation copies of the formal properties. The mend, not built, is to make
  the bound checkers cheaper with the same properties.
- Layout size: in the layouts of this release the reduced builds have 301,712 (stand-alone)
  and 294,118 (central) cells after synthesis, against the aim of about 150,000. The histogrammer,
  monitoring port, readout builder and register file barely shrink with the parameters, and fewer
  items or input ports take the counter banks below 4,096 bits, so that they become flops. The
  mend, not built, is a layout unit by unit. No unit is laid out alone at full size, and the
  full-size per-bunch TAV sets (7,168 macros in the central build) are synthesized but not laid
  out.
- Layout hold margin: in the layouts of this release, with hold repaired to 20 ps above zero,
  the worst hold slack at the BC corner is +16.0 ps (stand-alone) and +13.4 ps (central), short
  of the 20 ps asked of the repair. In both builds the worst endpoint is a data pin of a RAM macro
  in the histogrammer, fed from a register, where the macro's hold time and the clock skew leave
  the least room. The repair works on
  the timing estimate before detailed routing, and the routed BC corner times up to about 17 ps
  lower. The mend, not built, is a hold repair on the routed design.
- Layout margin against small changes: the worst setup paths of both builds run from input pins
  (`s_in_valid` in the stand-alone build, `rst_n` in the central one) through the buffers that
  hold repair adds, and the layout moves a lot with small changes of the netlist. Two small RTL
  changes that were tried (the aligner's overrun counted a cycle after the word, and the register
  port's buffers loaded without the reset term) gave a central layout that missed WC setup by
  67.2 ps on `rst_n` into the register port's read-address buffer, and a stand-alone layout with
  98 router DRC violations, so neither is in the RTL. The mend, not built, is a hold repair that does not pad the inputs for more clock latency
  than the routed tree has (it estimates 80 to 140 ps more), and a look at the router's violations.
- Layout equivalence: the synthesized netlists are proved against the RTL unit by unit, with the
  other units as boxes, and the routed netlists against the synthesized ones. A proof of the whole
  synthesized build against the RTL gave no answer in 900 s. The jobs list both clocks, so
  crossings and glitches are not judged, and at 8 terms the matrix's read selects that pass the
  ends of their vectors (see the design review) are free values in the reference.
- L1A implies TAV is proved only to 200 cycles (20 crossings), and the aligner latency
  (`a_p5_align_latency`) is not proved. Both run as assertions in every top-level test.
- The deliberate dead-time and bucket bugs (p2, p2b) fail their assertions and the induction of
  the unbounded proof, but no counterexample from reset was found. The first non-zero dead-time
  or bucket takes effect after the first 12-crossing orbit, so the shortest one is about 170 cycles,
  and the bounded search was stopped at 164 and 149 cycles after 13 CPU minutes.
- The records proof treats the store's slots as free values, so it holds for any slot state, but
  no cover trace with the real slot allocator reaches the store at its limit. That would need about
  800 cycles. A full queue of 16 records with `tready` low and readout busy is reached.
- Mutants m030 (register decode) and m031 (counter engine) are waived, which uses both waivers:
  their equivalence proofs pass, but take about 7 and 22 CPU minutes, more than the mutant run can
  spend. On a loaded machine `make mutants-equivalence` runs past its 1,800 s limit on m031. Rows
  m053 to m056 were drawn on the prescaler lane and the monitoring port, on lines that the
  hot-item rule did not change, because the draw selects files, not lines. For the same reason
  rows m057 to m070 were drawn on the per-bunch TAV unit and the port's new TAV reader only, not on
  the changed lines of `gctp_mon_axi.v`. Row m062 left the table because it does not build. The
  rows of m057 to m070 were run before the table was committed (a copy was kept before the first
  run), and only their test column was filled in after it. The proof of m059 holds for the runs
  from reset, as eqy compares the outputs wherever the original design is defined.
- The block-record queue keeps a record that arrives as a full queue gives one up, but the arrival
  cycle is not visible at the ports. `sa_mon_record_queue` reaches the case and checks every later
  read, in `make test-long` only.
- The CI seeds of `sa_random` and `sa_count_random` use blocks of 2 to 3 orbits. Blocks of 2 to 10
  orbits run in `make test-long`.
- No proof covers the stand-alone build's pattern generator or slave mode.
- In the formal build (12-crossing orbit) the host hold window leaves two crossings per orbit for
  table and shadow writes, and a block lasts at least two orbits because the drain outlasts the
  first decision point.
- The readout unit tests lose the crossing lock only at reset, and the TAV stream always arrives
  in phases 1 to 8.
- The register block's and the stand-alone units' unit-test models were written by the designers
  of those units from the specification.
- Hot-item rule: the model accepts either value for a `HOT_FLAG` or `HOT_MASK` read that samples
  the commit cycle, which the control port never produces. The model does not check the answer
  time of these registers (6 to 8 cycles at the port); only the unit test and the unit's checker
  measure it.
- Per-bunch TAV counts, proof: the conservation proof of the unit (`bunch_tav prove`) is a
  unit-level harness at the formal size that assumes the unit's documented input schedule; that
  the core delivers it is checked in simulation only. It names about 30 internal registers, so a
  restructure of the unit needs the harness updated. It does not cover a loss of the phase lock
  other than at reset, nor the RAM wrapper.
- Per-bunch TAV counts, tests: no top-level test can reach a crossing row that no event of a block
  visited (every closed block visits every crossing number), so such rows are read as zero in the
  unit test only; the top-level tests read a row where no item had a TAV instead. The testbench's
  dump of a closed set is rebuilt from the unit's bank writes, not read from the RAMs, so the read
  path is checked by the port reads. `top_count_flush`, `top_count_orbit_errors` and
  `top_count_switch` have no long seeds with boundaries every 2 to 10 orbits; `top_count_random`
  seed 2 and `sa_count_random_long` do. A whole central set is read through the port only in the
  long run (`top_tav_whole_sets`, about 28 CPU minutes); in CI whole sets are read at the layout
  size. Nothing asserts that `tav_rd_data` is known, because sampling it every cycle at full size
  doubled the unit's simulation cost.
- Per-bunch TAV counts, sizes: the unit takes ITEMS of 16 or a multiple of 32, which the
  specification states; every build meets it.
- A burst that the master stalls across a block change-over can return per-bunch TAV beats (and
  counter or histogram beats) of two blocks, as the specification states; software holds the
  boundary with the release handshake while it reads a set in several bursts.
- `dv/checkers/gctp_mon_axi_chk.sv` holds two checker modules, the port's and the TAV reader's,
  and the coverage report names the reader's cover property after the first.
- Re-lock and slave-mode cases: `relock_decision` and `sa_stray_bcr` run at the layout size
  (256-crossing orbit) only, so the stray-BCR case was not run at full size. Two upstream pulses
  falling in one crossing are reached in the `slave_if` unit test only. A re-lock that cancels a
  pending ECR is reached once, in `top_ecr_guard`, for a requested ECR on one partition.
- Reads under a write (`host_overlap`) run in the central build at the layout size and in the
  full-size stand-alone build, not at the formal size, which has no top-level testbench.
- The top-level testbench registers the hot-item scenarios after its main block, so they do not
  change the random stream of the scenarios registered before them. A scenario registered before
  the main block changes the stimulus of every random scenario of the same seed.
