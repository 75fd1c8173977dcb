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
     - ``busy_in`` and ``cal_req_in`` levels changed at any cycle, randomly or by the scenario,
       one requester at a time or with its three bits changing a cycle apart
   * - serializers
     - ``gctp_tb_serializers.sv``
     - capture ``m_tw_data`` at ``m_tw_valid`` and report data that changes inside a crossing
   * - control master
     - ``gctp_tb_axil.sv``
     - AXI4-Lite accesses one at a time with random valid and ready delays, a write and read presented
       in one cycle, and aborts at a core reset
   * - monitoring master
     - ``gctp_tb_monitor_port.sv``
     - AXI4 reader with random ``ARVALID`` delays and ``RREADY`` backpressure, INCR bursts of 1 to
       256 beats at 25-bit addresses, bursts of other sizes and burst types, and refused write
       bursts next to the reads. It checks ``RID``, ``BID``, ``RLAST`` and stable data under
       ``RVALID``. Background bursts run in every scenario over every region of the port, mapped or
       not, and over the per-bunch TAV region in the counting and TAV scenarios
   * - per-bunch TAV monitor
     - ``gctp_tb_tav_monitor.sv``
     - bound into ``gctp_bunch_tav``; keeps a copy of both TAV sets from the bank writes and written
       flags that the design notes name, only the words written non-zero, and dumps the closed set
       on request
   * - record sink
     - ``gctp_tb_records.sv``
     - ``TREADY`` random, in long low stretches or always high, as the scenario sets it; every
       handshake logged; ``TVALID`` must be held with stable data until ``TREADY``, never unknown
       and low while ``rst_n`` is low

The scenario (``+scenario=NAME``) acts as software would: it builds a configuration image, writes
the shadow copies and tables through the control port, arms the groups in ``LB_ARM`` and requests a
close in ``LB_CMD``. Scenarios that do not test table writes put the term tables and bunch-group
maps into bank 0 of their RAM models during the reset instead, and read every word back before the
reset ends. The RAMs keep them through the reset, and each word is logged for the model.
``top_swap_all``, ``top_shadow_rewrite``, ``top_late_release`` and ``sa_random`` write every table
through the control port. Each scenario is a task registered by name at time zero, so the
simulator and Verilator run the same source. A background task releases the closed block early in every orbit, except in the
counting tests (``top_count_*``), where software releases a block only after it has read it. Writes
to registers that are read at phase 0 (``BCR_CTRL``, ``ECR_CTRL``, ``PART_ONDEMAND``) are started at
phase 2 so that they land inside a crossing.

Every stimulus goes into ``stim.log`` with the clock edge at which the DUT samples it, and every
timing word, every change of ``irq``, every monitoring beat (the cycle ``RVALID`` was first seen, the
handshake cycle, the beat address, ``RRESP`` and ``RDATA``) and the correction factors software
computed into ``out.log``. Control writes are logged with the cycle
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
- the sticky flags of ``STATUS`` and ``ALIGN_ERRFLAGS`` with their W1C clears, and ``irq``;
- every counter of every block (48 bits) and every bin of every histogram channel in both views,
  the set changeover, the drain and the boundary that waits for it, the block-record queue and
  ``MON_STATUS``.
- the hot-item rule (``dv/model/gctp_hot.py``): counts per window, candidates, the drops by orbit
  errors and by a new menu, the commits, ``HOT_FLAG`` with its W1C clears, ``STATUS.hot_item``,
  the mask latched at each decision, the raised Q' and C' of every item and the accumulator
  restarts they cause, ``HOT_MASK``, the raised mask of the closed set and bit 32 of the block
  record.

It checks every timing word of every crossing (port, field and crossing are printed for each
mismatch, and all of them go to ``mismatches.txt``), the position of ``m_tw_valid``, the responses
and read data of the control port, and the host hold window. Reads of registers that move with time
(counters, ``L1ID``, block status) are accepted within the few crossings in which the value can
change. A ``CROSSING`` read that samples phase 0 of a re-lock crossing is also accepted with the
flywheel number of that crossing. ``STATUS`` and ``ALIGN_ERRFLAGS`` are checked bit by bit
wherever the model knows the bit, and ``irq`` (logged by the testbench at every change) is compared
with ``STATUS`` AND ``IRQ_MASK`` in every cycle where the model knows that value.

The model also writes the per-block counters of the counter map to ``counters.json``, with both
dead-time correction factors of every item that has a TAP. Each scenario has cover goals in the
model that must be reached, and any unparsed log line fails the run.

``dv/model/test_model.py`` checks the model itself on small hand-made stimuli whose expected results
were worked out by hand.

- Records are compared in stream order. A record is matched to the model's by its L1ID and
  partition, or by its crossing, orbit and partition when the L1ID differs, so after a lost,
  extra or damaged record the comparison carries on with the next one. The first record mismatch
  of a run is printed in full, the first beats that differ with their fields; the next two are
  printed the same way and later ones on one line each.
- The model takes the cycle of each record's last handshake from the stream, so the readout busy
  of every decision and the fit of every record follow the handshakes the sink actually gave. A
  record that the model keeps and that is not on the stream counts as lost; it is taken to leave
  the queue with the record before it, or stays queued when no later record was sent.

Counting checks
---------------

Every monitoring beat is decoded on its own address and checked against the model. A counter or bin
that differs is printed as data corruption and counted with the mismatches, so one wrong count fails
the test. The model places each event in its block and computes, per block:

- the 3,568 counters of the counter map, and zero for the unused partition slots;
- the bins of all 48 channels from the ``HIST_SEL`` active copy of the block, 32 bits and packed
  (16 bits, saturating at 65,535), with zero in a bin that no event of the block visited;
- the block record (number, first orbit, orbits that started in the block).

The time of a beat is only known to lie between the address handshake of its burst and the first
cycle of its ``RVALID``. The set changeover is taken anywhere in local crossing n0 + 3 and the end of
the drain anywhere from there to 240 crossings later, so a beat of the closed set is checked as
follows:

.. list-table::
   :header-rows: 1

   * - beat falls
     - accepted answer
   * - before the first drain ends, or from a changeover to the end of its drain
     - SLVERR with data 0
   * - after the drain of block k ends and before the next changeover
     - OKAY with the exact value of block k
   * - across the edge of such a span
     - either of the two
   * - at an unmapped address, or in a burst with ``ARSIZE`` other than 3 or a burst type other
       than INCR
     - SLVERR with data 0

A beat of the open set must be OKAY and may hold at most the events of the open block up to the beat
(of either block across a changeover), so a count of an earlier block shows as soon as it exceeds
that bound. Each open-set beat may wait at most one crossing plus four cycles of the port itself
(14 cycles) from its burst's address handshake or the previous beat's handshake. Block records are
checked in queue order, with the two beats of one burst belonging to one record and an empty queue
reading bit 63. ``MON_STATUS`` reads are checked against the same windows, and ``STATUS.closed_ready``
and ``irq`` are checked like the other ``STATUS`` bits, the bit being set anywhere in the drain
window. Write bursts must get one SLVERR response.

Correction factors
------------------

After each boundary the scenario reads the closed counters and the packed bins, takes the block
record, and computes for the luminosity item i of each partition q both correction factors, from the
item counts (TAV/TAP) and from the per-bunch dead-time with the TAP channel of i, the veto channel of
q with every source and N the orbit count of the record. The model computes both from its own counts
and they must agree with the logged values within 1e-9, which leaves only the rounding of a sum
taken in another order.

The luminosity items fire on their own random generator, unprescaled, so a TAP is independent of the
veto of its event, which depends only on earlier events and on inputs that do not involve the item.
Each of the A TAPs of item i is then live with the probability l_b of its bunch, so TAV/TAP has a
binomial standard deviation of at most sqrt(f(1 - f)/A) around f = sum a_b l_b / A. The per-bunch
factor estimates the same f from the vetoed fraction of each bunch over N orbits. Its variance is
sum (a_b / A)^2 l_b (1 - l_b) / N, and because a_b is at most N this is also at most f(1 - f)/A. Without assuming anything about the correlation of the two estimates, their difference
has a deviation of at most the sum of both. We accept::

    |f_items - f_bunches| <= 6 sqrt(f (1 - f) / A) + 1 / A

with f the per-bunch factor, that is three times that bound plus one count for rounding. The check is
made for every luminosity item with at least 100 TAPs in the block. It is left out for a block in
which some crossing number occurs more or fewer times than the N orbits, as after a re-lock. The
per-bunch formula then divides the vetoes of those bunches by the wrong number, and the two factors
differ for a reason other than statistics. Both factors are still compared exactly.

Per-bunch TAV counts
--------------------

A closed TAV set of the central build is 1,024 x 3,564 bins, about 51 orbits of beats, so a
counting test cannot read it through the port within its block. The testbench keeps a copy of both
sets instead, rebuilt by the bound monitor from the unit's bank writes. When software has seen
``MON_STATUS.closed_ready`` set after a boundary, the testbench writes every bin of the closed set
that reads non-zero, with the written flag of its row applied, as a line ``TVD <cycle> <item>
<bin> <value>``, and then ``TVE <cycle> <lines>``. The model compares every bin of the closed block
at that cycle, a bin that the dump leaves out being zero. The testbench also checks that each item's
bins add up to its TAV counter read from the same closed set.

The dump shows what the unit wrote, not what the port returns. So every counting test also reads,
in the same block and before the release:

- one item pair that counted, whole along its crossings, in bursts of up to 256 beats;
- a burst of 256 beats of a pair that did not count, half the time the pair just above the last
  that counted;
- once per run, one crossing of every item pair, a beat per burst, at a crossing where no TAV was
  counted when there is one.

Each of these beats is compared with the testbench's copy (bins, and SLVERR with zero for an
unmapped beat) as well as with the model. The whole-set scenarios read every bin of a set through
the port as well.

Running
-------

``make test`` runs the seeds that CI takes (``seed=`` in ``dv/tests.list``) and ``make test-long``
adds the others (``long=``). ``make test-top_NAME`` runs one registered test: the simulation, then ``dv/top/run.sh WORK``, which
runs the model on the logs in ``WORK`` and prints ``TEST PASSED`` when nothing differs. The logs,
``mismatches.txt`` and ``counters.json`` stay in ``build/test/top_NAME``.

Stand-alone build
-----------------

The same testbench builds ``gctp_standalone`` when ``GCTP_STANDALONE`` is defined
(``dv/top/standalone/files.f``). Its sizes come from ``gctp_tb_pkg``, ``stim.log`` starts with
``BUILD standalone``, and the model takes its sizes and its stand-alone rules from that line. Two
more models join the testbench:

- an upstream processor (``gctp_tb_upstream``) with its own crossing numbering, a periodic BCR at a
  programmable crossing, ECRs on request, random L1As at a set rate with its own simple dead-time
  and trigger types. It sends one timing word per crossing at a set phase over a link of ``Lt``
  cycles, and sees ``busy_out`` over a link of ``Lb`` cycles with the pipeline of a processor of
  this design. On command it drops words, sends malformed ones or stops;
