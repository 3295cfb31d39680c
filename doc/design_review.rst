Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and it was read a second time against the
requirements. Each finding below gives the failing case, its severity, the fix
that the design carries and the test or run that covers it. A test named here
is in ``dv/tests`` and runs in ``make test`` unless the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A link's next event is granted before the packer knows the raw word
       count of the previous fragment, so raw words written behind the
       records would land in the next fragment's reserved words, and a
       credit check alone overflows a buffer that already holds records.
     - high
     - Separate record FIFO (header and records, reserved at grant) and raw
       FIFO (written only within credit and free space). The arbiter sends
       the header, the records, then the header's raw word count.
     - ``test_top_directed::test_raw_under_backpressure``, ``test_top_corner_build::test_full_raw_small_fifos``, ``test_output_unit`` (raw under backpressure)
   * - 2
     - A 16-bit clean-since crossing compared forever drops a rejoined link
       out of the live mask for half of every 65,536 crossings.
     - high
     - A joining bit gates the comparison and clears 1,024 crossings after
       the clean-since crossing (it first also cleared at the first accept
       that included the link, which row 29 removes).
     - ``test_top_health::test_rejoin_live_past_wrap``
   * - 3
     - A coefficient store in a pipeline bubble frees the a and b macro, but
       later groups of the same bank are still read by channels further down
       the pipeline.
     - high
     - Each bank in its own macros. Stores and loads only to an idle bank, or
       to either bank while disabled and drained.
     - ``test_top_review::test_bank_swap_in_traffic``
   * - 4
     - A link being fed counted as not eligible and lost its deficit, so a
       weight of two gave the same share as a weight of one.
     - high
     - The deficit clears only when the link has no complete event or is not
       active, and is kept, capped at one round, while the link is blocked.
     - ``test_scheduler_unit`` (two-to-one and mixed weights), ``test_top_health::test_scheduler_weights_twelve_links``, ``test_top_health::test_scheduler_weights``
   * - 5
     - One packer receives up to 18 buffer writes for a full-raw link event
       in 12 cycles while the next link event follows at once.
     - medium
     - Record and raw FIFOs each take fewer than one write a cycle, and a
       packer finishes one link event while it starts the next.
     - ``test_top_directed::test_full_raw_back_to_back``, ``test_top_corner_build::test_full_raw_small_fifos``, ``test_output_unit`` (full raw)
   * - 6
     - After reset the active bank has a zero count and would refuse every
       store, so it could never be loaded before triggers run.
     - high
     - While the global enable is clear and both counts are zero, both banks
       are idle.
     - ``test_top_regs::test_register_map_default`` and ``_smallest``, ``test_top_disable_drain::test_disable_with_events_in_flight``
   * - 7
     - A change of W while an event is queued gives links different window
       lengths and meets weights solved for another W. A change of arrival
       delay leaves rows that are never rewritten and are read as clean.
     - high
     - W and the window offset belong to each bank and change only at a swap.
       The arrival delay is writable only while the link is disabled or
       quarantined, and a write restarts the clean run.
     - ``test_top_review::test_bank_swap_in_traffic``, ``test_top_regs`` (delay rules)
   * - 8
     - An accept that waits more than 65,536 crossings wraps to a small age
       and escapes the window-lost check.
     - medium
     - Each queue entry gets a sticky expired bit when its window start
       passes the ring's reach.
     - ``test_top_review::test_long_stall``
   * - 9
     - One raw word a link event raises the 99.9th-percentile latency to about
       710 cycles, and full raw readout to about 2,400. No single 41 Gb/s port
       meets 640 cycles at full raw.
     - high
     - Raw data is charged against a per-link token bucket. The default credit
       and the channel occupancy of the rate measurement are stated in the
       specification. The target is unchanged.
     - ``test_top_targets::test_rate`` and ``test_full_raw`` (``make rate``); the latency target is missed (known issue)
   * - 10
     - A 16-bit amplitude, correction factor and corrected amplitude give up
       to 37 LSB of error on a 20-bit energy.
     - medium
     - The amplitude path is 32 bits, with wide products split into 16 x 16
       partial products over two stages.
     - ``test_filter_pipe::test_filter_accuracy`` (``make accuracy``)
   * - 11
     - A large output quantum lets newer fragments of one link pass older
       fragments of others, and an idle cycle between packets costs as much
       as an extra word a fragment.
     - medium
     - Quantum of one largest fragment, and prefetch so that ready packets
       leave back to back.
     - ``test_top_directed::test_packets_back_to_back``, ``test_output_unit`` (back to back)
   * - 12
     - Busy at six of eight slots rises about 11 times in 200,000 accepts at
       1 MHz, where the target is no busy.
     - medium
     - Per-link busy at an occupancy of ten (a full derandomizer and two
       accepts waiting) and accept-queue busy at twelve of sixteen entries.
     - ``test_top_review::test_accepts_lost``, ``test_top_health::test_busy_levels``, ``test_top_targets::test_rate`` (no busy crossing in 4,996 accepts)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - After a DAQ stall of 40,000 crossings a builder compares the window's
       last crossing modulo 2^16, sees it 25,536 crossings in the future and
       waits another 0.64 ms with busy high before it examines the expired
       bit.
     - medium
     - An expired or strobe-error entry does not wait for its rows. It gives a
       window-lost fragment as soon as a derandomizer slot is free.
     - ``test_top_review::test_stall_past_counter_half``
   * - 14
     - A link enabled with a new arrival delay is live at once, and windows
       that reach back over rows never written under the new delay send stale
       samples with clean flags.
     - high
     - Every enable is a join. The joining bit is set and the clean-since
       crossing is the first crossing whose row is written after the enable.
     - ``test_top_review::test_enable_with_new_delay``
   * - 15
     - A lost or extra strobe shifts the crossing numbering, so accepts that
       reach back across it read the wrong crossings with clean flags.
     - high
     - The crossing of an irregular strobe is recorded for 512 crossings, and
       every event whose window starts before it is window-lost and flagged
       strobe-error.
     - ``test_top_review::test_lost_and_extra_strobe``
   * - 16
     - The error score keeps rising in quarantine, so after a long outage the
       link either rejoins and is quarantined again at once or stays out for
       thousands of crossings after the clean count is met.
     - medium
     - The score saturates at the error limit and clears at the rejoin, so
       the clean run alone decides when the link comes back.
     - ``test_top_review::test_error_flood_rejoin``
   * - 17
     - The plan gave a valid phase for large negative amplitudes in one
       section and an invalid phase in another, so the phase and the corrected
       energy differed between readings.
     - medium
     - One rule: when u is not positive or is below the minimum amplitude,
       the phase is zero and invalid, and the correction uses a zero phase.
     - ``test_top_review::test_negative_and_small_pulses``, ``test_filter_pipe`` (corners)

