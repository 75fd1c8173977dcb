Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and a second set of
cases came from a later reading of the plan and the requirements. The rules added for the counting
units and the periphery were reviewed the same way before they were settled. Each row gives the
failing case, its severity, what was done, and the test or run that covers it. "Not covered" means
that no test or run exercises the case yet.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A host write to a term table during running meets a trigger read on the same single-port RAM
       and is dropped or corrupts terms of the late slots.
     - serious
     - Each table RAM has its own host phases (specification, Host phases); flop tables take host
       writes in any phase.
     - ``matrix`` and ``bunch_group`` unit tests (host writes at full rate while the path runs),
       ``top_shadow_rewrite``
   * - Counter banks have no spare cycle for reads of the open set, so a read never returns or a
       front counter wraps.
     - serious
     - Four read-modify-writes per crossing per bank, two cycles kept for software reads.
     - ``counters`` unit test (reads of both sets at full rate, latency bound), ``top_count_flush``
       (open-set reads back to back while items fire every crossing)
   * - The drain starts before the last events of the old block reach the counter engine, and their
       counts land two blocks later.
     - serious
     - The drain starts when the first event of the new block reaches the engine.
     - ``counters`` and ``counters_small`` unit tests, ``top_count_flush`` (an L1A and an ECR on
       every boundary crossing, items firing on every crossing), the conservation proof
       (``make formal``)
   * - Bucket time stamps taken from the wrapping crossing number leak at the wrong time or never.
     - serious
     - Stamps from a free-running 17-bit count of event crossings.
     - ``veto`` and ``veto_long`` unit tests (N = 1 and 2 at W = 4,000 and 65,535), the unbounded
       bucket proofs through the core (``make formal``), ``top_buckets``, ``top_long_windows``
   * - The first orbit of a histogram set assumes every bin is visited, so a re-lock or reset leaves
       stale bins.
     - serious
     - A written-this-block flag per bin and set.
     - ``top_count_orbit_errors`` (a re-lock in the first orbit of a block, a core reset in
       mid-block, every bin compared)
   * - A zero xorshift seed fixes a lane at zero and every item of the lane accepts every TBP.
     - serious
     - Distinct nonzero reset seeds, a zero write replaced by a constant, an assertion on the state.
     - ``prescale_accuracy`` (zero seeds written), prescaler checker
   * - A whole block cannot be read through the 64-bit port when blocks are two orbits long.
     - serious
     - Packed view of four 16-bit bins per beat.
     - ``top_count_random`` (blocks of 2 to 10 orbits, every counter and packed bin read before the
       release)
   * - The calibration arbiter needs the bunch-group bit before the RAM is read.
     - serious
     - The word of crossing n is read at local crossing n-2 and ``bg_bits_next`` is given to the
       arbiter.
     - ``bunch_group`` unit test (read ahead), ``top_cal_partitions`` and ``top_random_cal`` (every
       grant on a crossing of the calibration group)
   * - A read of the open counter set just after a boundary returns a value from two blocks earlier.
     - lesser
     - Zero for a counter the first pass has not reached.
     - ``counters`` unit test, ``top_count_flush`` (open-set reads right after a boundary)
   * - At P = 1 the random-mode cut is 2^24 and does not fit 24 bits.
     - lesser
     - 25-bit cut.
     - ``prescaler`` unit test, ``prescale_accuracy`` at P = 1
   * - Aligner delay 0 is undefined for a word arriving after the read phase.
     - lesser
     - A word arriving in crossing c is presented at c+1+delay.
     - ``aligner`` unit test (words at every phase, delays 0 and 63), ``top_latency``,
       ``top_aligner``
   * - Histogram source changes take effect at once and mix two sources in a block.
     - lesser
     - Channel selections are in the HISTOGRAM group.
     - ``top_count_flush`` (``HIST_SEL`` rewritten without and with the group armed)
   * - Per-partition readout windows make queued slot ranges unordered.
     - lesser
     - One window for all partitions.
     - ``top_readout_window_change``, ``top_readout_overlap``
   * - Shallow wide tables in 64-deep macros waste most rows.
     - lesser
     - Flop arrays for the 16-entry tables.
     - design choice, no test

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Bunch-group words of crossings 0 and 1 are read before the boundary is decided, so a late
       release or arm makes the first two crossings of a block use the old maps.
     - serious
     - The boundary and every swap are decided at crossing ORBIT-3, before the read for crossing 0;
       later requests, arms and releases wait an orbit; the host hold window keeps them out of the
       decision cycle.
     - ``top_late_release``, ``timing`` unit test (close request in the cycles around the decision)
   * - A calibration grant drives one calibration input shared by all partitions, so other
       partitions fire.
     - serious
     - One calibration input per partition (390 to 393), driven for the granted requester's
       partition.
     - ``top_cal_partitions``, the isolation proof (``make formal``)
   * - In slave mode readout busy rises too late for the upstream pipeline and records are lost.
     - serious
     - A programmable threshold on free records and slots covering the round trip drives
       ``busy_out``.
     - ``sa_slave_readout``, ``sa_slave_readout_links`` and ``sa_slave_readout_small`` (the
       loss with too small a threshold) against the model; ``standalone_slave_readout``,
       ``standalone_slave_readout_links``, ``standalone_slave_readout_links_max`` (links of 0
       and 30 cycles at the upstream phase that needs the most entries) and
       ``standalone_slave_readout_small`` against expectations computed in the stand-alone
       testbench
   * - One held calibration request is granted on every calibration crossing.
     - serious
     - A granted requester is ignored until its request has been zero on two successive samples.
     - ``top_cal_held``
   * - Histogram bins not visited in a block after a re-lock read back counts of an older block.
     - serious
     - A bin not visited in the block reads zero in both views.
     - ``top_count_orbit_errors``

