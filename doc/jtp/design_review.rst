Design review
=============

The plan of the jet trigger processor was reviewed before design work by a
reviewer who had only the requirements, the plan and the parts of the readout
engine's plan that it reuses. The specification was then worked through
against the same kind of cases before the units were written. Each finding
gives the failing case, its severity, the fix that the design carries and the
test that covers it. Tests are in ``dv/jtp/tests`` and run in ``make test``.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Link 0 with d = 0 loses the frame of crossing k. The missing row of k
       and the frame of k + 1 then meet in one cycle, which is also link 0's
       processing read, and a one-row write register loses one of them.
     - high
     - Rows are written when the strobe closes the interval, one row a link
       a crossing, so a missing row and a frame never meet. The row waits in
       a write register until the first cycle that is not the link's
       processing read, and that read takes a row still waiting from the
       register.
     - ``test_jtp_top_links::test_links[write_buffer]``,
       ``test_jtp_top_links::test_write_buffer_8_links``
   * - 2
     - The DAQ stalls about 500 crossings. The head accept is at age
       509 7/8 when FIFO room appears, and links 14 and 15 are read after
       their slot has been overwritten by a newer crossing.
     - high
     - Entries expire at the ring's reach less eight crossings (504), and an
       assertion checks that every readout ring read is made before its
       entry's crossing is 504 crossings old (see 11).
     - ``test_jtp_top_expiry::test_expiry_ages``,
       ``test_jtp_top_accepts::test_accepts[ring_reach]``
   * - 3
     - A masked tower stuck at 1023, or a quarantined link sending 1023,
       keeps its saturation bit and forces every window around it to full
       scale on every crossing.
     - high
     - A tower is saturated only when its raw value is 1023 and it was not
       zeroed.
     - ``test_jtp_top_processing::test_processing[stuck_next_to_deposits]``,
       ``[flooded_link]``, ``[disabled_link]`` and ``[masked_towers]``,
       ``test_jtp_algo_model::test_masked_and_unused_full_scale_towers_vanish``
   * - 4
     - An accept soon after reset names a crossing whose slot was never
       written. A modular test serves stale data, and a test since reset
       waits until expiry and blocks every later accept.
     - high
     - An accept for a crossing before the first crossing processed since
       reset or since the global enable is expired at once.
     - ``test_jtp_top_accepts::test_accepts[first_processed]``
   * - 5
     - An early strobe at cycle 5 of a crossing's processing leaves the
       sorter waiting for column pairs that never come, and the next
       crossing merges into the same lists.
     - medium
     - A crossing whose next strobe comes fewer than eight cycles after its
       own is cut. Its record is written invalid at the fixed time with no
       real-time words, and the first column pair of every crossing starts
       fresh lists.
     - ``test_jtp_top_timing::test_timing[irregular_strobes]``