Review of the scheduler release and the output order
----------------------------------------------------

Two targets were missed by the first design: the rate target, because per-link
deficit round robin at the output let fragments of later accepts pass a
waiting one, and the scheduler weights with few links, because a link was held
until its last channel had left the feeder. The plan was changed so that the
output sends the complete fragment of the oldest accept first, a link is
granted again to its own feeder once its rows are read, a delay write is
refused while the link still has events to build, and the output FIFOs move to
macros. The change was reviewed by one reviewer who had only the requirements
and the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - C = 12, W = 7, one link backlogged. Its next event is read into the
       load buffer of feeder p while p still sends the previous one. When the
       last channel of the previous event leaves, the link looks free for
       either feeder, and feeder q takes the event after next while the next
       one is still in p. Both packers then write the link's record FIFO in
       one cycle, raw words leave out of event order, and both charge one
       token bucket.
     - high
     - A per-link count of events in the feeders and the filter pipelines,
       and the feeder the link is bound to. The link is granted again to its
       own feeder once that feeder has read its rows, and to either feeder
       only when the count is zero.
     - Assertions in ``sch_top`` (no link has channels in two pipelines, no
       link FIFO has two writers in a cycle), ``test_top_regrant::test_one_link_two_pipelines``,
       ``test_scheduler_unit`` (bound feeder)
   * - 19
     - Weights 2, 1, 1, 1 at C = 6 and W = 5 on two pipelines. The feeders
       free alternately, the weight-2 link is bound to one of them and is
       skipped when the other frees, so the credit it keeps is never spent
       and its share stays 0.25 instead of 0.40.
     - medium
     - A link that waits only for its own feeder keeps its turn in the round,
       and a feeder that it cannot use goes to the next eligible link.
     - ``test_top_health::test_scheduler_weights`` (one pipeline, passes),
       ``test_top_regrant::test_weights_at_defaults`` (passes),
       ``test_top_regrant::test_weights_two_pipelines`` (passes since the
       change of row 24)
   * - 20
     - A link runs with D = 5, is disabled and drained, D is written to 2 and
       the link is enabled. The slots of three crossings are never rewritten,
       and accepts 100 crossings later have windows that cover them.
     - high
     - Already handled by the design: every enable is a join, with the
       clean-since crossing at the first crossing written after the enable.
       A delay write is now also refused while the link has events left to
       build.
     - ``test_top_delay::test_lower_delay_skips_rows``,
       ``test_top_delay::test_delay_write_with_queued_events``,
       ``test_top_regs::test_delay_write_quarantined``
   * - 21
     - A one-cycle choice among 16 head fragments by a 7-bit modular age,
       with a round-robin tie-break, takes 3.3 to 4.2 ns, over the 3.125 ns
       cycle.
     - medium
     - The pick is made in two registered stages over the current packet,
       a registered older-than matrix and then a registered winner.
     - ``make synth-unit-sch_out_arbiter`` (positive setup slack at the slow
       corner), ``test_top_order::test_short_packets_back_to_back``,
       ``test_output_unit`` (back-to-back packets)

