Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a test or by reading the design, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Delay write with queued events
     - A quarantined link can still be live in queued events that were
       accepted before the quarantine. A write of its arrival delay is
       accepted, and the rows of those windows that are written after the
       write use the new delay with no flag set. The registers should refuse
       the write while the link's builder has queue entries to pass. Not yet
       built.
   * - Scheduler weights with few links (``test_top_health::test_scheduler_weights``, failing, marked expected to fail)
     - A link has at most one event in a feeder and is not served again until
       about W + C + 7 cycles after it was picked, so with four links on one
       pipeline at C = 6 and W = 5 one link can take at most a third of the
       pipeline. The test asks 0.40 for a link of weight 2 and sees 0.243,
       because the four links then take strict turns. Letting the round wait
       for the held link gives 0.40 but leaves the pipeline idle a quarter of
       the time. Meeting the share needs a link to be served again once the
       feeder has read its rows, which changes the feeder and the packer. The
       specification states the limit (section Scheduling). Twelve links on
       one pipeline give the expected 2:1.
   * - Rate target missed (``test_top_targets::test_rate``, reported as expected to fail when the latency is above the target)
     - ``make rate`` measures 681 cycles at the 99.9th percentile against the
       target of 640, with no busy crossing. The output moves a word every
       cycle while the slowest accepts wait, and under per-link deficit round
       robin fragments of later accepts pass them (61 for the five slowest).
       An event-ordered output with the same words gives 543. Serving the
       oldest complete event first would change the arbiter rule of the
       specification. The short run in ``make test`` measures 691.
   * - Phase clamp arm not reached
     - The arm of the phase clamp for t in the last 128 LSB below 2^23 in
       ``sch_filter_phase.sv`` is not reached by any test (``make
       coverage``). It needs a directed case.
   * - Synthesis and timing
     - ``make synth`` (ASAP7 at the default build, timed at the slow corner at
       320 MHz) has no completed run yet, so no cell count, macro count or
       slack is reported and no path has been fixed.
   * - Layout of the block not completed (``make pnr``)
     - At 4 links, 6 channels, W = 5 and one pipeline the block synthesizes
       to 301,380 cells, ten times what routes in an hour on the build
       machine, and the filter pipeline alone is about 123,000 cells. The run
       stopped in clock tree synthesis, where detailed placement could not
       place 357 of the 23,618 hold buffers added to the input paths, so
       routed nets, DRC and the slack of the block are not known. A layout
       that completes needs a port latency estimate that fits the block's
       own clock tree and a smaller filter or a unit-by-unit flow for it.
   * - Hold at the fast corner after routing (``make pnr PNR_BUILD=output``)
     - The output arbiter alone routes with no DRC violation and meets setup
       at both corners and hold at the slow corner, but misses hold at the
       fast corner by 17.0 ps (TNS -1,980.3 ps) on output ports. The SDC
       allows 250 ps for the neighbours' clock tree, and the routed
       fast-corner insertion delay is 143 ps against the 236 ps estimated
       before routing. The estimate in ``syn/constraint.sdc`` must come down,
       or hold must be repaired after routing.