- a monitor of ``busy_out``, logged on every change (``BO`` lines) and compared cycle by cycle.

The upstream word at the DUT's ports is logged as ``U`` lines. The core and veto checkers hold in
this build too: where the pattern generator replaces a port they check the aligner's own output and
the replacement, and for events in slave mode the slave decision.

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
     - dead-time and buckets of 65,535 crossings run until they end (about 18.4 orbits) and 200
       crossings more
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
       ``L1ID`` read around the ECR; last, a re-lock at ORBIT-2 cancels a requested ECR at ORBIT-1
       whose guard window has begun
     - 6 ECRs, 20 guard vetoes, 20 status reads, one guard window cut by a re-lock, one request
       carried over a re-lock
     - ECR decision at crossing 0, guard window, L1ID after an ECR; the window of a cancelled ECR
       ends at the re-lock and its request goes out in the next orbit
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
     - ``top_random`` with calibration requests and the arbiter enabled in every configuration
     - 10 calibration grants
     - calibration arbiter in random traffic
   * - ``top_count_random``
     - random configurations reloaded with random groups, ``LB_ORBITS`` drawn from 2 to 10 for
       every block, close commands, periodic and requested ECRs, random busy, on-demand busy, link
       errors, random ``HIST_SEL`` with one luminosity item per partition, ``RREADY`` held from 50 to
       100 % per block, back-to-back open-set reads, background bursts, random hot-item settings
       (``HOT_CTRL`` with windows of 1 to 4 orbits, thresholds low enough to trip, flag clears,
       reads and closed-mask bursts; the luminosity items keep the rule off). After each boundary
       the closed set and the packed bins are read whole, the record is taken and the factors
       logged before the release. Seeds 1 and 2
     - 6 blocks read whole, 6 records, 16 factor pairs of which 12 with
       enough TAPs for the agreement check, 6 ECRs, 100 open-set beats, 50 unmapped or wrong-size
       beats, 3 refused writes
     - every counter and bin of every block, both correction factors and their agreement, the
       boundary waiting for the release; every per-bunch TAV bin of every block (dump, item sums
       against the TAV counters, port reads of pairs and a row, see the per-bunch TAV counts)
   * - ``top_count_flush``
     - items firing on every crossing whose counters are the last flushed (item 1023, busy input
       31, partitions 2 and 3), in each of slots 0 to 6 one item firing on every crossing and one
       prescaled, busy inputs 0 to 30 toggling at random, ECR and L1A on every boundary crossing,
       a long block followed by open-set reads right after the next boundary, a release at
       ORBIT-2 with open-set reads back to back for the orbit the boundary waits, a release
       written while the drain runs, closed-set and record reads and ``MON_STATUS`` reads across
       two boundaries, ``HIST_SEL`` rewritten without and then with the HISTOGRAM group armed
     - 6 blocks read whole, 4 boundaries with an L1A and an ECR, one waiting decision, 5,000
       open-set beats, 1 closed-set beat inside a drain, ``HIST_SEL`` held once and swapped once
     - front counters near 255 when a boundary and a late release delay the flush, item counters
       of every slot counting on every crossing, so also in the crossing of each flush and of the
       set change-over, open reads never above the block's own events and never waiting over 14
       cycles, drain before the next boundary, HISTOGRAM shadowing; per-bunch TAV bins of items
       firing on every crossing in every slot, every bin of every block
   * - ``top_count_orbit_errors``
     - one-orbit automatic blocks read after the ``closed_ready`` interrupt: an early pulse, a
       missing pulse, a re-lock at crossing 2,000 of the first orbit of a block, and a core reset in
       mid-block followed by a new configuration
     - 5 blocks read whole, 2 early pulses, 1 missing pulse, 1 re-lock, 12 factor pairs
     - every bin of a block whose first orbit was cut by a re-lock, no bin or count of the
       segment before a core reset, ``irq`` from ``STATUS.closed_ready``; the same for every
       per-bunch TAV bin
   * - ``top_count_switch``
     - the prescale set switched at three boundaries while 16 items fire on every crossing, busy
       pulses of 1 to 4 cycles at every phase of the decision crossings of partitions 0 and 1,
       TAP, TBP, busy and veto channels
     - 4 blocks read whole, 3 PRESCALE swaps, 1,000 TBPs in each mode, 20 busy vetoes
     - counts of prescaled items across a swap, busy counters and bins by the decision sample;
       per-bunch TAV bins of every block across the prescale switches
   * - ``top_readout_backpressure``
     - one item per partition on random inputs, window 1 then 2, partitions 0 to 2 with readout
       busy and partition 3 without; ``TREADY`` random, then low for 300 to 3,000 cycles at a
       time; ``RO_STATUS`` and ``STATUS`` read throughout, ``readout_overflow`` cleared and read
       again; the queue drained at the end
     - 100 records, 200 decisions with readout busy, 100 of them by the free entries, a decision
       that a last handshake one edge earlier and one that a handshake one edge later would have
       changed, 50 readout-busy vetoes, 5 dropped records, 10 ``RO_STATUS`` reads, an overflow
       flag read set, 3 stalls over 500 cycles
     - every record exactly once and in L1A order, readout busy from the free queue entries after
       the handshakes up to phase 7, veto source 1, a record
       of partition 3 dropped whole when it does not fit, with ``STATUS.readout_overflow``,
       ``TVALID`` held with stable data
   * - ``top_readout_overlap``
     - four partitions on one generator every third crossing with window 2, then two partitions
       every seventh crossing with random ``TREADY``
     - 200 records, 100 records overlapping the previous window, 20 crossings with four records,
       20 decisions with readout busy for lack of queue entries, a decision that a last handshake
       one edge later would have changed
     - shared crossings of overlapping windows, partitions of one crossing queued and sent in
       increasing order, readout busy from free entries
   * - ``top_readout_window_change``
     - L1As two crossings before and one after every boundary, the window changed to 0, 1, 3 and
       2 at four boundaries, one block with partition 1 alone enabled
     - 100 records, 3 window changes between neighbouring records, 10 records of each window
     - window and enables taken from the block of the L1A, a window of 3 acting as 2, header
       fields
   * - ``top_readout_core_reset``
     - a core reset while a record is being sent, then a core reset with a full queue under long
       ``TREADY`` stalls; ``RO_STATUS`` read right after each reset; after each reset only the
       registers, items and prescales are written again and every group is swapped
     - 20 records, a record cut by a reset
     - queue emptied and the record in flight dropped at a core reset, the first record after
       it belongs to the first L1A after it, ``m_axis_tvalid`` low in reset, tables kept through
       a core reset
   * - ``top_readout_target``
     - partition 0 on a periodic generator every 4 crossings with window 0, then every 16
       crossings with window 2, ``TREADY`` always high, 2,000 L1As each; prints the
       ``readout-target`` lines
     - 4,000 records
     - readout target: no readout busy and no record lost
   * - ``top_cal_partitions``
     - requester 3 on a port of partition 0 and requester 20 on a port of partition 1, requester
       6 of partition 2 now and then, each partition with one item on its calibration input;
       requests raised with skewed bits and dropped at random
     - 20 grants, 5 for partition 0, 5 for partition 1
     - a grant sets only its own partition's input, calibration field of the requester's port at
       the latency of the timing word
   * - ``top_cal_held``
     - requester 7 holds its request through two calibration ranges of 30 crossings, drops it
       for one sample, for four samples, changes type without dropping it; requester 12 requests
       while not enabled and is enabled at a boundary
     - 3 grants, 20 calibration crossings with a held request not granted again
     - one grant per held request, release after two zero samples, history kept while disabled
   * - ``top_cal_round_robin``
     - all 32 requesters at once, twice an orbit, with modulus 2 and turn 1 over two orbits; a
       turn at or above the modulus, the arbiter disabled, odd requesters enabled with the
       pointer part way round
     - 64 grants, 2 full rounds in requester order, 10 calibration crossings off the turn, 10 with
       the arbiter disabled
     - round-robin order, turn selection, enable, every grant on a crossing of the calibration
       bunch group
   * - ``top_cal_relock``
     - modulus 2 and turn 1, the calibration range at crossings 1,800 to 1,899; two re-locks at
       crossing 1,850, one orbit apart, with requester 9 raising a request so that it is first
       valid for the event of the re-lock crossing
     - 2 grants, a re-lock crossing whose flywheel orbit count is a turn and one whose count is not
     - the event of a re-lock crossing takes the flywheel's crossing number and orbit count, so it
       is granted in one orbit parity and the event after it in the other
   * - ``top_mon_freq``
     - gates of 1,000, 1,001, 1,499, 4,096 (the reset value, in the first gate after the core
       reset), 800 and 0 crossings with the bunch clock at 40.06, 41.67 and 38.17 MHz against the
       100 MHz reference; a reference reset and a core reset alone, each in the middle of a gate,
       with an access in the first cycle after each; the testbench computes the expected count
       from its clock periods and the length of the gate that ended. The first gate after
       power-up is not checked by the testbench, because the reference reset ends next to its
       start
     - 12 count reads, 8 reads with the count valid, 3 with it invalid, 3 clock settings, a gate
       after a reference reset
     - count within one of the reference edges over the gate, gate length read at its start,
       valid flag and ``freq_done`` after each reset, gate of 0 as 1
   * - ``top_mon_busy``
     - 24 busy inputs toggling, 4 always set, 4 never; intervals of 4,096, 64, 1,024, 256, 512 and 1
       crossings; a re-lock, then a core reset in the middle of an interval
     - 60 reads, 20 nonzero, 20 intervals, 2 reads of zero after the reset
     - busy fraction of every port from the sample of each local crossing, intervals from the
       crossing lock (its own sample included) not restarted by a re-lock, ``k`` read at the
       start of an interval, cleared by a core reset
   * - ``sa_pattern``
     - local mode with the pattern generator on ports 0 and 1 in a loop, then a one-shot pattern
       over the end of the orbit on ports 0, 2 and 3, disabled, a length of 0, a length above 256,
       a start at or above ORBIT, each taking effect at a boundary with random tables otherwise
     - 10 loop wraps, a one-shot end, a loop cut short at the start crossing, 1,000 replaced
       events, 6 boundaries
     - replacement after the masks, running flag and entry number, take-effect at a REGS swap
   * - ``sa_random``
     - the random regression of ``top_random`` at the stand-alone sizes, with the pattern
       generator, ECRs and blocks of 2 to 3 orbits (``sa_random_long``: 2 to 10 orbits)
     - boundaries, L1As, replaced events
     - the trigger path, veto and timing words at 256 items and one partition
   * - ``sa_count_random``
     - ``top_count_random`` at the stand-alone sizes: every counter and bin of every block read
       whole and compared, both correction factors (``sa_count_random_long``: seven blocks of 2 to
       10 orbits)
     - whole blocks read, boundaries
     - counting with zero mismatches in the stand-alone build, every per-bunch TAV bin of every
       block included
   * - ``sa_slave``
     - slave mode behind an upstream processor over links of several cycles that obeys
       ``busy_out``, with its ECR and BCR; timing words, records, counters and ``busy_out``
     - 200 slave L1As, an upstream lock, 1,000 cycles of unlocked busy, 100 ``busy_out`` edges
     - crossing lock from the upstream BCR, decision, BCR, ECR and L1ID from upstream
   * - ``sa_slave_readout``, ``sa_slave_readout_links``
     - upstream dead-time 0, an upstream L1A on every crossing, ``m_axis_tready`` low, with
       ``SA_BUSY_THRESH`` set for the round trip (links of 7 and 5, and of 18 and 12 cycles)
     - 1,000 slave L1As, 10,000 cycles of threshold busy alone, 200 records
     - no record lost or duplicated, ``STATUS.readout_overflow`` clear
   * - ``sa_slave_readout_small``
     - as above with the threshold too small
     - a dropped record
     - the loss the specification allows, ``STATUS.readout_overflow``, timing words and counts kept
   * - ``sa_slave_changes``
     - a change from local to slave mode and back at boundaries, lost upstream words, malformed
       words, a lock lost and regained in mid-run
     - a change each way, 2 re-locks, 3 lock losses, 300 missing and 8 malformed words, a dropped
       L1A
     - mode change, re-lock to the new orbit source, ``SA_STATUS``, ``SA_UP_ERRORS``,
       ``SA_UP_DROPPED``
   * - ``sa_resets``
     - a core reset and a reference reset alone in mid-traffic in slave mode, with an access on
       every port in the first cycle after each reset ends
     - 2 upstream locks, 100 slave L1As
     - reset of each domain alone, ``busy_out`` through a reset, no transfer accepted in reset
   * - ``top_ro_occupancy``
     - bit q of port 0 fires partition q, every partition reads out with window 1 and has readout
       busy; one record held 500 crossings with ``TREADY`` low, ``RO_STATUS`` read every 100
       crossings and the open-set readout-busy counters of all partitions read after it; then all
       four partitions on every crossing with ``TREADY`` low, random and in long stretches; the
       queue drained at the end
     - 30 records, 300 decisions not busy while the oldest record has waited longer than a
       window's share of the slots, 100 decisions with readout busy, 5 records that fill the queue
       to 16, 5 ``RO_STATUS`` reads with records queued
     - readout busy from records really held and the reserve for decisions in flight, not from
       the time the oldest record has waited; 16 records queued, no record lost and no
       ``STATUS.readout_overflow`` when every partition has readout busy
   * - ``top_ro_full_exchange``
     - partitions 0 to 2 with readout busy at random, partition 3 without it every seventh
       crossing, window 0, so that partition 3 keeps the queue full; the last beat of the head
       record is taken from three cycles before to three after the cycle a record of partition 3
       is queued, over 14 trials
     - 10 trials at their target cycle, a record that fits because a handshake one edge earlier
       freed its entry, a fit that one edge would have changed, 5 full queues, a dropped record
     - a record fits when its entry is free with the handshakes up to the cycle before it is
       queued, a record that does not fit dropped whole with ``STATUS.readout_overflow``
   * - ``top_release_resets``
     - records of four partitions with random ``TREADY``, busy inputs and calibration requests
       toggling, background monitoring bursts, a 256-beat open-set burst and control reads in
       flight; a reference reset alone, then a core reset alone, each while a record is being
       sent, with a control write, a monitoring burst, ``TREADY`` high and an input word in the
       first cycle after each reset ends; status, counter, flag and table reads right after each
     - 20 records, a record cut by a reset, 20 calibration grants, 20 busy vetoes, 20 decisions
       with readout busy, a frequency count valid before the reference reset and a gate after
       it, two reads of it invalid
     - no ready or valid output of any port in reset, accesses aborted by a core reset, the
       reset value of every register read, item enables and prescales zero after a core reset,
       ``FREQ_STATUS.valid`` cleared by a reference reset and nothing else changed by it
   * - ``top_cal_relock_grant``
     - modulus 2 and turn 1, every requester asking in a calibration range around crossing 300,
       four re-locks at crossing 300 of successive orbits
     - 4 re-lock events, 2 of them granted
     - a grant on the event of a re-lock crossing by the flywheel's orbit count, the events
       after it by the new count
   * - ``top_mon_boundary``
     - around the first boundary after a drain: open-set beats back to back, a closed-set beat
       presented before the boundary queues its record and taken after it, open-set beats
       through the change-over of the sets; a lone beat at 0x020000 that finds the record queue
       empty, then a lone beat at 0x020008 after the boundary
     - an open-set beat across the change-over after the first drain, a closed-set beat held
       across a change, a lone second beat that removes a record after a first beat found the
       queue empty
     - a beat answered from the state at its fetch, open-set bound across a change-over, the
       record-queue rule for lone beats
   * - ``sa_mon_record_queue`` (long run)
     - stand-alone build, blocks of one orbit, released and never read, until 16 block records
       are queued; then at each of 10 boundaries a two-beat record read whose second beat is
       presented from 5 cycles before the boundary to 4 after, a cycle later in each trial; the
       queue read empty
     - 2 record arrivals that may meet a removal from a full queue, 20 records read
     - records read in order and ``MON_STATUS`` when a record arrives as a full queue gives one
       up. The cycle of the arrival and of the removing fetch are known only to a few cycles, so
       where both outcomes are possible the model takes the one the next read shows and checks
       every later read against it; the same-cycle rule itself is not pinned down
   * - ``sa_slave_deadtime``
     - slave mode behind an upstream processor without dead-time, an upstream L1A on about one
       crossing in three, local simple dead-time of 8 crossings, random ``TREADY``
     - 20 upstream L1As inside the local dead-time, 100 slave L1As, an upstream lock
     - an upstream L1A is taken inside the local dead-time, which restarts from it
   * - ``sa_busy_out_edges``
     - local mode, one record held with ``TREADY`` low while ``SA_BUSY_THRESH`` is written back
       and forth, then a change to slave mode with no upstream processor and back, each at a
       boundary, with no veto source set
     - 8 ``busy_out`` edges moved by a threshold write alone, 2 by a mode change alone
     - ``busy_out`` one cycle after a threshold write takes effect, the mode of a crossing from
       its phase 2 after the crossing lock
   * - ``top_ro_window_boundary``, ``top_ro_window_boundary_long`` (long run)
     - partition 0 on the last and the first crossing of every orbit, window 2 and 0 in turn
       over 2 boundaries (22 in the long run), ``TREADY`` low for 200 crossings after each
       boundary, then one record let go at a time; ``RO_STATUS`` read between the two queueings,
       after both and after each record leaves
     - 2 window changes between neighbouring records, 2 records of each window, 6
       ``RO_STATUS`` reads with records queued (22, 22 and 66 in the long run)
     - the slots of records whose windows nest or start before the previous one: 5 with both
       queued, then 1 or 5, then 0, every record's beats after its slots could have come round
       in the store
   * - ``sa_slave_busy_drops``
     - slave mode, an upstream L1A on every crossing, links of no delay, ``SA_BUSY_THRESH``
       records 1 and slots 0, window 0 with ``readout_busy_en``, ``TREADY`` low for 1,500 cycles
       and high for 800, three times
     - 3 full queues, records dropped
     - the records the busy cannot stop in slave mode dropped whole, ``STATUS.readout_overflow``
       after every fill, no record repeated
   * - ``sa_slave_lock_l1a``
     - slave mode with ``SA_UPSTREAM`` 0, upstream L1As on events 0 and 1 of every orbit, window 2
       in the shadow ``RO_CTRL`` before the crossing lock, ``TREADY`` low until block 1
     - an upstream L1A used on the crossing-lock event, 2 records
     - the word of the crossing-lock event locks and is applied, no record in block 0, the first
       records those of block 1 with window 2 over 6 slots
   * - ``top_pnr_gate_level``
     - the core at the central layout size (64 items, 8 terms, four partitions, 2 input and 4
       timing ports, a 256-crossing orbit), tables and maps written through the control port,
       dead-time in every partition, one tight bucket, masked busy inputs, ECR, BCR and on-demand
       busy, records of window 2, three blocks read back with counters, packed and 32-bit bins and
       the correction factors, in about 41,000 cycles. ``make pnr`` runs the same scenario on the
       synthesized netlist from unknown values
     - 3 boundaries, 40 L1As, 30 records, 1,000 table writes, vetoes by busy, dead-time and
       bucket, 1,500 closed-set and 6,144 packed beats, one factor check
     - every rule of the full-size scenarios that fits the layout size, and the model's sizes
       taken from the build (orbit length, pattern table of eight words an entry)
   * - ``sa_pnr_gate_level``
     - the same at the stand-alone layout size (one partition, 4 input ports), records of window
       1, the pattern generator played on two ports, then slave mode behind the upstream model for
       the last block
     - those of ``top_pnr_gate_level``, 500 pattern events, 5 slave L1As, an upstream lock, 10
       ``busy_out`` edges
     - as ``top_pnr_gate_level``, with the pattern generator and slave mode
   * - ``sa_stray_bcr``
     - slave mode at the stand-alone layout size behind an upstream processor that sends its BCR
       on crossing B, only the orbit-error busy enabled, ``TIM_CTRL.relock_count`` 2; a stray BCR
       64 crossings after the good one, another 64 crossings before it, then a stray BCR on
       B + 64 in each of six orbits; the block read back with counters and bins
     - 8 early orbits, 8 upstream lock losses and regains, 500 orbit-busy vetoes of TAP events,
       100 slave L1As, 50 records
     - each upstream BCR word makes its own orbit pulse while another is due, so the good pulse
       still comes, with one early orbit per stray BCR and no missing orbit or re-lock (also
       checked by the scenario on ``MISSING_ORBITS`` and ``RELOCKS``); ``STATUS``, the
       orbit-error busy in ``busy_out`` and the counters, and the crossing numbers of timing
       words, records and bins
   * - ``relock_decision``, ``sa_pnr_relock_decision``
     - the central and stand-alone cores at the layout size, one-orbit automatic blocks, each
       closed block released as soon as ``LB_STATUS.unreleased`` reads 1. The orbit pulse moves to
       flywheel crossing ORBIT-2 with ``TIM_CTRL.relock_count`` 1 and then 3, to ORBIT-1 with 1
       and to ORBIT-3 with 2, then to ORBIT-3 with 1 while a close is requested in every orbit
       instead. ``LB_STATUS`` is read after every decision point, and the timing registers,
       ``LB_CLOSED_*``, a block record and the closed TAP counters in every orbit. The scenario
       also fails when ``RELOCKS`` has not risen by one within max(count, 2) + 1 orbits. Then
       the releases stop, the pulse moves to ORBIT-2 while the due block waits, and automatic
       blocks are switched off. Last, with ``relock_count`` 2 and the releases back, the pulse
       leaves crossing 0 for eight orbits and comes at ORBIT-2 and ORBIT-1 in turn. The scenario
       fails unless ``LB_NUMBER`` has risen by at least 4 over these orbits and ``RELOCKS`` has
       not changed
     - 5 deferred decisions, 6 re-locks, 3 refused re-locks, 15 boundaries, 2 boundary waits,
       3 decisions with a re-lock armed right after a deferred one
     - an armed re-lock candidate defers the boundary at a decision point and re-locks on its
       next pulse, a re-lock refused in the orbit of a decided boundary, ``LB_STATUS.waiting``
       left clear by a deferral, set while a waiting block re-locks and cleared by a decision
       point that finds the block not due, and a block that a hopping pulse defers for one orbit
       only, so that it still closes at least every second orbit
   * - ``top_model_self``
     - the model against hand-worked cases
     - none
     - the model's own reading of the rules
   * - ``host_overlap``, ``sa_host_overlap``
     - a read of every register and table that a unit answers over a host table bus (term selects
       and tables, item tables, bunch-group maps, prescales and cuts, ``PS_SEED``, ``HOT_THRESH``,
       ``HOT_FLAG``, ``HOT_MASK``, and in the stand-alone build the ``SA_*`` registers and
       ``PATTERN``), each with a ``SCRATCH`` write whose address and data handshakes both come 1,
       2, 3 and 4 cycles after the read's address handshake, at the central layout size and in
       the full-size stand-alone build. ``host_overlap_tables`` writes another entry of the table
       that is read instead, and reads the written entries back
     - for every register and table, a write taken while its unit's access is open
     - read data against the model, ``SCRATCH`` read back after every pair, ``RVALID`` after the
       write's handshakes and before ``BVALID``, write data held at a unit only under a write

