Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and a second set of
cases came from a later reading of the plan and the requirements. Each row gives the failing case, its
severity, what was done, and the test or run that covers it. "Not built" means the unit has not been
built yet: the rule is in the interface specification and the case is in the test plan.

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
     - not built (counter engine)
   * - The drain starts before the last events of the old block reach the counter engine, and their
       counts land two blocks later.
     - serious
     - The drain starts when the first event of the new block reaches the engine.
     - not built (counter engine)
   * - Bucket time stamps taken from the wrapping crossing number leak at the wrong time or never.
     - serious
     - Stamps from a free-running 17-bit count of event crossings.
     - ``veto`` and ``veto_long`` unit tests (N = 1 and 2 at W = 4,000 and 65,535), the veto proof
       (``make formal``), ``top_buckets``, ``top_long_windows``
   * - The first orbit of a histogram set assumes every bin is visited, so a re-lock or reset leaves
       stale bins.
     - serious
     - A written-this-block flag per bin and set.
     - not built (histogrammer)
   * - A zero xorshift seed fixes a lane at zero and every item of the lane accepts every TBP.
     - serious
     - Distinct nonzero reset seeds, a zero write replaced by a constant, an assertion on the state.
     - ``prescale_accuracy`` (zero seeds written), prescaler checker
   * - A whole block cannot be read through the 64-bit port when blocks are two orbits long.
     - serious
     - Packed view of four 16-bit bins per beat.
     - not built (monitoring port)
   * - The calibration arbiter needs the bunch-group bit before the RAM is read.
     - serious
     - The word of crossing n is read at local crossing n-2 and ``bg_bits_next`` is given to the
       arbiter.
     - ``bunch_group`` unit test (read ahead); grant placement not built (calibration arbiter)
   * - A read of the open counter set just after a boundary returns a value from two blocks earlier.
     - lesser
     - Zero for a counter the first pass has not reached.
     - not built (counter engine)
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
     - not built (histogrammer)
   * - Per-partition readout windows make queued slot ranges unordered.
     - lesser
     - One window for all partitions.
     - not built (readout builder)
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
     - not built (calibration arbiter)
   * - In slave mode readout busy rises too late for the upstream pipeline and records are lost.
     - serious
     - A programmable threshold on free records and slots covering the round trip drives
       ``busy_out``.
     - not built (stand-alone build)
   * - One held calibration request is granted on every calibration crossing.
     - serious
     - A granted requester is ignored until its request has been zero on two successive samples.
     - not built (calibration arbiter)
   * - Histogram bins not visited in a block after a re-lock read back counts of an older block.
     - serious
     - A bin not visited in the block reads zero in both views.
     - not built (histogrammer)
