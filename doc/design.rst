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
