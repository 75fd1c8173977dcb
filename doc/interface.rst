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

ITEMS and TERMS are multiples of 8. With L = ITEMS/8 item lanes and M = TERMS/8 term lanes, item i
is formed in slot i div L and lane i mod L, and term t in slot t div M and lane t mod M.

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
banks read zero after reset, so no item fires until software has configured it. While ``rst_n`` is
low no port accepts a transfer: the AXI ready outputs are low, ``s_axi*`` and ``s_axil*`` responses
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
- A re-lock is not taken while a block boundary is decided and not yet taken (see the block
  sequencer), nor in the decision cycle itself; the pulse is then counted as early only, and the
  candidate keeps its count, so the next pulse at that phase re-locks.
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
have had without the re-lock. The bunch-group bits of the first two events after the crossing lock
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
  number. The offset is 0 to 2·ORBIT-1 (an offset of ORBIT or more acts as the offset less ORBIT).
- *Parity*: as above.

Each error of an event crossing, and each overrun in a locked crossing, is counted per port (16-bit
counters that stop at 65,535) and sets the port's bit in ``ALIGN_ERRFLAGS`` and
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
term[e_k] over the enabled k. An item with no enabled term is 0.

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
is lost. The periodic count: when ``ECR_CTRL.periodic`` is written from 0 to 1 the
count is set to 0. At each orbit decision while periodic is set, an ECR is due if the count is 0, and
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
numbered 0 starts a new block. A boundary is decided when the block is due and the previous closed
block has been released (or no block has closed since reset). The block is due when a close request is
pending (``LB_CMD.close``) or when ``LB_CTRL.auto`` is set and the block already holds
``LB_ORBITS`` orbits counting the current one (a value of 0 acts as 1). Every orbit that starts in
the block counts, also one started by a re-lock or one with a missing pulse. A due block that waits
for release sets ``LB_STATUS.waiting`` and, at every such decision point, ``STATUS.boundary_waiting``,
and is decided at the first decision point after the release.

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
included. Writes to shadowed registers (also ``HIST_SEL`` and ``PS_SEED``), to tables, to ``LB_ARM`` and
to ``LB_CMD`` are held in the window, and so are table reads. The control port checks the window in the cycle
before it carries out an access: the cycle before ``BVALID`` rises for a register write, the cycle
before the table access starts for a table access. A held access is carried out after the window. So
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
     - ``ITEM_PRESCALE``, ``ITEM_PSMODE`` (with the cuts), ``PS_SEED``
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
  register held in the cycle before ``RVALID`` is first high.
- A write is taken in when the later of its address and data handshakes is done. Only one write and
  one read are open at a time: a new address is accepted once the previous response has been taken. A
  read that arrives behind a held write waits for it.
- ``WSTRB`` is honoured per byte for registers. Table writes write the whole word.
- A read of an unmapped address returns SLVERR with data 0. A write to an unmapped or read-only
  address returns SLVERR and changes nothing. Table addresses beyond the build's items or terms are
  unmapped.
- Table accesses are performed in the table's host phases and answered when done, after at most two
  crossings outside the hold window. The ``ITEM_PRESCALE`` write is answered after its cut is computed.

``irq`` is a level output: the OR of ``STATUS`` AND ``IRQ_MASK``, with no lag. An event in the same
cycle as a write of 1 to clear its ``STATUS`` or ``ALIGN_ERRFLAGS`` bit leaves the bit set. A hardware
clear of ``LB_ARM`` bits wins over a write in the same cycle.

Register map
------------

Access: RO read-only, RW read-write, W1C write 1 to clear, W1S write 1 to set (reads as given), S
shadowed (RW, takes effect at a REGS swap). Reset values are 0 unless given. Fields not listed read
0 and ignore writes. For indexed registers the address is the base plus the stride times the index.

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
       block_closed, [6] boundary_waiting, [7] readout_overflow, [8] freq_done
   * - 0x0000C
     - ``IRQ_MASK``
     - RW
     - [8:0] as STATUS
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
     - [11:0] crossing number of the current local crossing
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
     - [31:0] seed of prescaler lane l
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
     - [4:0] records queued, [6:0] at [14:8] slots used, [16] readout busy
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
     - [0] closed set drained, [5:1] block records queued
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
   * - 0x40000 + 4n
     - ``BUNCH_GROUP``
     - table
     - [15:0] bits of crossing n, groups 0 to 15
   * - 0x50000 + 4w
     - ``PATTERN``
     - table (stand-alone)
     - pattern generator words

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
   * - term select, item tables, prescales
     - flop arrays of 16 entries
     - one entry per slot
     - any

Calibration arbiter
-------------------

