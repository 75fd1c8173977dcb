# Grimstad-CTP

Grimstad-CTP is a central trigger processor IP block. On every bunch crossing it decides which
collisions are kept, applies all dead-time, sends a 16-bit timing word to each of 32 ports and counts
what it did per luminosity block. It is written in Verilog-2005 with assertions in bound
SystemVerilog checkers, and runs on one 400 MHz core clock at ten cycles per crossing.

```
                      +---------------------------------------------------------------+
 12 input ports ----->| aligner -> term matrix -> items -> bunch groups -> prescaler |
 (32 bits + tag)      |    ^          ^                                   |         |
                      | generators  calibration                          TAP        |
 bc_strobe,           |                                                   v         |
 orbit_pulse -------->| timing generator <--- L1A, trigger type ----- veto unit <---+--- busy_in[31:0]
                      |  (crossing, orbit,                            (4 partitions)|
                      |   BCR, ECR, L1ID,                                           |
                      |   block sequencer) ---------------------------------------->+---> 32 timing words
 AXI4-Lite control -->| register block (shadow and active copies, table access)    |
 AXI4 monitoring <--->| counters, histograms                          (not built)  |
 AXI4-Stream records<-| readout builder                               (not built)  |
                      +---------------------------------------------------------------+
```

## Features

Built and tested in this release:

- Input aligner for 12 ports: per-port delay of 0 to 63 crossings, crossing-tag check, parity,
  missing-word and overrun detection, per-port error masks and per-bit masks.
- Four random and two periodic trigger generators on internal inputs.
- Term and item matrix: 256 terms from an 8-input crossbar and a 256-entry table each, 1,024 items as
  the AND of up to four terms, eight time slots per crossing, double-buffered tables.
- 16 bunch groups over the 3,564-crossing orbit with a 16-bit mask per item.
- Prescaler per item with a 24-bit integer and 8-bit fraction, in pseudo-random or deterministic
  mode.
- Veto unit for four partitions: busy masks, simple dead-time, four leaky buckets, ECR guard,
  on-demand and orbit-error busy; L1A, TAV and trigger type.
- Timing generator: crossing and orbit counters with flywheel and re-lock, BCR and ECR, L1ID per
  partition, luminosity-block sequencer with armed table swaps at orbit boundaries, timing words for
  32 ports at a fixed latency of 8 crossings.
- AXI4-Lite register block with shadow copies and host access to every table.

Not built yet: the counter engine, the per-bunch histogrammer, the calibration arbiter, the readout
builder, the monitors, the monitoring port (it answers every access with SLVERR) and the stand-alone
build. Their interfaces are specified in the interface specification.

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
| `make lint` | Verilator `-Wall` and slang on the central build, and the formatter check |
| `make test` | every test in `dv/tests.list`, unit and top level, on fixed seeds |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, for units whose own tests pass, with the equivalence proofs of surviving rows |
| `make mutants-equivalence` | the equivalence proofs alone |
| `make formal` | SymbiYosys proofs at the formal size |
| `make prescale-accuracy` | the prescale accuracy measurement |
| `make synth` | full-size synthesis of `gctp_central` at 400 MHz, slow corner |

The tools used for each step are listed in `tools/README.rst`.

## Measured results

Measured on this release with the make target named in each row. Figures of units that are not
built yet are not measured.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, aligner output to timing word | exactly 8 crossings for every item, port and configuration | 8 crossings on every port for all 1,024 items over three configurations, and in every other top-level test | `make test-top_latency` |
| prescale accuracy, random mode, 100,000 TBPs | within 3 sigma of 1/P | P = 1: exact; 1.5: -0.98 sigma; 7.25: -1.01 sigma; 1,000: -1.10 sigma (distinct seeds); -0.37, -0.03 and -1.20 sigma with zero seeds written | `make prescale-accuracy` |
| prescale accuracy, deterministic mode | exact | floor(K/P) exactly for P = 1, 1.5, 7.25 and 1,000 | `make prescale-accuracy` |
| synthesis of `gctp_central` at 400 MHz (2,500 ps), ASAP7 slow corner | no negative slack | worst slack +49.7 ps by the synthesis estimate, 1,658,119 cells, 60 RAM macros | `make synth` |
| veto proof at 16 items and 2 partitions: TAV implies TAP, no L1A inside dead-time or beyond a bucket, a masked busy never vetoes | proved | bounded proof passes at 120 cycles, covers reached | `make formal` |
| mutants | every one killed, proved equivalent or waived (at most two) | 22 killed, 7 proved equivalent, 1 waived | `make mutants` |

## Known issues

- Not built: the counter engine, the histogrammer, the calibration arbiter, the readout builder, the
  monitors, the monitoring port and the stand-alone build. The counting, readout and
  correction-factor targets are therefore not measured, and `make pnr` and `make coverage` do not
  exist yet.
- `top_random_cal` fails: calibration requests are never granted, because the calibration arbiter is
  not built. It is listed in `dv/known_failures.list`.
- The veto proof is bounded at 120 cycles (twelve crossings) with dead-time up to 5 and windows up to
  7 crossings; an unbounded proof did not close. Longer windows are covered by `veto_long` and
  `top_long_windows` in simulation only.
- In the formal build (12-crossing orbit) the host hold window leaves two crossings per orbit for
  table and shadow writes.
- The synthesis figure is the synthesis estimate without layout; place and route has not been run.
- The core-level proofs (TAP implies TBP across units, configuration changes only at an orbit
  boundary, the latency of the timing word) are not in the project yet. Their properties run as
  concurrent assertions of the core checker in every top-level test.
- Mutant m010 (a reset value in the aligner) is waived: its equivalence proof did not close. The
  equivalence proofs make `make mutants` take about half an hour, well over the ten-minute aim.
- Deterministic prescale accumulators near 2^32 are not reached in simulation.
- The register block's unit-test model was written by the designer of the block; its expected
  values were later checked against the register map of the interface specification.
