# Schelde-ROD

Schelde-ROD is a calorimeter readout engine for the back-end readout ASIC of a
hadronic calorimeter. It takes one frame per bunch crossing from each of up to
16 front-end links, keeps the last 512 crossings of every link in a ring,
copies a window of samples from every live link on each trigger accept,
reconstructs amplitude, phase and quality factor of every channel by
fixed-point optimal filtering, and sends one fragment per live link on a
128-bit AXI4-Stream. It runs on one 320 MHz clock and is configured over APB4.

```
 link[l] frame ─► link ingress[l] ─► ring[l] 512 rows ─► event builder[l] ─► derandomizer[l] 8 events
                     │ health, live                            ▲                        │
 strobe, accept ─► trigger synchronizer ─► accept queue ───────┘                        ▼
                                                             scheduler (deficit round robin)
                                                                          │
                     coefficient store ─► filter pipeline[p] ◄── channel feeder[p]
                                                  │
                                            packer[p] ─► record and raw FIFO[l] ─► output arbiter ─► AXI4-Stream
 APB ─► registers and counters
```

## Features

- 4 to 16 links, 6 to 12 channels a link, windows of 5 to 9 samples (7 by
  default), samples of 10 to 12 bits, one or two filter pipelines, set by one
  build parameter `CFG` of type `sch_cfg_t`.
- A 512-crossing ring a link with arrival delay, BCID check, frame-error,
  missing and second-frame detection, error score, stuck-link detection,
  quarantine and clean rejoin at an event boundary.
- A 16-entry accept queue with per-link read pointers, expiry of entries that
  wait past the ring's reach, and detection of irregular strobes.
- An eight-event derandomizer a link, per-link and combined busy.
- Deficit round robin scheduling with per-link weights into two filter
  pipelines, each reconstructing one channel a cycle.
- Optimal filtering as the reference documents describe it: amplitude and
  phase as weighted sums, reciprocal by table, interpolation and one
  Newton-Raphson step, quality factor, parabolic phase correction and
  calibration, with saturation flags.
- Two coefficient banks, swapped at a named event ID, with stores only to an
  idle bank.
- Per-link record and raw FIFOs, raw readout charged against per-link token
  buckets, and a deficit round robin output arbiter that sends whole
  fragments back to back.

The ports, fragment format, arithmetic and registers are specified in
`doc/interface.rst`. The software register header is `sw/sch_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and the file list `sch_top.f` |
| `dv/` | cocotb testbench, Python reference model and tests |
| `doc/` | specification, design review, known issues |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | register header |

## Running

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make formal`, `make mutants` and `make coverage`. `.ci/run` installs the Python packages into `.venv` and calls it.
The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 and
cocotb 2.1.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at the default and the smallest build |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level cocotb tests with assertions on |
| `make accuracy` | accuracy of the filter pipeline against the float64 model |
| `make rate` | latency at a 1 MHz Poisson accept rate, 5,000 accepts, and full raw readout |
| `make isolation` | latency and output shares with one bad, hot link and the output at 50% |
| `make coverage` | the test suite with line, branch and cover-point coverage |
| `make formal` | SymbiYosys proofs of ordering, ownership and progress |
| `make mutants` | the mutant table run against the tests that must catch each mutant |
| `make pnr` | ASAP7 layout of the block at a reduced size in the OpenROAD flow, then the report check |
| `make gl-test` | one top-level test on the synthesized netlist of the layout build, in Icarus |
| `make gl-reset` | reset of the same netlist from x, with every control output known after it |

## Measured results

Each figure names the make target that measured it. The targets are those of
the requirements.

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|
| Energy error against float64, 10 to 12-bit samples, W 5 to 9 | 1 LSB | 0.513 LSB | `make accuracy` |
| Phase error against float64, -25 to +25 ns | 0.1 ns | 0.0020 ns | `make accuracy` |
| Latency at 1 MHz, 99.9th percentile, 5% occupancy | 640 cycles | 681 cycles (missed) | `make rate` |
| Busy crossings at 1 MHz | 0 | 0 | `make rate` |
| Full raw readout at 1 MHz | no loss | no loss, 99.9th percentile 1,830 cycles | `make rate` |
| Other links' latency with one bad link, output at 50% | within 20% | within 8.6% | `make isolation` |
| Output shares with one bad link | within 5% of equal | within 0.15% | `make isolation` |
| Line and branch coverage of the RTL | 90% | 99.9% and 99.8% | `make coverage` |
| Formal proofs (FIFO, accept queue, builder, scheduler, output buffer) | proved | 5 of 5 unbounded | `make formal` |
| Mutants caught | 30, at most 2 waived | 27 killed, 3 proved equivalent by eqy, none waived | `make mutants` |
| Reduced block routed, no DRC violation, no negative slack at WC and BC | pass | not completed, stopped in clock tree synthesis (301,380 cells) | `make pnr` |
| Output arbiter alone, same criteria | pass | routed, 0 DRC, hold at BC -17.0 ps (missed) | `make pnr PNR_BUILD=output` |
| Top-level test on the synthesized netlist | pass | pass (random traffic, smallest build) | `make gl-test` |
| Control outputs after reset from x | known | known | `make gl-reset` |

`make pnr` lays out the block at 4 links, 6 channels, a maximum window of 5,
10-bit samples and one pipeline, because the full block is far past 40,000
cells. `make pnr PNR_BUILD=output` lays out the output arbiter alone at that
size. The layout and gate-level targets are not part of `make ci`.

`make ci` took 41 minutes on eight cores. Synthesis and timing at full size
(`make synth`) have not been measured yet. The filter pipeline has a latency
of 29 cycles and 69 multipliers at a maximum window of 9. Details are in
`doc/accuracy.rst`, `doc/performance.rst` and `doc/coverage.rst`.

## Known issues

See `doc/known_issues.rst`.