Each requester r has a 3-bit request ``cal_req_in[3r+2:3r]``, asynchronous. After the synchronizer it
is sampled at phase 0 of every locked crossing. A request of type t ≠ 0 is valid when two successive
samples are both t. A granted requester is ignored until its sample has been zero on two successive
crossings. For event n the arbiter grants at most one requester, when ``CAL_CTRL.enable`` is set,
bunch group ``CAL_CTRL.group`` is set for crossing n, and the orbit is a calibration turn: the orbit
count since the lock modulo ``CAL_TURN.modulus`` equals ``CAL_TURN.turn``. It grants the first valid
enabled requester at or after the round-robin pointer and moves the pointer past it. The request used
for event n is the one valid at the sample of local crossing n - 1. The grant sets calibration input
390 + q for event n, where q is the partition of port r, and the calibration field of port r for
event n.

Readout builder
---------------

Each L1A of a partition whose bit in ``RO_CTRL`` is set makes a record, sent on ``m_axis_*``
(``tdata[127:0]``, ``tvalid``, ``tready``, ``tlast``). A record is a header beat and, for each
crossing n - W to n + W of the window, 27 beats: beats 0 to 2 hold inputs 0 to 383 (bit j of the beat
k is input 128k + j), beats 3 to 10 hold the TBP vector, 11 to 18 TAP, 19 to 26 TAV (item 128k + j in
bit j of the k-th beat of the group, zero above ITEMS). ``tlast`` is on the last beat.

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

Records leave in the order of their L1As, and partitions of one crossing in increasing order. The
queue holds 16 records and 80 crossings of data. ``tvalid`` is held with stable data until
``tready``. Readout busy is raised while the free records or free crossing slots are fewer than those
the L1As already decided can need. No record is lost or duplicated.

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

Every event of a block is counted in that block's set exactly once, whatever the flush schedule.

The dead-time correction factor of a block is the live fraction that normalizes cross sections.
Software computes it in two ways, which must agree within statistics:

- From item counts: for a luminosity item i of partition q, f = TAV_i / TAP_i.
- From per-bunch dead-time: with histogram channels holding, per crossing number b, the TAP of item
  i (a_b) and the veto of partition q (v_b), and N the orbits of the block, f = sum over b of
  a_b (1 - v_b / N) / sum over b of a_b. This weights the live fraction of each bunch by its
  luminosity. A
read of the open set returns the value flushed so far in this block, and zero for a counter the first
flush pass of the block has not reached. A software read waits at most one crossing.

Histogrammer
------------

Each of 48 channels counts, per crossing number, the events of a block where its source is set.
``HIST_SEL`` of channel c: [2:0] kind (0 off, 1 TBP, 2 TAP, 3 TAV, 4 partition veto, 5 busy input),
[13:4] item index for kinds 1 to 3, partition for kind 4 (bits [5:4]) or busy input for kind 5 (bits
[8:4]), [22:16] veto source mask for kind 4. Bins are 32 bits. A bin not visited by any event of the
block reads zero.

Monitoring port
---------------

``s_axi_*`` is an AXI4 slave with a 24-bit byte address and 64-bit data. Reads accept INCR bursts of
up to 256 beats; writes are answered SLVERR.

.. list-table::
   :header-rows: 1

   * - address
     - contents
   * - 0x000000 + 8k
     - counter k of the closed set, bits 47:0
   * - 0x010000 + 8k
     - counter k of the open set
   * - 0x020000
     - block-record queue: a read of two beats pops one record (beat 0: [31:0] number, [63:32] first
       orbit; beat 1: [31:0] orbit count); an empty queue reads zero with bit 63 of beat 1 set
   * - 0x100000 + 8(24b + c)
     - closed histogram set, crossing b, channels 2c (bits 31:0) and 2c+1 (bits 63:32)
   * - 0x200000 + 8(12b + c)
     - packed view: crossing b, channels 4c to 4c+3, 16 bits each, saturating at 65,535

Monitors
--------

The frequency meter counts ``ref_clk`` cycles over a gate of ``FREQ_GATE`` crossings and stores the
count in ``FREQ_COUNT``, setting ``FREQ_STATUS.valid`` and ``STATUS.freq_done``. Software computes
f = N x 100 MHz / count. The busy monitor counts the crossings with each synchronized busy input set
over back-to-back intervals of 2^k crossings and holds the last result in ``BUSY_FRACTION``.

Stand-alone build
-----------------

The stand-alone build has 256 items, one partition, 8 input ports and 8 timing ports with their busy
and calibration inputs, and the same registers. It adds an SRAM pattern generator that can replace
the aligner inputs, and a slave mode.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``s_tw_in_valid``
     - in
     - upstream timing word strobe, once per crossing
   * - ``s_tw_in_data[15:0]``
     - in
     - upstream timing word, same format as the timing word
   * - ``busy_out``
     - out
     - OR of this processor's busy

In slave mode the crossing, BCR, ECR and L1A come from the upstream word: the upstream BCR locks the
crossing counter, the upstream L1A replaces the local decision, and ``busy_out`` is raised while the
local veto sources or the readout queue threshold (a programmable number of free records and slots,
covering the full round trip to the upstream processor) are active.
