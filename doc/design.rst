Grimstad-CTP microarchitecture
==============================

This note describes how the core is split into units and how they talk to each other. What is
seen at the ports is in the interface specification; this note covers the internal contract that
the units are built against.

Schedule
--------

``gctp_timing`` owns the phase counter (0 to 9) and the crossing counter. Every per-crossing signal
between units is registered and held for a whole local crossing: it changes only on the clock edge
that starts phase 0. A signal "of event n in local crossing c" is valid during all ten cycles of
local crossing c. Streams are the exception: they carry one slot per beat with a valid strobe.

``align_bits`` holds its value for the whole crossing but is not registered in phase 0. Each aligner
port registers its word at the input pins before its checks, so that the hold buffers which the
clock tree's insertion delay calls for on every input sit on a short path. A word that arrives in
phase 9 of crossing n - 1 is therefore only seen in phase 0 of crossing n, where the crossing
closes. In that cycle ``align_bits`` comes from the closing logic (parity, tag compare, error and
bit masks), and from phase 1 on from the port's register. The matrix loads its sources from
``align_bits`` at the end of phase 0, in the stand-alone build through the pattern generator's
selection, so the path from the port register through the checks into the matrix is an ordinary
single-cycle path. Registering the bits in phase 0 instead would move the matrix's load, and every
stage after it, one cycle later.

.. list-table::
   :header-rows: 1

   * - local crossing
     - work on event n
   * - n - 2
     - bunch-group word of event n read (phase 1), from the bank active for event n
   * - n - 1
     - aligner reads the delay buffers, generators step, calibration arbiter grants
   * - n
     - ``align_bits``, ``gen_bits`` and calibration bits held; term slots formed
   * - n + 1
     - item stream (slots 0 to 7), then TBP and TAP streams a few cycles behind
   * - n + 2
     - TAP stream ends; veto decision with the busy sample of this crossing
   * - n + 3
     - ``res_*`` held; TAV stream; L1ID updated
   * - n + 8
     - timing word on ``m_tw_data``

Signals from ``gctp_timing``:

.. list-table::
   :header-rows: 1

   * - signal
     - meaning in local crossing c
   * - ``phase``, ``phase_locked``
     - current phase; the phase lock. ``phase`` is valid every cycle, not held.
   * - ``xing_valid``
     - crossing c is an event (crossing counter locked)
   * - ``xing_bcid``, ``xing_bcid_next``, ``xing_bcid_next2``
     - number of crossing c, and the flywheel numbers of c+1 and c+2
   * - ``blk_first``
     - crossing c is the first crossing of a new block
   * - ``blk_decided``
     - a boundary is decided for the next crossing numbered 0; high from the cycle after the
       decision (phase 1 of crossing ORBIT-3) to the end of crossing ORBIT-1
   * - ``blk_swap``
     - groups latched at the decision; valid while ``blk_decided`` is high and until the end of
       local crossing 5 of the new block, zero otherwise
   * - ``blk_number``, ``blk_parity``, ``orbit_number``
     - block of crossing c, its least significant bit, orbit number of crossing c
   * - ``host_hold``
     - the host hold window
   * - ``dec_valid``, ``dec_blk_first``, ``dec_ecr_guard``, ``dec_orbit_busy``
     - for event c - 2: is an event, first of a block, inside an ECR guard window per partition,
       orbit-error busy

A unit that prepares event n in crossing n - k knows that event n starts a block when
``blk_decided`` is high and the flywheel number of crossing n is 0.

The orbit pulse is read in phase 0, so in a crossing where the crossing counter locks or re-locks,
``xing_valid``, ``xing_bcid``, the two predictions and ``host_hold`` change at phase 1 instead of
phase 0. A unit that samples them in phase 0 of such a crossing sees the old values. ``blk_first`` is
raised at block boundaries only, not at the crossing lock where block 0 starts.

Inside ``gctp_timing`` the crossing counter (``gctp_timing_orbit``) and the block sequencer
(``gctp_timing_seq``) meet at the decision:

- ``relock_armed`` goes from the counter to the sequencer. It is high while the re-lock candidate
  sits in crossing ORBIT-3, ORBIT-2 or ORBIT-1 and its next pulse would re-lock. The candidate
  changes only in phase 0, so in the decision cycle the flag still shows the candidate from before
  that cycle's pulse. While it is high the sequencer defers the decision, except at the decision
  point right after a deferred one, which ``deferred_reg`` marks.
- ``relock_allow`` goes back to the counter. It is low while a boundary is decided and in a decision
  cycle that decides one, and a pulse that would re-lock then counts as early only.

The candidate's phase test is registered with the candidate, so only the 4-bit compare of its count
with ``TIM_CTRL.relock_count`` lies on the path into the decision and back into the re-lock.

Streams
-------

The item, TBP, TAP and TAV streams carry one slot per beat: ``*_valid`` for one cycle, ``*_slot``
(0 to 7, in order) and ``*_bits`` (bit l is item slot·L + l). The item, TBP and TAP streams also carry
``*_blk_first``, held on all eight beats of an event that starts a block. Streams run on every crossing
once the phase is locked, events or not, eight beats per crossing, so the prescaler lanes step on
every crossing. Each stage adds a fixed latency.

