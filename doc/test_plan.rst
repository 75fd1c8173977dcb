Grimstad-CTP test plan
======================

The top-level tests drive ``gctp_central`` from behavioural models of its surroundings and compare
every timing word of every crossing with a transaction-level reference model. The model and the tests
are written from the interface specification alone. Unit tests of the designers sit beside them under
``dv/unit`` and are not listed here.

Testbench
---------

The testbench (``dv/top``) holds the DUT and these models:

.. list-table::
   :header-rows: 1

   * - model
     - file
     - behaviour
   * - clock recovery and link receivers
     - ``gctp_tb_beam.sv``
     - ``bc_strobe`` at phase 0 of every crossing, ``orbit_pulse`` with crossing 0; missing, early and
       moved pulses on request. Each of the 12 ports sends at most one word per crossing at a random
       phase, with the tag the configured delay and offset need, in one of several data modes.
       Tag, parity, missing-word and overrun errors are injected at set rates.
   * - busy and calibration sources
     - ``gctp_tb_sources.sv``
     - ``busy_in`` and ``cal_req_in`` levels changed at any cycle, randomly or by the scenario
   * - serializers
     - ``gctp_tb_serializers.sv``
     - capture ``m_tw_data`` at ``m_tw_valid`` and report data that changes inside a crossing
   * - control master
     - ``gctp_tb_axil.sv``
     - AXI4-Lite accesses one at a time with random valid and ready delays, a write and read presented
       in one cycle, and aborts at a core reset
   * - monitoring master and record sink
     - ``gctp_tb_monitor_port.sv``
     - AXI4 bursts that must be answered SLVERR on every beat with the right ID and ``RLAST``, and a
       stream sink with random ``TREADY`` that must never see ``TVALID`` (both units are not built)

The scenario (``+scenario=NAME``) acts as software would: it builds a configuration image, writes the
shadow copies and tables through the control port, arms the groups in ``LB_ARM`` and requests a close
in ``LB_CMD``. A background task releases the closed block early in every orbit. Writes to registers
that are read at phase 0 (``BCR_CTRL``, ``ECR_CTRL``, ``PART_ONDEMAND``) are started at phase 2 so
that they land inside a crossing.

Every stimulus goes into ``stim.log`` with the clock edge at which the DUT samples it, and every
timing word and every change of ``irq`` into ``out.log``. Control writes are logged with the cycle
they were taken in and the cycle ``BVALID`` was first seen, reads with the data and response.
Resets of each domain and the accesses aborted by them are logged too. The simulation stops with an
error when a testbench check fails or the scenario runs past its cycle limit.

Reference model
---------------

The model (``dv/model/gctp_model.py``, NumPy) reads the two logs and rebuilds the block crossing by
crossing from the phase lock after each core reset:

- phase and crossing lock, flywheel, early and missing pulses, re-lock candidates, orbit-error busy;
- block sequencer with decision at ORBIT-3, release, close requests, automatic blocks and armed groups;
- shadow and active copies of the registers and both banks of every table, with a known flag per
  table entry so that a scenario that uses an entry it never wrote is rejected;
- aligner capture, delay, tag, parity, missing and overrun, error mask and bit masks;
- random and periodic generators, calibration arbiter, terms, items and bunch groups;
- prescaler in both modes (bit-exact lanes and cuts), veto sources, L1A, TAV, trigger type, BCR, ECR
  with its guard window, and L1ID;
- the sticky flags of ``STATUS`` and ``ALIGN_ERRFLAGS`` with their W1C clears, and ``irq``.

It checks every timing word of every crossing (port, field and crossing are printed for each
mismatch, and all of them go to ``mismatches.txt``), the position of ``m_tw_valid``, the responses
and read data of the control port, and the host hold window. Reads of registers that move with time
(counters, ``L1ID``, block status) are accepted within the few crossings in which the value can
change. ``STATUS`` and ``ALIGN_ERRFLAGS`` are checked bit by bit wherever the model knows the bit,
and ``irq`` (logged by the testbench at every change) is compared with ``STATUS`` AND ``IRQ_MASK``
in every cycle where the model knows that value.

The model also writes the per-block counters of the counter map to ``counters.json`` for the counter
engine, which is not built yet: TBP, TAP and TAV per item, inputs, busy inputs by the decision
sample of each event, and per partition the L1As and the events with a TAP, with any veto and with
each veto source. For every item with a TAP it adds both dead-time correction factors, from the item
counts and from the per-bunch dead-time. Each scenario has cover goals in the model that must be
reached, and any unparsed log line fails the run.

``dv/model/test_model.py`` checks the model itself on small hand-made stimuli whose expected results
were worked out by hand.

