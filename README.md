# Grimstad-CTP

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
 AXI4 monitoring <--->| monitoring port  <---  readout builder, monitors           |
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
- AXI4 monitoring port: closed and open counter sets, the block-record queue, the closed histogram
  set in a 32-bit and a packed 16-bit view, INCR bursts of up to 256 beats.
- Calibration arbiter: round robin over 32 requesters into the calibration bunch group on selected
  turns, one calibration input per partition.
- Readout builder: records of up to five crossings around each L1A, a 16-record queue over an
  80-crossing store, readout busy, AXI4-Stream master.
- Frequency meter against the 100 MHz reference and busy monitor per port.
- AXI4-Lite register block with shadow copies and host access to every table.

Stand-alone build (`gctp_standalone`: 256 items, one partition, 8 input and 8 timing ports) from
the same core, with:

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

The test command is `make lint test elab mutants`, which `.ci/run` runs.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the central and stand-alone builds, and the formatter check |
| `make test` | every test in `dv/tests.list`, unit and top level, on the seeds that CI takes (`seed=`) |
| `make test-NAME` | one registered test on its CI seeds |
| `make test-long`, `make test-long-NAME` | every seed (`seed=` and `long=`) of every test or of one test, logs in `build/test-long` |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, for units whose own tests pass, with the equivalence proofs of surviving rows |
| `make mutants-equivalence` | the equivalence proofs alone |
| `make mutants-draw` | adds drawn rows to the mutant table (`MUTANT_FILES` limits the draw to some sources) |
| `make formal` | SymbiYosys proofs at the formal size (`formal/*/*.sby`) |
| `make prescale-accuracy` | the prescale accuracy measurement |
| `make synth` | full-size synthesis of both builds at 400 MHz, slow corner, one after the other |
| `make synth-central`, `make synth-standalone` | the same for one build |
| `make synth-MODULE` | synthesis of one module with `syn/unit.sdc` |
| `make coverage` | line and branch coverage of `rtl/` over the registered tests, against 90% (does not pass yet, see the known issues) |

The tools used for each step are listed in `tools/README.rst`.

### Long runs

CI takes one seed of every top-level scenario and the unit-test seeds. `make test-long` adds seed
2 of `top_random`, `top_count_random`, `top_readout_window_change`, `top_cal_partitions`,
`top_cal_round_robin`, `top_cal_relock`, `top_mon_freq`, `top_mon_busy`, `regs`, `timing` and
`aligner`, seeds 2 and 3 of `counters`, and the stand-alone runs `sa_random_long` and
`sa_count_random_long` (blocks of 2 to 10 orbits). We run it before a release and after changes to
the core or the top-level testbench.

## Measured results

Measured on this release with the make target named in each row.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, aligner output to timing word | exactly 8 crossings for every item, port and configuration | 8 crossings on every port for all 1,024 items over three configurations, and in every other top-level test | `make test-top_latency` |
| counting, every counter and per-bunch bin of every block against the model | zero mismatches | 0 mismatches in `top_count_random` (seeds 1 and 2, blocks of 2 to 10 orbits, at least six blocks each), `top_count_flush`, `top_count_orbit_errors` and `top_count_switch`, each block read whole through the monitoring port in both histogram views | `make test-long-top_count_random`, `make test-top_count_flush`, `make test-top_count_orbit_errors`, `make test-top_count_switch` |
| counting in the stand-alone build, the same check | zero mismatches | 0 mismatches in `sa_count_random` (three blocks of 2 to 3 orbits) and `sa_count_random_long` (seven blocks of 2 to 10 orbits) | `make test-sa_count_random`, `make test-long-sa_count_random_long` |
| slave-mode readout: upstream dead-time 0, an upstream L1A on every crossing, `tready` low | no record lost or duplicated with `SA_BUSY_THRESH` set for the round trip | 0 lost, 0 duplicated, `readout_overflow` clear, with links of 7 and 5 cycles and of 18 and 12 cycles; with too small a threshold records are lost and `readout_overflow` is set, as the specification allows | `make test-sa_slave_readout`, `make test-sa_slave_readout_links`, `make test-sa_slave_readout_small` |
| dead-time correction factors from counts and from per-bunch dead-time | reproduced exactly from the hardware counts, and agreeing within the test plan's binomial tolerance | both factors of every luminosity item reproduced to 1e-9; 12 of 15 and 20 of 20 agreement checks made and passed (blocks cut by a re-lock are not checked for agreement) | `make test-top_count_orbit_errors`, `make test-top_count_switch` |
| counter engine against an independent count | zero mismatches | 0 mismatches over about 120,000 closed-set and 35,000 open-set values per seed at the central size and 250,000 at the formal size | `make test-counters`, `make test-counters_small` |
| prescale accuracy, random mode, 100,000 TBPs | within 3 sigma of 1/P | P = 1: exact; 1.5: -0.98 sigma; 7.25: -1.01 sigma; 1,000: -1.10 sigma (distinct seeds); -0.37, -0.03 and -1.20 sigma with zero seeds written | `make prescale-accuracy` |
| prescale accuracy, deterministic mode | exact | floor(K/P) exactly for P = 1, 1.5, 7.25 and 1,000 | `make prescale-accuracy` |
| readout: no readout busy over 2,000 L1As, every 4 crossings with a zero-width window and every 16 crossings with the five-crossing window, `tready` high | no readout busy | 2,000 of 2,000 records sent in both cases, 0 decisions with readout busy, 0 records dropped | `make test-top_readout_target` |
| core proofs at 16 items, 8 terms, 2 partitions, 12-crossing orbit: TAV implies TAP, TAP implies TBP, busy masks, L1A rules, configuration changes only at a block's first event, timing word of an event exactly 8 crossings after its veto result and its sources taken from the aligner | proved | unbounded proofs pass (9 tasks) | `make formal` |
| conservation: every event counted in exactly one block across flush and bank swap | proved | bounded proofs of the L1A counter of a partition and of one input counter pass at 290 cycles, covering a block, its drain, a closed read and the next boundary | `make formal` |
| records neither lost nor duplicated | proved | bounded proof passes at 100 cycles (lock, the first records, any `tready`) | `make formal` |
| isolation: a masked busy never vetoes, a calibration grant sets only its own partition's input | proved | unbounded proofs pass | `make formal` |
| veto proof: no L1A inside dead-time or beyond a bucket | proved | bounded proof at 120 cycles | `make formal` |
| synthesis of `gctp_central` at 400 MHz (2,500 ps), ASAP7 slow corner | no negative slack | worst slack +242.5 ps by the synthesis estimate, 2,131,059 cells, 290 RAM macros | `make synth-central` |
| synthesis of `gctp_standalone` at 400 MHz (2,500 ps), ASAP7 slow corner | no negative slack | worst slack +66.6 ps by the synthesis estimate, 859,966 cells, 260 RAM macros | `make synth-standalone` |
| mutants of the units in `dv/mutants/units_ready.list` | every one killed, proved equivalent or waived (at most two) | 39 rows of 13 units: 29 killed, 8 proved equivalent, 2 waived (m030, a register-index default that no read takes, whose proof is too slow for the run; m031, a counter-engine add enable whose extra loads reach no write) | `make mutants` |
| unit synthesis at 400 MHz (2,500 ps), ASAP7 slow corner | no negative slack | counter engine +125.6 ps, histogrammer +264 ps, monitoring port +632 ps, readout builder +305.8 ps, calibration arbiter +191 ps, monitors +382 ps | `make synth-gctp_counters` and likewise |

