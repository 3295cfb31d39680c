Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a test or by reading the design, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Scheduler weights with few links on two pipelines (``test_scheduler_unit::test_scheduler[sched_few_links_two_pipes]`` and ``test_top_regrant::test_weights_two_pipelines``, failing, marked expected to fail)
     - A backlogged link stays bound to the pipeline that holds its events,
       because it may change pipeline only when none of its events is left in
       a feeder or a filter pipeline. With four backlogged links of weights
       2, 1, 1 and 1 on two pipelines the links settle on one pipeline each
       and the shares follow the pipelines more than the weights. The unit
       test sees 0.25 for the weight-2 link against 0.40. At the top level
       the same weights give 0.254 at C = 6 and W = 5, where a link can be
       granted again only W + 5 cycles after its previous grant and so takes
       at most every other turn of its feeder. At C = 12 and W = 5 they give
       0.390 with M = 5, and 0.409 with M = 9, where a weight-1 link gets
       0.184. These top-level runs were made outside the committed tests.
       With four links on one pipeline, and with sixteen links on two, the
       shares are within 5%.
   * - Rate target missed (``test_top_targets::test_rate``, reported as expected to fail when the latency is above the target)
     - ``make rate`` measures 681 cycles at the 99.9th percentile against the
       target of 640, with no busy crossing. The output moves a word every
       cycle while the slowest accepts wait, and under per-link deficit round
       robin fragments of later accepts pass them (61 for the five slowest).
       An event-ordered output with the same words gives 543. Serving the
       oldest complete event first would change the arbiter rule of the
       specification. The short run in ``make test`` measures 691.
   * - Synthesis and timing
     - ``make synth`` meets setup at the slow corner at 320 MHz before
       placement, with +188 ps. The worst paths start at the crossing tick
       register, whose net has 111 loads and no buffer tree yet. Hold, wire
       load and clock skew are checked only in the layout, which is not built
       yet.
   * - Place and route
     - ``make pnr`` and the gate-level simulation of the synthesized netlist
       are not built yet.
