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

The test command is `make ci`. It runs `make lint` and `make elab`, then the
test suite once with coverage collected (`make test COVERAGE=1`), then
`make formal` and `make mutants`, and last `make coverage`, which reports
from the data of that one test run. `.ci/run` installs any missing Debian
packages, creates `.venv` with the Python packages pinned in
`dv/requirements.txt`, calls `make ci` and repeats the summary line of the
test suite at the end. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, eqy, Python 3.11 and cocotb 2.1.

Tests and mutants run `JOBS` at a time, which is the number of cores unless
it is given (for example `make test JOBS=2` on a shared machine).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at the default and the smallest build |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level cocotb tests with assertions on |
| `make test COVERAGE=1` | the same tests built with line, branch and cover-point coverage |
| `make coverage` | the coverage figures and targets, from the data of the last `make test COVERAGE=1` |
| `make accuracy` | accuracy of the filter pipeline against the float64 model |
| `make rate` | latency at a 1 MHz Poisson accept rate, 5,000 accepts, and full raw readout |
| `make isolation` | latency and output shares with one bad, hot link and the output at 50% |
| `make formal` | SymbiYosys proofs of ordering, ownership and progress |
| `make mutants` | the mutant table run against the tests that must catch each mutant |
| `make pnr` | ASAP7 layout of the block at a reduced size in the OpenROAD flow, then the report check |
| `make gl-test` | one top-level test on the synthesized netlist of the layout build, in Icarus |
| `make gl-reset` | reset of the same netlist from x, with every control output known after it |

The steps of `make ci` took the times below with `JOBS=2` on an eight-core
machine shared with other work (load average about 18). They were measured
on the design as it was before the accept sequence number was added to the
event descriptor, when 88 tests passed and 2 failed as expected.

| Step | Time |
|---|---|
| `make lint` | 6 s |
| `make elab` | 7 s |
| `make test COVERAGE=1` | 31 min 46 s |
| `make formal` | 1 min 30 s |
| `make mutants` | 17 min 34 s |
| `make coverage` | 2 s |
| `make ci` | 51 min 5 s |

A plain `make test` took 19 min 18 s under the same conditions. Before the
suite ran once, `make ci` ran it both plain and with coverage.

The mutant step was timed before the equivalence proofs were started first
and given parallel jobs. Alone, that change took the longest proof from
608 s to 327 s.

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
| Setup slack at 320 MHz, slow corner, before placement | 0 or more | +188 ps, 729,000 cells and 148 macros | `make synth` |

`make ci` took 41 minutes on eight cores, and `make synth` takes 18 minutes.
The filter pipeline has a latency of 29 cycles and 69 multipliers at a maximum
window of 9. Details are in `doc/accuracy.rst`, `doc/performance.rst` and
`doc/coverage.rst`.

## Known issues

See `doc/known_issues.rst`.
