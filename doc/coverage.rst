Coverage
========

Code coverage is collected by Verilator in the same run of the test suite
that checks the design, and the figures are those that ``verilator_coverage``
reports for the merged data. ``make ci`` runs the suite once in this way, so
no test is run a second time for coverage.

Collection
----------

``make test COVERAGE=1`` runs every test in ``dv/tests``. The test runner
then builds each simulation with ``--coverage-line`` and ``--coverage-user``,
adds the cover points of ``dv/coverage`` to every build that contains
``sch_pkg`` and passes the waiver file ``dv/coverage/waivers.vlt`` to
Verilator. Each simulation run writes its own data file into
``build/coverage``, which is emptied when the run starts. Coverage builds
get their own build folders, so they never replace the builds of a plain
``make test``.

``make coverage`` runs no test. It merges the data files with
``verilator_coverage`` into ``build/coverage/report/merged.dat``, writes an
lcov file (``coverage.info``) and sources annotated with every point
(``annotated/``), and prints Verilator's summary and the hits of every cover
point. The target fails in any of these cases:

* there is no data file, or the data holds no line, branch or cover point;
* the line or the branch figure is below 90%;
* a cover point has no hit and no waiver;
* a line waiver no longer sits on the source text that it names.

Measures
--------

The figures are Verilator's own. Verilator keeps one set of points for each
hierarchy path of each module variant, and the instances of a generate loop
share one set (``g_link[*].u_ingress``). A unit that is simulated in its own
testbench and at the top level therefore has a set of points for each, and
the two sets count apart. Points of the same path are summed over
all runs. Line points are placed on every statement block, on the arms of
``else if`` chains and on every case item. Branch points are placed on both
arms of the other ``if`` statements and of every ``?:``, in continuous
assignments as well. A continuous assignment without ``?:`` carries no point.
Toggle, expression and FSM coverage are not measured.

Only the RTL is counted. The testbench wrappers of ``dv/tb`` and the checker
modules of ``dv/coverage`` are switched off by waivers. A waiver of Verilator
removes line and branch points but leaves cover properties in place, so the
cover points of the checker modules are still counted.

Results
-------

The figures below were measured in one ``bash .ci/run`` of the released
design, whose ``make ci`` runs ``make test COVERAGE=1`` and then
``make coverage``. The suite gave 354 passed tests and 2 expected failures in
130 simulation runs.

=============================  =======  =======  ======  ======
Measure                        Covered    Total   Share  Target
=============================  =======  =======  ======  ======
Line points                      1,480    1,482   99.9%     90%
Branch points                    2,393    2,402   99.6%     90%
Cover points                        34       35     97%    100%
=============================  =======  =======  ======  ======

Verilator also prints a user figure of 64 of 69 (92.8%). It counts each cover
point once for every hierarchy path that holds it, and five paths of cover
points that were hit elsewhere have no hit of their own. The target applies
to the cover points summed over their paths.

The seven branch points that were not reached are listed below. Each is
reached on another hierarchy path or is checker logic.

* In ``sch_filter_phase.sv`` the last arm of the phase clamp (``tau`` above
  ``PhaseMax``) is reached 72 times in the filter testbench but on neither
  top-level path. This accounts for three points.
* In ``sch_link_ingress.sv`` the saturating counter that holds at its largest
  value is reached at the top level but not in the link unit testbench.
* In ``sch_trigger_sync.sv`` the arm for a strobe gap counter that has reached
  its largest value is reached at the top level but not in the unit
  testbench.
* In ``sch_packer.sv`` the arm that leaves a sample position beyond the
  window empty is not reached on the path of a build whose every window is
  its largest one.
* In ``sch_out_arbiter.sv`` the checker of the pick's tie-break never finds a
  younger or later link picked, which would be a design fault. It is
  assertion support logic.

Waivers
-------

Every waiver is a ``coverage_off`` line of ``dv/coverage/waivers.vlt`` with
its reason in a comment above it. A waiver given by line number carries the
text of that line in a trailing comment, and ``make coverage`` fails when the
text is no longer on that line, so a moved waiver cannot hide another
statement.