Latency budget of the streams, slot s of event n (cycle counted from phase 0 of local crossing n):

.. list-table::
   :header-rows: 1

   * - stream
     - latest beat of slot s
   * - item
     - 10 + s + 5
   * - TBP
     - 10 + s + 6
   * - TAP
     - 10 + s + 9
   * - veto decision registered
     - phase 0 of crossing n + 3
   * - TAV
     - within crossing n + 3

Configuration banks
-------------------

Each unit that owns a table keeps its own active-bank bit for it, zero after reset. It flips the bit
when it reaches the first event of a new block with the table's group set in ``blk_swap``, at the
stage where it reads the table for that event. Shadowed registers are held by ``gctp_regs`` as the
shadow copy only. Each unit that uses one keeps the active copy and loads it from the shadow at the
stage where it first works on the first event of a block with REGS set in ``blk_swap``. The host hold
window keeps every shadow stable from crossing ORBIT-4 to crossing 5 of the new orbit, which covers
every such load. The window leaves crossings 6 to ORBIT-5 free, two crossings in the formal build.

Register block
--------------

``gctp_regs`` serves one AXI4-Lite access at a time. ``gctp_regs_axil`` buffers the channels and picks
the next access (a write first when a write and a read wait in the same cycle). ``gctp_regs_decode``
registers the decode of the address in the cycle the access starts, and the access is carried out
in the cycle after. A register write takes effect at the end of that cycle unless the hold window
holds it, so ``BVALID`` rises two cycles after the start at the earliest. The registers sit in one
module per group:

.. list-table::
   :header-rows: 1

   * - module
     - registers
   * - ``gctp_regs_file``
     - ``ID``, ``BUILD``, ``STATUS``, ``IRQ_MASK``, ``SCRATCH``, and the read multiplexer
   * - ``gctp_regs_timing``
     - timing generator, ECR and L1ID, luminosity-block registers
   * - ``gctp_regs_periphery``
     - aligner errors, on-demand busy, readout status, frequency meter, busy monitor, monitoring
       status
   * - ``gctp_regs_shadow``
     - shadow copies of the S registers, ``HIST_SEL`` and ``HOT_CTRL``

Each group answers a read of another group's register with zero, so the read multiplexer is an OR
of the group words. The register numbers that the decode hands to the groups are in
``gctp_regs_map.vh``. ``STATUS`` takes each event pulse at the end of its cycle, so a status bit is
set from the cycle after the pulse. ``ev_hot_item`` is high in the first cycle in which the flags
hold the committed value, so ``STATUS.hot_item`` holds 1 from the cycle after it.

Host table bus
--------------

``gctp_regs`` decodes table addresses and drives one ``host_valid`` bit per owning unit, with the
shared ``host_write``, ``host_addr`` (byte address bits 19 to 2) and ``host_wdata``. The unit performs
the access in its host phases and answers with a one-cycle ``host_ack``, with ``host_err`` and
``host_rdata`` valid in the same cycle. ``host_valid`` rises in the cycle after ``gctp_regs``
starts the bus access, stays high until the ack and is low in the cycle after it. ``gctp_regs``
starts no table access while ``host_hold`` is high.

For every unit, ``BVALID`` of a write or ``RVALID`` of a read first rises in the cycle after the
``host_ack``. A register that a unit serves therefore takes a write at the clock edge that ends the
ack cycle, so it holds the new value in the cycle ``BVALID`` first rises. ``host_rdata`` in the ack
cycle must be the value that the register holds in that cycle, which is the cycle before ``RVALID``
first rises.

``PS_SEED`` (0x00600 to 0x007FF) is a register that the prescaler serves over this bus, so a read of
it is never held. A write to it is checked against the window in the cycle before ``BVALID``
rises, as for any register, and that cycle comes three cycles after the bus access starts.
``gctp_regs`` therefore starts such a write only in phases 1 to 6, where ``host_hold`` cannot change
before that cycle, and takes ``phase`` from the timing unit for this.

``HOT_FLAG`` and ``HOT_MASK`` (0x00D80 to 0x00E7F) are registers that the hot-item unit serves over
this bus, and no access to them is held. Their writes reach the unit with the bytes that ``WSTRB``
disables set to zero, so a write of 1 to clear honours ``WSTRB``. With an ack in cycle A, a
``HOT_FLAG`` clear is applied at the edge that ends A, so the flag reads as cleared from the cycle
``BVALID`` first rises, and a commit at that same edge wins over it. ``HOT_THRESH`` accesses are
table accesses and wait out the window.

.. list-table::
   :header-rows: 1

   * - unit
     - address ranges
   * - ``gctp_matrix``
     - 0x10000 to 0x1FFFF, 0x20000 to 0x2FFFF, 0x30000 to 0x31FFF
   * - ``gctp_bunch_group``
     - 0x32000 to 0x32FFF, 0x40000 to 0x4FFFF
   * - ``gctp_veto``
     - 0x33000 to 0x33FFF
   * - ``gctp_prescaler``
     - 0x34000 to 0x36FFF, 0x00600 to 0x007FF
   * - ``gctp_hot_items``
     - 0x37000 to 0x37FFF, 0x00D80 to 0x00E7F