Review of the specification
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 6
     - Strobes in two consecutive cycles give links 0 and 1 a processing read
       in every cycle, so their row write never finds a free cycle and the
       next row overwrites it.
     - high
     - A strobe in the cycle after a taken strobe is ignored and counted as a
       timing error.
     - ``test_jtp_top_timing::test_timing[strobe_pairs]``
   * - 7
     - A bank swapped away from is written at once, while crossings that use
       it are still in the processing path, so one crossing sees settings from
       two writes.
     - high
     - Bank writes are refused while the bank is active, while a swap is
       armed, and for 32 cycles after the strobe that swapped away from it.
     - ``test_jtp_top_banks::test_banks[swap_under_traffic]``,
       ``test_jtp_regs_unit`` (writes completing 31 and 32 cycles after the
       swap)
   * - 8
     - The global enable is cleared with accepts queued for crossings whose
       processing has not started. Processing stops, their records are never
       written and the readout waits for them forever.
     - high
     - Clearing the enable expires every queued entry whose processing has
       not started.
     - ``test_jtp_top_accepts::test_accepts[first_processed]``
   * - 9
     - Tower readout of a link that is disabled or quarantined ships a row
       that may predate an enable or a delay change, or was never written
       since reset.
     - medium
     - Tower words of links in the record's inactive-link mask, and of
       invalid records, carry zero towers and status.
     - ``test_jtp_top_links::test_links[quarantine_and_rejoin]``,
       ``test_jtp_top_random::test_random``, both with tower readout
   * - 10
     - The alignment latency changed while processing runs skips or repeats
       crossings, so a skipped crossing's slot holds a record 512 crossings
       old.
     - high
     - ``ALIGN`` is refused while the global enable is set and whenever an
       enabled link's delay is not below it, and accepts before the first
       crossing processed since the enable expire.
     - ``test_jtp_top_registers::test_registers[refusals]``,
       ``test_jtp_top_accepts::test_accepts[first_processed]``
   * - 11
     - The error limit is written below the score of an active link whose
       clean run already reaches the rejoin count. The next clean strobe
       raises the score cause, and the specification did not say whether the
       rejoin test of that strobe sees the new quarantine. The link ingress
       kept the link quarantined for one crossing, zeroing a healthy link,
       while the model rejoined it at once.
     - low
     - The rejoin is judged after the score and the causes of the same
       strobe, so the link rejoins at that strobe and the entry is counted.
     - ``test_jtp_findings::test_findings[limit_below_score_meets_rejoin]``
   * - 12
     - An entry 503 crossings old is taken with tower readout, and the
       strobes then come two cycles apart, each counted as a timing error.
       They close the last eight crossings of the ring's reach in 16 cycles,
       while the reads of the fragment take up to 64, and links read late
       return rows of the crossing 512 later.
     - high
     - An entry that expires while ring reads of its fragment remain stops
       them. The words already written to the output FIFO are discarded by
       rewinding its write pointer, and the entry gives the expired fragment.
     - ``test_jtp_top_expiry::test_early_strobes_at_reach``,
       ``test_jtp_readout_unit`` (``expiry_during_reads``)
   * - 13
     - ``ALIGN`` is raised from 4 to 12 during a disable of two crossings.
       The strobes after the enable start again the crossings processed just
       before the disable, so each gets a second record and a second set of
       real-time words out of crossing order, and a fragment ships whichever
       record the ring holds at its take. Row 10 covers a change only while
       the enable is set.
     - high
     - A strobe starts no processing for a crossing at or before the one
       started last, compared by the strobes taken since so the test never
       wraps. The first crossing processed since the enable is the next one,
       and accepts before it expire. Assertions check that the started
       crossing only moves forward and that the readout sees records written
       in crossing order.
     - ``test_jtp_findings::test_raised_alignment_reprocesses``,
       ``test_jtp_top_realign``,
       ``test_jtp_front_unit::test_jtp_timing`` (``ALIGN`` from 3 to 14)
   * - 14
     - A swap is made at the strobe of cycle s, and a write of ``SWAP_CTRL``
       with bit 0 set completes in cycle s + 1. The swap reaches the
       registers one cycle after its strobe, where its clear took priority
       over the write, so the arm was lost and no second swap was made one
       orbit later.
     - medium
     - An arm written in the cycle in which the swap reaches the registers
       wins over the swap's clear, and an assertion checks that the arm drops
       with every swap that meets no such write.
     - ``test_jtp_top_collisions::test_writes_near_swap[arm-1]``

Review of the jet position and joining rules
--------------------------------------------

