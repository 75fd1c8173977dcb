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

Host table bus
--------------

``gctp_regs`` decodes table addresses and drives one ``host_valid`` bit per owning unit, with the
shared ``host_write``, ``host_addr`` (byte address bits 19 to 2) and ``host_wdata``. The unit performs
the access in its host phases and answers with a one-cycle ``host_ack``, with ``host_err`` and
``host_rdata`` valid in the same cycle. ``host_valid`` stays high until the ack and is low in the cycle
after it. ``gctp_regs`` starts no table access while ``host_hold`` is high.

``PS_SEED`` (0x00600 to 0x007FF) is a register that the prescaler serves over this bus, so a read of
it is never held. A write to it is checked against the window in the cycle before ``BVALID``
rises, as for any register, and that cycle comes three cycles after the bus access starts.
``gctp_regs`` therefore starts such a write only in phases 1 to 6, where ``host_hold`` cannot change
before that cycle, and takes ``phase`` from the timing unit for this.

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

The stand-alone build has a second bus of the same kind, ``sa_host_*``, with one valid bit for
``gctp_slave_if`` (the registers 0x00C00 to 0x00CFF, served on the table path, so they wait out the
hold window and ignore ``WSTRB``) and one for ``gctp_pattern_gen`` (0x50000 to 0x5FFFF). The register
block decodes them only when its ``SA_HOSTS`` parameter is set; in the central build they are
unmapped.

A unit answers ``host_err`` for an address in its range that the build does not have (an item or
term beyond the parameters, a crossing beyond the orbit) and for a write to ``ITEM_CUT``.

Storage
-------

RAMs sit behind ``gctp_ram_sp`` (single port, one-cycle read) and synchronizers behind ``gctp_sync``.
The term tables are 32 single-port 512 x 8 RAMs, one per term lane, addressed by
{bank, slot, entry[7:3]}. The bunch-group maps are one 2 x ORBIT x 16 RAM addressed by
{bank, crossing}. The 16-entry tables read by every lane at once (term selects, item terms and
enables, bunch-group masks, item outputs, prescales and cuts) are flop arrays indexed by
{bank, slot}.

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

Monitoring port
---------------

``gctp_mon_axi`` is the AXI4 slave. It decodes each beat, asks the counter engine for a group and the
histogrammer for a bin, and serves the beats of a burst from the group or bin it holds, so sequential
beats cost one request per four counters or per bin. It keeps the block-record queue, fed by
``ev_block_closed`` with the ``st_lb_closed_*`` values, and drives ``st_mon_status``.

The port keeps two counter groups and two bins, prefetches the next while it serves, and forms one
beat per cycle into a two-entry response queue. A burst that starts in a histogram view takes three
set-up cycles to find its bin and column (a multiply by a constant, no divider). The closed set is
held unready from ``ev_block_closed`` until the counter engine has changed over, because the record
of the closing block is queued three crossings before the change-over. Sequential closed-set reads
run at 1.25 cycles per counter beat and 1.02 cycles per histogram beat.

Held open-set groups are dropped in the cycle the counter engine changes over, seen as the fall of
``cnt_closed_ready`` while a boundary is pending, and no open-set group is prefetched from
``ev_block_closed`` until then. Before the first drain after a reset that fall cannot be seen, so
from the boundary to the end of that drain an open-set group serves only the cycle of its answer,
and open-set prefetch stays off until the drain has ended. A read address is accepted only when no
counter request is outstanding, so the first beat of a burst never waits behind a request of the
burst before it.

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