Running
-------

``make test-top_NAME`` runs one registered test: the simulation, then ``dv/top/run.sh WORK``, which
runs the model on the logs in ``WORK`` and prints ``TEST PASSED`` when nothing differs. The logs,
``mismatches.txt`` and ``counters.json`` stay in ``build/test/top_NAME``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover goals
     - rules exercised
   * - ``top_latency``
     - all 1,024 items, each the AND of two single-input terms, over three configurations: random
       aligner delays and tag offsets, new input selects and port partitions, then items moved to
       other partitions with new trigger types
     - every item has a TAV, 3 boundaries, 1,000 L1As
     - latency of 8 crossings for every item and port, delay and partition changes at a boundary
   * - ``top_bunch_groups``
     - items with zero, single-group, full and random masks over random maps, then the inverted map
     - 48 items with a TBP
     - bunch-group masking, zero mask, map read two crossings early from the new bank
   * - ``top_prescale``
     - 32 items firing on every crossing, one per slot, with P of 1, 1.5, 7.25, 1,000, below 1,
       257/256, 10 and 0, in both modes, zero seeds on two lanes
     - 1,000 TBPs in each mode
     - bit-exact lanes and cuts, accumulator, disabled items, seed replacement
   * - ``top_prescale_switch``
     - the prescale set switched three times while items fire on every crossing
     - 4 boundaries, TBPs in both modes
     - accumulator reset and seed load at a PRESCALE swap only
   * - ``top_deadtime``
     - simple dead-time of 0, 1, 65,535 and 5 crossings, then changed values
     - 1,000 dead-time vetoes
     - dead-time rule and its change at a REGS swap
   * - ``top_buckets``
     - buckets with N = 1 and 2 at W = 4,000 and 65,535, unselected buckets, a second bucket added
     - 1,000 bucket vetoes
     - token rule over event crossings, tokens kept across a settings change
   * - ``top_long_windows``
     - dead-time and buckets of 65,535 crossings run for 20 orbits
     - 3 L1As after a full window
     - end of the longest windows, counting past orbit wraps
   * - ``top_busy_mask``
     - busy inputs toggling fast with disjoint partition masks and one partition with none
     - 100 busy vetoes, 100 crossings with a masked-out busy set and no veto
     - a masked-out busy never vetoes
   * - ``top_busy_edge``
     - busy pulses of 1 to 12 cycles starting at every phase around the decision crossing
     - 50 busy vetoes
     - sample at phase 0 sees the level at phase 8 of the crossing before; busy rising in phases 0
       to 7 of the decision crossing of event n vetoes n + 1, in phase 8 or 9 first n + 2
   * - ``top_ecr_guard``
     - periodic ECRs, a requested ECR near crossing 0, a guard window running past the orbit end,
       ``L1ID`` read around the ECR
     - 6 ECRs, 20 guard vetoes, 20 status reads
     - ECR decision at crossing 0, guard window, L1ID after an ECR
   * - ``top_l1a_ecr_boundary``
     - automatic blocks every orbit, ECR at crossing 0 every orbit, item tables swapped every block
     - 2 crossings with an L1A, an ECR and a block boundary together
     - L1A on the ECR crossing gets the new ECR count; first event of a block uses the new bank
   * - ``top_orbit_errors``
     - a missing pulse, an early pulse, a pulse moved by 700 crossings (re-lock after two orbits),
       an early pulse while a boundary is decided; after each, ``STATUS``, ``ALIGN_ERRFLAGS`` and
       the aligner counters read, some flags cleared and read again, ``IRQ_MASK`` changed once
       while a flag is set
     - each error kind, one re-lock, one refused re-lock, 100 orbit-busy vetoes; 10 exact
       ``STATUS`` reads with bits 0 to 5 seen set, 6 exact ``ALIGN_ERRFLAGS`` reads, 1,000 cycles
       of ``irq`` checked high and low
     - flywheel, candidate, orbit-error busy, predictions after a re-lock, sticky flags, W1C,
       ``irq``
   * - ``top_swap_all``
     - two random configurations, each swapped with every group; register and read-back checks
     - 2 swaps of all groups
     - every table flips and REGS copies at one boundary; unmapped and read-only accesses
   * - ``top_shadow_rewrite``
     - every shadow table and ``HIST_SEL`` rewritten back to back in random order while the trigger
       path runs; in two orbits, seed, ``HIST_SEL`` and map writes and table reads back to back
       across both edges of the hold window at a random phase; then swapped
     - 5,000 table writes, 4 held accesses, 4 accesses taken in at the start edge of the window
     - host phases never disturb trigger reads; shadow writes invisible until the swap; host hold
       window and its edges; ``PS_SEED`` and ``HIST_SEL`` read back as written
   * - ``top_late_release``
     - release written at ORBIT-2 with a bunch-group swap armed
     - one waiting decision
     - the boundary waits an orbit; crossings 0 and 1 of that orbit use the old map
   * - ``top_aligner``
     - delays, offsets, error masks and bit masks with injected tag, parity, missing and overrun
       errors; error counters read; delays changed at a swap. Five times the errors stop for 80
       crossings, so that the counters, ``ALIGN_ERRFLAGS`` and ``STATUS`` are read at known
       values, and flags are cleared per bit and read again
     - 100 counter reads checked, 5 overruns, 150 exact counter fields, 6 exact reads of each flag
       register, 1,000 cycles of ``irq`` checked high and low
     - aligner rules, counters and flags
   * - ``top_random``
     - random configurations reloaded with random groups, automatic blocks, ECRs, on-demand busy,
       random busy and generators, link errors, read-backs, a reference reset and a core reset in
       mid-traffic with an access in the first cycle after each
     - 4 boundaries, 100 L1As, 30 checked reads
     - everything above together; reset behaviour of both domains
   * - ``top_random_cal``
     - ``top_random`` with calibration requests and the arbiter enabled
     - 10 calibration grants
     - calibration arbiter (not built yet)
   * - ``top_model_self``
     - the model against hand-worked cases
     - none
     - the model's own reading of the rules

