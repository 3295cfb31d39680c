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
     - A link holds at most one event in a feeder. With four links on one
       pipeline, a link of weight 2 is still held by its own feeder each time
       its round ends, its remaining deficit is capped, and it gets the share
       of a weight-1 link (0.243 against 0.40). Twelve links on one pipeline
       give the expected 2:1. The round should not end while a link with
       deficit is held only by its own feeder. Equal weights, which the
       isolation target uses, are not affected.
   * - Place and route
     - ``make pnr`` and the gate-level simulation of the synthesized netlist
       are not built yet.