The stand-alone build has a second bus of the same kind, ``sa_host_*``, with one valid bit for
``gctp_slave_if`` (the registers 0x00C00 to 0x00CFF, served on the table path, so they wait out the
hold window and ignore ``WSTRB``, and their ``host_rdata`` is the value of the cycle before the ack)
and one for ``gctp_pattern_gen`` (0x50000 to 0x5FFFF). The register
block decodes them only when its ``SA_HOSTS`` parameter is set; in the central build they are
unmapped.

A unit answers ``host_err`` for an address in its range that the build does not have (an item or
term beyond the parameters, a crossing beyond the orbit) and for a write to ``ITEM_CUT`` or
``HOT_MASK``.

Storage
-------

RAMs sit behind ``gctp_ram_sp`` (single port, one-cycle read) and synchronizers behind ``gctp_sync``.
The term tables are 32 single-port 512 x 8 RAMs, one per term lane, addressed by
{bank, slot, entry[7:3]}. The bunch-group maps are one 2 x ORBIT x 16 RAM addressed by
{bank, crossing}. The 16-entry tables read by every lane at once (term selects, item terms and
enables, bunch-group masks, item outputs, prescales and cuts) are flop arrays indexed by
{bank, slot}.

Wide event counts (16 bits and more) whose enable comes late in the cycle, from an input pin or the
phase decode, use ``gctp_event_count`` or keep a registered increment that the enable only selects.
Synthesis would otherwise fold the enable into the carry of the increment, and the whole carry chain
would follow the decode in one cycle. A registered increment is stale in the cycle after a change,
so it is used only where the enable can never select it there. ``gctp_event_count`` serves enables
in every cycle, because it steps its lowest bit directly and registers the increment of the upper
bits alone, which step at most every second cycle.

Signals for counting and readout
--------------------------------

These signals carry each event to the counting and readout units. Streams and ``res_*`` are zero for
crossings that are not events.

.. list-table::
   :header-rows: 1

   * - signal
     - source
     - meaning
   * - ``in_bits[399:0]``
     - core
     - inputs of event c in local crossing c, aligner, generators and calibration together
   * - ``busy_sample``
     - ``gctp_veto``
     - busy sample of local crossing c, from phase 1 of c to phase 0 of c+1; it belongs to the
       decision of event c-2, an event when ``dec_valid`` is high in crossing c
   * - ``res_l1a``, ``res_tap_or``, ``res_veto``, ``res_veto_src``, ``res_ttype``
     - ``gctp_veto``
     - results of event c-3 in local crossing c
   * - ``tav_*``
     - ``gctp_veto``
     - TAV stream of event c-3, beats in phases 1 to 8 of local crossing c
   * - ``rec_l1id``
     - ``gctp_timing``
     - per partition, the L1ID that an L1A of event c-4 got, held for local crossing c

A unit follows the block parity of each input itself: the TBP and TAP streams carry
``*_blk_first``, ``dec_blk_first`` marks event c-2, and ``blk_parity`` belongs to event c.

Prescaler
---------

``gctp_prescaler`` takes the TBP stream and gives the TAP stream three cycles behind it. Lane l
holds the tables, accumulators and random state of the eight items s·L + l and handles one slot per
beat in three stages:

- input stage: the beat is registered, and the bank bit flips on the slot-0 beat of the first event
  of a block with PRESCALE in ``blk_swap``;
- read stage: the prescale, cut and mode of the slot are read from the flop tables at
  {bank, slot}, the lane's random state is stepped, and the accumulator of the slot is read and 256
  added;
- decision stage: the accumulator sum is compared with Q and the random number with C, and the TAP
  bit is registered.

For the hot-item rule the prescaler takes these signals:

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``hot_mask_next[ITEMS-1:0]``
     - ``gctp_hot_items``
     - mask of raised items for the next block, latched at the boundary decision, bit s·L + l for
       slot s of lane l
   * - ``cfg_hot_shift[3:0]``
     - ``gctp_regs``
     - shadow ``HOT_CTRL.shift``

Each lane keeps an active mask of eight bits, one per slot. On every beat of the first event of a
block (``tbp_blk_first``) the bit of the beat's slot is loaded from ``hot_mask_next`` as the beat
enters the input stage. So the mask changes only on the first event of a block, and
``hot_mask_next`` needs to hold only until that event's slot-7 beat. When the loaded bit differs
from the old one, the accumulator of that slot restarts exactly as at a PRESCALE swap: the read
stage reads it as zero and the decision stage clears it when no TBP updates it. The active shift is
loaded from ``cfg_hot_shift`` with the bank flip, and a shift of 0 is stored as 1.

For a beat of a raised item the read stage registers Q' and C' in place of Q and C. Q, or 256 when
Q is below 256, is shifted left by k, and the stored cut is shifted right by k. The product
saturates (Q' = 2^32 - 1, C' = 1) when Q has a bit set in its top k bits, which Q below 256 never
has. The flag for Q below 256 (every TBP accepted) is cleared for a raised item, and the flag for
Q = 0 is taken from the stored Q, so a disabled item stays disabled. The decision stage compares
the registered values as before, so it gains no logic level, and the TAP latency stays three cycles.
The raise adds a 32-bit and a 25-bit shifter to each lane's read stage.