Re-grant while the previous event is read
-----------------------------------------

A link was granted again only W + 5 cycles after its previous grant, because
the derandomizer showed a granted event until its feeder had read it. One
backlogged link could not keep its pipeline busy when W + 5 > C, and with
weights 2, 1, 1 and 1 on two pipelines the weight-2 link got 0.254 instead of
0.40. The derandomizer now shows the next complete event from the cycle after
a grant, and a link may hold a second grant on the feeder it is bound to while
the first is still read. The change was worked through the cases below before
it was taken.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - The record FIFO of a link has room for exactly one fragment. The link
       is picked in cycle t and again in t + 2. Record room reaches the
       scheduler three cycles after a reservation, so the second pick still
       sees room for one fragment, and both fragments are reserved.
     - high
     - While a reservation of the link is on its way, the link needs room for
       two fragments.
     - Assertion in ``sch_out_buffer`` (no reservation past the FIFO depth),
       the room check of ``test_scheduler_unit`` on every grant,
       ``test_top_regrant::test_one_link_streams_*`` (record FIFO filled,
       then released)
   * - 23
     - A link is picked in cycle t. The derandomizer registers the event it
       shows, so in t + 1 it still shows the event just taken, and a second
       pick in t + 1 would grant the same event twice.
     - high
     - A link sits out the cycle after its pick. Both candidates of the next
       shown event come from flops, so the take only selects.
     - Assertion in ``sch_scheduler`` (one event taken once),
       ``test_builder_unit`` (descriptor of every taken event),
       ``test_scheduler_unit`` (descriptor of every grant), formal proof of
       the scheduler
   * - 24
     - Weights 2, 1, 1 and 1, C = 6, W = 5, two pipelines. A backlogged link
       never leaves its pipeline, because its results drain for about 30
       cycles and a round lasts about 15. With links 0 and 2 on p, the free
       feeder q finds no link with credit and starts the next round, which
       cuts the unspent credit of links 0 and 2. The shares come out as
       0.36, 0.23, 0.23 and 0.18.
     - medium
     - While a round is open a free feeder is granted only to a link with
       credit and otherwise stays idle. Borrowing from the next round is
       removed, because in a burst of eight rounds one round of debt already
       moves a share by more than 5%. With these weights the pipelines then
       carry 5 of every 6 possible link events, which is listed in the known
       issues.
     - ``test_top_regrant::test_weights_two_pipelines``,
       ``test_scheduler_unit`` (few links on two pipelines)

Review of the RTL
-----------------

