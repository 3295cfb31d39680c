import argparse
import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[2]
GL = ROOT / "dv" / "gl"
JTP_GL = ROOT / "dv" / "jtp" / "gl"
BUILD = ROOT / "build" / "gl"

sys.path.insert(0, str(ROOT / "dv"))
from tb.runner import PortsOnlyVerilator  # noqa: E402

MACROS = [
    GL / name
    for name in (
        "sch_gl_fakeram.sv",
        "sch_gl_fakeregfile.sv",
        "fakeram_256x64.sv",
        "fakeram_256x128.sv",
        "fakeram7_256x256.sv",
        "fakeram7_256x32.sv",
        "fakeregfile_64x64.sv",
        "fakeregfile_128x64.sv",
    )
]

# bench wrapper, test and python path of each block
BLOCKS = {
    "rod": dict(
        toplevel="sch_gl_tb_top",
        wrapper=GL / "sch_gl_tb_top.sv",
        test_module="test_gl_top",
        testcase="random_traffic",
        seed=211,
        python_path=[GL, ROOT / "dv" / "tests", ROOT / "dv"],
    ),
    "jtp": dict(
        toplevel="sch_jtp_gl_tb_top",
        wrapper=JTP_GL / "sch_jtp_gl_tb_top.sv",
        test_module="test_jtp_gl_top",
        testcase="short_traffic",
        seed=251,
        python_path=[JTP_GL, ROOT / "dv" / "jtp" / "tests", ROOT / "dv"],
    ),
}

# Verilator has no x, so flops and macro words start at random values and the read word of an idle
# macro is random. The flattened netlist is compiled without optimization and on every core, because
# at -Os two compiler jobs had built 10 of the 145 files of the layout build in 35 minutes.
VERILATOR_ARGS = [
    "-CFLAGS",
    "-O0",
    "--verilate-jobs",
    "1",
    "--output-groups",
    "8",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="rod")
    # verilator takes the netlist flattened into its cell models, icarus the netlist of the flow
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--simulator", choices=["verilator", "icarus"], default="verilator")
    parser.add_argument("--testcase")
    parser.add_argument("--seed", type=int)
    args = parser.parse_args()

    block = BLOCKS[args.block]
    testcase = args.testcase or block["testcase"]
    seed = block["seed"] if args.seed is None else args.seed
    netlist = args.netlist.resolve()
    if not netlist.is_file():
        print(f"no netlist at {netlist}", file=sys.stderr)
        return 1

    toplevel = block["toplevel"]
    build_dir = BUILD / f"{args.block}-{args.simulator}"
    design = [netlist] + MACROS + [block["wrapper"]]
    if args.simulator == "verilator":
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = os.cpu_count() or 1
        simulator = PortsOnlyVerilator()
        build_dir.mkdir(parents=True, exist_ok=True)
        public = build_dir / "public.vlt"
        public.write_text(f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n')
        sources = [cocotb_runner.VerilatorControlFile(public)] + design
        build_args = VERILATOR_ARGS
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    else:
        cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
        simulator = cocotb_runner.get_runner("icarus")
        sources = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"] + design
        build_args = []
        plusargs = []

    simulator.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )

    # the runner hands its own search path to the simulator's Python
    sys.path[:0] = [str(path) for path in block["python_path"]]
    results = simulator.test(
        test_module=block["test_module"],
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        plusargs=plusargs,
        build_dir=build_dir,
        test_dir=build_dir / testcase,
    )

    tests, failed = get_results(results)
    print(f"{block['test_module']}.{testcase} on {netlist.name} in {args.simulator}: {tests} run, {failed} failed")
    return 0 if tests > 0 and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
