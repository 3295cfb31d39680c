Coverage
========

Code coverage is collected by Verilator over the whole test suite. ``make
coverage`` runs every test in ``dv/tests`` with ``SCH_COVERAGE=1`` set. The
test runner then builds each simulation with ``--coverage-line`` and
``--coverage-user``, adds the cover points of ``dv/coverage`` to every build
that contains ``sch_pkg``, and has each run write its own data file into
``build/coverage``. Coverage builds get their own build folders, so they never
replace the builds of ``make test``.

After the tests, ``dv/coverage/report.py`` merges the data files with
``verilator_coverage``, writes annotated sources into
``build/coverage/report/annotated``, applies ``dv/coverage/exclusions.txt``
and prints the figures of every RTL file. The target fails when a test fails,
when line or branch coverage of the RTL as a whole is below 90%, when a cover
point is never hit, or when an exclusion matches no coverage point. Files
below 90% are marked in the printed table but do not fail the target on their
own. The report also lists every line and branch that was not reached.

Measures
--------

Verilator places a line point on every statement of a procedural block or
function, and branch points on both arms of every ``if`` and ``?:``, on every
arm of an ``else if`` chain and on every case item. The script counts all of
these decision points as branches. Continuous assignments carry no point, so
they are not counted as lines. Toggle, expression and FSM coverage were not
measured.

Points of every instance and every build fold onto their source position, so
a line or branch counts as covered when any instance in any test reached it. A
line is covered when any point on it was reached. Only the files of
``rtl/sch_top.f`` are counted. The reciprocal table (``sch_recip_table.sv``)
is a constant and carries no point.

Results
-------

The figures below were measured with ``make coverage`` over the 88 tests of
the suite, which made 77 simulation runs. Of the tests, 86 passed, one failed
on its latency target (``test_top_targets::test_rate``, 691 cycles at the
99.9th percentile against 640) and one failed as expected
(``test_top_health::test_scheduler_weights``, listed in the known issues).
The data of both runs is included. The run took 28 minutes with four workers
on the shared eight-core machine, at a load average of 8 to 15.

=========================  ===========  ======  ========  =========  ======  ========
File                             Lines   Share  Excluded   Branches   Share  Excluded
=========================  ===========  ======  ========  =========  ======  ========
``sch_pkg.sv``                    none                12       none                 0
``sch_ram_1p.sv``                6 / 6  100.0%         0      4 / 4  100.0%         0
``sch_ram_1r1w.sv``              6 / 6  100.0%         0      4 / 4  100.0%         0
``sch_fifo.sv``                17 / 17  100.0%         0    15 / 15  100.0%         0
``sch_reset_sync.sv``            7 / 7  100.0%         0      2 / 2  100.0%         0
``sch_regs.sv``              280 / 280  100.0%         2    88 / 88  100.0%         2
``sch_trigger_sync.sv``      181 / 181  100.0%         0    46 / 46  100.0%         0
``sch_accept_queue.sv``        33 / 33  100.0%         0    15 / 15  100.0%         0
``sch_link_ingress.sv``      129 / 129  100.0%         0    51 / 51  100.0%         0
``sch_event_builder.sv``     105 / 105  100.0%         0    51 / 51  100.0%         0
``sch_scheduler.sv``         116 / 116  100.0%         0    45 / 45  100.0%         0
``sch_feeder.sv``              85 / 85  100.0%         1    42 / 42  100.0%         1
``sch_filter_pipe.sv``         78 / 78  100.0%         0      4 / 4  100.0%         0
``sch_filter_mac.sv``            6 / 6  100.0%         0      2 / 2  100.0%         0
``sch_filter_sum.sv``            4 / 4  100.0%         0       none                 0
``sch_filter_phase.sv``        51 / 53   96.2%         0      6 / 7   85.7%         0
``sch_recip.sv``               65 / 65  100.0%         0    12 / 12  100.0%         0
``sch_recip_table.sv``            none                 0       none                 0
``sch_filter_quality.sv``      49 / 49  100.0%         0      9 / 9  100.0%         0
``sch_filter_energy.sv``       66 / 66  100.0%         0      5 / 5  100.0%         0
``sch_coef_store.sv``          45 / 45  100.0%         0    12 / 12  100.0%         0
``sch_packer.sv``            124 / 124  100.0%         0    39 / 39  100.0%         0
``sch_raw_credit.sv``          13 / 13  100.0%         0      8 / 8  100.0%         0
``sch_out_arbiter.sv``       128 / 128  100.0%         0    49 / 49  100.0%         0
``sch_out_buffer.sv``          24 / 24  100.0%         0    16 / 16  100.0%         0
``sch_top.sv``                 10 / 10  100.0%         0      2 / 2  100.0%         0
Total                      1628 / 1630   99.9%        15  527 / 528   99.8%         3
=========================  ===========  ======  ========  =========  ======  ========