Hot-item rule
~~~~~~~~~~~~~

The hot-item scenarios are in ``dv/top/tb_hot_items.svh``. Most of them run on the central core at
the layout size (64 items, 8 terms, four partitions, a 256-crossing orbit) from
``dv/top/hot_central``, which registers these scenarios and the per-bunch TAV ones alone and
keeps its build small. A short orbit lets a test reach windows, commits and boundaries in a few
tens of thousands of cycles, and the rule is the same at every size. ``top_hot_trip`` runs the
trip scenario at full size.
Every scenario writes all tables through the control port.

Items fire on input 0, which is set on every crossing, or on periodic generator 0 (every seventh
crossing). The empty group is group 1 on 40 crossings that are in no other group, so an item
fires into the rule without a TBP there. Each item sits in a partition of its own where it can, so
its raised TAPs show as L1As in the timing words.

.. list-table::
   :header-rows: 1

   * - test
     - size
     - what it checks
     - cover goals
   * - ``top_hot_trip``, ``hot_trip``
     - full, layout
     - a noisy item whose count equals its threshold trips, a quiet one and one whose threshold is
       one above its count do not; items with Q = 0, Q < 256, Q·8 past the largest prescale and a
       random-mode item trip too. ``HOT_FLAG`` is read back to back around the commit in
       crossing 2, ``STATUS.hot_item`` and ``irq`` follow it, and the block after the commit runs
       raised (shift 3). The thresholds are set to 0, the flags cleared after the last commit,
       and the next block drops the raise. The closed raised mask, the block records and the
       closed counters are read back
     - 5 trips, 2 raised blocks, 100 raised TBPs, 2 records with the raised bit, 2 nonzero mask
       beats, 10 nonzero flag reads, an exact ``STATUS`` read with bit 10 set, 100 cycles of
       ``irq`` high
   * - ``hot_threshold_max``
     - layout
     - windows of 2^8 orbits with every crossing in the empty group: the count of a noisy item
       stops at 65,535 and trips a threshold of 65,535, an item at half rate does not. The first
       judged window starts at orbit 256, since the window from the lock holds the first swap
     - a trip at threshold 65,535, a saturated count, a raised block
   * - ``hot_orbit_errors``
     - layout
     - an early pulse, a missing pulse and a re-lock that moves the pulse by 200 crossings, each
       inside a window and inside the orbit that follows the window before it, with the flag
       cleared after each commit so that every dropped window shows. Then a re-lock moves the
       pulse by one crossing, so the orbit after a window holds one event: the window commits,
       its flag (cleared before) reads 1 and the next block is raised
     - 2 windows with candidates dropped by each of early, missing and re-lock, 4 commits, a
       commit of a window whose following orbit holds one event
   * - ``hot_commit_clear``
     - layout
     - items in every slot trip on the last event of their window (the empty group is the last 8
       crossings). A W1C clear of all flags is timed so that ``BVALID`` first rises in phase 0 of
       crossing 2: once onto clear flags, once onto set flags with one item no longer a
       candidate. The write latency is measured at the same phase first
     - 2 commits meeting a clear, 8 trips, a raised block
   * - ``hot_menu``
     - layout
     - a menu swap (ITEM and PRESCALE) while a flag is set and its item still trips: the mask of
       the new block is empty, the flags clear in crossing 2, the window whose commit falls there
       and the one before the swap are dropped. The new menu puts a quiet item at the old index
       and noisy deterministic ones at others, with the shift changed from 2 to 15: P = 1.5
       raised by 2^15 accepts nothing in a block, and Q = 2^17 + 1 saturates where a product cut
       to 32 bits would accept one TBP in 128
     - a menu clear with flags set, 2 windows dropped by the menu, 2 raised blocks
   * - ``hot_windows``
     - layout
     - windows of four orbits with the rule disabled (flags set, mask empty), then a core reset
       in the middle of a window with an access on every port in the first cycle after it; the
       rule reads back cleared and trips again after the next crossing lock
     - flags set with the rule disabled, 3 judged windows, a raised block