The decision stage forms the new accumulator from the low byte of the sum minus Q, which holds only
while the accumulator stays below Q. The restart at a change of the mask bit keeps this true when Q'
falls back to Q, and a new shift comes only with a PRESCALE swap, which restarts every accumulator.

Host reads of ``ITEM_PRESCALE`` and ``ITEM_CUT`` go through the same read-stage registers in a
cycle without a beat. No raise applies in such a cycle, so they show the shadow values.

Hot-item unit
-------------

``gctp_hot_items`` keeps the hot-item counts, thresholds, candidates and flags, judges and commits
the windows, and holds the three masks of raised items. Lane l keeps the eight items s·L + l in flop
arrays indexed by slot: a 16-bit count, a 16-bit threshold, the candidate of the last judged window
and the candidate waiting for its commit. It has one saturating incrementer and one comparator,
used once per beat. Flags and masks are ITEMS-bit registers in item order, bit s·L + l for slot s of
lane l, so 32 flags of one ``HOT_FLAG`` word are 32 adjacent bits.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``phase``, ``phase_locked``, ``xing_valid``, ``xing_bcid``, ``orbit_number``, ``blk_first``,
       ``blk_decided``, ``blk_swap``, ``dec_orbit_busy``
     - in
     - schedule from ``gctp_timing``
   * - ``cfg_hot_enable``, ``cfg_hot_group[3:0]``, ``cfg_hot_window[3:0]``
     - in
     - shadow ``HOT_CTRL`` from ``gctp_regs``
   * - ``host_valid``, ``host_write``, ``host_addr[17:0]``, ``host_wdata[31:0]``, ``host_ack``,
       ``host_err``, ``host_rdata[31:0]``
     - in, out
     - host table bus, unit ``GCTP_HOST_HOT``
   * - ``item_valid``, ``item_slot[2:0]``, ``item_bits[ITEMS/8-1:0]``, ``item_blk_first``
     - in
     - item stream of ``gctp_matrix``
   * - ``item_bg_bits[15:0]``
     - in
     - from ``gctp_bunch_group``: the group word of the event of the item beat in the same cycle,
       the word that the TBP of that beat is formed with
   * - ``hot_mask_next[ITEMS-1:0]``
     - out
     - mask of the next block, to the prescaler
   * - ``hot_mask_closed[ITEMS-1:0]``
     - out
     - mask of the block of the closed set, to the monitoring port
   * - ``st_lb_closed_raised``
     - out
     - OR of the current mask, which is the mask of the closing block when ``ev_block_closed`` is
       high
   * - ``ev_hot_item``
     - out
     - one cycle: a commit set a flag that read 0

The unit keeps its own active copies of the enable, the group G and the window m. The enable and m
are loaded at the edge that ends phase 1 of the first crossing of a block with PRESCALE in
``blk_swap``. G is loaded with the slot-0 beat of the first event of such a block, and that beat
already uses the new G, because the beats of the event before it run until phase 5 of the same
crossing.

Events are tracked in local crossings. In phase 2 of local crossing n the unit takes, for event n,
``xing_valid``, whether ``xing_bcid`` is 0 (an orbit start), whether the event starts a window
(orbit start and ``orbit_number`` modulo 2^m equal to 0), ``blk_first``, and whether ``blk_swap``
holds a menu group. A slot-0 beat in phases 6 to 9 of local crossing c belongs to event c, and one
in phases 0 to 5 to event c-1, as in the bunch-group unit. The other slots follow with their event.

Beat schedule of slot s of an event, with the beat in cycle t:

- t: the source is ``item_bits`` AND bit G of ``item_bg_bits``, and it is registered with the
  slot and the event's window start.
- t+1: for an event (not before the crossing lock) the count of slot s is read with its threshold.
  The count becomes the source when the event starts a window and the old count plus the source,
  stopping at 65,535, otherwise. An event that starts a window also judges the window before it:
  the candidate of slot s is set when the threshold is not 0 and the old count is at least the
  threshold. Both are written at the edge that ends t+1.

Window schedule, for event k (the event of local crossing c-1) in local crossing c:

- phase 8: the plan is formed from event k and ``dec_orbit_busy`` of event c-2. An orbit-error busy
  makes the window in progress and a waiting window unable to commit. If k is an orbit start, the
  waiting window's following orbit ended with event k-1, and the window commits when nothing
  dropped it and k is not the first event of a block that latched a menu group. If k starts a
  window, the window that ended with event k-1 waits for its following orbit, unless it holds an
  error, holds events of both blocks of a new menu, or k is itself the first event of a new menu.
  The first event of a new menu that does not start a window marks the window in progress as never
  committing.
- edge at the end of phase 9: the effects of event k's plan land, so they are held from phase 0 of
  local crossing k + 2. A commit sets the flag of every waiting candidate, a new menu clears every
  flag, and at the first event of any block the current mask is loaded from the next mask and the
  closed mask from the current one. ``ev_hot_item`` is set by the same edge when a commit sets a
  flag that was 0, so it is high in phase 0 of k + 2.
