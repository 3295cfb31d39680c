Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a test or by reading the design, with its reason. No
feature is missing, and no data corruption or hang is known.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Scheduler weights with few links on two pipelines
       (``test_scheduler_unit::test_scheduler[sched_few_links_two_pipes]``
       and ``test_top_regrant::test_weights_two_pipelines``, failing, marked
       expected to fail)
     - A backlogged link stays bound to the pipeline that holds its events,
       because it may change pipeline only when none of its events is left in
       a feeder or a filter pipeline. A link is granted again only W + 5
       cycles after its previous grant, so at C = 6 and W = 5 it takes at
       most every other turn of its feeder. With weights 2, 1, 1 and 1 on two
       pipelines the weight-2 link gets 0.254 at the top level against 0.40
       (0.25 in the unit test). At C = 12 and W = 5 the same weights give
       0.390 with M = 5 and 0.409 with M = 9, where a weight-1 link gets
       0.184 (runs outside the committed tests). With four links on one
       pipeline (0.400) and with sixteen links on two (0.1175 against
       0.1176) the shares are within 5%. One design attempt was made. Meeting
       the share needs a second outstanding grant per link on its own feeder,
       with the builder showing its next complete event.
   * - Short rate run in ``make test`` (``test_top_targets::test_rate``,
       reported as expected to fail when the latency is above the target)
     - The short run measures 661 cycles at the 99.9th percentile over 1,009
       accepts, where that percentile is the second slowest accept. The full
       run of ``make rate`` over 4,996 accepts measures 605 cycles and meets
       the target.
   * - Single-link streaming
     - One backlogged link streams into its pipeline with no idle cycle only
       when W + 5 <= C, because of the re-grant latency above. That holds at
       the defaults (W = 7, C = 12).
   * - Scheduler progress proof
     - The SymbiYosys harness of the rewritten scheduler proves its safety
       properties (one grant a cycle, a ready feeder, a complete event with
       record room, no double grant of one slot, the bound-feeder rule, no
       link in two pipelines, consistent counts). The earlier bound on the
       wait of an eligible link was not carried over.
   * - Layout of the units not complete (``make pnr`` fails)
     - The whole block is laid out unit by unit, because its layout build
       (4 links, 6 channels, W = 5, one pipeline) synthesizes to 293,370
       cells and the build machine routes about 60,000. Of the 13 units the
       scheduler, the link ingress and the feeder pass. The phase stage
       misses hold at the fast corner by 3.8 ps on its registered output
       ``valid_o`` (``make pnr-unit-phase``), in its one run, made with a
       hold margin of 20 ps before the margin was raised to 50 ps. The
       quality stage, the trigger synchronizer and the output arbiter were
       stopped in detailed routing. All three had
       no overflow and positive setup and hold slack at both corners after
       global routing. The packer, the registers, the coefficient store, the
       event builder and the multiply-accumulate and energy stages were not
       laid out. An earlier layout of the whole layout build stopped in clock
       tree synthesis.
   * - Gate-level test not repeated (``make gl-test``)
     - It passed on the layout build's netlist from before the RAM read hold
       registers were removed, and takes about an hour, so it has not been
       run on the netlist of ``make synth-layout`` without them.
       ``make gl-reset`` has, and passes. The macro path of the wrappers
       without the hold registers has otherwise been simulated only in
       Verilator at RTL, with the macro models of ``dv/gl/``.