The RTL was read against this specification after the first full landing.
The rows below are the faults found, each with the test that was written from
its failing case.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - One pipeline, 12 accepts on adjacent crossings, so a backlog forms,
       and ``AMP_MIN`` is written from 8 to 0xFFFF after the last one. The
       pipelines compared u with the register as each channel reached the
       phase stage, so 232 of 288 records of the events accepted before the
       write came out phase-invalid with the uncorrected energy, and one
       event could mix both minimums.
     - medium
     - The minimum amplitude is a field of each coefficient bank. A bank
       follows ``AMP_MIN`` only while it is idle and holds it while any of
       its events is in flight, so a write reaches the events from the next
       swap on, and the pipelines take the minimum of each channel's bank.
     - ``test_top_findings::test_amp_min_after_accept``,
       ``test_top_banks::test_amp_min_by_bank``,
       ``test_filter_pipe`` (a different minimum in each bank), assertion in
       ``sch_top`` (a bank with events counted keeps its minimum)
   * - 26
     - Link 1 (D = 2) sends a frame with the frame-error flag, and a
       ``LINK_HEALTH`` write that raises the error weight from 16 to 64
       completes in the cycle of the strobe that closes that row. The row is
       closed one cycle after its strobe with control registered once, so it
       is scored 64 instead of 16, and a lowered limit quarantines the link
       one crossing early.
     - low
     - The error weight, error limit, stuck limit and rejoin count take a
       second register stage, like the arrival delay, so a write in a
       strobe's cycle reaches only rows closed by later strobes.
     - ``test_top_findings::test_health_write_meets_strobe``, assertion in
       ``sch_link_ingress`` (a close uses the fields of two cycles before)
   * - 27
     - W = 5. An accept in crossing 390 names its own crossing (window 388 to
       392), and the strobe of 391 comes 16 cycles late with its BCID two
       ahead. The rows of 391 and 392 are written in the new numbering, but
       the entry was marked only when it entered the queue, so all four
       fragments carry rows of two numberings with clean flags.
     - medium
     - An irregular strobe that opens crossing R gives every queued entry
       the smallest arrival delay D for which its window ends at or after
       R - D, because a link with delay D writes the rows from R - D on from
       later frames. A link whose delay reaches that value sends the event
       window-lost and strobe-error. Accepts still in the synchronizer's
       stages are marked as they are pushed. The specification states this
       reading.
     - ``test_top_findings::test_strobe_lost_while_window_open``,
       ``test_link_unit::test_trigger_sync`` (split delays of waiting
       entries), assertions in ``sch_accept_queue``
   * - 28
     - An accept in crossing 884 names crossing 376, so the first row of its
       window is read at an age of 509 crossings. Ten strobes one cycle apart
       follow, each taking the ring port, and the copy resumes after rows of
       its window have been overwritten by crossings 512 newer, which would
       be sent with clean flags.
     - medium
     - The event builder checks the age of every row before it requests it.
       A row more than 511 crossings old stops the copy, and the event is
       sent window-lost with its row flags clear, as the specification now
       states.
     - ``test_top_findings::test_fast_strobes_during_copy``,
       ``test_builder_unit`` (ring writes closer than eight cycles, each copy
       followed row by row), assertion in ``sch_event_builder`` (every row
       read is written and not yet overwritten)
   * - 29
     - Link 2 is enabled with its delay lowered from 5 to 3. The first accept
       after S includes it and cleared the joining bit, so the next accept,
       whose window starts four crossings before S, also included it and read
       rows written under the old delay with clean flags.
     - medium
     - The joining bit no longer clears at an accept. It clears when K - S_l
       reaches 1,024, after which every window that starts before S_l is
       expired and reads no row.
     - ``test_top_findings::test_older_window_after_join``, assertions in
       ``sch_trigger_sync`` (no joining link live before S_l) and
       ``sch_link_ingress`` (joining ends only by age)

Review of the rule changes for early accepts and rejoins
--------------------------------------------------------