- The candidates judged on event k move to the waiting register at the end of local crossing
  k + 2, after slot 7 of event k is judged. A commit in that same cycle (a following orbit of one
  event, ended by a re-lock) takes the judged candidates directly.

A window start one or two crossings after another one comes only from a re-lock, which is an error
of the following orbit of the window between them. Such a start does not judge, because it would
overwrite the candidates of the window before it ahead of their move to the waiting register.

The next mask (``hot_mask_next``) is loaded at the edge that ends the cycle in which ``blk_decided``
rises, phase 1 of the decision crossing. It takes the flags held in that cycle, ANDed with the
active enable, or zero when ``blk_swap`` holds a menu group, and it holds until the next decision.
The decision itself falls in phase 0, and the unit answers no ``HOT_FLAG`` write in phase 9 of
crossing ORBIT-4 or phase 0 of crossing ORBIT-3, so no clear changes the flags in the two cycles
between the decision and the load. Commits and menu clears fall in crossing 2, never near the
decision.

Host access, with ``host_valid`` first high in cycle V and the access decoded in V+1:

.. list-table::
   :header-rows: 1

   * - access
     - ack
     - effect
   * - address the build does not have, ``HOT_MASK`` write
     - V+2, with ``host_err``
     - none
   * - ``HOT_THRESH`` write
     - V+2
     - threshold written at the edge that ends V+1
   * - ``HOT_THRESH`` read
     - the cycle after the first cycle from V+2 on with no beat in the count update, at most V+11
     - threshold as written
   * - ``HOT_FLAG`` or ``HOT_MASK`` read
     - V+2, or V+3 when V+2 is phase 0
     - the word held in the ack cycle, items 32w to 32w+31, zero above the last item
   * - ``HOT_FLAG`` write
     - V+2, delayed while the ack cycle would be phase 9 of crossing ORBIT-4 or phase 0 of crossing
       ORBIT-3
     - flags of the 1 bits cleared at the edge that ends the ack cycle, unless a commit sets them
       at that edge

Flags and masks change by hardware only at the edge that starts phase 0, so a read answered outside
phase 0 shows the value of its ack cycle although its word is registered a cycle earlier. A core
reset clears the counts, thresholds, candidates, flags, all three masks and the active copies.

Counter engine
--------------

``gctp_counters`` keeps the 8-bit front counters of both sets and the RAM sets. Counter index k of the
specification maps to a physical index that leaves out the counters the build does not have, with each
region padded to a multiple of four, and the physical index p sits in bank p mod 4 at row p div 4. A
read group is four counters with indices 4g to 4g+3, one from each bank.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``cnt_rd_valid``, ``cnt_rd_open``, ``cnt_rd_group[9:0]``
     - in
     - read request for group g of the open (1) or closed (0) set; held until the ack, low in the cycle
       after it
   * - ``cnt_rd_ack``, ``cnt_rd_data[191:0]``
     - out
     - one-cycle answer, counter 4g+j in bits 48j+47:48j, zero for counters the build does not have
       and for open-set counters the first pass has not reached
   * - ``cnt_closed_ready``
     - out
     - the closed set is complete (``MON_STATUS.closed_ready``)
   * - ``cnt_draining``
     - out
     - high from the first event of a new block (local crossing n0) to the end of the drain, and
       after a core reset until the first pass of block 0 has ended; the sequencer decides no
       boundary while it is high
   * - ``ev_closed_ready``
     - out
     - one cycle when a drain ends (``STATUS.closed_ready``)

Both sets sweep the same window of four rows (sixteen counters) per crossing, so a pass takes 223
crossings in the central build, 67 in the stand-alone build and 9 in the formal build. Each bank
reads its four rows in phases 0, 1, 2 and 6, adds in its own stage two cycles later and writes in
phases 3, 4, 5 and 9. The window's front counters are taken and cleared in phase 1, and an increment
in that cycle stays in the counter. Phases 7 and 8 serve software reads of the open set. A
complete closed set is idle, so its reads are served in any cycle.

- Inputs, busy samples and results are taken in phase 2 of each crossing, stream beats as they
  come.
- The drain continues the sweep where it stands, so every window keeps its 223-crossing rhythm
  through a boundary. A first pass writes instead of adding, and an open-set row it has not written
  reads zero. The longest wait of a front counter is the first pass of a new set, 226 crossings.
- A closed-set read is answered 3 cycles after the request, an open-set read 3 to 11 cycles after.
- An open-set read issued in phase 8 of the crossing that ends with the change-over is answered
  zero, which is the value of every counter of the new open set when the answer arrives. So no
  answer carries the old open set across the change-over.

Histogrammer
------------

``gctp_histogram`` keeps the active ``HIST_SEL`` copies, the written flags and both RAM sets. Each set
is a RAM of ORBIT words of 48 x 32 bits, read and written once per crossing for the bin of one event.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``hist_rd_valid``, ``hist_rd_bin[11:0]``
     - in
     - read request for one bin of the closed set; held until the ack, low in the cycle after it
   * - ``hist_rd_ack``, ``hist_rd_data[1535:0]``
     - out
     - one-cycle answer, channel c in bits 32c+31:32c, zero for a bin not visited in the block
   * - ``hist_closed_ready``
     - out
     - the closed set has all its events