Cases for units not built yet
-----------------------------

These cases come from the design review and wait for their units. Each becomes a top-level test
against the model when its unit is built.

.. list-table::
   :header-rows: 1

   * - unit
     - case
     - expected
   * - calibration arbiter
     - requester 3 on a port of partition 0 and requester 20 on a port of partition 1, each
       partition with its own calibration item on inputs 390 and 391
     - a grant of requester 3 fires only partition 0's item, and one of requester 20 only
       partition 1's
   * - calibration arbiter
     - one requester holds type 5 through a calibration group of 30 crossings, no other requester
       waiting
     - one grant; the next only after the request has been zero on two successive samples
   * - calibration arbiter
     - random requests over many orbits
     - every grant falls on a crossing of the calibration group and on a calibration turn
   * - histogrammer
     - one-orbit blocks, a re-lock at crossing 2,000 closing block k
     - bins 2,000 to 3,563 of block k read zero in the normal and the packed views
   * - histogrammer
     - a core reset and a re-lock inside the first orbit of a block
     - every bin of every block equals the model
   * - counter engine
     - an item firing every crossing and an L1A on the last crossing of a block
     - every count lands in its own block, none in the block two later
   * - counter engine
     - software polls the open set back to back while an item fires every crossing
     - no mismatch, and no read waits more than one crossing
   * - stand-alone slave mode
     - upstream simple dead-time 0, an L1A every crossing, ``m_axis_tready`` low
     - ``busy_out`` rises early enough that no record is lost

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes these readings:

- A write takes effect for phase-0 logic when ``BVALID`` is first high in that cycle or before, and
  the phase-0 cycle is the cycle in which ``bc_strobe`` is high.
- The control port sees the hold window from phase 1 of crossing ORBIT-4 to phase 0 of crossing 6
  (from phase 1 of the lock crossing in the first orbit). A register write takes effect three
  cycles after it starts, so no write to a shadowed register, ``LB_ARM`` or ``LB_CMD`` may take
  effect inside the window after phase 3 of crossing ORBIT-4; a held write may take effect as soon
  as the window has passed. When a table access starts after it is taken in is not
  visible: one taken in from phase 2 of crossing ORBIT-4 on must be answered after the window, one
  taken in more than a crossing before the window must be answered within two crossings, and one
  in between may be either. Every table access takes at most two crossings and six cycles outside
  the window.
- ``PS_SEED`` writes are held like those of the other shadowed registers.
- A ``STATUS`` or ``ALIGN_ERRFLAGS`` bit is set somewhere in a span around its event: an orbit
  error, a re-lock, a waiting decision or a phase error within three crossings from its cycle, an
  aligner error of event n from crossing n - 2 to n + 3, an overrun within three crossings from its
  word, ``block_closed`` from a crossing before the boundary to three after. Where such a span is
  open or straddles the last clear, the bit is not checked. ``freq_done`` is never checked, because
  the frequency meter is not modelled, and ``readout_overflow`` must read 0. ``irq`` may follow a
  change of ``STATUS`` or ``IRQ_MASK`` by up to three cycles.
- The dead-time correction factor from per-bunch dead-time takes N as the number of orbits that
  started in the block.