Counting and periphery rules
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Readout busy counted the slots up to the newest record's window only, so while the oldest
       record waited for ``tready`` no slot was used up. An L1A 76 crossings after a lone queued
       record (W = 2, ``tready`` low) was accepted and its record did not fit.
     - serious
     - The busy rule counts the slots from the oldest queued record's first crossing to the
       decision crossing; a record fits when that span, to the end of its own window, is at most
       80 crossings.
     - ``top_readout_backpressure``, ``top_readout_overlap``, the readout checker (no drop while
       busy is enabled), the records proof (``make formal``)
   * - Four partitions with W = 2, an L1A every crossing and dead-time 0 filled the store past 80
       crossings under the same rule, with ``tready`` high.
     - serious
     - As above.
     - ``top_readout_overlap``
   * - The stand-alone threshold read free slots by the old count while the drop check used the
       waiting time of the oldest record, so records were lost with the threshold set by the
       formula.
     - serious
     - The free slots given to the slave interface use the busy rule's count.
     - ``standalone_slave_readout``
   * - The record of a closing block is queued at the boundary, three crossings before the
       counter engine changes over, while the closed set still held the block before it and read
       as ready. Software that saw the record read the wrong block with OKAY.
     - serious
     - ``MON_STATUS.closed_ready`` is cleared in the cycle the record is queued and set again when
       the drain ends.
     - ``top_count_flush`` (closed-set, record and ``MON_STATUS`` reads across two boundaries;
       the model flags an OKAY closed-set beat between a boundary and the end of its drain)
   * - A boundary decided while the drain of the previous closed set still ran would reuse a set
       before all its counts were in the RAM.
     - serious
     - The sequencer decides no boundary while ``cnt_draining`` is high, from the first event of a
       block to the end of the drain and after a reset until the first pass has ended.
     - ``counters`` unit test, ``top_count_flush`` (release written while the drain runs)
   * - The calibration turn of the event of a re-lock crossing was specified from the renumbered
       orbit, which the arbiter cannot know one crossing ahead.
     - lesser
     - The flywheel-predicted orbit is used, as for the bunch-group read.
     - ``top_cal_relock_grant`` (four re-locks inside the calibration range with turn modulus 2)
   * - The drain bound was given for the central build only; in the formal build the drain
       outlasts the first orbit's decision point.
     - lesser
     - A bound per build, and a minimum of two orbits per block in the formal build.
     - ``counters_small`` unit test
   * - A reference reset a few cycles from a gate edge had no defined outcome.
     - lesser
     - A window of 8 core cycles in which either outcome is allowed.
     - ``top_mon_freq``
   * - The busy monitor could be read as counting decision samples or crossing samples.
     - lesser
     - The sample of each local crossing from the crossing lock on.
     - ``top_mon_busy``
   * - A monitoring beat formed before a boundary and taken after it was not defined.
     - lesser
     - A beat is answered from the state when the port fetches it.
     - ``top_mon_boundary`` (a closed-set beat presented before the boundary and taken after it)
   * - A full record queue that gives up a record in the cycle a new one arrives.
     - lesser
     - The new record is kept.
     - ``sa_mon_record_queue`` (``make test-long``) reaches it at ten boundaries and checks every later
       read against the model. The cycle in which the record arrives is not visible at the ports,
       so the test checks that what follows agrees with one outcome, not the same-cycle rule itself.
   * - A burst or record cut by a core reset is left open at a master or sink that is not reset.
     - lesser
     - Stated: such a master or sink drops its open burst or packet.
     - ``top_readout_core_reset``
   * - A lone beat at 0x020008 removes a record that arrived after an earlier beat found the queue
       empty.
     - lesser
     - Software reads both beats in one burst.
     - ``top_mon_boundary`` (a lone beat at 0x020008 after a beat at 0x020000 found the queue empty)
   * - After ``ORBIT_NUMBER`` wraps at 2^32 (about 4.4 days) the calibration turn follows the count
       since the lock until the next REGS swap reloads it from the wrapped number.
     - lesser
     - The running and predicted residues restart from zero after orbit 2^32 - 1, so the turn
       follows ``ORBIT_NUMBER`` across the wrap.
     - ``cal_arbiter`` unit test (ten moduli, the orbit number taken across 2^32 by the flywheel
       and by a re-lock)