Both targets are met. Verilator's own summary of the merged data, which
counts every instance apart, applies no exclusion and includes the checker
modules of the cover points, gives 99.2% of the line points and 99.7% of the
branch points.

One branch and its two lines were not reached. In ``sch_filter_phase.sv`` the
last arm of the phase clamp (``tau > PhaseMax``) sets the phase to its largest
value when t lies within 2^7 LSB (2^-9 ns) of the top of its range, where
rounding to 2^-8 ns would carry tau past 2^15 - 1. No test places a phase in
that band just under 128 ns. The arm can be reached, so it is not excluded.

Exclusions
----------

Each line of ``dv/coverage/exclusions.txt`` names a file, then a line number,
a range or a ``/pattern/`` that is matched against the source text, and then
the reason. An exclusion removes every point that starts on a named line, and
a line whose points are all removed no longer counts.

=================  =================================  ===============================================================
File               Item                               Reason
=================  =================================  ===============================================================
``sch_pkg.sv``     the six size functions             called only during elaboration, with build parameters
``sch_regs.sv``    default item of the APB state      the state takes only the three values of ``apb_state_e``
``sch_regs.sv``    default item of the link write     only writable link words are written, and each has its own item
``sch_feeder.sv``  default item of the pending state  the state takes only the three values of ``pend_state_e``
=================  =================================  ===============================================================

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
accepts_on_adjacent_crossings   ``sch_trigger_sync``   an event whose window starts one crossing after the previous one      1,186
accept_with_strobe              ``sch_trigger_sync``   an accept in the cycle of a strobe                                      771
accept_on_full_queue            ``sch_trigger_sync``   an accept dropped on a full queue                                        82
queue_busy_level                ``sch_trigger_sync``   the accept queue at its busy level while enabled                     10,774
event_id_jump                   ``sch_trigger_sync``   a queued accept whose event ID differs from the announced one           468
bank_swap                       ``sch_trigger_sync``   an accept that takes the other bank                                      25
irregular_strobe                ``sch_trigger_sync``   an irregular strobe                                                       9
window_before_irregular_strobe  ``sch_trigger_sync``   an event whose window starts before an irregular strobe                  57
link_joins                      ``sch_trigger_sync``   an event that ends the joining of a link                                137
second_frame_in_crossing        ``sch_link_ingress``   a crossing closed after a second frame                                  740
bcid_mismatch_row               ``sch_link_ingress``   a row written BCID-mismatched                                         1,636
quarantine_on_score             ``sch_link_ingress``   quarantine on the error score                                            54
quarantine_on_stuck             ``sch_link_ingress``   quarantine on the stuck limit                                             1
quarantine_forced               ``sch_link_ingress``   quarantine forced by software                                             6
rejoin_after_clean_run          ``sch_link_ingress``   a rejoin after the clean run                                             56
joining_ends_by_age             ``sch_link_ingress``   joining ended 1,024 crossings after the clean-since crossing              3
window_overwritten              ``sch_event_builder``  a window lost because its rows were overwritten                          14
window_expired_in_queue         ``sch_event_builder``  a window lost because its entry expired in the queue                    424
window_at_oldest_row            ``sch_event_builder``  a window copied from the oldest row that the ring still holds             2
derandomizer_full               ``sch_event_builder``  a live event waiting for a derandomizer slot                      1,849,716
negative_amplitude              ``sch_filter_pipe``    a channel with a negative energy and an invalid phase               124,189
amplitude_below_minimum         ``sch_filter_pipe``    a channel with a positive energy below the minimum amplitude        156,772
full_scale_sample               ``sch_filter_pipe``    a channel with a sample at full scale                                52,052
raw_dropped_on_credit           ``sch_packer``         raw samples dropped for lack of credit                               14,593
raw_dropped_on_room             ``sch_packer``         raw samples dropped for lack of raw buffer room                          31
record_buffer_short             ``sch_out_arbiter``    a record FIFO without room for one fragment                         476,156
output_backpressure             ``sch_out_arbiter``    TVALID high with TREADY low                                         509,374
packets_back_to_back            ``sch_out_arbiter``    a packet that starts in the cycle after the previous TLAST           58,971
access_after_reset              ``sch_regs``           an APB transfer in the first cycle after reset                           60
store_refused_bank_in_use       ``sch_regs``           a coefficient command to a bank that is not idle                         18
store_while_enabled             ``sch_regs``           a coefficient store accepted while the block is enabled                  11
delay_write_refused             ``sch_regs``           a delay write refused on an active link                                   6
counter_clear_meets_increment   ``sch_regs``           a counter clear in the cycle of an increment                              1
sticky_set_meets_clear          ``sch_regs``           a sticky bit set in the cycle of its clear                                1
==============================  =====================  ================================================================  =========

Every cover point was hit. Quarantine on the stuck limit, the counter clear
that meets an increment and the sticky bit set in the cycle of its clear were
hit once each.