==================  ==============================  ==============================================================
File                Item                            Reason
==================  ==============================  ==============================================================
``dv/tb/*``         every line                      testbench wrappers, not RTL
``dv/coverage/*``   every line                      checker modules of the cover points, not RTL
``sch_pkg.sv``      the six size functions          evaluated only during elaboration, with build parameters
``sch_regs.sv``     default item of the APB state   the state takes only the three values of ``apb_state_e``
``sch_regs.sv``     default item of the link write  only writable link words are written, and each has its own item
``sch_feeder.sv``   default item of the pending     the state takes only the three values of ``pend_state_e``
                    state
==================  ==============================  ==============================================================

A cover point cannot be switched off by a Verilator waiver. A cover point
that may stay at zero hits is named with its reason in
``WAIVED_COVER_POINTS`` of ``dv/coverage/report.py``. None is waived.

Cover points
------------

The cover points are concurrent ``cover property`` statements in small
checker modules that ``bind`` places into the units, so no RTL file changes.
Each marks a case that the tests must reach, taken from the error table and
the table of requests that meet in ``doc/interface.rst``, from
``doc/design_review.rst``, and from the corner cases of the block (accepts on
adjacent crossings, a window at the oldest ring row, negative and near-zero
amplitudes, full-scale samples). Hits are summed over all instances and all
runs.

==============================  =====================  ================================================================  =========
Cover point                     Unit                   Case                                                                   Hits
==============================  =====================  ================================================================  =========
accepts_on_adjacent_crossings   ``sch_trigger_sync``   an event whose window starts one crossing after the previous one      1,503
accept_with_strobe              ``sch_trigger_sync``   an accept in the cycle of a strobe                                      936
accept_on_full_queue            ``sch_trigger_sync``   an accept dropped on a full queue                                        61
queue_busy_level                ``sch_trigger_sync``   the accept queue at its busy level while enabled                     24,679
event_id_jump                   ``sch_trigger_sync``   a queued accept whose event ID differs from the announced one           471
bank_swap                       ``sch_trigger_sync``   an accept that takes the other bank                                      25
irregular_strobe                ``sch_trigger_sync``   an irregular strobe                                                      10
window_before_irregular_strobe  ``sch_trigger_sync``   an event whose window starts before an irregular strobe                  53
joining_link_left_out           ``sch_trigger_sync``   an event that leaves out a joining link, window before its S_l        302
joining_link_live               ``sch_trigger_sync``   an event that includes a joining link                               5,002
second_frame_in_crossing        ``sch_link_ingress``   a crossing closed after a second frame                                  768
bcid_mismatch_row               ``sch_link_ingress``   a row written BCID-mismatched                                         2,477
quarantine_on_score             ``sch_link_ingress``   quarantine on the error score                                            65
quarantine_on_stuck             ``sch_link_ingress``   quarantine on the stuck limit                                             1
quarantine_forced               ``sch_link_ingress``   quarantine forced by software                                            27
rejoin_after_clean_run          ``sch_link_ingress``   a rejoin after the clean run                                             69
joining_ends_by_age             ``sch_link_ingress``   joining ended 1,024 crossings after the clean-since crossing              4
window_overwritten              ``sch_event_builder``  a window lost because its rows were overwritten                          14
window_expired_in_queue         ``sch_event_builder``  a window lost because its entry expired in the queue                    339
window_at_oldest_reachable_row  ``sch_event_builder``  a window copied 509 crossings behind the last row written            (32)
derandomizer_full               ``sch_event_builder``  a live event waiting for a derandomizer slot                        571,254
negative_amplitude              ``sch_filter_pipe``    a channel with a negative energy and an invalid phase               167,126
amplitude_below_minimum         ``sch_filter_pipe``    a channel with a positive energy below the minimum amplitude        190,005
full_scale_sample               ``sch_filter_pipe``    a channel with a sample at full scale                                57,737
raw_dropped_on_credit           ``sch_packer``         raw samples dropped for lack of credit                               18,726
raw_dropped_on_room             ``sch_packer``         raw samples dropped for lack of raw buffer room                         184
record_buffer_short             ``sch_out_arbiter``    a record FIFO without room for one fragment                         365,036
output_backpressure             ``sch_out_arbiter``    TVALID high with TREADY low                                         519,822
packets_back_to_back            ``sch_out_arbiter``    a packet that starts in the cycle after the previous TLAST           67,739
access_after_reset              ``sch_regs``           an APB transfer in the first cycle after reset                           72
store_refused_bank_in_use       ``sch_regs``           a coefficient command to a bank that is not idle                         18
store_while_enabled             ``sch_regs``           a coefficient store accepted while the block is enabled                  11
delay_write_refused             ``sch_regs``           a delay write refused                                                   26
counter_clear_meets_increment   ``sch_regs``           a counter clear in the cycle of an increment                              1
sticky_set_meets_clear          ``sch_regs``           a sticky bit set in the cycle of its clear                                1
==============================  =====================  ================================================================  =========

Every cover point of that run but ``window_at_oldest_row`` was hit. That
point asked for a copy 510 crossings behind the last row written, which the
expiry rule puts out of reach, and ``window_at_oldest_reachable_row`` replaced
it at 509 crossings. Its count, in parentheses, is from
``test_top_oldest_row`` alone with coverage, because the full run has not been
repeated since. The two joining points replaced a point on the end of joining
at an accept when that rule was dropped. Quarantine on the stuck limit, the
counter clear that meets an increment and the sticky bit set in the cycle of
its clear were hit once each.
