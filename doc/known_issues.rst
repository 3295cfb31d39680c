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
   * - Scheduler share of a single link
     - A link holds at most one event in a feeder, so one link can take at
       most one event in about 30 cycles. Weights that ask a single link for
       more than that share cannot be met (4 links on 1 pipeline with weights
       1:3:1:2 was 33% off in ``test_scheduler_unit``). Equal weights, which
       the isolation target uses, are not affected.
   * - Place and route
     - ``make pnr`` and the gate-level simulation of the synthesized netlist
       are not built yet.