## Known issues

- `make coverage` exists but does not pass. Under Verilator every registered testbench compiles,
  but the top-level and stand-alone scenarios were not run to the end: their scenario code builds
  into one very large coroutine that compiles only without optimization, and then runs several
  times slower than the simulator. `veto_standalone` fails from a random initial state in
  Verilator (an item table entry the testbench expects to be zero reads back nonzero), which is not
  yet explained. The 16 unit tests that did run covered 99.7% of their lines and 98.5% of their
  branches, which is not a figure for the whole RTL. Verilator 5.052 gives `$past` of a signal
  declared inside a generate loop the value of the first iteration, and `a_results_held` of the
  veto checker still uses such a signal.
- `make pnr` does not exist yet. The synthesis figures are estimates without layout.
- CI time: `.ci/run` took 26 minutes on 8 jobs with 174 CPU minutes (`make test` 147.5 of them,
  70 tests), so on 2 cores it is expected to take about 90 minutes, inside its limit but over the
  hour we aim at. CI already keeps only one seed of each top-level scenario; the set-up of every
  top-level scenario (about 72,000 cycles) is most of what remains.
- Mutants m030 (register block) and m031 (counter engine) are waived, with their reasons in
  `dv/mutants/waivers.list`. m030 has an equivalence proof job that is too slow for the mutant run;
  no proof was run for m031. Both waivers are now used.
- The histogrammer and monitoring-port rows (m034 to m037) are drawn and have their catching tests
  and proof, but their units are not in the mutant run: the tests that catch them take about five
  CPU minutes a mutant. A short scenario that closes one block with every histogram channel
  selected and reads both views at random start bins would let them join.
- No registered test reads the open counter set across a block boundary after the first drain, and
  the counter engine's zero answer for an open read in flight at the change-over is reached only in
  the counter engine's unit test.
- Stand-alone build: the phase of a mode change after the crossing lock and the timing of a
  `SA_BUSY_THRESH` write on `busy_out` are pinned by the model's own tests only, because in the
  top-level tests another cause always holds `busy_out` at those edges. An upstream L1A inside the
  local simple dead-time was not seen in slave mode. The CI seeds of `sa_random` and
  `sa_count_random` use blocks of 2 to 3 orbits; blocks of 2 to 10 orbits run in `make test-long`.
- The conservation and record proofs are bounded (290 and 100 cycles). A full record queue and a
  store near its limit are reached in simulation only. L1A implies TAV, the aligner latency, and the
  dead-time and bucket limits through the core did not close as proofs; they run as concurrent
  assertions in every top-level test, and the veto-level dead-time and bucket proof is bounded at
  120 cycles. No proof covers the stand-alone build's pattern generator or slave mode.
- `make formal` was run task by task, not end to end in one run, and its tasks take about ten
  minutes each on a loaded machine. The core checker changed for the stand-alone build; its nine
  formal tasks read the same 62 assertions in the formal build, but were not rerun.
- The readout busy rule is conservative: busy rises once the oldest queued record is about 71
  crossings old, however few slots are really in use.
- After `ORBIT_NUMBER` wraps at 2^32 (about 4.4 days) the calibration turn follows the count since
  the lock until the next REGS swap.
- Saturation of the packed histogram view (a bin over 65,535) and a full block-record queue
  (`record_lost`) are modelled but not reached in simulation.
- The re-lock exception of the calibration turn is covered by `top_cal_relock` only.
- In the formal build (12-crossing orbit) the host hold window leaves two crossings per orbit for
  table and shadow writes, and a block lasts at least two orbits because the drain outlasts the
  first decision point.
- Deterministic prescale accumulators near 2^32 are not reached in simulation.
- The register block's and the stand-alone units' unit-test models were written by the designers of
  those units from the specification.
