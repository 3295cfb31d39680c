Performance
===========

The jet trigger processor's targets are measured by the top-level testbench
of ``dv/jtp`` against its reference model. Each target has a short run in
``make test`` and a long run behind its own make target, and both fail when a
target is missed. The figures of the last runs are written to
``build/targets/jtp_*.json``.

Targets
-------

==========  ==================================================================
Target      Requirement
==========  ==================================================================
Latency     Every crossing processed, one record a crossing at one latency, at
            most 32 cycles from the strobe that starts its processing to its
            last real-time word, for any occupancy.
Rate        A 1 MHz Poisson accept rate with tower readout on and TREADY high:
            no busy, and the last fragment word within 200 cycles of the
            accept at the 99.9th percentile.
Isolation   One link erroring on every crossing, then quarantined, with the
            output at 50%: every record equals the model with that link's
            towers zeroed, the real-time latency unchanged, and no accepted
            crossing lost.
==========  ==================================================================

Results
-------

All runs are at the default build (16 links, top-K 6).

==========  ========================  ================================================  =====================
Target      Run                       Result                                            Make target
==========  ========================  ================================================  =====================
Latency     20,095 crossings with     one record every valid crossing, 27 cycles from   ``make jtp-latency``
            link errors, grids up to  the strobe to the last word on every one
            every tower over its cut
Rate        100,000 crossings,        99.9th percentile 89 cycles, longest 94 cycles,   ``make jtp-rate``
            2,596 accepts             no busy cycle, no expired fragment
Isolation   80,000 crossings, 2,035   80,042 records equal to the model with link 5     ``make jtp-isolation``
            accepts, output at 50%    zeroed, latency 27 cycles before and after its
                                      quarantine, 2,035 of 2,035 fragments whole
==========  ========================  ================================================  =====================

The short isolation run in ``make test`` (6,000 crossings, 145 accepts) gives
the same outcome: 6,043 records equal to the model and latency 27 cycles.

The real-time latency is fixed by the design at L/2 + 19 cycles from the
strobe to the last word. The processing result of a crossing is complete
L/2 + 12 cycles after its strobe, three cycles before the record stage needs
it.

Synthesis and timing
--------------------

``make jtp-synth`` synthesizes the default build in the stock ASAP7 flow and
times it at the slow corner at 320 MHz, before placement, as the readout
engine's ``make synth`` does. It was run once, on the RTL before the last
change to the timing unit (the bounded test of accepts against the first
processed crossing, 14 lines).

==================================  ==============================================
Figure (``make jtp-synth``)          Result
==================================  ==============================================
Standard cells                      207,028
Flops                               26,425
Macros                              32 ``fakeram_256x128`` (tower rings),
                                    4 ``fakeram7_256x256`` (record ring),
                                    2 ``fakeregfile_64x64`` (output FIFO)
Standard cell area                  27,026 um^2
Macro area                          56,584 um^2
Worst setup slack, as synthesized   +1,584.7 ps
Worst setup slack, buffered         +1,755.3 ps
Total negative slack                0 ps
==================================  ==============================================

The two banks' tower tables are 4,224 bits of flops, because tower prep reads
24 entries of a table in every cycle. ``syn/jtp_config.mk`` exempts them from
the flow's check on flop arrays over 4,096 bits with that reason.

Worst path ending in each unit, as synthesized:

========================  ==========
Unit                      Slack (ps)
========================  ==========
Link ingress              +1,584.7
Tower ring macros         +2,499.0
Timing                    +1,804.5
Accept queue              +1,932.0
Tower prep                +2,393.2
Window engine             +2,097.7
Sorter                    +2,598.8
Sorter, cluster list      +2,374.3
Sorter, jet list          +2,382.3
Record stage              +2,767.9
Record ring macros        +2,588.0
Readout                   +2,205.4
Output FIFO macros        +2,767.0
Registers                 +1,755.3
Top                       +2,216.9
========================  ==========

No path needed a change of the RTL. The block has not been laid out.

Gate-level simulation
---------------------

``make jtp-synth-gl`` synthesizes the 8-link build (top-K 6) through
``syn/sch_jtp_build.sv`` in the stock ASAP7 flow, with the settings of ``make
jtp-synth`` and no timing step. Its netlist (``1_2_yosys.v`` in
``build/jtp-synth-gl``) has 149,746 cells, 22 of them macros (16
``fakeram_256x128``, 4 ``fakeram7_256x256``, 2 ``fakeregfile_64x64``), and
53,181 um2 of area. The synthesis took 16 minutes on a machine shared with two
layout runs. ``make jtp-gl-test`` and ``make jtp-gl-reset`` simulate this
netlist and fail when it is missing. They use the macro models of ``dv/gl/``
and the simulators and cell models of the readout engine's gate-level runs.

``make jtp-gl-test`` runs ``short_traffic`` of ``dv/jtp/gl/test_jtp_gl_top.py``
with seed 251 in Verilator 5.052, on the netlist flattened into cell models
written from the Liberty files. The bench wrapper is
``dv/jtp/gl/sch_jtp_gl_tb_top.sv``. The test runs 600 crossings at a 3 MHz
accept rate with tower readout on, link faults at 1% of crossings and error
spells, random register writes (idle bank settings and swaps, forced
quarantine, delays, tower readout, busy level and clears) and TREADY high 60%
of the time. Every real-time record and every fragment is compared with the
model, and the test needs at least 600 records and 25 fragments. The same test
passes at RTL on the 8-link build with 773 records and 49 fragments.

``make jtp-gl-reset`` starts the netlist from x in Icarus Verilog 13 with the
platform's RVT cell models, with reset high for three cycles, holds reset for
four cycles and releases it. It checks that ``rt_valid_o``, ``rt_first_o``,
``busy_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``pready_o`` and
``pslverr_o`` hold neither x nor z in every reset cycle and in the 200 cycles
after the two-cycle release of the reset synchronizer.

=============  =========  ==============================================  =======
Target         Tool       Result                                          Time
=============  =========  ==============================================  =======
jtp-gl-reset   Icarus     pass, every control output known                2 min
jtp-gl-test    Verilator  pass, 773 records and 49 fragments equal to     14 min
                          the model, 0 problems
=============  =========  ==============================================  =======

The test itself took 5 seconds of the 14 minutes. Flattening the netlist took
2 minutes, Verilator 4 minutes and the compiler 8 minutes, on the shared
machine.