Event n moves through stages taken in phase 9 of local crossings n to n+4 (bin and parity, then the
TBP and TAP bits with the busy sample, the veto sources, the TAV bits), and its bin is read in phase 0
of crossing n+5, added in phase 2 and written in phase 3. The selections of a block's first event
load stage by stage, so the last events of the old block finish with the old selection. A
software read takes any cycle the event leaves free and is answered one cycle after it is issued.
``hist_closed_ready`` drops for one cycle at the change-over in crossing n0+5.

Per-bunch TAV unit
------------------

``gctp_bunch_tav`` counts the TAV stream into one 32-bit bin per item and crossing number, with one
set of bins per block parity. A set is a group of single-port banks behind ``gctp_ram_sp``. With
L = ITEMS/8 lanes per slot, a word holds the bins of W = min(4, L) lanes of one slot, lane Wg + j
in bits 32j+31:32j, so a slot has G = L/W words. Bank (g, p) of a set holds word g of the
slots of parity p, at address 4b + (s div 2) for slot s and crossing number b, so it is 4 x ORBIT
words of 32W bits. A set has 2G banks: 64 at full size in the central build, 16 in the stand-alone
build, 4 in the layout builds and 2 in the formal build, where a word holds two bins. ITEMS must be 16 or a
multiple of 32, so that a slot has a whole number of words and items 2c and 2c+1 always share a
word.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``phase``, ``phase_locked``, ``xing_bcid``, ``blk_parity``
     - in
     - schedule, crossing number and block parity of event c in local crossing c
   * - ``dec_valid``, ``dec_blk_first``
     - in
     - event c-2 is an event, and the first of a block
   * - ``tav_valid``, ``tav_slot[2:0]``, ``tav_bits[ITEMS/8-1:0]``
     - in
     - TAV stream of event c-3, slot s in phase s+1 of local crossing c
   * - ``tav_rd_valid``, ``tav_rd_pair[PAIR_W-1:0]``, ``tav_rd_bin[11:0]``
     - in
     - read of item pair c at crossing b in the closed set, one per cycle, never refused
       (PAIR_W = log2(ITEMS/2))
   * - ``tav_rd_ack``, ``tav_rd_data[63:0]``
     - out
     - the answer, exactly ``GCTP_TAV_RD_LATENCY`` = 3 cycles after the request: item 2c in bits
       31:0 and 2c+1 in bits 63:32, zero for a crossing that no event of the block visited and for
       b at or above ORBIT or c at or above ITEMS/2
   * - ``tav_closed_ready``
     - out
     - the closed set holds a whole block; low after reset until the first change-over and in the
       cycle after each change-over

Event n is taken at phase 9 of local crossings n to n+2 (crossing number and parity, then
``dec_valid`` and ``dec_blk_first``), so in crossing n+3, when its TAV beats arrive, the unit holds
its row b, its set k, whether it is an event and whether it starts a block. Per beat the schedule is:

.. list-table::
   :header-rows: 1

   * - cycle, for slot s of event n in local crossing n+3
     - step
   * - phase 0
     - the row's written flag of set k is looked up; on a block's first event set k becomes the open
       set, its flags clear and the other set becomes the closed set; the row's flag is set
   * - phase s+1
     - beat arrives; on a later visit of the row, each word of the slot with a TAV bit set is read
       from bank (g, s mod 2) of set k
   * - phase s+2
     - the bank output, after the macro select, is registered
   * - phase s+3
     - the sum (zero on the row's first visit in the block, otherwise the word read, plus one per TAV
       bit) is registered
   * - phase s+4 (phases 10 and 11 are phases 0 and 1 of crossing n+4)
     - on the row's first visit every word of the slot is written, otherwise each word that was read

Even-slot banks read in phases 1, 3, 5 and 7 and write in 4, 6, 8 and 0, odd-slot banks read in 2,
4, 6 and 8 and write in 5, 7, 9 and 1, so no bank is asked for two accesses in a cycle and no beat
waits. A re-lock that repeats a crossing number on the next crossing reads slot s in phase s+1 of
that crossing, after its write in phase s+4 of the crossing before. Only the open set counts, so
the closed set's banks serve the reads: a read addresses bank (g, p) of the closed set and looks up
the row's written flag in the cycle of the request, the bank's word after the macro select is
registered in the next cycle, and the half word and the flag are applied in the answer register in
the cycle after that. A read in a cycle where ``tav_closed_ready`` is low is answered zero without a
bank access, because in the cycle after a change-over the last beat of the old block still writes
what has become the closed set. A core reset clears every flag and the valid bit of every stage,
and set 0 is open after it. The data registers of the stages are not reset.

For the testbench the unit keeps its bank writes on named nets, from which a bound monitor rebuilds
a set's contents:

- ``bank_write[4G-1:0]``, one bit per bank written in the cycle, bank (g, p) of set k in bit
  2Gk + 2g + p;
