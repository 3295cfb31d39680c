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
   * - Pipeline use with few links on two pipelines
       (``test_scheduler_unit::test_scheduler[sched_few_links_two_pipes]``,
       failing, marked expected to fail)
     - A backlogged link keeps its pipeline until its last result has
       reached the packer, which takes longer than a round when few links
       share two pipelines. While a round is open a feeder is granted only to
       links with credit, so the pipeline with the larger weight bound to it
       paces the rounds. With weights 2, 1, 1 and 1 the shares meet the
       weights, but the feeders take 5 of every 6 link events that they could
       (83.4% against the test's 98%). Moving a link to the other pipeline
       while its results drain would put it in two pipelines at once.
   * - Short rate run in ``make test`` (``test_top_targets::test_rate``,
       reported as expected to fail when the latency is above the target)
     - The short run measures 661 cycles at the 99.9th percentile over 1,009
       accepts, where that percentile is the second slowest accept. The full
       run of ``make rate`` over 4,996 accepts, which fails on a missed
       target, measures 605 cycles and meets it.
   * - Layout of the reduced block not completed (``make pnr``)
     - At 4 links, 6 channels, W = 5 and one pipeline the block synthesizes
       to 301,380 cells, ten times what routes in an hour on the build
       machine, and the filter pipeline alone is about 123,000 cells. The one
       run stopped in clock tree synthesis, where detailed placement could
       not place 357 of the 23,618 hold buffers added to the input paths,
       with a port clock latency estimate that has since been lowered from
       250 to 150 ps. Routed nets, DRC and the slack of the whole block are
       therefore not known. The output arbiter laid out alone at the same size
       passes (``make pnr PNR_BUILD=output``). A second run of the whole
       reduced block was not made.
   * - Gate-level runs not repeated (``make gl-test``, ``make gl-reset``)
     - Both passed on the layout build's netlist from before the RAM read
       hold registers were removed. They need that netlist synthesized again
       by the layout flow, and ``make gl-test`` takes about an hour, so they
       have not been run since. The macro path of the wrappers without the
       hold registers has been simulated only in Verilator at RTL, with the
       macro models of ``dv/gl/``.