The rules for accepts before the first strobe and for the rejoin test were
reviewed in the same way before they were merged, from their text and the
specification alone.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - Links are enabled and the block is enabled before the first strobe
       after reset. An accept before that strobe was queued with a window
       from crossing 0, flagged as an event ID jump and counted in
       ``EVID_MISMATCH``, and every link, still joining, was left out, so
       the DAQ saw no fragment for it.
     - medium
     - An accept before the first strobe is evaluated against no crossing.
       It is queued and counted, window-lost from the start, live for every
       active link without a joining check, and its event ID is not
       compared.
     - ``test_top_early_accepts`` (five cases),
       ``test_link_unit::test_trigger_sync_first_strobe``, assertions in
       ``sch_trigger_sync`` and ``sch_accept_queue``
   * - 31
     - Four links are enabled before the first strobe with good frames from
       then on. The first strobe closed an interval that never had a frame,
       wrote a missing row and scored it, so every link read ``ERRORS`` = 1
       and a score of 16.
     - low
     - The first strobe after reset closes no interval. It writes no row
       and counts nothing in the score, ``ERRORS``, the clean run or the
       stuck count.
     - ``test_link_unit::test_link_first_strobe``, ``test_top_early_accepts``
   * - 32
     - The rejoin count of a quarantined link is lowered below its clean run
       between strobes. The link rejoined about two cycles after the write,
       up to one crossing before the next strobe, and a force release or an
       auto-rejoin write did the same.
     - low
     - A quarantined link is tested for rejoin only at strobes, with the
       force, auto-rejoin and count fields in force before the strobe's
       cycle.
     - ``test_top_rejoin_count``, ``test_link_unit::test_link_rejoin``,
       assertions in ``sch_link_ingress``
   * - 33
     - A delay-changing ``LINK_CTRL`` write meets a strobe in its third
       access cycle that ends a clean run. The text both rejoined the link,
       which refuses the write, and held the rejoin because the write was
       taken.
     - medium
     - The refusal check sees strobes up to the second access cycle only.
       When the write is taken, strobes in access cycles 3 to 5 neither count
       nor rejoin, and when it is refused they count and rejoin as usual.
     - ``test_top_delay``
   * - 34
     - A write that sets force-quarantine completes in the cycle of the
       strobe that rejoins the link, and an accept follows in the next
       cycle. The outcome was not stated.
     - low
     - The link rejoins and is forced back into quarantine at once, with a
       score of zero and forced as its only cause, so no accept sees it
       active. A row of the table of requests that meet says so.
     - ``test_link_unit::test_link_rejoin``, assertion in
       ``sch_link_ingress``
   * - 35
     - The cover point of a copy at an age of exactly 510 crossings was not
       hit after the builder fixes. An entry expires once K - S exceeds 510
       and the newest row in crossing K is K - 1 - D, so no copy is older
       than 509 - D.
     - low
     - The specification states the oldest age a copy can have, and the
       cover point takes an age of 509.
     - ``test_top_oldest_row``, cover point
       ``window_at_oldest_reachable_row``

A limit written below the score of a quarantined link whose clean run
already reaches the rejoin count was also worked through. The specification
states that a strobe after whose row a cause's condition holds does not rejoin
the link, and the RTL and the model follow it, so nothing changed.

Faults in the busy timing, the orbit length and the constraints
---------------------------------------------------------------

These faults were found by directed runs of the released design and its
constraints. The jet trigger processor's busy fault is row 22 of its own
design review.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - Queue busy level 12, and accepts 1 to 12 each in the last cycle of a
       crossing. ``busy_o`` rose three cycles after accept 12, in the next
       crossing, so a trigger that stops four crossings after busy sent
       accept 13 before busy and four more after it. Accept 17 found the
       queue full and was lost.
     - high
     - ``busy_o`` and each bit of ``link_busy_o`` rise in the cycle after the
       accept that brings the queue or a link's occupancy to its level. The
       specification gives the trigger's allowance at a steady level as 16
       less the queue busy level accepts from the rise of busy.
     - ``test_top_busy_allowance``, ``test_link_unit::test_trigger_sync``,
       assertions in ``sch_trigger_sync`` and ``sch_event_builder``
   * - 37
     - ``ORBIT`` = 4 and a link with an arrival delay of 9. The link ingress
       adds the orbit once when B < D, which is (B - D) mod orbit only while
       the orbit is at least D, so every row of the link was BCID-mismatched
       and the link was quarantined.
     - medium
     - A write of ``ORBIT`` below 16 is refused, so every orbit is at least
       every arrival delay.
     - ``test_top_orbit_short``, assertion in ``sch_regs``
   * - 38
     - Every unit layout takes ``rst_ni`` on the clear pin of every flop,
       but the constraints had a false path from it, and ``make synth``
       turned recovery and removal checks off, so the release of the reset
       was timed in no run. Before placement ``repair_design`` found the
       fanout of the reset nets and inserted no buffer.
     - medium
     - The false path is kept only in the block tops, where ``rst_ni``
       reaches only the reset synchronizer. The unit layouts time recovery
       and removal from the port, and ``make synth`` times them after
       ``buffer_ports`` and ``repair_design -pre_placement`` have built the
       buffer trees. Both checks fail on a negative or missing result.
     - ``make pnr-unit-<unit>``, ``make synth``, ``make jtp-synth``
   * - 39
     - The driving cell of the inputs and the load of the outputs had been
       dropped from the constraints without a reason, so every port was timed
       with an ideal input transition and into no load.
     - low
     - The inputs are driven by ``BUFx2_ASAP7_75t_R``. The outputs carry
       4 fF for setup in the timing checks, because any load in the
       constraints stalled hold repair of the scheduler unit at the
       resizer's buffer limit.
     - ``make pnr-unit-<unit>``, ``make synth``, ``make jtp-synth``