- ``bank_write_addr_even`` and ``bank_write_addr_odd``, the address written in the banks of each
  slot parity (one address per parity in a cycle);
- ``bank_write_data[2G x 32W - 1:0]``, the word written in bank (g, p) of either set in bits
  starting at 32W(2g + p);
- ``written0_reg[ORBIT-1:0]`` and ``written1_reg[ORBIT-1:0]``, the written flags of each set.

Monitoring port
---------------

``gctp_mon_axi`` is the AXI4 slave. It decodes each beat, asks the counter engine for a group and the
histogrammer for a bin, and serves the beats of a burst from the group or bin it holds, so sequential
beats cost one request per four counters or per bin. Per-bunch TAV beats are read ahead, one request
per beat (``gctp_mon_axi_tav``, below). It keeps the block-record queue, fed by ``ev_block_closed``
with the ``st_lb_closed_*`` values, and drives ``st_mon_status``.

The port keeps two counter groups and two bins (``gctp_mon_axi_bins``, which also forms the beats of
both histogram views), prefetches the next while it serves, and forms one beat per cycle into a
two-entry response queue. A burst that starts in a histogram view takes three set-up cycles to find
its bin and column (a multiply by a constant, no divider). The closed set is held unready from
``ev_block_closed`` until the counter engine has changed over, because the record of the closing
block is queued three crossings before the change-over, and while ``tav_closed_ready`` is 0.
Sequential closed-set reads run at 1.25 cycles per counter beat, 1.02 cycles per histogram beat and
1.03 cycles per per-bunch TAV beat.

Held open-set groups are dropped in the cycle the counter engine changes over, seen as the fall of
``cnt_closed_ready`` while a boundary is pending, and no open-set group is prefetched from
``ev_block_closed`` until then. Before the first drain after a reset that fall cannot be seen, so
from the boundary to the end of that drain an open-set group serves only the cycle of its answer,
and open-set prefetch stays off until the drain has ended. A read address is accepted only when no
counter request is outstanding, so the first beat of a burst never waits behind a request of the
burst before it.

The raised mask of the closed set comes from the hot-item unit as ``hot_mask_closed[ITEMS-1:0]``
(item i in bit i) and is served in the cycle its beat is formed, like a record beat, under the
closed-set rule. ``ev_block_closed`` is raised in phase 0 of the first crossing c0 of the new
block, and the hot-item unit switches ``hot_mask_closed`` in phase 0 of crossing c0 + 2. The
counter engine changes over after that, and the closed set then stays unready until its drain
ends, which takes longer than two crossings in every build. So a mask beat answered OKAY always
belongs to the same block as the counter set. The record queue takes ``st_lb_closed_raised``
with the other ``st_lb_closed_*`` values and returns it in bit 32 of the beat at 0x020008.

The per-bunch TAV reader runs ahead of the beat walker. From the cycle after the address handshake
it steps through the beat addresses of the burst, one per cycle, and takes an entry of a six-entry
answer buffer for each mapped beat of the region (b below ORBIT, c below ITEMS/2). If the closed
set is ready in that cycle the entry waits for a request. Otherwise it is marked as an error and no
request is sent. The cycle an entry is taken is therefore the cycle the beat is fetched. Beats
outside the region take no entry and are formed by the walker as before, and the reader waits at a
mapped beat while all six entries are taken. The walker forms a TAV beat when the oldest entry holds
its answer. Both step through the same addresses in order, so the entries need no tags.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - t
     - the reader takes the entry and samples the closed-set condition
   * - t+1
     - ``tav_rd_valid``, ``tav_rd_pair`` and ``tav_rd_bin`` leave from registers, because the unit
       addresses its banks in the request cycle; the entry number enters a three-stage delay line
   * - t+4
     - ``tav_rd_ack`` and ``tav_rd_data`` arrive with the entry number and are written into the entry
   * - t+5
     - the walker forms the beat into the response queue (zero data for an error entry)
   * - t+6
     - the beat is on the R channel

An entry is busy from t to t+5, so six entries let the reader take one beat every cycle while
``rready`` is high. With five the rate measured 1.08 cycles per beat. In simulation (64 items,
256-crossing orbit) the first beat of a burst is on the R channel 7 cycles after the address
handshake, and the others follow one per cycle. Back-to-back bursts of 256 beats along one item pair
take 263 cycles each from address handshake to last beat, 1.027 cycles per beat, because the next
address is accepted only after the last beat. A burst that runs past crossing ORBIT-1 into unmapped
space keeps that rate.

The closed-set condition falls with ``ev_block_closed`` in phase 0 of crossing c0, and the unit
changes over in phase 0 of crossing c0 + 3, 30 cycles later. The last request leaves in the cycle
after the fall and is answered 3 cycles after that, so no request is in flight at the change-over,
and a beat whose entry was taken before the fall returns the block that closed at the previous
boundary. The bound checker asserts that no request is out while ``tav_closed_ready`` is 0, which
the unit holds in the cycle after each change-over.

Calibration arbiter
-------------------

