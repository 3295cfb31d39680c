Coverage
========

Code coverage of the readout engine and of the jet trigger processor is
collected by Verilator in the same run of the test suite that checks the
design, and the figures are those that ``verilator_coverage`` reports for the
merged data. ``make ci`` runs the suite once in this way, so no test is run a
second time for coverage. Each block has its own cover points, waivers, data
and figures.

Collection
----------

``make test COVERAGE=1`` runs every test in ``dv/tests`` and
``dv/jtp/tests``. The test runner then builds each simulation with
``--coverage-line`` and ``--coverage-user`` and adds the checker modules and
the waiver file of the block that the build belongs to. A build that contains
``sch_jtp_pkg`` belongs to the jet trigger processor, and any other build to
the readout engine. The readout engine's checker modules import ``sch_pkg``,
so they are added only to builds that contain it.

=======================  ========================  ===============================  ======================
Block                    Checker modules           Waiver file                      Data files
=======================  ========================  ===============================  ======================
Readout engine           ``dv/coverage/*.sv``      ``dv/coverage/waivers.vlt``      ``build/coverage``
Jet trigger processor    ``dv/coverage/jtp/*.sv``  ``dv/coverage/jtp/waivers.vlt``  ``build/coverage/jtp``
=======================  ========================  ===============================  ======================

Each simulation run writes its own data file into the folder of its block,
and ``build/coverage`` is emptied when the run starts. Coverage builds get
their own build folders, so they never replace the builds of a plain
``make test``.

``make coverage`` runs no test. For each block it merges the data files with
``verilator_coverage`` into ``build/coverage/report/rod`` or
``build/coverage/report/jtp`` (``merged.dat``, an lcov file
``coverage.info`` and sources annotated with every point in
``annotated/``). It prints Verilator's summary, the line and branch points of
every RTL file, the hits of every cover point and a table of both blocks. A
block's figures count the RTL points of its own builds. For the readout
engine these are the files of ``rtl/``, and for the jet trigger processor the
files of ``rtl/jtp/`` and the shared wrappers that it instantiates
(``sch_ram_1p``, ``sch_ram_1r1w``, ``sch_fifo`` and ``sch_reset_sync``). The
target fails when, for either block:

* there is no data file, or the data holds no line or branch point;
* the line or the branch figure is below 90%;
* a cover point of a checker module is missing from the data, or has no hit
  and no waiver;
* the figures counted from the merged data differ from Verilator's summary;
* a line waiver no longer sits on the source text that it names.

Measures
--------

The figures are Verilator's own. Verilator keeps one set of points for each
hierarchy path of each module variant, and the instances of a generate loop
share one set (``g_link[*].u_ingress``). The link ingress of the jet trigger
processor takes its link number as a parameter, so each of its instances is a
variant with a set of its own. A unit that is simulated in its own
testbench and at the top level therefore has a set of points for each, and
the two sets count apart. Points of the same path are summed over
all runs. Line points are placed on every statement block, on the arms of
``else if`` chains and on every case item. Branch points are placed on both
arms of the other ``if`` statements and of every ``?:``, in continuous
assignments as well. A continuous assignment without ``?:`` carries no point.
Toggle, expression and FSM coverage are not measured.

Only the RTL is counted. The testbench wrappers of ``dv/tb`` and
``dv/jtp/tb`` and the checker modules of ``dv/coverage`` are switched off by
waivers. A waiver of Verilator
removes line and branch points but leaves cover properties in place, so the
cover points of the checker modules are still counted.

Results
-------

=======================  ======================  ======================  ===================
Block                    Line points             Branch points           Cover points
=======================  ======================  ======================  ===================
Readout engine           1,486 of 1,488 (99.9%)  2,405 of 2,414 (99.6%)  35 of 35
Jet trigger processor    1,310 of 1,314 (99.7%)  1,894 of 1,936 (97.8%)  47 of 47
Target                   90%                     90%                     every point
=======================  ======================  ======================  ===================

Both blocks' figures were measured in one ``bash .ci/run``, whose ``make ci``
runs ``make test COVERAGE=1`` once for both blocks and then ``make coverage``.
The suite gave 398 passed tests and 2 expected failures. The lists of points
not reached below were read from earlier runs with the same collection, the
readout engine's from its release run and the jet trigger processor's from
``dv/jtp/tests`` run alone with coverage, and were not read again from the
last run.

Verilator also prints a user figure for each block. It counts each cover
point once for every hierarchy path that holds it, and a path can have no hit
of its own for a point that was hit on another path. The target applies to the
cover points summed over their paths.

Readout engine
~~~~~~~~~~~~~~

Verilator's user figure is 64 of 69 (92.8%).

The last run left two line points and nine branch points unreached. The
seven branch points below were read from an earlier run. Each is reached on
another hierarchy path or is checker logic.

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

Jet trigger processor
~~~~~~~~~~~~~~~~~~~~~

Verilator's user figure is 89 of 94 (94.7%). The figures count the shared
wrappers as the jet trigger processor's builds use them. The files of
``rtl/jtp`` alone give 1,291 of 1,295 line points and 1,735 of 1,778 branch
points (97.6%).

The four line points and 43 branch points that were not reached are listed
below.

* In ``sch_jtp_link_ingress.sv`` the arm of the saturating increment that
  holds a run counter at 65,535 is reached on none of the 17 paths (16 link
  variants at the top level and the unit testbench), because no test runs
  that many crossings. This accounts for 17 points.
* In ``sch_jtp_link_ingress.sv`` the arm that takes a rejoin count of zero as
  one is reached in the unit testbench but on none of the 16 top-level paths.
* In ``sch_jtp_merge.sv`` the arms for a slot four or more places below a list
  item cannot be taken when K is 4, because the list then has four slots.
  This accounts for eight branch points and the four line points, on the jet
  and cluster lists of the K = 4 builds.
* In ``sch_jtp_window.sv`` the first arm of ``beats`` shows no hit on either
  path, although the loops call it for every neighbour in an earlier column.
  Verilator evaluates the inlined function with constant offsets, and the
  point of that arm is not counted.

Waivers
-------

Every waiver is a ``coverage_off`` line of the block's waiver file with its
reason in a comment above it. A waiver given by line number carries the text
of that line in a trailing comment, and ``make coverage`` fails when the text
is no longer on that line, so a moved waiver cannot hide another statement.

=================================  ==============================  ==============================================================
File                               Item                            Reason
=================================  ==============================  ==============================================================
``dv/tb/*``, ``dv/jtp/tb/*``       every line                      testbench wrappers, not RTL
``dv/coverage/*``                  every line                      checker modules of the cover points, not RTL
``sch_pkg.sv``                     the six size functions          evaluated only during elaboration, with build parameters
``sch_regs.sv``                    default item of the APB state   the state takes only the three values of ``apb_state_e``
``sch_regs.sv``                    default item of the link write  only writable link words are written, and each has its own item
``sch_feeder.sv``                  default item of the pending     the state takes only the three values of ``pend_state_e``
                                   state
``jtp/sch_jtp_pkg.sv``             the four size functions         called by no logic
``jtp/sch_jtp_readout.sv``         default item of the build       the state takes only the five values of ``build_state_e``
                                   state
``jtp/sch_jtp_regs.sv``            the two default items of the    a bank word without an item is unmapped, so its write ends in
                                   bank write                      PSLVERR and never reaches the bank
=================================  ==============================  ==============================================================

A cover point cannot be switched off by a Verilator waiver. A cover point
that may stay at zero hits is named with its reason in the entry of its block
in ``BLOCKS`` of ``dv/coverage/report.py``. Only ``window_at_oldest_row`` of
the readout engine is waived.

Cover points
------------

The cover points are concurrent ``cover property`` statements in small
checker modules that ``bind`` places into the units, so no RTL file changes.
Each marks a case that the tests must reach. Hits are summed over all
instances and all runs.

Readout engine
~~~~~~~~~~~~~~

The cases are taken from the error table and the table of requests that meet
in ``doc/interface.rst``, from ``doc/design_review.rst``, and from the corner
cases of the block (accepts on adjacent crossings, a window at the oldest
ring row, negative and near-zero amplitudes, full-scale samples).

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
window_at_oldest_reachable_row  ``sch_event_builder``  a window copied 509 crossings behind the last row written              44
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

The hits are those of the release run, except for
``window_at_oldest_reachable_row``, whose count is from the last run. It
replaced a point for a copy 510 crossings behind the last row written, which
the expiry rule puts out of reach, and every point was hit in the last run.
The two joining points replaced a point on the end of joining
at an accept when that rule was dropped. Quarantine on the stuck limit, the
counter clear that meets an increment and the sticky bit set in the cycle of
its clear were hit once each.

Jet trigger processor
~~~~~~~~~~~~~~~~~~~~~

The cases are taken from the error table and the table of requests that meet
in ``doc/jtp/interface.rst``, from ``doc/jtp/design_review.rst``, and from
the limits of the processing path (more than K objects, a multiplicity at its
largest value of 7, a total at full scale). The checker of the link ingress
is connected to its ports and to its row, health and ring port signals only.

==============================  ========================  ==================================================================  =========
Cover point                     Unit                      Case                                                                     Hits
==============================  ========================  ==================================================================  =========
accept_with_strobe              ``sch_jtp_timing``        an accept in the cycle of a strobe                                      1,587
accept_dropped_on_full_queue    ``sch_jtp_timing``        an accept dropped on a full queue                                         264
two_accepts_one_crossing        ``sch_jtp_timing``        an accept for the crossing of the accept before it                        174
accept_expired_on_admission     ``sch_jtp_timing``        an accept queued already expired                                          358
event_id_jump                   ``sch_jtp_timing``        a queued accept whose event ID differs from the announced one             438
strobe_after_strobe             ``sch_jtp_timing``        a strobe in the cycle after a taken strobe                                376
irregular_strobe                ``sch_jtp_timing``        an irregular strobe                                                    35,014
cut_crossing                    ``sch_jtp_timing``        a started crossing cut by an early strobe                              34,666
invalid_record_closed           ``sch_jtp_timing``        a crossing closed with an invalid record                               34,792
swap_during_traffic             ``sch_jtp_timing``        a swap at the named BCID with accepts in the queue                         63
disable_with_queued_accepts     ``sch_jtp_timing``        the global enable clear with accepts in the queue                         345
accept_queue_full               ``sch_jtp_accept_queue``  the accept queue full while enabled                                     7,607
head_expires_in_queue           ``sch_jtp_accept_queue``  the head entry expiring while it waits                                     33
second_frame_in_crossing        ``sch_jtp_link_ingress``  a row closed after a second frame                                       3,883
missing_row_meets_frame         ``sch_jtp_link_ingress``  a missing row closed in the cycle of a frame                              563
bcid_mismatch_row               ``sch_jtp_link_ingress``  a row closed BCID-mismatched                                           10,904
frame_error_row                 ``sch_jtp_link_ingress``  a row closed with a frame error                                        10,735
read_from_write_buffer          ``sch_jtp_link_ingress``  a processing read served from the write register                       45,978
quarantine_on_score             ``sch_jtp_link_ingress``  quarantine on the error score                                           1,456
quarantine_on_stuck             ``sch_jtp_link_ingress``  quarantine on the stuck limit                                               3
quarantine_forced               ``sch_jtp_link_ingress``  quarantine forced by software                                             166
rejoin_after_quarantine         ``sch_jtp_link_ingress``  a quarantined link rejoining                                            1,495
score_quarantine_meets_rejoin   ``sch_jtp_link_ingress``  a score quarantine and a rejoin at one strobe                               1
delay_write_at_close            ``sch_jtp_link_ingress``  a delay write in the cycle of a close                                      17
readout_read_waits              ``sch_jtp_link_ingress``  a readout read waiting for the ring port                               17,967
saturated_tower                 ``sch_jtp_tower_prep``    a tower kept at full scale                                             43,522
link_zeroed                     ``sch_jtp_tower_prep``    a crossing with a zeroed link                                          67,117
jet_overflow                    ``sch_jtp_sorter``        more than K jets                                                        2,960
cluster_overflow                ``sch_jtp_sorter``        more than K clusters                                                   10,188
jet_multiplicity_at_seven       ``sch_jtp_sorter``        a jet multiplicity at 7                                                 1,908
cluster_multiplicity_at_seven   ``sch_jtp_sorter``        a cluster multiplicity at 7                                             4,166
total_saturated                 ``sch_jtp_sorter``        the total at full scale from a saturated tower                         17,858
record_read_meets_write         ``sch_jtp_record``        a record read in the cycle of the ring write                            2,677
expired_at_take                 ``sch_jtp_readout``       an expired entry taken                                                    333
expired_during_record_read      ``sch_jtp_readout``       expiry while the record read remains                                        8
expired_during_tower_reads      ``sch_jtp_readout``       expiry while record words or tower reads remain                           147
fragment_rewound                ``sch_jtp_readout``       a fragment given up after words were written                              149
head_waits_for_room             ``sch_jtp_readout``       a ready head waiting for FIFO room                                     93,777
record_read_waits               ``sch_jtp_readout``       a record read waiting for the ring write                                  994
tower_read_waits                ``sch_jtp_readout``       a tower read waiting for the ring port                                 18,423
output_backpressure             ``sch_jtp_readout``       TVALID high with TREADY low                                           137,642
access_after_reset              ``sch_jtp_regs``          an APB transfer in the first cycle after reset                            130
bank_write_refused              ``sch_jtp_regs``          a bank write refused                                                      465
delay_write_refused             ``sch_jtp_regs``          a delay write to an active link refused                                    55
counter_clear_meets_increment   ``sch_jtp_regs``          a counter clear in the cycle of an increment                                9
sticky_set_meets_clear          ``sch_jtp_regs``          a sticky bit set in the cycle of its clear                                  3
swap_meets_arm_write            ``sch_jtp_regs``          a write arming the swap in the cycle of the swap                            1
==============================  ========================  ==================================================================  =========

Every cover point was hit. The score quarantine that meets a rejoin was hit
once, by ``test_jtp_findings::test_findings[limit_below_score_meets_rejoin]``,
and the write arming the swap in the cycle of the swap once, by
``test_jtp_top_collisions::test_writes_near_swap[arm-1]``.