The tie order of jets and the joining rule were changed after the block was
built, and both changes were reviewed from their text and the specification
alone before they were merged. Rows 15 and 16 are the faults that prompted the
changes, and rows 17 to 21 were found in the review.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A single tower at core position (c, r) gives nine equal E3 values.
       Ordered by position alone, its jet was placed at (c - 1, r - 1), and
       a deposit whose first such position lies in the environment gave no
       jet in this processor.
     - high
     - Equal E3 values are ordered by the prepared centre tower next, then by
       position. The window engine carries the tower-order bits of its
       cluster test into the jet compare, so no stage is added.
     - ``test_jtp_top_jet_position``,
       ``test_jtp_proc_unit`` (``proc_narrow_deposits``),
       ``test_jtp_algo_model``
   * - 16
     - A forced quarantine is held for more than 32,767 clean crossings and
       then released. K - A - S, taken as a signed 16-bit number, was
       negative, so the link stayed joining and unused for up to 32,768
       crossings.
     - medium
     - Each link keeps a join distance G that stops at 16. The joining bit is
       G < A, so no run length or counter wrap delays it.
     - ``test_jtp_front_unit`` (``ingress_long_quarantine``),
       ``test_jtp_model``, assertions in ``sch_jtp_link_ingress``
   * - 17
     - With the global enable clear and A = 1, link 0 is enabled with d = 0
       at K = 100 and its joining bit clears at the strobe that opens 102.
       ``ALIGN`` is written to 15 and the block enabled. The strobe that
       opens 103 processes crossing 88 and used rows 88 to 100, written
       before the enable.
     - high
     - The joining bit is set to G < A at every strobe with the A in force,
       so raising ``ALIGN`` sets it again until G reaches the new A. The link
       is first used for crossing 101.
     - ``test_jtp_top_joining`` (``align_raised_after_join``),
       ``test_jtp_front_unit`` (``ingress_align_raise``)
   * - 18
     - A delay-changing ``LINK_CTRL`` write completes in the cycle of a
       strobe. The text said both that the clean run is zero after that
       cycle and that the row closed by that strobe is the first to count.
     - medium
     - One outcome is stated: the strobe in the completing cycle counts its
       row under the new delay. The RTL already did this.
     - ``test_jtp_front_unit`` (delay writes at each offset),
       ``test_jtp_model``
   * - 19
     - ``LINK_CTRL`` is rewritten with the enable already set, for example
       to clear auto-rejoin. It could be read as an enable that restarts
       joining and drops the link for A - d + 1 crossings.
     - low
     - An enable is a change of the enable bit from 0 to 1, and d is the
       delay after that write.
     - ``test_jtp_top_joining`` (``link_ctrl_rewrites``),
       ``test_jtp_front_unit`` (``ingress_align_raise``)
   * - 20
     - A link is quarantined with auto-rejoin clear for 65,600 clean
       crossings. A wrapping clean run would rejoin it 192 crossings late
       with a join distance of 1 + d.
     - low
     - The clean run stops at 65,535, as the RTL already did, and the
       specification says so.
     - ``test_jtp_front_unit`` (``ingress_long_quarantine``), assertion in
       ``sch_jtp_link_ingress``
   * - 21
     - A 3 x 3 block of saturated towers is centred on (6, 5). Every window
       from (4, 3) to (8, 7) is saturated with E3 = 16383 and the nine block
       towers are all 1023, so the jet went to the corner (5, 4).
     - low
     - Jets are ordered by E3, then the unclamped S3, then the centre tower,
       then position.
     - ``test_jtp_top_jet_position``,
       ``test_jtp_proc_unit`` (``proc_saturated_block_centre``)

Busy timing
-----------

This fault was found by a directed run of the released design.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - ``ALIGN`` 15, output stopped, accepts 1 to 12 in the last cycle of
       consecutive crossings and the thirteenth in the strobe cycle of the
       next. ``busy_o`` rose two cycles after the thirteenth, and four more
       accepts within four crossings of it filled the queue, so the
       seventeenth was lost.
     - high
     - ``busy_o`` rises in the cycle after the accept that brings the queue
       to its busy level. The specification gives the trigger's allowance at
       a steady level as 16 less the queue busy level accepts from the rise
       of busy.
     - ``test_jtp_top_busy_allowance``, ``test_jtp_front_unit``
       (``timing_busy_allowance``), assertions in ``sch_jtp_timing``