Readout busy by occupancy
-------------------------

Readout busy was changed to follow the records and crossing slots really held, with a reserve of
one event's records. The change was reviewed in the same way against the requirements and the
specification. The reviewers found no serious fault: at the busy sample only one event is still
in flight, and the 96-slot store holds at most 86 crossings.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - In slave mode an upstream L1A cannot be vetoed, so records are lost with readout busy
       enabled when ``SA_BUSY_THRESH`` is too small, against the rule that no record is lost.
     - lesser
     - The rule holds in local mode. In slave mode the ``busy_out`` threshold rule decides, and a
       record that finds no entry sets ``readout_overflow``. The records property guards only
       records of local-mode decisions.
     - ``sa_slave_busy_drops``, ``sa_slave_readout_small``
   * - The round-trip figure R of the slave-mode threshold counted 11 crossings where its formula
       gives 12.
     - lesser
     - The twelfth crossing is stated as margin.
     - ``sa_slave_readout``, ``sa_slave_readout_links``
   * - A window changed at a block boundary breaks the premise that the slot ranges of queued
       records are in order, so range arithmetic would leak slots or free a held one.
     - lesser
     - Each slot carries the tag of its newest holder, and a record that leaves frees only the
       slots whose tag is its own.
     - ``top_ro_window_boundary`` (``top_ro_window_boundary_long`` in ``make test-long``: 11
       boundaries of each kind)
   * - The design notes said the six most recent crossings are kept because their L1As are not
       decided, which would free two of them too early.
     - lesser
     - A crossing keeps its slot until the records of the event two crossings later are queued.
     - ``top_readout_target`` (five-crossing windows)
   * - A record queued into a full readout queue in the cycle the head's last beat is taken had no
       defined outcome.
     - lesser
     - Stated: the record is dropped and sets ``readout_overflow``.
     - ``top_ro_full_exchange``
   * - ``RO_STATUS`` readout busy was defined only at the decision sample.
     - lesser
     - Stated for every cycle.
     - ``top_ro_occupancy``
   * - A sink that is not reset with the core cannot tell from the stream that its packet was cut
       by a core reset.
     - lesser
     - Stated: such a sink watches ``rst_n`` and drops its open packet.
     - ``top_readout_core_reset``, ``top_release_resets``
   * - A record queued and one leaving in the same cycle were not said to be apart.
     - note
     - Stated: they never share a crossing, with the assertion ``a_push_pop_apart``.
     - every top-level test


Other sizes
-----------

When the builds were first run at the layout sizes, the RTL and the model were read again for
rules that hold only at the two full sizes.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - With 520 to 1,016 items, item 512 falls inside a slot, but the readout builder put slots 0
       to 3 into the lower row of a record's vector, so from beat 6 on every vector beat was
       shifted.
     - serious
     - Both rows are cut from the whole vector, and the lower TBP and TAP rows are written a
       crossing later in such builds.
     - ``readout_768`` (fails on the old RTL), ``readout`` and ``readout_256``
   * - The model took the orbit length and the pattern table's layout of the full sizes, so it
       mispredicted every block and pattern word at a 256-crossing orbit or with 4 input ports.
     - serious (model)
     - The model takes the build's orbit and places pattern word k of port p at 8k + p in every
       build, as specified.
     - ``top_pnr_gate_level``, ``sa_pnr_gate_level``
   * - At 8 terms the matrix's host read multiplexers have select values past the end of their
       vectors. They are reached only while a request of another kind or outside the build is
       held, and then the read data takes another input or the answer is an error, so no read
       returns their value.
     - note
     - None in the RTL. The layout's equivalence check treats those values as free.
     - ``top_pnr_gate_level``, the layout's equivalence check