Beside these, ``sa_hot_slave`` runs the rule in the stand-alone build in slave mode: raised items
take the upstream L1As (TAV is TAP AND the L1A), and the testbench itself checks that a raised
deterministic item gives floor(TBP/8) TAPs with the accumulator kept or restarted as specified,
besides the model's comparison of every word and count. ``top_count_random`` and
``sa_count_random`` draw random hot-item settings (see the counting tests), so raised blocks are
counted and read whole against the model.

The unit test ``hot_items`` drives ``gctp_hot_items`` alone from its schedule in the
microarchitecture note and predicts every count, candidate, flag, mask, host read and
``ev_hot_item`` from the specification. It builds the unit three times: 64 items on a 40-crossing
orbit, 1,024 items on an 80-crossing orbit, and 16 items on a 64-crossing orbit with a window of
1,024 orbits (65,536 events) for the saturation and a threshold of 65,535. Its goals: trips in all
eight slots on a window's last event, a drop by each of early, missing and re-lock errors in the
window and in the orbit after it, a menu clear with flags set and with a commit due, a clear in the
commit cycle, commits with the rule disabled, a re-lock that ends the orbit after a window, a commit
of a window whose following orbit a re-lock at crossing 1 cut to one event (with the flags cleared
before it and the next decision's mask checked), the orbit number's wrap from 2^32 - 1 to 0, and two
core resets each with an access in the first cycle after it. Every ``HOT_FLAG`` and ``HOT_MASK``
access is timed against the answer time of the specification, less the four cycles that the
register block adds: ``host_ack`` at most 3 cycles after ``host_valid`` rises for a read and 4 for a
write, a late answer being an error in the cycle it is due, and each bound is reached at least
once. The ``prescaler`` unit test applies random masks and shifts against its model, with
Q = 0, Q < 256, saturation at a shift of 15 (cut 1) and an accumulator restart by a mask change
alone. ``prescale_accuracy`` (``make prescale-accuracy``) measures two segments with every item
raised, at shifts 1 and 3.

The model's own cases (``top_model_self``, class ``HotRuleTests``) are worked out by hand at the
layout size: Q' and C' for Q = 0, Q < 256 and saturation at a shift of 15, a trip at the threshold
and none one below it, the raised prescale of deterministic and random items against an
independent lane, a clear one cycle before, in and after the commit, each orbit error dropping its
two windows, a re-lock inside a window of two orbits, a new menu, and a threshold of 65,535.

The model takes the cycles of the specification: a commit, a mask switch and a menu clear change
``HOT_FLAG`` and ``HOT_MASK`` from phase 0 of crossing 2, ``STATUS.hot_item`` is 1 from the cycle
after the commit, and the decision sees the flags held in its cycle. For a read that samples
exactly the cycle of a commit the model accepts either value. No such read occurs, because the
control port never answers a ``HOT_FLAG`` or ``HOT_MASK`` read with ``RVALID`` in phase 1, so this
leniency is not exercised.

Cases closed in unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

Some rules need far more crossings than a top-level test can spend, so they are reached in the
unit tests of their units, against expectations computed from the specification.

.. list-table::
   :header-rows: 1

   * - case
     - test
   * - a packed histogram bin over 65,535 reads 0xFFFF, and the same bin unsaturated in the
       32-bit view
     - ``histogram_small`` (a 2-crossing orbit, one block of 65,537 orbits)
   * - a full block-record queue drops the next record and sets ``MON_STATUS.record_lost``
     - ``histogram``
   * - deterministic prescale accumulators past 2^32, every TAP and the final floor(K/P)
     - ``prescaler_accumulator`` (2^24 TBPs per item)
   * - the calibration turn across the orbit-number wrap at 2^32 for several moduli
     - ``cal_arbiter``
   * - a reference reset shorter than a core clock period that the reference counter takes
     - ``monitor``
   * - every beat of every record at 1,024, 768 and 256 items (256 with one partition), where 768
       stands for the item counts from 520 to 1,016 at which item 512 falls inside a stream slot;
       windows of 0 to 3 changed at block boundaries, L1As back to back and in overlapping windows,
       ``TREADY`` back-pressure, dropped records and a core reset under traffic
     - ``readout``, ``readout_768``, ``readout_256``

Per-bunch TAV scenarios
~~~~~~~~~~~~~~~~~~~~~~~

The per-bunch TAV scenarios are in ``dv/top/tb_bunch_tav.svh``, registered after the main block
like the hot-item scenarios. Each is registered in the central and stand-alone builds at full size
and in the layout-size build of ``dv/top/hot_central`` (64 items, a 256-crossing orbit, where a set
is 8,192 beats), and the tests below run them where they fit. Port 0 is all ones, so an item on input 0 fires on every crossing, and no partition
has dead-time, a bucket or a busy input, so every TAP is a TAV. Software holds every boundary with
the release handshake. Every closed set is dumped and compared bin by bin with the model (see the
per-bunch TAV counts), and the beats that no change-over can meet are also compared with the
testbench's copy.

.. list-table::
   :header-rows: 1

   * - test
     - size
     - what it checks
     - cover goals
   * - ``top_tav_port``, ``sa_tav_port``, ``tav_port``
     - central, stand-alone, layout
     - in each slot an item on every crossing, one on a random generator and one prescaled, and
       the first and last item pairs. Closed-set bursts while ``MON_STATUS.closed_ready`` is 0,
       after reset and in the drain after a boundary; bursts from the last crossings of a pair
       into the crossings at and above ORBIT, from crossing 4,095 into the next pair, from the
       last pair into the pairs beyond the build (unmapped in the stand-alone and layout builds,
       the counters again in the central build, where the address wraps at 2^25), and from
       0xFFFFF8 and 0xFFFF00 into the region; other sizes and burst types and a refused write;
       the same low 24 bits with bit 24 clear and set in every region; bursts of 256 beats with
       ``RREADY`` high along a pair and across the end of a pair, whose beat rate is printed and
       must stay within 1.1 cycles a beat; three bursts started 0 to 30 crossings before a
       boundary, at full speed and with ``RREADY`` at 60 %, followed by bursts in the drain
     - 5 sets dumped, bursts with OKAY and then SLVERR beats across a change-over, unmapped
       crossings, pairs beyond the build (stand-alone and layout), bursts into the next pair
   * - ``tav_every_item``, ``sa_tav_every_item``, ``top_tav_every_item``
     - layout, stand-alone, central (long run)
     - design review finding 20: every item fires on every crossing, in partitions without
       dead-time, over automatic blocks of two orbits. Every bin of the dump equals the block's
       orbit count and the model compares them all; the layout size reads each set whole through
       the port, the full sizes the first and last pairs whole and one row
     - ITEMS x ORBIT bins dumped per block, 3 blocks (layout), 1 block (full sizes)
   * - ``tav_whole_sets``, ``top_tav_whole_sets``
     - layout, central (long run)
     - automatic blocks of two orbits; each closed set is read whole through the port at full
       speed and compared beat by beat, ``LB_STATUS`` must show the waiting boundary and the
       unreleased block, and only then is the block released. Three sets at the layout size, two
       central sets of 1,824,768 beats each
     - whole sets read, boundaries held by the release handshake

Design review finding 21 is covered by the counting regressions (``top_count_random`` and
``sa_count_random_long`` put boundaries every 2 to 10 orbits with ECRs), which compare every TAV
bin of every block.

Per-bunch TAV unit test
~~~~~~~~~~~~~~~~~~~~~~~

The unit test ``bunch_tav`` drives ``gctp_bunch_tav`` alone on the schedule of the microarchitecture
note: the crossing number and block parity of event n in local crossing n, ``dec_valid`` and
``dec_blk_first`` in crossing n + 2, and the TAV beats in phases 1 to 8 of crossing n + 3. Crossing
numbers follow the flywheel and re-lock rules, so a re-lock shows from phase 1 of its crossing. An
early or a missing orbit pulse that does not re-lock leaves the numbers alone, so at the unit it is
an ordinary orbit. The testbench keeps its own count per block, item and crossing number, and reads
the unit through its read port.

The testbench also watches the bank writes on the ``bank_write`` net of the microarchitecture note.
Slot s of event n may be written only in phase s + 4 of crossing n + 3 (phases 0 and 1 of crossing
n + 4 for slots 6 and 7), only for an event numbered below ORBIT, and only in the banks of the
event's set and slot parity. Any other write fails the test, so after a reset or a lock no bank is
written before the first event's beats.

Every read must be answered exactly 3 cycles after it is issued, and ``tav_closed_ready`` is
compared in every cycle: low from a reset to the first change-over and in the cycle after each
change-over (phase 1 of crossing n0 + 3 for a block's first event n0), high otherwise. A read
issued while ``tav_closed_ready`` is high must return the block that is closed in its cycle, also
when the change-over comes before its answer (reads issued in phases 8, 9 and 0 just before it).
A read in the cycle after a change-over is checked for its answer cycle alone. Before the first
change-over after a reset every bin must read zero.

After each change-over the testbench reads every bin of the closed set, a pair at a time along its
crossings, with two reads at or above ORBIT after each pair, and holds the next boundary until it is
done. It reads in every cycle from crossing n0 to n0 + 4, and random pairs and crossings at other
times while counting runs. The blocks follow plans, in an order drawn from the seed:

.. list-table::
   :header-rows: 1

   * - plan
     - what it checks
   * - every TAV
     - every item's TAV on every event for whole orbits, every bin compared (design review finding
       20). The testbench also checks that its own bins hold one count per orbit
   * - random density
     - TAVs at 10, 50 or 90 %, or a mix per item from none to every event
   * - sparse
     - TAVs at 0.01, 0.1 or 1 %
   * - edges
     - TAVs on the first and last events of the block alone, so a count in the wrong set shows in
       the rows of the boundary. Half of the other boundaries also get every TAV on both events
   * - repeat
     - a re-lock on flywheel number 1 just after the boundary and once more later in the block, so
       crossing 0 comes twice in a row and its second visit reads the words of the first
   * - skip
     - a re-lock in the first orbit of the block, so the rest of that orbit's rows are first
       visited in the second orbit, over the bins of the block two boundaries earlier
   * - short
     - re-locks every 2 to ORBIT/2 crossings, and the next block starts on a re-lock crossing, so
       the rows past the re-lock number are never visited and must read zero. The timing generator
       never ends a block this way, since a boundary always follows crossing ORBIT - 1, so no
       top-level test can reach such a row
   * - core reset
     - 1 to 6 cycles of reset in mid-traffic with reads in flight, which get no answer, and a read
       in the first cycle after it. Up to 12 cycles pass before the phase locks and 1 to 4
       non-event crossings, numbered at random up to 4,095, before the crossing locks. Both sets
       read zero, and counting resumes in block 0

Non-event crossings carry zero TAV beats, as the veto unit sends them. The DUT starts from a random
state of the seed, so its RAMs hold random words before the first visit of each row.

.. list-table::
   :header-rows: 1

   * - test
     - sizes
     - seeds
     - CPU per seed
   * - ``bunch_tav``
     - 64 items on a 256-crossing orbit (two rounds of plans, about 16 blocks) and the formal size, 16
       items on a 12-crossing orbit with two bins per word (12 rounds, about 85 blocks), side by side
     - 1 to 3, long run 4 to 8
     - 1 to 2 s
   * - ``bunch_tav_full``
     - 1,024 items on a 3,564-crossing orbit: a whole orbit of every TAV, then a random block. A
       whole set takes 1.8 million reads, so each closed set is read along 8 item pairs (the first,
       the last and 6 at random) and across all pairs at 8 crossings (0, ORBIT - 1 and 6 at random)
     - long run 1
     - 16 s, about 90 s with its build
   * - ``bunch_tav_items96``
     - 96 items on a 20-crossing orbit, the one size here whose read port can name item pairs at or
       above ITEMS/2 (48 to 63), which must read zero
     - long run 1, 2
     - 1 s

Coverage
--------

``make coverage`` measures the lines and branches of ``rtl/`` in Verilator, with user coverage and
assertions on, on the runs of ``dv/coverage/runs.list``. These are one CI seed of every registered
testbench, and the top-level scenarios that the per-file report needs, each with its reason. We
chose them from the data of one coverage run of every CI seed of every testbench (122 runs), so
that together they reach every line and branch point that those runs reached. Every other scenario
and seed runs in ``make test`` alone, where the model checks it. The list is kept by hand and is
chosen again when a change moves the figure of a file, and the target fails when a testbench of the
test list has no run in it. It is ordered by the time of a build and its runs, the longest first,
because the target starts them in that order.

When the list was chosen, its 33 runs reached 99.9% of the lines (3,209 of 3,213) and 99.9% of
the branches (1,291 of 1,292), the same figures as all 122 runs, in 40.9 CPU minutes, where the
target took 126 on the same machine when it ran all 122 runs and the model again. The hot-item
rule added two runs, the unit test ``hot_items`` and the layout-size scenario ``hot_trip``, and
the per-bunch TAV counts two more, the unit test ``bunch_tav`` and the layout-size scenario
``tav_port``. In CI the 37 runs reached 99.6% of the lines (3,696 of 3,709) and 99.8% of the
branches (1,489 of 1,492), in 34.1 CPU minutes and 6.0 minutes on eight cores. The lowest file is
``gctp_bunch_tav.v``, at 94.9% of its lines and 95.8% of its branches. The coverage run of ``prescaler_accumulator`` takes 10^6 TBPs per item (``+events``
in the list), against 2^24 in ``make test``, because its Verilator build runs it about 30 times
slower than the simulator. A plusarg in the list, written after the seeds, applies to that run
alone.

The full-size central testbench is built with user coverage and assertions but without line
coverage. Its run, ``top_release_resets``, reaches no line or branch point that the other runs
miss, so every per-file figure is the same without it, and line coverage took a third of the
compile time of that build and two fifths of its run time. The run stays for its assertions and
for ``c_busy_interval``. The layout-size scenarios do not reach that property, because they keep
the busy inputs quiet or end within the first interval of the busy monitor (4,096 crossings at
reset), and the 52,000 cycles of ``top_release_resets`` are within a fifth of the shortest central
scenario.

Three more testbenches are built the same way, because every line and branch point that their runs
reach is also reached by another run of the list: the stand-alone top-level testbench
(``sa_slave_lock_l1a``), the prescaler's unit testbench (``prescaler``) and the core at the formal
size (``core_formal_reach``). The one branch of the stand-alone run that no other unit test or
layout-size scenario takes, in the monitoring port's TAV reader, is taken by ``tav_port``. Without
line coverage the three builds and runs took about 2 CPU minutes less, and the report was the
same in every figure and cover count. A change that moves a file's figure can make one of these
builds need line coverage again, which the report shows when the list is chosen again.

Each testbench is compiled as soon as it is verilated, and its runs start as soon as it is built.
The target shares its jobs among all of this through a make job server. While a large testbench
compiles, the work after it in the list waits, so that its compilers get the cores and its runs
start early. A build at -O0 of up to 40 MB of C++ is compiled as one unit without the precompiled
header, which took a quarter less CPU time than its files compiled apart and about as long on the
clock.

Each run starts from a random state of its seed. It passes on its own assertions and testbench
checks, because the model compared the same scenario in ``make test``. A top-level build registers
only the scenarios that it runs, to keep its C++ small. A testbench that does not build or a run
that fails fails the target. The lines and the branches of every file of ``rtl/``, and of the
whole, must each reach 90%, and the report gives the whole and every file. An exclusion is only
for code that cannot be reached by design, and each one carries its reason in
``dv/coverage/exclusions.list``.

Cover goals
~~~~~~~~~~~

The cover goals are the model's goals of every scenario, which the table of tests gives, and the
cover properties of the checkers below. The model writes the cover points of each run into the
folder of its test in ``make test`` (``build/test/TEST/cover.SEED.json``), and the test runner
removes them before it runs the test again. ``make coverage`` runs after ``make test`` and sums
each model goal over the CI seeds of its scenario there, so every goal is judged on every scenario.
It does not run a scenario for its goals, and it fails when the file of a CI seed is missing or
holds a failed run, so that goals that were not measured never pass. Each cover property of the
table must be reached by the run that the table names, which is in the list above. The report also
counts every cover property over all runs of the list, and it gives every count.

.. list-table::
   :header-rows: 1

   * - checker
     - cover property
     - reached when
     - run
   * - ``gctp_counters_chk``
     - ``c_open_read_across_changeover``
     - an open-set counter read is answered in the cycle after a set changeover
     - ``counters_small``
   * - ``gctp_cal_arbiter_chk``
     - ``c_grant``
     - a calibration request is granted
     - ``cal_arbiter``
   * - ``gctp_cal_arbiter_chk``
     - ``c_grant_wrap``
     - the round-robin pointer grants the last requester
     - ``cal_arbiter``
   * - ``gctp_cal_arbiter_chk``
     - ``c_load``
     - the arbiter takes new settings
     - ``cal_arbiter``
   * - ``gctp_cal_arbiter_chk``
     - ``c_orbit_wrap``
     - an event follows the orbit count's wrap from 2^32 - 1 to 0
     - ``cal_arbiter``
   * - ``gctp_monitor_chk``
     - ``c_freq_done``
     - a frequency gate ends with its count stored
     - ``monitor``
   * - ``gctp_monitor_chk``
     - ``c_gate_ref_reset``
     - a frequency gate ends after a reference reset began inside it, the gate having started
       after the core reset (the reset held from power-up does not count)
     - ``monitor``
   * - ``gctp_monitor_chk``
     - ``c_busy_interval``
     - a busy fraction is updated at the end of an interval
     - ``top_release_resets``
   * - ``gctp_readout_chk``
     - ``c_push_pop``
     - a record is queued in the cycle in which the last beat of another one is taken
     - ``readout``
   * - ``gctp_mon_axi_chk``
     - ``c_back_to_back_beats``
     - three read beats of the monitoring port in consecutive cycles
     - ``histogram``
   * - ``gctp_mon_axi_chk``
     - ``c_read_after_reset``
     - a read address accepted in the first cycle after reset
     - ``top_release_resets``
   * - ``gctp_hot_items_chk``
     - ``c_trip``
     - a commit sets a flag that was clear
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_drop_early``
     - an early orbit pulse meets a window that could still commit
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_drop_missing``
     - a missing orbit pulse meets a window that could still commit
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_drop_relock``
     - a re-lock meets a window that could still commit
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_menu_clear_flags``
     - a new menu clears flags that are set
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_commit_meets_clear``
     - a commit and a write of 1 to clear meet on one flag in one cycle
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_commit_at_transfer``
     - a window whose following orbit holds one event commits a new flag in the cycle in which its
       candidates move to the waiting register
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_read_answer_at_bound``
     - a ``HOT_FLAG`` or ``HOT_MASK`` read is answered at its bound, 3 cycles after ``host_valid``
     - ``hot_items``
   * - ``gctp_hot_items_chk``
     - ``c_write_answer_at_bound``
     - a ``HOT_FLAG`` write is answered at its bound, 4 cycles after ``host_valid``
     - ``hot_items``
   * - ``gctp_bunch_tav_chk``
     - ``c_first_visit``
     - a row's first visit in a block writes its words without a read
     - ``bunch_tav``
   * - ``gctp_bunch_tav_chk``
     - ``c_later_visit_all_set``
     - a later visit of a row with every item's TAV set reads and writes every word
     - ``bunch_tav``
   * - ``gctp_bunch_tav_chk``
     - ``c_read_while_counting``
     - a closed-set read in a cycle in which counting uses the open set
     - ``bunch_tav``
   * - ``gctp_bunch_tav_chk``
     - ``c_repeat_row``
     - the same row visited on two consecutive crossings, after a re-lock
     - ``bunch_tav``
   * - ``gctp_mon_axi_chk``
     - ``c_tav_back_to_back``
     - per-bunch TAV beats taken in consecutive cycles
     - ``tav_port``
   * - ``gctp_mon_axi_chk``
     - ``c_tav_unmapped``
     - an unmapped beat of the per-bunch TAV region followed, within eight cycles, by a mapped one
     - ``tav_port``
   * - ``gctp_mon_axi_chk``
     - ``c_entries_full``
     - every entry of the TAV reader's buffer held
     - ``tav_port``
   * - ``gctp_timing_chk``
     - ``c_deferred_relock``
     - a boundary decision deferred by an armed re-lock is followed by that re-lock by crossing
       ORBIT-1 (in ``gctp_timing_seq_chk``)
     - ``timing``
   * - ``gctp_slave_if_chk``
     - ``c_word_while_pending``
     - an upstream BCR word arrives while the orbit pulse of an earlier one is still to come
     - ``slave_if``
   * - ``gctp_slave_if_chk``
     - ``c_pulse_while_pending``
     - an orbit pulse is due while a later BCR word waits for its own
     - ``slave_if``
   * - ``gctp_slave_if_chk``
     - ``c_pulses_merged``
     - the pulses of two BCR words fall due on one crossing and make one orbit pulse
     - ``slave_if``

A goal that is not reached fails the target unless the table below lists it, as
``SCENARIO.GOAL`` or ``CHECKER.LABEL``, with the reason it cannot be reached in CI.

Goals not reached in CI
^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - goal
     - reason
   * - ``sa_mon_record_queue``
     - The scenario needs 27 orbits to fill the queue of block records, so it runs only in
       ``make test-long``.

Formal proofs and deliberate test bugs
--------------------------------------

The proofs run SymbiYosys on the core at the formal size of 16 items, 8 terms, 2 partitions and a
12-crossing orbit. ``make formal`` runs every default task of the jobs in ``formal/``,
``FORMAL_PARALLEL`` at a time, and writes one line per task to ``build/formal/formal.log``: the
result, the engine, the induction length, PDR frame or bounded depth, the number of assertions, and
the CPU and wall time. A task passes only when the prover reports a pass. A counterexample, an
error, an induction that does not close, a process over ``FORMAL_CPU_LIMIT`` CPU seconds or a task
over ``FORMAL_TIMEOUT`` seconds fails it. The target fails on any failed task and on a run over 34
CPU minutes, which leaves room for a machine 1.7 times slower than the one of the figures below.
The run of ``make formal`` in CI passed all 32 tasks in 13.9 CPU minutes and 2.1 minutes on eight
cores. The longest tasks took 101 and 89 CPU seconds (``core p2_limits`` and ``core p1_l1a_tav``).
The CPU time of a PDR task varied by up to a factor of two between runs (``core p1_tav`` took 70
to 154 seconds), because the prover sets an output aside after a time limit and takes it up again
in a later pass, and the machine was shared.

Harness
~~~~~~~

The core harness (``formal/core``) and the isolation harness (``formal/isolation``) share one
environment, ``formal/common/gctp_core_env.svh``:

- the core is reset in the first cycle and never again;
- the first crossing strobe comes at a free time after reset, then one every ten cycles;
- the orbit pulse, input words, busy and calibration inputs are free in every cycle;
- the host writes one register or table entry at a time, with free data, strobes and timing, to
  the registers and tables that change the trigger decision.

The aligner delay is written as zero and error masking is off, which keeps the 64-crossing buffer
and the tag check out of the proofs. The properties are the assertions of the bound checker
``gctp_core_chk``, which also runs in every top-level test in the simulator. In a proof the checker
follows one free item, one free event and one free bit of the trigger type, which stand for all of
them. Each task proves its own assertions together with the environment checks, and cut points free
the stages it does not look at, which only adds behaviour. For the same reason both harnesses read
the readout, counter, histogram, per-bunch TAV and monitor units as black boxes with free outputs. The trigger path
sees them only through readout busy and the counter drain, which every task frees anyway. Where a
task takes another task's assertions as assumptions, the table names the task that proves them, and
no chain of assumptions comes back to itself.

Two tasks free signals inside the stages they check. ``core p1_tav`` frees the enable and partition
that the item output table gives the TAV stream, because they only mask the stored TAP bits that
form TAV. ``core p1_l1a_tav`` frees the TAP bits, which the veto unit and the checker both read. The
configuration checks run as two tasks, ``core p4_when`` for the timing of bank flips and copy loads
and ``core p4_copy`` for the contents of the copies and shadows, because together they took less
than half the time of one task. None of this changes the formal size.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - assertions
     - tasks
     - engine
     - scope
   * - TAV implies TAP, and TAP implies TBP
     - ``a_p1_tap_implies_tbp``, ``a_p1_tav_implies_tap``, ``a_p1_tav_implies_tbp``, with the slot
       order and event matching of the three streams
     - ``core p1_tap``, ``core p1_tav``
     - abc pdr
     - unbounded
   * - no L1A inside simple dead-time or beyond any bucket's limit
     - ``a_p2_deadtime`` and ``a_p2_bucket`` on the decision, ``a_p2_word_rules`` on the L1A of
       the timing word, with ``a_p2_l1a_rule`` and ``a_p2_veto_is_or``, and in the proof
       ``a_p2_bucket_picked``
     - ``core p2_rules``, ``core p2_stages``, ``core p2_limits``, ``core p2_word``
     - abc pdr, k-induction (bitwuzla, yices)
     - unbounded, every dead-time, window and bucket limit
   * - a busy masked out of a partition never vetoes it
     - ``a_p3_busy_masked``, and ``a_busy_masked`` and ``a_veto_sources`` of the isolation harness
     - ``core p3_busy``, ``isolation busy``
     - abc pdr
     - unbounded
   * - configuration changes only on an orbit boundary
     - ``a_p4_blk_first_at_zero``, ``a_p4_bank_flip``, ``a_p4_*_load_when``, ``a_p4_*_copy_*``,
       ``a_p4_shadow_held``, ``a_p4_map_*``
     - ``core p4_when``, ``core p4_copy``, ``core p4_map``
     - abc pdr
     - unbounded
   * - the timing word of event n leaves in crossing n + 8 with the results of event n
     - ``a_p5_tw_event``, ``a_p5_tw_ttype``, ``a_p5_tw_valid``, ``a_p5_tw_held``,
       ``a_p5_tw_no_event``, and ``a_p5_sources_*`` for the matrix inputs
     - ``core p5_tw_frame``, ``core p5_tw_word``, ``core p5_sources``
     - abc pdr
     - unbounded
   * - L1A implies TAV
     - ``a_p1_l1a_has_tav``
     - ``core p1_l1a_tav``
     - abc scorr, bmc3
     - bounded, 200 cycles (20 crossings) from reset
   * - calibration grants and calibration bits isolated by partition
     - ``a_cal_local``, ``a_cal_one_grant``, ``a_cal_events_only``, ``a_tw_calibration``
     - ``isolation calibration``, ``isolation timing_word``
     - abc pdr
     - unbounded
   * - veto unit alone (dead-time, buckets, busy masks, TAV implies TAP)
     - assertions of ``gctp_veto_formal``
     - ``veto cover``, and ``veto prove`` outside ``make formal``
     - smtbmc, abc bmc3
     - cover at 60 cycles, bounded proof at 120 cycles
   * - every event counted in exactly one block across flush and bank swap
     - the conservation assertions of ``formal/counters``, for a TBP, TAP and TAV item, an input
       bit, a busy input and a partition's L1A counter
     - ``counters tbp``, ``counters tap``, ``counters tav``, ``counters input``, ``counters busy``,
       ``counters part``, ``counters cover``
     - k-induction (yices)
     - unbounded, induction length 3, cover at 330 cycles
   * - records neither lost nor duplicated
     - ``a_records_guarded``, ``a_records_order``, ``a_records_owed``, ``a_header_partition``,
       ``a_header_window``, ``a_record_length``, ``a_queue_owed``
     - ``readout records``, ``readout cover``
     - k-induction (bitwuzla)
     - unbounded, induction length 1, cover at 135 cycles
   * - the hot-item mask changes only on the first event of a block
     - ``a_hot_mask_held``, ``a_hot_mask_loaded``
     - ``hot mask_held``
     - abc pdr
     - unbounded
   * - a raised item's TAP implies its TBP
     - ``a_hot_tap_raised``, ``a_hot_tap_follows_tbp``
     - ``hot tap_raised``
     - abc pdr
     - unbounded
   * - flags held at a decision are in the next block's mask, unless a new menu empties it or the
       enable is off
     - ``a_hot_mask_latched``, with the invariants ``a_inv_hot_mask`` and ``a_inv_hot_enable``
     - ``hot mask_latched``
     - k-induction (yices)
     - unbounded, induction length 3
   * - every TAV of an event counted in exactly one per-bunch bin, of its block's set, and a
       closed-set read returns the block's count
     - ``a_tav_write_conserves``, ``a_tav_closed_read``, ``a_tav_rd_latency``,
       ``a_tav_closed_ready``, and in the simulator ``a_tav_rd_unasked``, with the invariants of
       ``formal/bunch_tav``
     - ``bunch_tav prove``, ``bunch_tav cover``
     - k-induction (yices)
     - unbounded, induction length 2, cover at 70 cycles

Dead-time and buckets by induction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checker keeps, per partition, the age in events of each of its newest L1As, saturating at
2^16. In the last phase of crossing n + 3, where the results of event n are held, it asserts that an
L1A of event n finds its newest L1A older than the dead-time, and the N-th newest L1A of every
selected bucket at least W events old. The veto unit keeps the events since its last L1A and the
tick of each of its 32 newest L1As. The proof strengthens the assertions with invariants that tie
the two:

- the unit's events since the last L1A equal the checker's age of its newest L1A;
- the unit's stamp age of entry j equals the checker's age of its j-th newest L1A until the
  checker's age saturates, and an entry that is not live has a saturated age;
- every stage register of the decision crossing (oldest stamp, expiry, N-th stamp, bucket full,
  dead-time and bucket sources) holds what its stage computed, from phase 2, 3 or 4 up to the
  decision;
- the checker's rules hold in every cycle in which the results are held, not only the last.

The checker's history is cut to the four newest L1As in the proof. For the other limits the
harness follows one picked L1A of the partition, chosen freely when it is counted, with its age and
the number of newer L1As. While it is live and its age has not saturated, it is the unit's stamp
entry of that rank, and ``a_p2_bucket_picked`` asserts that an L1A never finds it as the N-th newest
L1A of a selected bucket of limit N inside the window. Because the pick is free, this covers every
limit from 1 to 32, and 33 to 63, which act as 32.

``core p2_stages`` proves the stage invariants of the unit. ``core p2_limits`` proves the rest and
the assertions, and takes the stage invariants, the environment checks, and the event flag and L1A
rules of ``core p2_rules`` as assumptions. Both close at an induction length of one cycle. The
dead-time, limits and windows come from the veto unit's active copy, loaded from free shadow
values, so the proof covers every dead-time from 0 to 65,535, every window from 1 to 65,535 and
every limit.

``core p2_word`` carries the rules to the L1A that leaves the core: on the word of the picked event,
every port with an L1A of its partition carries one that the rules allowed. It takes
``a_p2_deadtime`` and ``a_p2_bucket`` (``core p2_limits``) and ``a_p5_tw_event``
(``core p5_tw_word``) as assumptions. The checker's invariant ``a_inv_word_taken`` states that the
L1As and bars the picked event takes in crossing n + 3 never meet, and ``a_inv_word_armed`` and
``a_inv_word_started`` place that take after the checks have started. With them the task closes by
k-induction (yices) of two cycles, two because the assertions are clocked. PDR took longer than
``FORMAL_CPU_LIMIT`` for the same task without the invariant. It reads the checker's history, so in
the proof it covers the dead-time and bucket limits 1 to 4, and in the simulator every limit. For
the other limits the word of an event carries the decided L1A (``a_p5_tw_event``), which
``a_p2_bucket_picked`` covers.

Per-bunch TAV counts by induction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-bunch TAV unit has a harness of its own (``formal/bunch_tav``) at 16 items and a
12-crossing orbit. It drives the unit's inputs as the design notes give them (section "Per-bunch TAV
unit"), and the proof holds for every input sequence of that form:

- the unit is reset in the first cycle and at free times after it, and the phase is locked and runs
  from 0 after each reset;
- every crossing is an event or not by a free choice, and an event starts a block by a free choice,
  so gaps of any length (the crossing lock, a re-lock) and blocks of any length, down to one event,
  are covered; the block parity changes exactly at a block's first event and is 0 after reset;
- the crossing number of every crossing is free below ORBIT, which covers early and missing orbit
  pulses and re-locks that repeat or skip numbers;
- the crossing number and parity of event c are given in phase 9 of local crossing c and its event
  flags in phase 9 of crossing c+2, with free values in the other phases, and its TAV beats come in
  phases 1 to 8 of crossing c+3 with bits that are free in every cycle, also for a crossing that is
  not an event;
- closed-set reads come at free times with a free item pair and crossing number.

One free item and one free crossing number stand for every bin. The harness keeps a ghost count of
that bin for the latest block of each parity from the inputs alone. It starts from zero in phase 0
of local crossing n0+3, when the first event n0 of the block reaches the TAV stream, and counts
every TAV beat of an event with that crossing number. ``a_tav_write_conserves`` asserts that every
word the unit writes at the bin's address, as the bank-write nets of the design notes show it,
holds the ghost count of the written set's block, so a TAV written to another bin or to the other
set, a lost TAV and a stale start all fail it. ``a_tav_closed_read`` asserts that a read of the bin
returns the ghost count of the closed block whenever ``tav_closed_ready`` stays high from the
request to the answer, ``a_tav_rd_latency`` that every read and nothing else is answered exactly
three cycles later (two assertions in the simulator, with ``a_tav_rd_unasked``), and ``a_tav_closed_ready`` that the closed set is ready from the first change-over on, except in the
cycle after each change-over. The free crossing number may be at or above ORBIT, where nothing
counts and every read must return zero.

The banks are replaced by a model that keeps the bin's word exactly and reads free values from
every other word, which only adds behaviour. Invariants tie the written flags, the event and beat
stages, the bin's word in each set and the read pipeline to the ghost counts, and with them the
task closes by k-induction of two cycles. They name the unit's registers and hold for one word group
per slot, which is the formal size. The cover task reaches a checked read of a closed count of two
at step 67. The two tasks took 17 and 22 CPU seconds in a run of ``make formal`` for them alone. The harness assumes the input contract and does not prove that the timing and veto
units keep it in the core. The bound checker ``gctp_bunch_tav_props_chk`` asserts the same
properties for every bin at once, against a reference of every bin of both sets, in every top-level
test and in ``core_formal_reach``.

Bounded and not proven
~~~~~~~~~~~~~~~~~~~~~~

- L1A implies TAV is proven only to 200 cycles (20 crossings) from reset, which holds the TAV of
  up to 16 events after an early lock. Every top-level test checks it in the simulator.
- The aligner latency (``a_p5_align_latency``) is not proven. Every top-level test checks it in the
  simulator.
- ``isolation calibration_map``, which ties the arbiter's copy of the port map to the map of the
  event's block, did not finish within 20 minutes and does not run by default.
- ``veto prove``, the veto unit alone to 120 cycles, does not run by default, since the core job
  proves the same rules unbounded. Its cover task runs.
- ``core p2_search`` is a bounded search of the dead-time and bucket assertions to 200 cycles. It
  runs only for the deliberate test bugs.
- ``hot mask_search`` is a bounded search of ``a_hot_mask_latched`` to 200 cycles, for the
  deliberate test bug hot3 only: the induction's base case of 8 cycles never reaches a decision.
- ``bunch_tav bmc`` is a bounded search of the per-bunch TAV assertions, without the invariants, to
  60 cycles, for the deliberate test bugs tav1 and tav2 only.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs. ``make planted`` applies each row of ``formal/planted.tsv`` to a
copy of the tree, never to the product, and runs the named proof task and the named top-level test
on the copy. A row passes when the proof ends with a counterexample to the row's assertion and the
test fails on the same assertion in the simulator. An error, a time-out or a failure on any other
check does not count.

.. list-table::
   :header-rows: 1

   * - bug
     - property (assertion)
     - change, applied to a copy
     - proof task
     - proof outcome
     - test
     - test outcome
   * - p1
     - TAP implies TBP (``a_p1_tap_implies_tbp``)
     - the prescaler lane's TAP no longer needs the TBP (``gctp_prescaler_lane.v``)
     - ``core p1_tap``
     - counterexample in frame 36
     - ``top_latency``
     - ``a_p1_tap_implies_tbp`` fails, seed 1
   * - p2
     - no L1A inside simple dead-time (``a_p2_deadtime``)
     - the dead-time source compares with ``<`` instead of ``<=`` (``gctp_veto_partition.v``)
     - ``core p2_search``
     - not shown: no counterexample by cycle 164 when stopped after 13 CPU minutes;
       ``core p2_stages`` no longer closes (``a_inv_sources``)
     - ``top_deadtime``
     - ``a_p2_deadtime`` and ``a_p2_word_rules`` fail, seed 1
   * - p2b
     - no L1A beyond a bucket's limit (``a_p2_bucket``)
     - a bucket is full only above its limit (``gctp_veto_bucket.v``)
     - ``core p2_search``
     - not shown: no counterexample by cycle 149 when stopped after 13 CPU minutes;
       ``core p2_stages`` no longer closes (``a_inv_select``)
     - ``top_buckets``
     - ``a_p2_bucket`` and ``a_p2_word_rules`` fail, seed 1
   * - p3
     - a masked-out busy never vetoes (``a_p3_busy_masked``)
     - the busy source ignores the busy mask (``gctp_veto_partition.v``)
     - ``core p3_busy``
     - counterexample in frame 51
     - ``top_busy_mask``
     - ``a_p3_busy_masked`` fails, seed 1
   * - p4
     - configuration only at a block boundary (``a_p4_veto_load_when``)
     - the veto unit loads its active copy on every swap request, not only at the first event of a
       block (``gctp_veto.v``)
     - ``core p4_when``
     - counterexample in frame 122
     - ``top_swap_all``
     - ``a_p4_veto_load_when`` fails, seed 1
   * - p5
     - every event counted in exactly one block (``a_write_conserves``)
     - the TBP set parity ignores the first event of a block (``gctp_counters.v``)
     - ``counters bmc``
     - counterexample at step 197
     - ``top_count_flush``
     - ``a_write_conserves`` fails, seed 1
   * - p5b
     - no count lost at a flush (``a_write_conserves``)
     - a front counter's clear drops the increment of its own cycle (``gctp_counters_set.v``)
     - ``counters bmc``
     - counterexample at step 107
     - ``top_count_random``
     - ``a_write_conserves`` fails, seed 1
   * - p6
     - records neither lost nor duplicated (``a_records_order``)
     - the queue's issue pointer jumps to the tail (``gctp_readout_queue.v``)
     - ``readout bmc``
     - counterexample at step 97
     - ``top_readout_backpressure``
     - ``a_records_order`` fails, seed 1
   * - hot1
     - the hot-item mask changes only on a block's first event (``a_hot_mask_held``)
     - the prescaler lane loads its mask on every event (``gctp_prescaler_lane.v``)
     - ``hot mask_held``
     - counterexample in frame 37
     - ``hot_trip``
     - ``a_hot_mask_held`` fails, seed 1
   * - hot2
     - a raised item's TAP implies its TBP (``a_hot_tap_raised``)
     - the read stage takes a raised beat as a TBP (``gctp_prescaler_lane.v``)
     - ``hot tap_raised``
     - counterexample in frame 150
     - ``hot_trip``
     - ``a_hot_tap_raised`` fails, seed 1
   * - hot3
     - flags at a decision reach the next mask (``a_hot_mask_latched``)
     - the latched mask ignores the enable (``gctp_hot_items.v``)
     - ``hot mask_search``
     - counterexample in frame 146
     - ``hot_windows``
     - ``a_hot_mask_latched`` fails, seed 1
   * - tav1
     - a TAV reaches exactly one bin of its block's set (``a_tav_write_conserves``)
     - a first visit of a row adds to the bank's stale output instead of zero
       (``gctp_bunch_tav.v``)
     - ``bunch_tav bmc``
     - counterexample in frame 46
     - ``tav_every_item``
     - ``a_tav_write_conserves`` fails, seed 1
   * - tav2
     - a TAV counts in the set of its own block (``a_tav_write_conserves``)
     - an event takes the set of the event after it, so the last event of a block counts in the
       next block's set (``gctp_bunch_tav.v``)
     - ``bunch_tav bmc``
     - counterexample in frame 46
     - ``core_formal_reach``
     - ``a_tav_write_conserves`` fails, seed 1

Rows p2 and p2b do not meet the rule. A dead-time or bucket that is not zero first reaches the
veto unit at the block boundary after the first 12-crossing orbit, so the shortest counterexample
is about 170 cycles long, and the bounded search did not get there within the time we gave it. With
either bug the induction of ``core p2_stages`` fails on the stage invariant that the bug breaks, so
the unbounded proof does not pass, and the simulator fails on the row's assertion and on
``a_p2_word_rules``.

Mutants
-------

The mutant rows of the per-bunch TAV counts were drawn with the draw limited to
``gctp_bunch_tav.v``, ``gctp_bunch_tav_group.v`` and ``gctp_mon_axi_tav.v``, 14 rows from m057 to
m070, seven of them in control logic. Row m062 (the answer buffer of the port's reader sized
``LATENCY - 3``) left the table because a buffer of no entries does not build. Each remaining row
runs the shortest registered test that kills it, and a row that no test can kill carries an
equivalence job in ``dv/mutants/equivalence``. The jobs run at 16 items and a 12-crossing orbit
unless the table says otherwise, with the unit's bank RAMs as black boxes.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - fault
     - outcome
   * - m057
     - ``gctp_bunch_tav.v`` 242
     - add-stage address reset to all ones
     - proved equivalent: the address is read only in the cycle after a valid read stage, which
       loads it
   * - m058
     - ``gctp_mon_axi_tav.v`` 82
     - read-ahead beat count reset to 1
     - proved equivalent: the read-ahead is idle after reset, and every address handshake loads the
       count
   * - m059
     - ``gctp_mon_axi_tav.v`` 81
     - read-ahead beat address reset to all ones
     - proved equivalent for the reason of m058. The address is equal on both sides only while
       the read-ahead is active, and that holds only with the other control registers equal, so
       the job merges the entry count, pointers, requests and read-ahead flags into one partition.
       Signal correspondence and PDR close it in seconds, where a partition that held one of
       these registers alone stayed open. The flops start from unknown values, so the proof
       covers every run from reset
   * - m060
     - ``gctp_bunch_tav.v`` 300
     - host read without ``tav_closed_ready`` or the range check
     - killed by ``bunch_tav``, seed 1 (``a_host_reads_closed``)
   * - m061
     - ``gctp_bunch_tav.v`` 140
     - beat count flag reset to 1
     - killed by ``bunch_tav``, seed 1: the beats of the crossing of the phase lock are written,
       which the bank-write check catches
   * - m063
     - ``gctp_bunch_tav.v`` 202
     - capture also when the read stage is idle after a first visit
     - proved equivalent: the sum takes a captured word only after a valid read stage, whose
       capture both sides share
   * - m064
     - ``gctp_bunch_tav.v`` 161
     - ``tav_closed_ready`` reset to 1
     - killed by ``bunch_tav``, seed 1
   * - m065
     - ``gctp_mon_axi_tav.v`` 87
     - read-ahead start inverted
     - killed by ``tav_port``, seed 1 (reader assertion)
   * - m066
     - ``gctp_bunch_tav.v`` 292
     - half-word select built only for more than three bins a word
     - proved equivalent at 32 items: a word holds 2 or 4 bins at every size the unit allows
   * - m067
     - ``gctp_bunch_tav_group.v`` 59
     - capture inverted
     - killed by ``bunch_tav``, seed 1 (``a_tav_write_conserves``)
   * - m068
     - ``gctp_bunch_tav.v`` 54
     - last lane pair of a slot one lower
     - killed by ``bunch_tav``, seed 1 (read compare)
   * - m069
     - ``gctp_bunch_tav.v`` 212
     - read stage valid reset to 1
     - killed by ``bunch_tav``, seed 1 (bank-write check)
   * - m070
     - ``gctp_mon_axi_tav.v`` 99
     - answer buffer tail moves without an entry
     - killed by ``tav_port``, seed 1 (missing read data)

To see that the jobs of m057, m058, m059 and m063 can fail, we ran each of them once on a fault of
the same register that does change behaviour (the loaded address inverted, the loaded count plus
one, an address handshake that no longer loads the address, the capture condition ANDed instead of
ORed). All four failed. Run alone on two jobs, the 13 rows took 68 CPU seconds: 56 s of proofs,
6 s of mutant runs and 6 s for one seed each of ``bunch_tav`` and ``tav_port`` on the unmutated
design.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes these readings:

- A write takes effect for phase-0 logic when ``BVALID`` is first high in that cycle or before, and
  the phase-0 cycle is the cycle in which ``bc_strobe`` is high.
- The control port sees the hold window from phase 1 of crossing ORBIT-4 to phase 0 of crossing 6
  (from phase 1 of the crossing numbered 0 at the crossing lock and at a re-lock). A register
  write takes effect three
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
  open or straddles the last clear, the bit is not checked. ``irq`` may follow a change of
  ``STATUS`` or ``IRQ_MASK`` by up to three cycles.
- The dead-time correction factor from per-bunch dead-time takes N as the number of orbits that
  started in the block.
- A block never ends inside an orbit, so every closed block visits every bin at least once. The
  zero of an unvisited bin can therefore not be seen at the top level. What the tests check is that a
  bin first visited late in a block (after a re-lock or a core reset) holds only this block's counts.
  The same holds for the rows of the per-bunch TAV counts: a row that no event visited cannot be
  read at the top level, so the counting tests read a row where no TAV was counted instead.
- The set changeover and the start of the drain fall anywhere in local crossing n0 + 3, and the
  drain ends anywhere up to 240 crossings later. The record is queued within a crossing before and
  three after the boundary, and the closed set is not ready from then until the drain ends. So a
  boundary can never wait for the drain in a stimulus that follows the specification, and the model
  stops with an error if a decision falls inside a drain window.
- Bits 63:48 of a counter beat and bits 62:32 of a record beat at 0x020008 read zero.
- For kind 4 only bits 5:4 of the index field give the partition, and for kind 5 only bits 8:4
  give the busy input. A channel with other index bits set is left unchecked.
- An open-set read is bounded only from above: the specification gives no latest time by which an
  event must show in the open set.
- A record of partition p of event n is queued in cycle 10(n + 3) + 2 + p from the phase lock. It
  fits when fewer than 16 records are queued and the crossings from the first of the oldest
  queued record's window to the last of its own are at most 80, counting the records whose last
  handshake edge ended an earlier cycle as gone. The decision of event n counts the handshakes up
  to the edge that ends cycle 10(n + 2) + 7.
- ``RO_STATUS`` is checked exactly for the cycle before ``RVALID``: a record counts from the cycle
  after it is queued until the cycle of its last handshake. The specification gives the busy bit
  only at the decisions, so the bit may be that of one of the last two decisions or the rule
  applied in that cycle with the current crossing as decision crossing.
- ``STATUS.readout_overflow`` is set within three cycles of the queueing cycle of a dropped record.
- The calibration turn of the event of a re-lock crossing is the orbit count of the crossing
  before it, plus one when the flywheel predicted crossing 0.
- The first gate starts at the phase lock and the first busy interval at the crossing lock, with
  the lock crossing's own sample. A read may see the value of up to 25 cycles (busy monitor 35
  cycles) before ``RVALID``. A gate that a reference reset overlaps within 8 cycles of either end
  may or may not count.
- ``freq_done`` is set at the end of every gate that stores its count, within 25 cycles.
- In the stand-alone build bits 31:16 of ``PORT_PARTITION`` read zero, and TAV of an item on an
  absent partition is 0.
- ``SA_STATUS.lock_lost`` is set only when a locked upstream becomes unlocked. An upstream word
  arriving in the crossing of the crossing lock is ignored with its BCR, and the L1A bit of a
  dropped second word does not count in ``SA_UP_DROPPED``. ``SA_STATUS`` and the upstream counters
  are read within the table path's latency, so a read may miss an event of its last 26 cycles.
- The free crossing slots of the threshold rule stop at zero.
