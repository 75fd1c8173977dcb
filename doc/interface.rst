Grimstad-CTP interface specification
=====================================

This note specifies what is seen at the ports and registers of Grimstad-CTP, closely enough to build
a reference model and tests from it without reading the RTL. Where the RTL and this note disagree,
this note decides. Units that have not been built yet are specified here too, and the README says
which those are.

The processor runs on one core clock at ten times the bunch clock, so each crossing is ten core
cycles (phases 0 to 9). Every unit works on a fixed schedule of phases. The trigger path has no
handshake and its latency is fixed: the inputs of event crossing n are presented by the aligner in
local crossing n, and the timing word of event crossing n leaves in local crossing n + 8.

Terms used below:

- *Local crossing* c is the crossing the core is in. *Event crossing* n is the crossing whose data
  is being worked on. Each event carries the number of its crossing (0 to ORBIT-1, ORBIT = 3,564) and
  the block it belongs to.
- *At phase k of local crossing c* means the core clock cycle 10c + k counted from the phase lock.
- A register or table is *shadowed* when writes go to a shadow copy that becomes active at a block
  boundary. Other registers take effect at once.

Builds
------

Two builds share one core.

.. list-table::
   :header-rows: 1

   * - parameter
     - central
     - stand-alone
     - formal
   * - items (ITEMS)
     - 1,024
     - 256
     - 16
   * - terms (TERMS)
     - 256
     - 256
     - 8
   * - partitions (PARTS)
     - 4
     - 1
     - 2
   * - input ports (IN_PORTS)
     - 12
     - 8
     - 1
   * - timing ports, busy inputs and calibration requesters (TW_PORTS)
     - 32
     - 8
     - 2
   * - orbit length in crossings (ORBIT)
     - 3,564
     - 3,564
     - 12

ITEMS and TERMS are multiples of 8, and ITEMS is 16 or a multiple of 32 for the per-bunch TAV
counts. With L = ITEMS/8 item lanes and M = TERMS/8 term lanes, item i is formed in slot i div L
and lane i mod L, and term t in slot t div M and lane t mod M. ORBIT is at most 4,095, which the
slave interface assumes.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``clk``
     - in
     - core clock, 400.8 MHz nominal, ten times the bunch clock
   * - ``rst_n``
     - in
     - core reset, active low, synchronous to ``clk``
   * - ``ref_clk``
     - in
     - 100 MHz free-running reference clock of the frequency meter
   * - ``ref_rst_n``
     - in
     - reference reset, active low, synchronous to ``ref_clk``

A core reset returns every register, counter, queue and state machine of the core domain to its
reset value. Table RAMs keep their contents, except that the item enables and prescales of both
banks read zero after reset, so no item fires until software has configured it. The other table
fields, such as an item's partition and trigger type in ``ITEM_OUTPUT``, are undefined until
software first writes them after power-up. While ``rst_n`` is low no port accepts a transfer: the AXI ready outputs are low, ``s_axi*`` and ``s_axil*`` responses
are not given, input words are ignored, ``m_tw_valid`` and ``m_axis_tvalid`` are low. A core reset
alone leaves the reference counter running.

A reference reset alone marks the frequency measurement in progress invalid (``FREQ_STATUS.valid``
reads 0 until a gate completes after the reset) and the meter restarts. Nothing else changes.

Phase and crossing lock
-----------------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``bc_strobe``
     - in
     - one cycle high at phase 0 of every crossing
   * - ``orbit_pulse``
     - in
     - one cycle high together with the strobe of crossing 0; read only at phase 0

The first ``bc_strobe`` after reset locks the phase counter: that cycle is phase 0. From then on the
phase counter runs freely from 0 to 9. The core starts working in the cycle after the first strobe,
so an orbit pulse that comes with the first strobe is ignored and the first ``m_tw_valid`` comes with
the second strobe. A strobe at a phase other than 0, or no strobe at phase 0, is a
phase error: it is counted in ``PHASE_ERRORS`` and sets ``STATUS.phase_error``, and the phase counter
does not move. Only a core reset realigns the phase. Until the phase is locked nothing in the core runs
and ``m_tw_valid`` stays low.

The crossing counter is not locked after reset. The first orbit pulse locks it: that crossing is
numbered 0, its orbit is orbit number 0, and it is the first crossing of block 0. Before the lock,
crossings are not events: they produce no L1A, no BCR or ECR, are not counted, and their timing words
are zero. After the lock the counter flywheels: it counts 0 to ORBIT-1 and wraps, whatever the pulses
do, except at a re-lock.

At phase 0 of every locked crossing, with flywheel number x:

- A pulse with x = 0 is good. It clears the re-lock candidate.
- No pulse with x = 0 is a missing-orbit error.
- A pulse with x ≠ 0 is an early-orbit error. If x equals the re-lock candidate phase and the previous
  early pulse at that phase was exactly one orbit ago, the candidate count increases by one; otherwise
  the candidate becomes x with count 1. When the count reaches ``TIM_CTRL.relock_count`` (1 to 15; 0
  never re-locks) the counter re-locks: this crossing is numbered 0 instead of x, it starts a new orbit,
  ``RELOCKS`` counts it and the candidate is cleared.
- A re-lock is armed when the candidate phase is ORBIT-3, ORBIT-2 or ORBIT-1 and the candidate
  count is at least ``TIM_CTRL.relock_count`` - 1, with ``relock_count`` not 0 and the count at
  least 1, so that the next pulse at that phase re-locks. An armed re-lock defers the block
  boundary decision (see *Luminosity blocks*).
- A re-lock is not taken while a block boundary is decided and not yet taken, nor in a decision
  cycle that decides a boundary. The pulse is then counted as early only, and the candidate keeps
  its count. This happens only to a candidate that was not armed at the decision (for example with
  ``relock_count`` = 1 and the first pulse at a new phase ORBIT-2) or whose decision followed a
  deferred one, and a later pulse at that phase re-locks.
- A pulse that re-locks is also counted in ``EARLY_ORBITS``. A candidate whose phase passes without a
  pulse is dropped; a missing pulse at crossing 0 does not change the candidate.

Each error sets the orbit-error busy, which is held from the crossing of the error up to, but not
including, the next crossing numbered 0 that is not itself an error crossing. A missing-orbit error
at crossing 0 therefore holds the busy for the whole orbit, and a re-lock holds it for the whole first
orbit after it. Early, missing and re-lock events set ``STATUS`` bits and count in ``EARLY_ORBITS``,
``MISSING_ORBITS`` and ``RELOCKS``. ``ORBIT_NUMBER`` increases by one at every crossing numbered 0
after the lock.

Crossing numbers are sometimes needed ahead: the aligner and the generators prepare event n one
crossing early, and the bunch-group word of event n is read two crossings early. These use the
flywheel prediction. So the aligner and the generators work on the re-lock crossing, and the
bunch-group unit on the re-lock crossing and the one after it, with the numbers these crossings would
have had without the re-lock. Likewise the calibration arbiter uses, on the re-lock crossing, the
orbit count that crossing would have had. The bunch-group bits of the first two events after the crossing lock
are zero, because no prediction existed when they were read.

Trigger inputs
--------------

Each of the IN_PORTS input ports carries at most one word per crossing, at any phase.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - description
   * - ``s_in_valid``
     - IN_PORTS
     - word strobe of port p in bit p
   * - ``s_in_data``
     - 32 x IN_PORTS
     - bits 32p+31 to 32p: the 32 trigger bits of port p
   * - ``s_in_tag``
     - 12 x IN_PORTS
     - crossing tag of port p
   * - ``s_in_parity``
     - IN_PORTS
     - parity bit of port p

Parity is even over the 32 data bits, the 12 tag bits and the parity bit: their XOR is 0 for a good
word.

A word that arrives during local crossing c (any phase) is captured and presented as the inputs of
event crossing c + 1 + d, where d = ``ALIGN_CFG.delay`` (0 to 63) of its port. Input bit 32p + j is
bit j of port p. A second word in the same crossing is an overrun: it is dropped and counted, and the
first word is kept.

Presenting a word for event crossing n, the aligner checks:

- *Missing*: no word was captured in crossing n - 1 - d, or that crossing was before the last reset
  or before the phase lock. Words that arrive before the phase lock, or in the cycle of the first
strobe, are ignored. A missing word
  presents zero bits whatever the error mask.
- The event of the crossing lock is checked against crossing number 0.
- *Tag*: the tag must equal (n + ``ALIGN_CFG.tag_offset``) mod ORBIT, where n is the event crossing
  number. The offset is 0 to 2·ORBIT-1 (an offset of ORBIT or more acts as the offset less ORBIT),
  and an offset of 2·ORBIT or more is not allowed.
- *Parity*: as above.

Each error of an event crossing, and each overrun from the crossing lock on, is counted per port
(16-bit counters that stop at 65,535) and sets the port's bit in ``ALIGN_ERRFLAGS`` and
``STATUS.align_error``. A missing word is not also a tag or parity error. When
``ALIGN_CFG.error_mask`` is set, a crossing with any of the three errors presents the port's 32 bits
as zero; otherwise the received bits are presented. Then ``ALIGN_MASK`` of the port is applied
(bit set = input used, cleared = input reads 0). Input bits 32 x IN_PORTS to 383 read zero.

A delay change takes effect at a block boundary, with the other shadowed registers. The delay
buffer holds the last 64 captured crossings, so the words presented right after a delay change are
the ones captured the new delay earlier; no word is lost or repeated other than by that rule.

Internal inputs
---------------