Hot-item rule
-------------

The hot-item section of the plan was reviewed before it was specified, by a reviewer who read the
requirements, the plan and the interface and design notes.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A change of the raise shift armed with REGS alone leaves deterministic accumulators
       running: Q = 256 raised by 16 with A = 3,840, then a shift of 1, accepts 15 of the next 15
       TBPs instead of 7.
     - serious
     - ``HOT_CTRL`` belongs to the PRESCALE group, whose swap restarts every accumulator.
     - ``hot_menu`` (shift changes with a PRESCALE swap in deterministic mode), ``prescaler`` unit
       test (random masks and shifts against its model)
   * - Trips judged per slot as they happen reach a decision for slots 0 to 4 of event ORBIT - 5
       but not for slots 5 to 7, so the mask is wrong for some items.
     - serious
     - A window is judged on its last event and committed all at once at an orbit end.
     - ``hot_commit_clear`` (a trip in every slot on the window's last event), ``hot_items`` unit
       test (trips in all eight slots at the last event of a window)
   * - Around a re-lock the empty group is applied to misnumbered crossings, so filled bunches
       land in the empty group for up to two orbits and every collision item trips.
     - serious
     - The candidates of a window are committed one orbit after it ends, and dropped when an orbit
       error occurred in the window or in that orbit.
     - ``hot_orbit_errors`` (an early pulse, a missing pulse and a re-lock, each inside a window
       and inside the orbit after it), ``hot_items`` unit test, cover properties of the hot-item
       checker for a drop by each error
   * - A menu swap hands a raise to a new item at the same index: the old item trips again before
       the decision and the luminosity item runs raised for a block.
     - serious
     - A decision that latches TERM_SELECT, TERM_TABLE, ITEM, PRESCALE or BUNCH_GROUP gives an
       empty mask, clears flags and candidates, and the window in progress is not judged.
     - ``hot_menu`` (a swap with flags set and the old item still noisy), ``hot_items`` unit test
       (a menu clear with a commit due in the same cycle), proof ``hot mask_latched``
       (``make formal``)
   * - With a 16-bit saturating count and a strict compare, a threshold of 65,535 never trips.
     - serious
     - An item is a candidate when its count reaches the threshold.
     - ``hot_threshold_max``, ``hot_items`` unit test (a window of 65,536 events)

Per-bunch TAV counts
--------------------

The per-bunch TAV section of the plan was reviewed before it was specified, by a reviewer who read
the requirements, the plan and the interface and design notes. Five other cases held: an event with
TAVs followed by one on the next crossing, a boundary with an L1A, re-locks that repeat or skip a
crossing number, early and missing orbit pulses with a core reset, and closed-set reads at the
change-over with the release handshake.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The read-add-write does not fit a single-port bank or the clock. With a read in the beat's
       phase and the write two phases later, the write of slot s meets the read of slot s + 2 in
       the same bank, and the add follows a multi-macro output select in one cycle.
     - serious
     - The RAM output and the sum are registered, slot s is read in phase s + 1 and written in
       phase s + 4, the banks are split by slot parity, and a word holds bins of one slot only.
     - ``bunch_tav`` unit test (every item's TAV on every crossing for whole orbits, every bin
       compared, at 64 items and at the formal size; ``bunch_tav_full`` at full size in the long
       run), ``tav_every_item`` and ``sa_tav_every_item`` (every item firing on every crossing with
       no dead-time, every bin equal to the block's orbit count; ``top_tav_every_item`` at full
       size in the long run), the checker's one-access-per-bank assertion,
       ``make synth-gctp_bunch_tav``
   * - A set cannot be read through the port inside a 2-orbit block, and comparing only the items
       that fired misses stray counts.
     - serious
     - An item-major map at 0x1000000 + 8(4096c + b) with a 25-bit address. The counting
       regressions compare every bin of every block, through the port where a set fits in its
       block and otherwise from the closed set's RAM contents at ``closed_ready``, with port reads
       of random item pairs.
     - ``top_count_random``, ``top_count_flush``, ``top_count_orbit_errors``,
       ``top_count_switch`` and ``sa_count_random``, each comparing every bin of every block
       (boundaries every 2 to 10 orbits with ECRs in the long runs ``top_count_random`` seed 2 and
       ``sa_count_random_long``), ``tav_whole_sets`` (whole sets through the port with the release
       handshake at the layout size; ``top_tav_whole_sets`` at full size in the long run)

Reading of the built design
---------------------------

After the layout of the per-bunch TAV counts, the RTL, the checkers and the constraints were read
again against the specification and the requirements, with concrete cases worked through the
timing unit, the slave interface and the control port.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - failing case
     - severity
     - fix
     - covered by
   * - With a boundary decided in every orbit (one-orbit blocks released at once, or a close
       requested in every orbit), an orbit pulse moved to crossing ORBIT-2 or ORBIT-1, or to
       ORBIT-3 when that decision decides a boundary, always arrives while a boundary is decided
       and never re-locks. The crossing numbers stay off and the orbit-error busy never clears.
     - serious
     - A re-lock candidate in the last three crossings whose next pulse re-locks arms the re-lock,
       and an armed re-lock defers the boundary decision by one orbit (specification, Phase and
       crossing lock, Luminosity blocks).
     - ``timing`` unit test (pulse moved to ORBIT-3, ORBIT-2 and ORBIT-1 with re-lock counts 1
       to 3), ``relock_decision`` and ``sa_pnr_relock_decision``, ``a_armed_not_decided`` and
       ``c_deferred_relock``
   * - With the deferral above and ``TIM_CTRL.relock_count`` of 2, pulses that alternate between
       ORBIT-2 and ORBIT-1 leave a fresh armed candidate at every decision that never re-locks, so
       every decision is deferred and no block closes.
     - serious
     - The decision point after a deferred one is never deferred, so a block waits at most one
       orbit for a re-lock.
     - the hopping pulse in the ``timing`` unit test and in ``relock_decision``,
       ``a_no_second_deferral``
   * - In slave mode a second upstream BCR within an orbit reloads the single countdown of the
       orbit pulse and drops the pulse still due, so a stray BCR makes a missing orbit, and a
       stray BCR in every orbit re-locks the counter onto the stray phase.
     - serious
     - Every BCR word sets its own bit in a line of one bit per crossing ahead, so every pulse of
       every word comes, and pulses that fall in one crossing make one.
     - ``slave_if`` unit test (a stray BCR once and in every orbit, two pulses in one crossing),
       ``sa_stray_bcr``, ``a_pulse_of_word`` and ``a_pulse_without_word``
   * - The matrix checker's ``a_valid_held`` asks for stable write data while a read is open, and
       the control port's write buffer takes a queued write's data in that time, so the
       assertion fails on legal traffic (a table read with a write taken 1 to 4 cycles after its
       address handshake).
     - moderate
     - Write data is checked under writes alone. No other unit's host checker had the same
       form.
     - ``host_overlap``, ``sa_host_overlap``, ``host_overlap_tables``
   * - A table access that waits behind another had no stated start for its two-crossing bound,
       and the model counted it from the handshakes.
     - minor
     - The bound counts from the answer of the access ahead (specification, Control port), in the
       model too.
     - ``host_overlap_tables``
   * - A re-lock renumbers its crossing from phase 1, so a ``CROSSING`` read that samples phase 0
       of a re-lock crossing returns the flywheel number of that crossing, neither the old value
       nor the new one. The register map did not say so, and the model rejected the value.
     - minor
     - The register map states it in the ``CROSSING`` row, and the model accepts the flywheel
       number for a read that samples that cycle. The other fields that a re-lock changes
       (``ORBIT_NUMBER``, ``RELOCKS``, ``EARLY_ORBITS``, ``TIM_STATUS`` and ``STATUS``) change
       from phase 1 on, so they show their old value in phase 0.
     - ``top_model_self`` (reads in phases 0 to 2 of a re-lock crossing, and the flywheel number
       at the cycles either side rejected)
   * - The core clock was constrained at 2,500 ps, slower than the specified 400.8 MHz
       (2,495 ps).
     - moderate
     - Every constraint file uses 2,495 ps, and synthesis and layout were run again.
     - ``make synth``, ``make pnr``, unit synthesis
   * - The Gray-coded reference count crosses into the core clock untimed, so a bit routed a
       reference period late gives a count that is no Gray neighbour, and ``FREQ_COUNT`` is wrong
       with ``FREQ_STATUS.valid`` set.
     - serious
     - The Gray bits are held to one core period from the source flop to the synchronizer's first
       flop, clock latency left out. Only the two single-bit reset levels stay untimed.
     - ``make pnr`` (the Gray paths reported at both corners, and the layout fails when one is
       not held to its limit), ``make synth``
