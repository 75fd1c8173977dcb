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

Stand-alone build (256 items, one partition, 8 ports): the top, the SRAM pattern generator and the
slave mode are built, pass lint and elaboration, and are tested by unit tests and by a stand-alone
testbench whose expectations are computed in the testbench from the interface specification. The
reference model does not run at the stand-alone sizes yet.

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
| `make test` | every test in `dv/tests.list`, unit and top level, on fixed seeds |
| `make test-NAME` | one registered test |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, for units whose own tests pass, with the equivalence proofs of surviving rows |
| `make mutants-equivalence` | the equivalence proofs alone |
| `make mutants-draw` | adds drawn rows to the mutant table (`MUTANT_FILES` limits the draw to some sources) |
| `make formal` | SymbiYosys proofs at the formal size (`formal/*/*.sby`) |
| `make prescale-accuracy` | the prescale accuracy measurement |
| `make synth` | full-size synthesis of `gctp_central` at 400 MHz, slow corner |
| `make synth-MODULE` | synthesis of one module with `syn/unit.sdc` |

The tools used for each step are listed in `tools/README.rst`.

## Measured results

Measured on this release with the make target named in each row.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, aligner output to timing word | exactly 8 crossings for every item, port and configuration | 8 crossings on every port for all 1,024 items over three configurations, and in every other top-level test | `make test-top_latency` |
| counting, every counter and per-bunch bin of every block against the model | zero mismatches | 0 mismatches in `top_count_random` (seeds 1 and 2, blocks of 2 to 10 orbits, at least six blocks each), `top_count_flush`, `top_count_orbit_errors` and `top_count_switch`, each block read whole through the monitoring port in both histogram views | `make test-top_count_random`, `make test-top_count_flush`, `make test-top_count_orbit_errors`, `make test-top_count_switch` |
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
| synthesis of `gctp_central` at 400 MHz (2,500 ps), ASAP7 slow corner | no negative slack | worst slack +8.1 ps by the synthesis estimate (+4 ps by its layout estimate), 2,130,752 cells, 290 RAM macros | `make synth` |
| mutants of the units in `dv/mutants/units_ready.list` | every one killed, proved equivalent or waived (at most two) | 25 killed, 8 proved equivalent, 1 waived (m031, a counter-engine add enable whose extra loads reach no write) | `make mutants` |
| unit synthesis at 400 MHz (2,500 ps), ASAP7 slow corner | no negative slack | counter engine +125.6 ps, histogrammer +264 ps, monitoring port +632 ps, readout builder +305.8 ps, calibration arbiter +191 ps, monitors +382 ps | `make synth-gctp_counters` and likewise |

## Known issues

- The stand-alone build is checked by unit tests and by a testbench whose expectations are computed
  from the specification in the testbench itself. The reference model does not run at the
  stand-alone sizes, so stand-alone counting is not compared with the model, and synthesis of
  `gctp_standalone` showed -47.5 ps worst slack in the prescaler's cut divider (synthesis estimate,
  run by hand, no make target yet).
- `make pnr` and `make coverage` do not exist yet. The synthesis figures are estimates without
  layout, and the central build meets 2.5 ns by only a few picoseconds.
- Mutant m031 (counter engine) survives its test and is waived with the reason in
  `dv/mutants/waivers.list`; no equivalence proof was run for it.
- The mutant rows of the histogrammer, monitoring port, calibration arbiter, monitors and readout
  builder (m034 to m042) are drawn but not run: the tests that catch them are top-level tests of
  several minutes each, which would take the mutant run past its time budget. Only the counter
  engine, pattern generator and slave interface joined the mutant run.
- The conservation and record proofs are bounded (290 and 100 cycles). A full record queue and a
  store near its limit are reached in simulation only. L1A implies TAV, the aligner latency, and the
  dead-time and bucket limits through the core did not close as proofs; they run as concurrent
  assertions in every top-level test, and the veto-level dead-time and bucket proof is bounded at
  120 cycles.
- `make formal` was run task by task, not end to end in one run, and its tasks take about ten
  minutes each on a loaded machine.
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