The trigger matrix sees 400 sources: inputs 0 to 383 from the aligner and internal inputs 384 to
399. A select index of 400 to 511 reads zero.

.. list-table::
   :header-rows: 1

   * - input
     - source
   * - 384 to 387
     - random generators 0 to 3
   * - 388, 389
     - periodic generators 0 and 1
   * - 390 to 393
     - calibration trigger of partitions 0 to 3
   * - 394 to 399
     - reserved, read zero

The internal inputs of event n depend only on event n and the generator state, never on a register
write that takes effect inside the block.

*Random generator* g keeps a 32-bit state y, stepped once per crossing from the phase lock by the
xorshift step
``y ^= y << 13; y ^= y >> 17; y ^= y << 5`` (32-bit). It fires on event n when bits 31 to 8 of the
stepped state are below ``RGEN_THRESH`` (24 bits, 0 never fires). At a boundary where the REGS group
swaps, the state is loaded with ``RGEN_SEED`` before the step of the first event of the new block. A
seed of zero is replaced by 0x6B8B4567. The reset state is 0x2545F491 + g. Only the state after a seed load is defined for a model.

*Periodic generator* j keeps a started flag and a 16-bit count. On event n with crossing number
``PGEN_START``: it fires, sets started and sets count to 1. Otherwise, when started: if count equals
``PGEN_PERIOD`` it fires and sets count to 1, else it increments count. A period of 0 never fires and
clears started. At a boundary where REGS swaps, started is cleared before the first event of the block
is processed. The generator therefore fires at START, START+P, START+2P, ... and resynchronizes at
START in every orbit.

The *calibration trigger* of partition q is set on event n when a calibration request of a requester
whose timing port is assigned to partition q is granted for event n (see the calibration arbiter).

Terms and items
---------------

Each term t has eight select indices s0 to s7 (9 bits each) and a 256-entry table T_t. For event n,
the address is a = sum over k of (input[s_k] << k), and term t = T_t[a].

Each item i has four term indices e0 to e3 (8 bits) and four enables. Item i is the AND of
term[e_k] over the enabled k. An item with no enabled term is 0. Every term index must be below
TERMS.

Bunch groups
------------

There are 16 bunch groups, each a map of ORBIT bits. For event n the 16 bits of crossing number n
are read. Item i's TBP is its item bit AND the OR over g of (group bit g AND mask bit g of
``ITEM_BGMASK``). A mask of zero gives no TBP. The word of event n is read two crossings before the
event (see the flywheel note above) from the bank that will be active for event n.

Prescaler
---------

Each item has a prescale P = I + F/256 (``ITEM_PRESCALE``: integer I in bits 31 to 8, fraction F in
bits 7 to 0) and a mode (``ITEM_PSMODE``: 0 random, 1 deterministic). Let Q = 256P = the 32-bit
register value.

- Q = 0: the item is disabled, TAP is 0.
- 0 < Q < 256: every TBP is accepted.
- Deterministic mode: each item keeps an accumulator A (33 bits), zero at reset. On each TBP,
  A = A + 256; if A ≥ Q the TBP is accepted and A = A - Q. After K TBPs exactly floor(K / P) are
  accepted. A is set to zero on the first event of a block where the PRESCALE group swaps, before
  that event's TBP is applied.
- Random mode: the TBP is accepted when r < C, where C = floor(2^32 / Q) (25 bits, 2^24 at Q = 256)
  and r is the item's 24-bit random number below. C is computed when ``ITEM_PRESCALE`` is written and
  can be read back in ``ITEM_CUT`` (0 for Q = 0, 2^24 for 0 < Q < 256, zero after reset); the write
  is acknowledged after the computation.

The random numbers come from L = ITEMS/8 xorshift lanes, one per item lane. Lane l keeps a 32-bit
state x_l. For every event crossing, for slot s = 0 to 7 in order, the state is stepped once with the
same xorshift step as the random generators, and item s·L + l uses r = bits 31 to 8 of the stepped
state. The lane steps on every crossing from the phase lock, event or not, whether or not any item
has a TBP. Only the state after a seed load is defined for a model. On the first event of
a block where the PRESCALE group swaps, x_l is loaded with ``PS_SEED[l]`` before the slot-0 step.
``PS_SEED`` is a shadow copy only, with no second bank: it resets to zero, reads back as written,
also after a swap, and a zero is replaced only when it is loaded. A
seed of zero is replaced by 0x6B8B4567. The reset state of lane l is (0x9E3779B9 x (l + 1)) mod 2^32,
which is never zero. The state of a lane is never zero.

TAP of item i = TBP_i AND accepted_i.

Hot-item rule
-------------

An item that fires in empty bunches is usually noise or beam background. The hot-item rule counts
each item in a chosen empty bunch group and, when the count of a window reaches the item's
threshold, raises the item's prescale from a later block on. The raise is a setting of a whole
block, so every block has one prescale per item.

``HOT_CTRL`` holds the settings: the enable, the empty group G, the shift k and the window m. It is
in the PRESCALE group, so a change of any field takes effect at a boundary where PRESCALE swaps, and
that boundary also clears the rule (see *New menu*). A shift of 0 acts as 1. ``HOT_THRESH[i]`` is
the 16-bit threshold of item i, and 0 switches the rule off for that item.

*Source and counts.* The source of item i for event n is the item bit itself (the AND of its terms,
before the bunch-group mask and the prescale) AND bit G of the bunch-group word of event n, read as
for the TBP. Each item has a 16-bit count. Windows follow each other back to back: an event starts a
window when it is the first event of an orbit whose ``ORBIT_NUMBER`` modulo 2^m is 0, with G and m
the active settings of the event's block. The event that starts a window sets the count to the
event's source, and every other event adds its source to the count, which stops at 65,535. A window
ends with the last event before the next event that starts a window, so it holds 2^m orbits, some of
them cut short by a re-lock. The first window starts at the crossing lock.

*Judgment.* When a window ends, item i is a candidate when ``HOT_THRESH[i]`` is not 0 and the count
after the window's last event is at least ``HOT_THRESH[i]``, so a threshold of 65,535 can trip. The
threshold is the value held when the window ends. ``HOT_THRESH`` is a table with one copy and no
bank, so a write takes effect when it is done. Table accesses wait out the host hold window, and a
window that ends at a crossing numbered ORBIT - 1 is judged inside it. A window that ends early, at
a re-lock, is dropped anyway (see *Commit*).

*Commit.* The candidates of a window are committed one orbit later. Let F be the orbit that follows
the window and c the event crossing of the first event after F. The flag ``HOT_FLAG[i]`` of every
candidate i is set all at once, so that the flags hold the committed values from phase 0 of local
crossing c + 2 on (the commit cycle). A window commits nothing when an orbit error (early orbit,
missing orbit or re-lock, each an error of the event of its crossing) occurred for any event of the
window or of F. A re-lock is an error of the first event of the orbit that it starts, so a re-lock
that ends F is not an error of F. This is the same as the orbit-error busy holding for one of those
events. So a window whose crossings may have been misnumbered around a re-lock, an early or a
missing orbit pulse never sets a flag.

*Flags.* ``HOT_FLAG`` is sticky. Software clears a flag by writing 1 to it, and the flag reads 0
from the cycle in which ``BVALID`` first rises for that write. When that cycle is the commit cycle,
the commit wins: the flag holds 1 from then on if its item is a candidate, and 0 otherwise.
``HOT_FLAG`` and ``HOT_MASK`` are served at any time, also in the hold window. ``STATUS.hot_item``
reads 1 from the cycle after the commit cycle when the commit set a flag that read 0 before it, and
drives ``irq`` through ``IRQ_MASK`` like every status bit.

*Mask.* At the boundary decision (phase 0 of local crossing ORBIT - 3) the sequencer latches the
mask of raised items of the next block: the flags held in the decision cycle, ANDed with the active
``HOT_CTRL.enable`` of the current block. HOT_FLAG writes are not answered with ``BVALID`` in the
decision cycle or the cycle after it, so a clear lands either before the decision or after it. The
mask applies to every event of the new block, from its first event, and holds for the whole block. A
flag set or cleared in the middle of a block changes the mask only at the next boundary. While the
enable is 0 the flags are still counted, judged and committed, and the mask is empty.

*New menu.* When a decision latches any of TERM_SELECT, TERM_TABLE, ITEM, PRESCALE or BUNCH_GROUP,
the mask of the new block is empty. Every flag and every candidate is cleared so that they read 0
from phase 0 of local crossing c0 + 2 on, where c0 is the first event of the new block, so a window
that ended before c0 and has not committed yet commits nothing (a commit due in that cycle is
dropped). A window that holds events of both blocks is not judged. A window that starts at c0 is
judged as usual. An index that names another item after the swap therefore never inherits the old
item's raise or counts.

*Raise.* For an item whose mask bit is set, the prescaler uses Q' and C' in place of Q and C:

- Q = 0: the item stays disabled.
- Otherwise let Qe = 256 when Q < 256 and Qe = Q otherwise, and Ce = floor(2^32 / Qe), which is the
  stored cut. When Qe·2^k ≤ 2^32 - 1, Q' = Qe·2^k and C' = Ce >> k, which equals
  floor(2^32 / Q'). Otherwise Q' = 2^32 - 1 and C' = 1.

Both modes then follow the prescaler rules with Q' and C', so a raised item with 0 < Q < 256 is no
longer accepted on every TBP. The deterministic accumulator of an item whose mask bit changes at a
boundary is set to zero on the first event of the new block, before that event's TBP is applied.
A PRESCALE swap sets every accumulator to zero as before. ``ITEM_CUT`` keeps showing the cut of the
shadow prescale.

*Readback.* ``HOT_MASK`` reads the mask of the current block. It holds the new block's mask from
phase 0 of local crossing c0 + 2 on, where c0 is the first event of the block, like the flag clear
of a new menu. A read returns the value held in the cycle before ``RVALID`` first rises. Each
block's mask stays with its counter set: the mask of the closed block is read through the monitoring
port with the closed set, and the block record says whether any item of the block was raised.

*Answer time.* A ``HOT_FLAG`` or ``HOT_MASK`` access is answered within a bound, counted from the
cycle in which the control port takes it in (the read address handshake, or the later of the
address and data handshakes of a write) while no other access is open. ``RVALID`` of a read rises 6
cycles later, or 7 when it would otherwise rise in phase 1, so a read never returns the value of a
phase 0. ``BVALID`` of a write rises 6 cycles later, or up to 8 when it would otherwise rise in the
decision cycle or the cycle after it.

*Reset.* A core reset clears the counts, candidates, flags and both masks, every window, both copies
of ``HOT_CTRL`` and the whole ``HOT_THRESH`` table. Windows restart at the next crossing lock.

Veto, L1A and trigger type
--------------------------

Each item is assigned by ``ITEM_OUTPUT`` to one partition q (2 bits) with an enable. For each
partition q and event n:

- tap_q(n) is the OR of the TAP of the enabled items of partition q.
- veto_q(n) is the OR of the veto sources below.
- L1A_q(n) = tap_q(n) AND NOT veto_q(n), and only for events after the crossing lock. For crossings
  that are not events, tap_q, veto_q and every veto source read zero.
- Items assigned to a partition the build does not have never contribute.
- TAV_i(n) = TAP_i(n) AND item enabled for partition q AND NOT veto_q(n).
- The trigger type of partition q is the OR of ``ITEM_OUTPUT.trigger_type`` over the TAV items of
  partition q, and zero without an L1A.

Veto sources of partition q, each exported per crossing for counting:

.. list-table::
   :header-rows: 1

   * - bit
     - source
     - rule for event n
   * - 0
     - busy
     - OR of (busy sample of local crossing n+2) AND ``PART_BUSY_MASK``
   * - 1
     - readout busy
     - readout busy of the readout builder in phase 9 of local crossing n+2, when
       ``PART_CTRL.readout_busy_en``
   * - 2
     - simple dead-time
     - an L1A of q at event m with n - D ≤ m < n, D = ``PART_DEADTIME`` (0 to 65,535)
   * - 3
     - leaky buckets
     - a bucket selected by ``PART_CTRL.bucket_mask`` is full
   * - 4
     - ECR guard
     - n is inside the guard window of an ECR of q, when ``PART_CTRL.ecr_guard_en``
   * - 5
     - on-demand busy
     - ``PART_ONDEMAND.busy`` as it stands at phase 0 of local crossing n+2
   * - 6
     - orbit-error busy
     - the orbit-error busy holds for event n, when ``PART_CTRL.orbit_busy_en``

*Busy sampling.* The 32 ``busy_in`` inputs are asynchronous. Each passes a two-flop synchronizer and
the synchronized value is sampled at phase 0 of every locked crossing. The sample taken in local
crossing c vetoes the decision of event c - 2, which is made in crossing c. The input level that the
sample sees is the input as taken by the clock edge that ends phase 8 of crossing c - 1. So a busy
that rises before that edge in the decision crossing of event n (in phases 0 to 8) does not veto
event n and does veto event n + 1, and one that rises after it (in phase 9) first vetoes event n + 2.

*Leaky buckets.* Partition q has four buckets with a limit N (1 to 32) and a window W (1 to 65,535
crossings) in ``PART_BUCKET``. A limit or window of 0 disables the bucket (never full), and a limit of
33 to 63 acts as 32. Each L1A of q
at event m adds a token to every bucket of q, enabled or masked or not. A token of event m has leaked
for event n when n - m ≥ W, counted in event crossings since the lock (the count ignores orbit wrap
and re-lock). Bucket b is full for event n when it holds N or more tokens that have not leaked. So any
W consecutive event crossings hold at most N L1As of q while bucket b is selected. A bucket keeps its
tokens when its settings change at a boundary.

The decision of event n is made during local crossing n + 2, and every veto source state (dead-time,
buckets) includes the L1A of event n - 1.

Timing generator
----------------

*BCR.* Event n carries BCR when its crossing number equals ``BCR_CTRL.crossing`` and either
``BCR_CTRL.periodic`` is set or a request is pending. A request is set by writing 1 to
``BCR_CTRL.request`` and is cleared by the next BCR, periodic or requested. The periodic bit and crossing are read at
phase 0 of local crossing n (the event's own crossing).

*ECR.* Each partition q has its own ECR. The ECR of an orbit is decided at phase 0 of its crossing
numbered 0, and goes out on the event crossing numbered ``ECR_CTRL.crossing`` of that orbit. The
crossing and the guard settings are taken at the decision. It is due when a request is pending
(written 1 to ``ECR_CTRL.request``; it reads pending until its ECR has gone out, and a request written
after an orbit's decision waits for the next orbit) or when the periodic count says so. An ECR crossing
of ORBIT or more sends nothing and opens no guard window, and a request stays pending. If a re-lock
ends the orbit before the ECR crossing, a requested ECR is carried to the next orbit and a periodic one
is lost, and the guard window of the cancelled ECR ends at the re-lock. The periodic count: when
``ECR_CTRL.periodic`` is written from 0 to 1 the count is set to 0. At each orbit decision while
periodic is set, an ECR is due if the count is 0, and
the count is then set to ``ECR_PERIOD`` - 1 (a period of 0 acts as 1); otherwise the count decreases by
one. So the first periodic ECR is in the first orbit that starts after the enable, then one every
``ECR_PERIOD`` orbits.

*ECR guard.* When an ECR of q is due at crossing E, events with crossing numbers from
max(0, E - ``ECR_GUARD.before``) to E + ``ECR_GUARD.after`` are inside the guard window (the window may
run past the end of the orbit; it counts event crossings). Windows of several ECRs are ORed. It
vetoes only when ``PART_CTRL.ecr_guard_en`` is set.

*L1ID.* Each partition keeps an 8-bit ECR count and a 24-bit event count, both zero at reset. For
event n of partition q: if q has an ECR on n, the ECR count increases by one (wrapping) and the event
count is set to zero; then, if q has an L1A on n, the L1A's L1ID is {ECR count, event count} and the
event count increases by one (wrapping). ``L1ID`` reads {ECR count, event count}, the L1ID the next
L1A will get. An L1A on the ECR crossing therefore gets the new ECR count and event count 0.

Timing word
-----------

Every port r of TW_PORTS is assigned to one partition q by ``PORT_PARTITION``. In local crossing c the
word of event crossing n = c - 8 is on ``m_tw_data[16r+15:16r]``. ``m_tw_valid`` is high at phase 0 of
every locked crossing; the data is held for the whole crossing.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value for event n on port r of partition q
   * - 0
     - L1A
     - L1A_q(n)
   * - 2:1
     - partition
     - q
   * - 10:3
     - trigger type
     - trigger type of q for n
   * - 11
     - BCR
     - BCR of n
   * - 12
     - ECR
     - ECR of q on n
   * - 15:13
     - calibration
     - request type granted to requester r for event n, else 0

For crossings that are not events (before the crossing lock) the word is zero. A port assigned to a
partition the build does not have sends its partition number, BCR and calibration fields, and zero
L1A, trigger type and ECR. The word is the same
for every configuration: the latency from aligner output to timing word is exactly 8 crossings.

Luminosity blocks
-----------------

Events belong to the block of their event crossing. Block 0 starts at the crossing lock. A block
closes only at an orbit boundary: the crossing numbered 0 is the first crossing of the new block.

At phase 0 of each local crossing numbered ORBIT - 3 the sequencer decides whether the next crossing
numbered 0 starts a new block. A boundary is decided when the block is due, the previous closed
block has been released (or no block has closed since reset), the drain of its counter set has
ended (see the counters) and no re-lock defers it (see below). The block is due when a close
request is pending (``LB_CMD.close``) or when ``LB_CTRL.auto`` is set and the block already holds
``LB_ORBITS`` orbits counting the current one (a value of 0 acts as 1). Every orbit that starts in
the block counts, also one started by a re-lock or one with a missing pulse. A due block that waits
for release or for the drain sets ``LB_STATUS.waiting`` and, at every such decision point,
``STATUS.boundary_waiting``, and is decided at the first decision point after both that no
re-lock defers. A release written before the drain has ended is taken at once (``LB_STATUS.unreleased`` clears), and the next
boundary still waits for the drain. ``LB_STATUS.waiting`` is set or cleared at every decision point,
by whether that decision found the block due and waiting.

The re-lock candidate is taken as it stands at the start of the decision cycle, before any pulse of
that cycle, with ``TIM_CTRL.relock_count`` of that cycle. An armed re-lock defers the boundary of
a block that would be decided, and the block goes on for one more orbit. The decision point after a
deferred one is never deferred, so a block waits at most one orbit for a re-lock, also when the
pulses move between crossings ORBIT-3 to ORBIT-1 from orbit to orbit. A deferral does not set
``LB_STATUS.waiting`` or ``STATUS.boundary_waiting`` and does not count as a boundary wait.

At the decision the armed groups (``LB_ARM``) are latched and their bits cleared, and the close request
is cleared. At the boundary:

- every latched table group flips its active bank and every latched register group copies shadow to
  active, each for the first event of the new block;
- the block number increases by one, the counter and histogram sets flip;
- the closed block's record (number, first orbit number, orbit count) is stored in
  ``LB_CLOSED_*`` and queued in the block-record queue of the monitoring port, and ``STATUS.block_closed``
  and ``LB_STATUS.unreleased`` are set.

``LB_CMD.release`` clears ``LB_STATUS.unreleased``; it is ignored when nothing is unreleased.

*Host hold window.* Once the crossing counter is locked, the hold window covers the local crossings
numbered ORBIT - 4 to ORBIT - 1 and 0 to 5 of every orbit, the first six crossings after the lock
included. Writes to shadowed registers (also ``HIST_SEL``, ``PS_SEED`` and ``HOT_CTRL``), to tables, to ``LB_ARM`` and
to ``LB_CMD`` are held in the window, and so are table reads. The control port checks the window in the cycle
before it carries out an access: the cycle before ``BVALID`` rises for a register write, the cycle
before the table access starts for a table access. At the crossing lock and at a re-lock the window
begins in phase 1 of the crossing numbered 0, so an access checked in its phase 0 is carried out. A
held access is carried out after the window. So
a register write can still take effect in phase 0 of crossing ORBIT - 4, and a held one takes effect
from phase 1 of crossing 6 on. A table access that started before the window is completed normally,
within two crossings, and always before the first bank change or shadow copy of a boundary. Other accesses are served
normally. Because of the window, a host access never meets a swap: an access started before the
window lands in the bank that is shadow before the boundary, an access started after it in the bank
that is shadow after it.

*Requests near the decision.* A request, arm or release takes effect in the cycle its write response
is given (``BVALID`` first high). The decision at phase 0 of crossing ORBIT - 3 sees every write that
took effect before that cycle. A write that is not held takes effect before the decision, and one held
by the window waits for the next orbit's decision.

Configuration banks
-------------------

Tables are held twice, an active and a shadow bank. Software writes and reads the shadow bank. After a
swap the shadow bank holds the previous active set, so software writes whole sets. After reset bank 0
is active for every table.

Shadowed registers (the S registers and ``HIST_SEL``) are held twice, a shadow copy that software
reads and writes and an active copy that the trigger path uses. At a swap of their group the shadow is
copied to the active copy, and both then hold the same value. After reset both hold the reset value.

.. list-table::
   :header-rows: 1

   * - ``LB_ARM`` bit
     - group
     - contents
   * - 0
     - REGS
     - every register marked S in the register map
   * - 1
     - TERM_SELECT
     - term select table
   * - 2
     - TERM_TABLE
     - term lookup tables
   * - 3
     - ITEM
     - ``ITEM_TERMS``, ``ITEM_ENABLE``, ``ITEM_BGMASK``, ``ITEM_OUTPUT``
   * - 4
     - PRESCALE
     - ``ITEM_PRESCALE``, ``ITEM_PSMODE`` (with the cuts), ``PS_SEED``, ``HOT_CTRL``
   * - 5
     - BUNCH_GROUP
     - bunch-group maps
   * - 6
     - HISTOGRAM
     - ``HIST_SEL``

Every stage of the trigger path uses the bank of the event it works on, so all stages of one event see
one configuration.

Control port
------------

``s_axil_*`` is an AXI4-Lite slave with a 20-bit byte address and 32-bit data (``awaddr``,
``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
``bready``, ``araddr``, ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``; the
protection signals are not present). Address bits 1:0 are ignored.

- Accesses are served one at a time, in order of arrival. When a read address and a write (address
  and data) are both waiting in the same cycle, the write is served first, so the read returns the
  written value.
- A register write takes effect in the cycle ``BVALID`` is first high, and a read returns the value the
  register held in the cycle before ``RVALID`` is first high (two cycles before for the stand-alone
  registers).
- A write is taken in when the later of its address and data handshakes is done. Only one write and
  one read are open at a time: a new address is accepted once the previous response has been taken. A
  read that arrives behind a held write waits for it.
- ``WSTRB`` is honoured per byte for registers other than ``PS_SEED`` and the stand-alone
  registers. Table writes write the whole word.
- A read of an unmapped address returns SLVERR with data 0. A write to an unmapped or read-only
  address returns SLVERR and changes nothing.
- Table accesses are performed in the table's host phases and answered when done, after at most two
  crossings outside the hold window, counted from the answer of the access ahead when one waits for
  another. The ``ITEM_PRESCALE`` write is answered after its cut is computed.

``irq`` is a level output: the OR of ``STATUS`` AND ``IRQ_MASK``, with no lag. An event in the same
cycle as a write of 1 to clear its ``STATUS`` or ``ALIGN_ERRFLAGS`` bit leaves the bit set. A hardware
clear of ``LB_ARM`` bits wins over a write in the same cycle.

Register map
------------

Access: RO read-only, RW read-write, W1C write 1 to clear, W1S write 1 to set (reads as given), S
shadowed (RW, takes effect at a REGS swap). Reset values are 0 unless given. Fields not listed read
0 and ignore writes. For indexed registers the address is the base plus the stride times the index.
Indexed registers and table words whose index is beyond the build's partitions, ports, item lanes,
items, terms or crossings are unmapped.

Where no cycle is given, a field that hardware changes shows the change from a cycle within the ten
crossings that follow phase 0 of the local crossing of its cause (event n counts as local crossing
n), and its old value until then.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x00000
     - ``ID``
     - RO
     - 0x47435450
   * - 0x00004
     - ``BUILD``
     - RO
     - [11:0] items, [15:12] partitions, [21:16] timing ports, [27:24] input ports, [28] stand-alone
   * - 0x00008
     - ``STATUS``
     - W1C
     - [0] phase_error, [1] early_orbit, [2] missing_orbit, [3] relock, [4] align_error, [5]
       block_closed, [6] boundary_waiting, [7] readout_overflow, [8] freq_done, [9] closed_ready,
       [10] hot_item
   * - 0x0000C
     - ``IRQ_MASK``
     - RW
     - [10:0] as STATUS
   * - 0x00010
     - ``SCRATCH``
     - RW
     - [31:0]
   * - 0x00100
     - ``TIM_CTRL``
     - RW
     - [3:0] relock_count, reset 3
   * - 0x00104
     - ``TIM_STATUS``
     - RO
     - [0] phase locked, [1] crossing locked, [2] orbit-error busy
   * - 0x00108
     - ``ORBIT_NUMBER``
     - RO
     - [31:0]
   * - 0x0010C
     - ``PHASE_ERRORS``
     - RO
     - [31:0] wrapping
   * - 0x00110
     - ``EARLY_ORBITS``
     - RO
     - [31:0] wrapping
   * - 0x00114
     - ``MISSING_ORBITS``
     - RO
     - [31:0] wrapping
   * - 0x00118
     - ``RELOCKS``
     - RO
     - [31:0] wrapping
   * - 0x0011C
     - ``CROSSING``
     - RO
     - [11:0] crossing number of the current local crossing (in phase 0 of a re-lock crossing, the
       flywheel number of that crossing)
   * - 0x00120
     - ``BCR_CTRL``
     - RW
     - [11:0] crossing, [16] periodic, [17] request (W1S, reads 1 while pending)
   * - 0x00130 + 0x10q
     - ``ECR_CTRL``
     - RW
     - [11:0] crossing, [16] periodic, [17] request (W1S, reads 1 while pending)
   * - 0x00134 + 0x10q
     - ``ECR_PERIOD``
     - RW
     - [15:0] orbits
   * - 0x00138 + 0x10q
     - ``ECR_GUARD``
     - RW
     - [7:0] before, [15:8] after
   * - 0x0013C + 0x10q
     - ``L1ID``
     - RO
     - [23:0] event count, [31:24] ECR count
   * - 0x00180
     - ``LB_CTRL``
     - RW
     - [0] auto
   * - 0x00184
     - ``LB_ORBITS``
     - RW
     - [23:0] orbits per block, reset 1
   * - 0x00188
     - ``LB_CMD``
     - W1S
     - [0] close, [1] release; reads [0] close pending
   * - 0x0018C
     - ``LB_ARM``
     - RW
     - [6:0] groups; hardware clears latched bits at the decision
   * - 0x00190
     - ``LB_STATUS``
     - RO
     - [0] waiting, [1] unreleased, [2] decided (boundary at the next crossing 0)
   * - 0x00194
     - ``LB_NUMBER``
     - RO
     - [31:0] open block
   * - 0x00198
     - ``LB_CLOSED_NUMBER``
     - RO
     - [31:0] last closed block
   * - 0x0019C
     - ``LB_CLOSED_FIRST_ORBIT``
     - RO
     - [31:0]
   * - 0x001A0
     - ``LB_CLOSED_ORBITS``
     - RO
     - [31:0]
   * - 0x00200 + 0x10p
     - ``ALIGN_CFG``
     - S
     - [5:0] delay, [19:8] tag_offset, [24] error_mask
   * - 0x00204 + 0x10p
     - ``ALIGN_MASK``
     - S
     - [31:0] bit enables, reset 0xFFFFFFFF
   * - 0x00208 + 0x10p
     - ``ALIGN_ERRORS0``
     - RO
     - [15:0] tag errors, [31:16] parity errors
   * - 0x0020C + 0x10p
     - ``ALIGN_ERRORS1``
     - RO
     - [15:0] missing words, [31:16] overruns
   * - 0x002C0
     - ``ALIGN_ERRFLAGS``
     - W1C
     - [IN_PORTS-1:0] port had an error
   * - 0x00300 + 0x8g
     - ``RGEN_SEED``
     - S
     - [31:0]
   * - 0x00304 + 0x8g
     - ``RGEN_THRESH``
     - S
     - [23:0]
   * - 0x00320 + 0x8j
     - ``PGEN_PERIOD``
     - S
     - [15:0]
   * - 0x00324 + 0x8j
     - ``PGEN_START``
     - S
     - [11:0]
   * - 0x00400 + 0x40q
     - ``PART_CTRL``
     - S
     - [0] readout_busy_en, [1] orbit_busy_en, [2] ecr_guard_en, [7:4] bucket_mask
   * - 0x00404 + 0x40q
     - ``PART_BUSY_MASK``
     - S
     - [TW_PORTS-1:0]
   * - 0x00408 + 0x40q
     - ``PART_DEADTIME``
     - S
     - [15:0]
   * - 0x0040C + 0x40q
     - ``PART_ONDEMAND``
     - RW
     - [0] busy
   * - 0x00410 + 0x40q + 4b
     - ``PART_BUCKET``
     - S
     - [5:0] limit, [31:16] window
   * - 0x00500 + 4k
     - ``PORT_PARTITION``
     - S
     - 2 bits per port, ports 16k to 16k+15
   * - 0x00600 + 4l
     - ``PS_SEED``
     - PRESCALE group
     - [31:0] seed of prescaler lane l, written whole, whatever ``WSTRB`` says
   * - 0x00800
     - ``CAL_CTRL``
     - S
     - [3:0] calibration bunch group, [8] enable
   * - 0x00804
     - ``CAL_TURN``
     - S
     - [15:0] modulus M (0 acts as 1), [31:16] turn K
   * - 0x00808
     - ``CAL_ENABLE``
     - S
     - [TW_PORTS-1:0] requester enables
   * - 0x00880
     - ``RO_CTRL``
     - S
     - [1:0] window W (0 to 2), [7:4] partition readout enables
   * - 0x00884
     - ``RO_STATUS``
     - RO
     - [4:0] records queued, [14:8] slots used, [16] readout busy
   * - 0x00900
     - ``FREQ_GATE``
     - RW
     - [23:0] gate N in crossings, reset 4096
   * - 0x00904
     - ``FREQ_COUNT``
     - RO
     - [31:0] reference cycles in the last gate
   * - 0x00908
     - ``FREQ_STATUS``
     - RO
     - [0] valid
   * - 0x0090C
     - ``BUSY_MON_CTRL``
     - RW
     - [4:0] k, interval 2^k crossings, reset 12
   * - 0x00980 + 4r
     - ``BUSY_FRACTION``
     - RO
     - [31:0] busy crossings of port r in the last interval
   * - 0x00A00 + 4c
     - ``HIST_SEL``
     - HISTOGRAM group
     - see the histogrammer
   * - 0x00B00
     - ``MON_STATUS``
     - RO
     - [0] closed_ready, [5:1] block records queued, [6] record_lost
   * - 0x00C00
     - ``SA_CTRL``
     - S
     - [0] slave (stand-alone)
   * - 0x00C04
     - ``SA_UPSTREAM``
     - RW
     - [11:0] upstream BCR crossing (stand-alone)
   * - 0x00C08
     - ``SA_BUSY_THRESH``
     - RW
     - [4:0] records, [14:8] slots, reset 0x5010 (stand-alone)
   * - 0x00C0C
     - ``SA_STATUS``
     - W1C
     - [0] missing, [1] malformed, [2] lock_lost, [3] dropped; read-only [8] slave, [9] locked, [10]
       busy_out, [11] threshold_busy (stand-alone)
   * - 0x00C10
     - ``SA_UP_ERRORS``
     - RO
     - [15:0] missing words, [31:16] malformed crossings, saturating (stand-alone)
   * - 0x00C14
     - ``SA_UP_DROPPED``
     - RO
     - [31:0] upstream L1As dropped, wrapping (stand-alone)
   * - 0x00C20
     - ``SA_PATTERN_CTRL``
     - S
     - [0] enable, [1] loop, [15:8] ports (stand-alone)
   * - 0x00C24
     - ``SA_PATTERN_RANGE``
     - S
     - [11:0] start crossing, [24:16] length (stand-alone)
   * - 0x00D00
     - ``HOT_CTRL``
     - PRESCALE group
     - [0] enable, [7:4] empty group G, [11:8] shift k, [15:12] window m (2^m orbits)
   * - 0x00D80 + 4w
     - ``HOT_FLAG``
     - W1C
     - [31:0] flags of items 32w to 32w+31, w below ceil(ITEMS/32)
   * - 0x00E00 + 4w
     - ``HOT_MASK``
     - RO
     - [31:0] raised items 32w to 32w+31 of the current block, w below ceil(ITEMS/32)
   * - 0x10000 + 4(8t+k)
     - ``TERM_SELECT``
     - table
     - [8:0] select index k of term t
   * - 0x20000 + 4(32t+w)
     - ``TERM_TABLE``
     - table
     - [7:0] entries 8w to 8w+7 of term t (bit j is entry 8w+j)
   * - 0x30000 + 4i
     - ``ITEM_TERMS``
     - table
     - [7:0] e0, [15:8] e1, [23:16] e2, [31:24] e3
   * - 0x31000 + 4i
     - ``ITEM_ENABLE``
     - table
     - [3:0] term enables
   * - 0x32000 + 4i
     - ``ITEM_BGMASK``
     - table
     - [15:0] bunch-group mask
   * - 0x33000 + 4i
     - ``ITEM_OUTPUT``
     - table
     - [1:0] partition, [2] enable, [15:8] trigger type
   * - 0x34000 + 4i
     - ``ITEM_PRESCALE``
     - table
     - [31:8] integer, [7:0] fraction
   * - 0x35000 + 4i
     - ``ITEM_PSMODE``
     - table
     - [0] deterministic
   * - 0x36000 + 4i
     - ``ITEM_CUT``
     - table, RO
     - [24:0] cut of the shadow prescale
   * - 0x37000 + 4i
     - ``HOT_THRESH``
     - table, one copy
     - [15:0] hot-item threshold of item i
   * - 0x40000 + 4n
     - ``BUNCH_GROUP``
     - table
     - [15:0] bits of crossing n, groups 0 to 15
   * - 0x50000 + 4(8k+p)
     - ``PATTERN``
     - table (stand-alone)
     - [31:0] bits of port p in pattern entry k

Host phases
-----------

Each table RAM is read by the trigger path in fixed phases and accessed by the host only in its own
host phases, so a host access never disturbs a trigger read. Flop tables are written in any phase.

.. list-table::
   :header-rows: 1

   * - table
     - storage
     - trigger reads
     - host phases
   * - term tables
     - 512 x 8 RAM per term lane
     - phases 2 to 9
     - 0, 1
   * - bunch-group maps
     - 7,128 x 16 RAM
     - phase 1
     - 5, 6
   * - term select, item tables, prescales, hot-item thresholds
     - flop arrays of 16 entries (8 for the thresholds)
     - one entry per slot
     - any

Calibration arbiter
-------------------

Each requester r has a 3-bit request ``cal_req_in[3r+2:3r]``, asynchronous. After the synchronizer it
is sampled at phase 0 of every locked crossing. The input level that the sample sees is taken as for
``busy_in``. A request of type t ≠ 0 is valid when two successive
samples are both t. A granted requester is ignored until its sample has been zero on two successive
crossings. For event n the arbiter grants at most one requester, when ``CAL_CTRL.enable`` is set,
bunch group ``CAL_CTRL.group`` is set for crossing n, and the orbit is a calibration turn: the orbit
count since the lock modulo ``CAL_TURN.modulus`` equals ``CAL_TURN.turn``. It grants the first valid
enabled requester at or after the round-robin pointer and moves the pointer past it. The request used
for event n is the one valid at the sample of local crossing n - 1. The grant sets calibration input
390 + q for event n, where q is the partition of port r, and the calibration field of port r for
event n.

Further rules:

- The orbit count of event n is the ``ORBIT_NUMBER`` of crossing n, a 32-bit number that wraps
  from 2^32 - 1 to 0. The turn follows it across the wrap, so with a modulus that does not divide
  2^32 the turns just before and after the wrap are fewer than M orbits apart. The arbiter prepares
  event n in crossing n - 1 with the flywheel prediction, so for the event of a re-lock crossing it
  uses the orbit count the flywheel predicted (the orbit count of crossing n - 1, plus one modulo
  2^32 when the predicted number of crossing n is 0). A turn K equal to or larger than the modulus
  never matches, so nothing is granted.
- The bunch-group bit is the one of the map word read for event n, from the bank active for event n.
  It is zero for the first two events after the crossing lock.
- ``CAL_CTRL``, ``CAL_TURN``, ``CAL_ENABLE`` and ``PORT_PARTITION`` are the active copies of event n's
  block. A requester whose enable is clear is never granted, and its request history is still kept.
- A requester whose port belongs to a partition the build does not have can be granted. Its timing
  port shows the type, and no calibration input is set.
- Only events are granted. At a core reset the pointer returns to requester 0, the sample history to
  zero, and every requester to the released state.
- A grant is made whatever the partition's veto. The calibration input then fires an item only
  where software has built an item on it.

Readout builder
---------------

Each L1A of a partition whose bit in ``RO_CTRL`` is set makes a record, sent on ``m_axis_*``
(``tdata[127:0]``, ``tvalid``, ``tready``, ``tlast``). A record is a header beat and, for each
crossing n - W to n + W of the window, 27 beats: beats 0 to 2 hold inputs 0 to 383 (bit j of the beat
k is input 128k + j), beats 3 to 10 hold the TBP vector, 11 to 18 TAP, 19 to 26 TAV (item 128k + j in
bit j of the k-th beat of the group, zero above ITEMS). ``tlast`` is on the last beat. The crossings of
a window are event crossings in time order, n - W first. The active copy of ``RO_CTRL`` keeps its
reset value 0 through block 0, the block that starts at the crossing lock, so every crossing of a
window is an event.

.. list-table::
   :header-rows: 1

   * - header bits
     - field
   * - 31:0
     - L1ID
   * - 43:32
     - crossing number
   * - 49:48
     - partition
   * - 51:50
     - window W
   * - 63:56
     - trigger type
   * - 95:64
     - block number
   * - 127:96
     - orbit number

The header of the L1A of event n in partition q holds the L1A's L1ID, the crossing, block and orbit
numbers of event n, and the trigger type of q for n. Other header bits are zero. ``RO_CTRL`` is a REGS
register: the window and the enables of a record are the active copies of the block of its L1A. A
window of 3 acts as 2.

Records leave in the order of their L1As, and partitions of one crossing in increasing order. The
queue holds 16 records and 80 crossings of data. ``tvalid`` is held with stable data until
``tready``. There is no gap rule: the builder may hold ``tvalid`` low between beats.

*Readout busy.* A record holds a queue entry from the crossing in which its L1A is known (local
crossing n + 3) until the handshake of its last beat, and it holds the crossing slots of its window
for the same time. The record of partition p is queued in phase 2 + p of that crossing and counts
in ``RO_STATUS`` from phase 3 + p. The used slots are the distinct crossings held by queued
records, so a crossing that lies in the windows of several queued records counts once, and none are
used when no record is queued. ``RO_STATUS.slots`` shows the used slots, and the header's W field
is the window in effect (a window of 3 reads 2).

A record being queued and the record whose last beat is handshaken in the same cycle never share a
crossing. The last beat of the record of event h comes after its header, which waits for the L1ID
of h, and after 27 data beats for each crossing of its window W_h. By then every record that can
share a crossing with it, of event h + W_h + 2 at the latest, has been queued.

Readout busy for the decision of event n, made in phase 9 of local crossing n + 2, is 1 when, with
every handshake up to and including the clock edge that ends phase 7 of that crossing taken into
account, fewer than PARTS queue entries are free. No other decision is in flight then, because the
records of event n - 1 are queued by phase 2 + PARTS of that crossing. Readout busy is exported to
the veto unit as veto source 1.

A record fits when its queue entry is free, and the slots need no busy term of their own. With at
least PARTS entries free at most 16 - PARTS records are queued, and they hold at most
5(16 - PARTS) crossings, so at least 5 PARTS of the 80 slots are free, which is never fewer than
the 2W + 1 that a record can take. A full queue of 16 records holds at most 80 crossings. The fit
is judged in the record's push cycle (phase 2 + p) on the queue as it stood at the start of that
cycle. So a record pushed into a full queue in the cycle in which the oldest record's last beat is
handshaken does not fit, although the queue holds 15 records after that cycle.

So in local mode, when every partition whose readout is enabled also sets
``PART_CTRL.readout_busy_en``, no record is ever lost, whatever ``tready`` does. An L1A whose record
does not fit makes no record: the record is dropped whole and ``STATUS.readout_overflow`` is set.
This happens when the partition does not enable readout busy, or in slave mode, where readout busy
cannot stop an upstream L1A and ``busy_out`` with its threshold keeps the queue from filling (see
the stand-alone build). ``RO_STATUS`` shows the queued records and the used slots as they stand,
and in bit 16 the readout busy of the last decision, which is held from phase 9 to phase 8 of the
next crossing.

A core reset empties the queue and drops the record being sent, which is not completed. The
stream has no start marker, so a sink that is not reset with the core must watch the core's
``rst_n`` and drop its open packet when it falls. The first record after the reset is that of the
first L1A after it.

Counters
--------

Counters are 48 bits, one set per block parity, read through the monitoring port.

.. list-table::
   :header-rows: 1

   * - index
     - counter
   * - 0 to 1,023
     - TBP of item i
   * - 1,024 to 2,047
     - TAP of item i
   * - 2,048 to 3,071
     - TAV of item i
   * - 3,072 to 3,471
     - crossings with input i set (0 to 399)
   * - 3,472 to 3,503
     - events whose decision busy sample (taken in local crossing n+2) has busy input r set
   * - 3,504 + 16q + k
     - partition q: k = 0 L1As, 1 events with tap_q, 2 events with veto_q (any source), 3 to 9 events
       with veto source k - 3 (table above); k = 10 to 15 read zero

Every counter counts events only, each event at most once, and every event of a block is counted in
that block's set exactly once, whatever the flush schedule. Counters that the build does not have
(items, inputs of absent ports, busy inputs and partitions beyond the build) read zero. Indices above
3,567 are unmapped.

*Sets and drain.* Each block parity has its own set. The events of a block reach the counter engine
over three crossings, so the engine changes over when the first event n0 of a new block has reached
it on its longest path: in local crossing n0 + 3 the set of the new block becomes the open set, the
set of the block that just closed becomes the closed set, and the drain of the closed set starts.
Until then the open set is still that of the closing block. The drain ends
once every event of the closing block has reached the set's RAM, within one flush pass: the drain
ends by local crossing n0 + 230 in the central build, n0 + 74 in the stand-alone build and n0 + 16
in the formal build. In the cycle it ends ``MON_STATUS.closed_ready`` and ``STATUS.closed_ready``
are set. ``MON_STATUS.closed_ready`` is cleared in the cycle the boundary queues the closing block's
record, so software that sees the record never reads the set of the block before it, and it is 0
after reset until the first drain ends. In the formal build the drain outlasts the decision point of
the first orbit, so a block there lasts at least two orbits. A read of the closed set while
``MON_STATUS.closed_ready`` is 0 is answered SLVERR with data zero. The next boundary is not decided
before the drain has ended (see the block sequencer). After a core reset the first boundary also
waits until the first flush pass of block 0 has ended, at most 240 crossings after the crossing
lock, so a set is never drained before its first pass has written every counter.

*Open set.* A read of the open set returns the value flushed so far in this block: never more than
the block's events up to the read, and zero for a counter the first flush pass of the block has not
reached. It never returns a count of an earlier block. A software read waits at most one crossing.

*Dead-time correction factor.* The correction factor of a block is the live fraction that
normalizes cross sections. Software computes it in two ways, which must agree within statistics:

- From item counts: for a luminosity item i of partition q, f = TAV_i / TAP_i.
- From per-bunch dead-time: with histogram channels holding, per crossing number b, the TAP of item
  i (a_b) and the veto of partition q with every source (v_b), and N the orbits of the block, f =
  sum over b of a_b (1 - v_b / N) / sum over b of a_b. This weights the live fraction of each bunch by
  its luminosity.

Histogrammer
------------

Each of 48 channels counts, per crossing number, the events of a block where its source is set.
``HIST_SEL`` of channel c: [2:0] kind (0 off, 1 TBP, 2 TAP, 3 TAV, 4 partition veto, 5 busy input),
[13:4] item index for kinds 1 to 3, partition for kind 4 (bits [5:4]) or busy input for kind 5 (bits
[8:4]), [22:16] veto source mask for kind 4. Bins are 32 bits. A bin not visited by any event of the
block reads zero.

- Kind 4 is set for event n when any veto source s of partition q with mask bit s set is set for n. A
  mask of zero never counts.
- Kind 5 uses the decision busy sample of event n, as the busy counters do.
- Kinds 6 and 7, an item index at or above ITEMS, a partition at or above PARTS and a busy input at or
  above TW_PORTS never count.
- The bin of event n is its crossing number. A bin is written for every event of the block whether a
  channel counts or not, so after a re-lock, an early or missing orbit pulse or a core reset a bin
  that no event of the block visited reads zero and a visited bin holds only this block's counts.
- ``HIST_SEL`` is in the HISTOGRAM group: the selection of a block is the active copy of its first
  event, and changes only at a boundary where the group swaps.
- Sets follow the counters: the histogram set of a block is closed together with its counter set,
  and ``MON_STATUS.closed_ready`` covers both. Software reads only the closed set.

Per-bunch TAV counts
--------------------

Every item has, in every block, one 32-bit bin per crossing number b (0 to ORBIT-1) that counts the
events of the block with crossing number b and the item's TAV set. Every TAV of every event is
counted, whatever the rate, so an item whose TAV is set on every crossing of a block gets one count
per orbit in each of its ORBIT bins. The sum over b of an item's bins equals its TAV counter of the
same block. Bins wrap at 2^32, which no block reaches in practice.

- Sets follow the counters: each block parity has its own set, the set of a block is closed together
  with its counter set, and ``MON_STATUS.closed_ready`` covers it. Counting never touches the closed
  set, which holds its block's counts until the set is opened again two blocks later. The open set
  cannot be read.
- A bin of a crossing number that no event of the block visited reads zero, so after a re-lock, an
  early or missing orbit pulse or a core reset a bin never holds counts of an earlier block. A
  crossing that is not an event (before the crossing lock) counts nothing.
- A core reset empties both sets: every bin reads zero until counted again. Table RAMs need no
  clearing for this.
- The bins are read through the monitoring port, item-major, so that a burst runs along the
  crossings of one item pair (see the monitoring port). At one beat per cycle a whole set takes
  ITEMS/2 x ORBIT beats, about ITEMS/20 orbits (51 orbits in the central build), so software reads
  the items it needs, or holds the next boundary with the release handshake (``LB_STATUS.unreleased``)
  until it has read the set.

Monitoring port
---------------

``s_axi_*`` is an AXI4 slave with a 25-bit byte address and 64-bit data (``awid``, ``awaddr``,
``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``,
``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``,
``arsize``, ``arburst``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``,
``rvalid``, ``rready``; IDs are 4 bits).

.. list-table::
   :header-rows: 1

   * - address
     - contents
   * - 0x000000 + 8k
     - counter k of the closed set, bits 47:0
   * - 0x010000 + 8k
     - counter k of the open set
   * - 0x020000, 0x020008
     - block-record queue, beats 0 and 1 of the oldest record
   * - 0x030000 + 8w
     - raised mask of the closed set's block, items 64w to 64w+63 (item 64w + j in bit j), w below
       ceil(ITEMS/64)
   * - 0x100000 + 8(24b + c)
     - closed histogram set, crossing b, channels 2c (bits 31:0) and 2c+1 (bits 63:32)
   * - 0x200000 + 8(12b + c)
     - packed view: crossing b, channels 4c to 4c+3 (channel 4c + j in bits 16j+15:16j), 16 bits each,
       saturating at 65,535
   * - 0x1000000 + 8(4096c + b)
     - closed per-bunch TAV set, crossing b, items 2c (bits 31:0) and 2c+1 (bits 63:32), c below
       ITEMS/2

- Reads accept INCR bursts of 1 to 256 beats with ``arsize`` 3. Bursts are served one at a time, in
  order, and a new read address is accepted after the last beat of the previous burst has been
  taken. Every beat carries ``rid`` = ``arid`` and ``rlast`` on the last beat. ``rvalid`` is held
  with stable data until ``rready``.
- Each beat is decoded on its own address (address bits 2:0 ignored), so a burst may run from one
  region into the next or into unmapped space. A beat is answered from the state at the time the
  port fetches it, which is before its handshake and after the address handshake of its burst. A
  beat at an unmapped address, a beat of a burst with another size or burst type, and a closed-set
  beat (counters, raised mask, histogram or per-bunch TAV bins) while ``MON_STATUS.closed_ready`` is 0 return SLVERR with data
  zero. Other beats return OKAY. Crossings b at or above ORBIT, and item pairs c at or above
  ITEMS/2, are unmapped. Beat addresses of a burst are formed modulo 2^25.
- Writes are refused: the address is accepted, every data beat up to ``wlast`` is taken, and one
  response with ``bid`` = ``awid`` and SLVERR follows. Nothing changes. Reads and writes proceed
  independently.
- While ``rst_n`` is low no ready or valid output of the port is high. A burst cut by a core reset
  gets no further beats, so a master that is not reset with the core must drop it.
- Block records: the boundary queues the closed block's record (number, first orbit, orbit count). A
  beat at 0x020000 returns [31:0] number and [63:32] first orbit of the oldest record, and a beat at
  0x020008 returns [31:0] orbit count and [32] raised (an item of the block was raised by the
  hot-item rule), and removes the record. An empty queue reads zero, with bit 63
  set in the beat at 0x020008. A beat at 0x020008 that follows a beat at 0x020000 in the same burst
  always belongs to the record that beat returned, or reads empty if that beat found the queue
  empty. So a burst of two beats at 0x020000 reads and removes one record. The queue holds 16
  records. A record that finds it full is dropped and sets ``MON_STATUS.record_lost``, which clears
  only at reset; a record that arrives in the cycle a full queue gives one up is kept. A core reset
  empties the queue. Software reads both beats of a record in one burst: a lone beat at 0x020008
  removes the oldest record, which may have arrived after an earlier beat at 0x020000 found the
  queue empty.

- Sequential beats of the per-bunch TAV region are served at about one beat per cycle while
  ``rready`` is high, unmapped beats of a burst included.
- *Reads at the change-over.* ``MON_STATUS.closed_ready`` clears in the cycle the boundary queues the
  closing block's record, before any closed set changes. A closed-set beat fetched before that cycle
  returns the block that closed at the previous boundary, and one fetched from that cycle until
  ``closed_ready`` is set again returns SLVERR with data zero. Once ``closed_ready`` is set, every
  closed-set beat returns the block that has just closed. A burst that the master stalls across a
  change-over can therefore return beats of two blocks. Software that reads a set in several bursts
  holds the boundary with the release handshake, so no change-over falls inside its reads.

``MON_STATUS``: [0] closed_ready, [5:1] block records queued, [6] record_lost.

Monitors
--------

The frequency meter counts ``ref_clk`` cycles over a gate of ``FREQ_GATE`` crossings and stores the
count in ``FREQ_COUNT``, setting ``FREQ_STATUS.valid`` and ``STATUS.freq_done``. Software computes
f = N x 100 MHz / count. The busy monitor counts the crossings with each synchronized busy input set
over back-to-back intervals of 2^k crossings and holds the last result in ``BUSY_FRACTION``.

- The reference counter runs on ``ref_clk`` and reaches the core in Gray code through a two-flop
  synchronizer. Gates follow back to back from the phase lock, each N crossings long, counted at
  phase 0 (a gate of 0 acts as 1). ``FREQ_GATE`` is read at phase 0 of the first crossing of each
  gate. The count of a
  gate is the difference of the synchronized reference counts at its start and end, so it is within
  one count of the true number of reference edges in the gate. At 40.08 MHz and a gate of 4,096
  crossings the count is about 10,219.
- A reference reset marks the gate in progress invalid: ``FREQ_STATUS.valid`` reads 0 from the
  reset until the first gate that starts after the reset has ended, and the gates that overlap the
  reset leave ``FREQ_COUNT`` unchanged. The reference reset reaches the core through a synchronizer,
  so a reset that ends or begins within 8 core cycles of a gate's start or end may or may not count
  as overlapping that gate. A core reset clears ``FREQ_COUNT`` and ``FREQ_STATUS.valid``,
  and the gates restart at the next phase lock. The reference counter keeps running through a core
  reset.
- The busy monitor counts, for each local crossing from the crossing lock on, the busy sample taken
  at phase 0 of that crossing (the sample the veto uses for the decision made in it). Intervals
  follow back to back from the crossing lock, the lock crossing's own sample included, and a
  re-lock does not restart them. k is
  read at phase 1 of the first crossing of each interval. At the end of an interval the counts of
  all ports are copied to ``BUSY_FRACTION`` together. They read zero until the first interval has
  ended, and a core reset clears them.

Stand-alone build
-----------------

The stand-alone build runs the same core at 256 items, one partition, 8 input ports and 8 timing
ports, each timing port with its busy input and calibration requester. Every register, table and
rule above holds for it at these sizes. It adds an SRAM pattern generator that can replace the
aligner output of chosen ports, and a slave mode in which an upstream processor's timing word sets
the crossing number, BCR, ECR and L1A. Its own busy goes back to the upstream processor on
``busy_out``.

Ports
~~~~~

The top ``gctp_standalone`` has the ports of the central build at the stand-alone widths, and three
more.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - description
   * - ``s_in_valid``, ``s_in_parity``
     - 8
     - as in the central build, ports 0 to 7
   * - ``s_in_data``, ``s_in_tag``
     - 256, 96
     - as in the central build, ports 0 to 7
   * - ``busy_in``, ``cal_req_in``
     - 8, 24
     - busy inputs and calibration requesters 0 to 7, asynchronous
   * - ``m_tw_data``
     - 128
     - timing words of ports 0 to 7
   * - ``s_tw_in_valid``
     - 1
     - upstream timing word strobe, at most one per crossing, at any phase, on ``clk``
   * - ``s_tw_in_data``
     - 16
     - upstream timing word, in the timing word format
   * - ``busy_out``
     - 1
     - busy returned to the upstream processor, from a flop on ``clk``

The other ports (clocks and resets, ``bc_strobe``, ``orbit_pulse``, ``m_tw_valid``, ``s_axil_*``,
``s_axi_*``, ``m_axis_*``, ``irq``) are those of the central build.

Stand-alone registers
~~~~~~~~~~~~~~~~~~~~~

The registers ``SA_CTRL`` to ``SA_PATTERN_RANGE`` (0x00C00 to 0x00C24) and the ``PATTERN`` table
are listed in the register map. They exist only in this build, and the central build answers them as
unmapped. They are served through the table path of the control port, so every access to them, read
or write, waits out the host hold window like a table access, and a write writes the whole word
whatever ``WSTRB`` says. A read returns the value the register held two cycles before ``RVALID``
first rises. Other addresses from 0x00C00 to 0x00CFF are unmapped.

``SA_STATUS`` bits 0 to 3 are set by their events and cleared by writing 1. An event in the same
cycle as the clear leaves the bit set. ``SA_CTRL``, ``SA_PATTERN_CTRL`` and ``SA_PATTERN_RANGE``
are REGS registers, and the ``PATTERN`` table swaps with the REGS group, so ``LB_ARM`` keeps its
seven groups. A core reset returns every stand-alone register to its reset value, empties the
upstream word stage and clears the upstream lock. The ``PATTERN`` contents survive a reset.

Pattern generator
~~~~~~~~~~~~~~~~~

The pattern table holds 256 entries in each bank. An entry is one crossing of 256 input bits, 32 per
port, and software writes its shadow bank word by word. For event n of a block whose active
``SA_PATTERN_CTRL.enable`` is set, each port p whose bit 8+p is set in ``SA_PATTERN_CTRL`` presents
the 32 bits of the current pattern entry, or zero while the generator is idle, instead of the
aligner output. These bits replace the port's bits after the aligner's error mask and
``ALIGN_MASK``. The aligner still checks and counts the port's words. Other ports are unchanged.
The terms, the input counters and the readout records all see the replaced bits.

The generator keeps a running flag and an entry number. For each event n, with x the crossing
number of n and L the length (0 acts as 1, above 256 as 256):

- At the first event of a block where the REGS group swaps, the running flag is cleared before the
  event is processed.
- When the generator is enabled and x equals S, entry 0 is presented and the generator runs, with
  entry 1 next. A start crossing at or above ORBIT never matches.
- Otherwise, while it runs, the next entry k is presented. After entry L-1 the generator goes back
  to entry 0 when ``loop`` is set, and stops otherwise.
- While it is stopped, the replaced ports present zero.

While ``SA_PATTERN_CTRL.enable`` is clear no port is replaced.

So without ``loop`` the L entries are played once per orbit from crossing S, and with ``loop`` they
repeat back to back and restart at S in every orbit. A length that does not divide ORBIT is cut
short at S. The generator prepares event n in local crossing n-1 with the flywheel prediction, as
the aligner does, so the event of the crossing lock and the re-lock crossing are handled with the
numbers those crossings would have had, and the event of the crossing lock is always idle.

A new pattern, an enable, a port mask and a range take effect together, at the first event of a
block where the REGS group swaps. The generator reads the entry of event n from the bank that is
active for event n. The pattern RAM is read by the trigger path in phase 2 and accessed by the host
in phases 5 and 6. A host write reads the row of its entry in phase 5 and writes it back in phase 6.
Before the phase lock the host is served at once. Table addresses from 0x52000 to 0x5FFFF are
unmapped.

Slave mode
~~~~~~~~~~

The processor is in slave mode for event n when the active ``SA_CTRL.slave`` of n's block is set.
``SA_CTRL.slave`` takes effect at a boundary where the REGS group swaps, like every S register,
except that while the crossing counter is not locked the written value is used at once, so a
processor that has no orbit pulse of its own can be put in slave mode after reset.

*Upstream words.* An upstream word that arrives during local crossing c (any phase) belongs to
local event c-1. A word carries the upstream processor's decision for one of its events, and the
slave processor numbers its own events so that they match (see BCR below). The word of event n is
used when n is decided, in local crossing n+2. Each crossing can bring one word:

- A local crossing after the phase lock in which no word arrives is a *missing word*. It loses the
  upstream lock. When its event is an event in slave mode it also counts in ``SA_UP_ERRORS`` and
  sets ``SA_STATUS.missing``.
- A second word in one crossing is dropped, and a word whose L1A bit is 0 and trigger type is not 0
  is ignored. The event of an ignored word is treated like one with an all-zero word, and the lock
  does not change. A crossing with either is *malformed*. When its event is an event in slave mode
  it counts once in ``SA_UP_ERRORS`` and sets ``SA_STATUS.malformed``.
- The partition and calibration fields of an upstream word are not used.

*BCR and the crossing counter.* ``SA_UPSTREAM`` gives B, the crossing number that the upstream
processor sends its BCR on (its ``BCR_CTRL.crossing``, with periodic BCR). Values at or above ORBIT
act as 0. The slave interface makes its own orbit pulse from every upstream BCR, whether or not it
is locked: the BCR of event n means that event n is numbered B, so the pulse is placed in the next
local crossing that must then be numbered 0, which is local crossing c + d for a word presented in
local crossing c = n+2, with d = (ORBIT - 2 - B) mod ORBIT, and d = ORBIT when that is 0. A word
takes its d from the ``SA_UPSTREAM`` value held in phase 0 of crossing c. Every BCR word gets its
own pulse and leaves the pulses of earlier words pending, so a stray BCR adds a pulse and never
takes one away, and up to ORBIT pulses can be pending. With one B the pulses come in the order of
their words. Pulses of two words that fall in one local crossing, which needs a change of
``SA_UPSTREAM`` between the words, make one pulse. A core reset drops every pending pulse. In slave
mode the crossing counter takes this pulse instead of ``orbit_pulse``, under every rule of the phase
and crossing lock (flywheel, early and missing orbits, re-lock with ``TIM_CTRL.relock_count``). The
pulse of the first upstream BCR therefore locks the crossing counter up to one orbit later, and
every count, histogram bin, record and timing word follows the upstream numbering.

*Upstream lock.* The slave interface is locked once a BCR word arrives for an event that the
crossing counter numbers B. It loses the lock on a missing word, and on a BCR word for an event with
another number or for a crossing that is not an event. A loss sets ``SA_STATUS.lock_lost``. A later
BCR word with the right number locks it again. The lock is tracked in both modes and shown in
``SA_STATUS``.

*Decision.* For an event n in slave mode, with the word of n applied after its own lock update:

- when locked, the L1A of n is the word's L1A bit and the trigger type is the word's trigger type;
- when not locked, or for a word that is missing or ignored, the L1A of n is 0;
- an upstream L1A that is not used (not locked, or n is not an event) counts in ``SA_UP_DROPPED``
  and sets ``SA_STATUS.dropped``;
- the local veto sources are formed and counted as in local mode, but they do not stop the upstream
  L1A; TAV of an item is its TAP AND the L1A;
- simple dead-time and the leaky buckets take the upstream L1As as their L1As.

Because the local veto does not stop an upstream L1A, the dead-time correction factor from per-bunch
dead-time does not give the live fraction of a block in slave mode, and the two ways of computing it
agree only in local mode. The factor from item counts (TAV over TAP) gives the fraction of an
item's TAP events that got an upstream L1A.

*ECR, BCR and L1ID.* In slave mode the BCR and ECR fields of the timing word of event n are the BCR
and ECR bits of n's upstream word, when locked, and zero otherwise. The ECR of n resets the event
count of the partition and increments its ECR count by the L1ID rule, so an L1A on the ECR crossing
gets the new ECR count and event count 0, and the L1IDs of the records follow the upstream
processor's. The local BCR and ECR generators keep running, their requests are taken and cleared as
in local mode, but their BCRs, ECRs and guard windows are not used for events in slave mode.

*Mode change.* A change between local and slave mode at a boundary applies to every event of the new
block: decision, timing word fields and ECR. The crossing counter takes its orbit pulse from the new
source from local crossing 1 of the new block on. When the two sources do not agree on crossing 0,
the pulses of the new source are early orbits, and the counter re-locks to them by the re-lock rule,
with the orbit-error busy held as usual.

busy_out
~~~~~~~~

``busy_out`` is high when any of these holds, and changes one cycle after its cause:

- the veto of partition 0 for the last decided event (any veto source, as enabled). The veto of
  event n is the cause from phase 0 of local crossing n+3 up to phase 9, so ``busy_out`` shows it
  from phase 1 of crossing n+3 to phase 0 of crossing n+4;
- *threshold busy*: fewer than ``SA_BUSY_THRESH.records`` records or fewer than
  ``SA_BUSY_THRESH.slots`` crossing slots of the readout builder are free, counted in the same cycle
  as ``RO_STATUS`` counts them. The free slots are 80 less the used slots of the readout builder
  (the distinct crossings held by queued records), so all 80 are free when no record is queued;
- slave mode is active in the current crossing and the upstream is not locked. The upstream lock
  after the word of event n holds from phase 2 of local crossing n+2, and the active mode of
  crossing c from phase 2 of crossing c.

It is set by the first clock edge of a core reset and stays high until the phase lock: it falls,
unless another cause holds it, in the second cycle after the first ``bc_strobe``. It is driven in
local mode too. Before the crossing lock, a write of ``SA_CTRL.slave`` takes effect at once, in the
cycle its write response is first presented, and ``busy_out`` follows one cycle later.

In slave mode the readout builder's own reserve cannot stop an upstream L1A, so the threshold must
cover the L1As that the upstream processor can still send after ``busy_out`` rises. Let Lt be the
link delay from the upstream ``m_tw_valid`` to ``s_tw_in_valid`` here and Lb the delay from
``busy_out`` to the upstream ``busy_in``, both in core cycles. For an upstream processor of this
design the L1As still sent come from at most R upstream event crossings, with

    R = 12 + ceil((Lt + Lb) / 10)

which counts six crossings from its decision to its timing word, up to two for its busy
synchronizer and sample, three here from the word to the record, one crossing of margin, and both
links. No record is lost when ``SA_BUSY_THRESH.records`` ≥ R + 1, whatever the upstream L1A rate
and ``m_axis_tready``. Records are queued one per cycle, so when the threshold busy rises at least
R entries are free for the R L1As still to come. Because the queue holds 16 records, this covers
Lt + Lb up to 30 cycles at one upstream L1A per crossing. With upstream simple dead-time D, R
shrinks to the number of L1As that fit in R crossings.

A record needs only a free entry, and 16 records hold at most 80 crossings, so the slot threshold
is not needed to keep records. A slot threshold of R + 2W + 1 or more still leaves room, when it
raises the busy, for the windows of the R L1As still to come. They come from the R consecutive
crossings after the L1A whose record raised it, so their windows hold at most R + 2W crossings, of
which that record already holds 2W, and that record took at most 2W + 1 of the free slots.

A threshold set too small loses records: the L1A that finds no free entry makes no record and
sets ``STATUS.readout_overflow``, and its timing word, counts and L1ID are kept.