``gctp_cal_arbiter`` takes ``cal_req_sync``, the bunch-group word of event c+1 (``bg_bits_next``) and
the schedule. It grants in local crossing c-1 for event c and holds ``cal_bits[3:0]`` (input 390 + q
in bit q) and ``cal_type[3*TW_PORTS-1:0]`` for event c in local crossing c. It keeps its own active
copies of ``CAL_CTRL``, ``CAL_TURN``, ``CAL_ENABLE`` and ``PORT_PARTITION``.

The arbiter works on event c+1 in local crossing c: the request sample is taken in phase 0, the
request histories are updated in phase 1, the slot is checked in phase 2, the pick is made in phase 3
and the pointer moved in phase 4, and ``cal_bits`` and ``cal_type`` are registered at the end of the
crossing. The turn check keeps a running residue of the orbit number modulo the modulus. It is
stepped once per orbit and starts again from 0 when the orbit number wraps from 2^32 - 1 to 0, so
the turns follow ``ORBIT_NUMBER`` itself across the wrap. A new modulus is loaded with a residue
computed by a serial divider (two bits per cycle) that starts when the boundary is decided.

The divider step, ``gctp_radix4_step``, is shared with the random-mode cut divider of the prescaler.
It also gives the triple of the divisor that is about to be loaded. The prescaler's 32-bit instance
builds its sums with a parallel-prefix carry, and the arbiter's 16-bit instance uses plain adders.

Readout builder
---------------

``gctp_readout`` takes ``in_bits[383:0]``, the TBP, TAP and TAV streams, ``res_l1a``, ``res_ttype``,
``rec_l1id`` and the schedule, and drives ``m_axis_*``, ``readout_busy`` (valid in phase 9 of every
crossing, read by the veto unit), ``st_ro_status`` and ``ev_readout_overflow``. For the stand-alone
build it also gives ``ro_free_records[4:0]`` and ``ro_free_slots[6:0]`` as they stand.

The data store has 96 crossing slots of eight 512-bit rows (six 256 x 256 macros). Every crossing
from the phase lock on takes a slot, and a record keeps the slot numbers of its window. Crossing c
keeps its slot at least until local crossing c + 5, in which the records of event c + 2, the last
whose window can hold it, are queued, so at most six crossings are held outside records. After that
the slot is held only by queued records.

Each slot carries the queue tag of its newest holder, which every push that takes the slot writes.
The last beat of the oldest record frees exactly those slots of its window that still carry its own
tag, and they are free from the next cycle. So no order among the windows of queued records is
assumed: a window that shrinks or grows at a block boundary can lie inside or start before the
window of the record ahead of it. The 16 records hold at most 80 slots, and with the six kept
crossings a free slot is always found. The used count for ``RO_STATUS`` is kept by adding the slots
that a push newly takes and subtracting those that a last beat frees, at most five each, and a
push and a last beat in the same cycle never share a crossing. Readout busy follows the free queue
entries alone.

Each crossing has seven row writes and three row reads, so up to twelve beats can leave against
ten. The header leaves about 46 cycles after the start of the L1A crossing, once ``rec_l1id`` is
known.

Monitors
--------

``gctp_monitor`` holds the reference counter on ``ref_clk`` and ``ref_rst_n``, the gate on the core
clock, and the busy monitor on ``busy_sample``. It drives ``st_freq_count``, ``st_freq_valid``,
``ev_freq_done`` and ``st_busy_fraction``.

The reference count crosses into the core clock as Gray code through ``gctp_sync``, and so does the
reference reset, which marks the gates it overlaps. ``ref_rst_n`` is taken on ``ref_clk``, so a
pulse shorter than a core period that a reference edge catches restarts the counter, while the
core's own sample of the input can miss it. The reset therefore also crosses as the level that the
counter took, registered on ``ref_clk``, which lasts a whole reference period. The synchronizers of the reference count are
outside the core reset, so the first gate after a core reset starts from a settled count.

Slave interface
---------------

``gctp_slave_if`` is in the stand-alone build only. It captures the upstream timing word of each
crossing, presents it at phase 9 and applies it to event c-2 at phase 1 of crossing c, giving the
veto unit the decision fields and the timing unit the BCR and ECR fields. It also tracks the upstream
lock, serves the stand-alone registers other than the pattern table, and forms ``busy_out``.

The orbit pulses that the upstream BCR asks for are kept in a pending line of ORBIT flops, one bit
per crossing ahead:

- a BCR word presented in crossing c sets bit d-1 at phase 1, through a decoder of ``distance_reg``;
- the whole line shifts down by one at phase 9 of every crossing;
- bit 0 is copied into ``pulse_due_reg`` at the shift, and ``orbit_pulse_sel`` takes that flop at
  phase 0 of the next crossing, so only a flop feeds the orbit counter's increment.

Every word sets its own bit, so a stray BCR cannot cancel a pulse that is already pending, and two
words that ask for one crossing set one bit. The line is built from flops because all of it shifts
at every crossing end. ``distance_reg`` is registered from ``SA_UPSTREAM`` a cycle ahead, which keeps
the subtraction out of the decoder's path. The decoder and the shift then fit one cycle at the full
orbit of 3,564 crossings (``make synth-gctp_slave_if``).
