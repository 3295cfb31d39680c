import argparse
import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[2]
GL = ROOT / "dv" / "gl"
BUILD = ROOT / "build" / "gl"

# macro models and the bench wrapper
MODELS = [
    "sch_gl_fakeram.sv",
    "sch_gl_fakeregfile.sv",
    "fakeram_256x64.sv",
    "fakeram_256x128.sv",
    "fakeram7_256x256.sv",
    "fakeram7_256x32.sv",
    "fakeregfile_64x64.sv",
    "fakeregfile_128x64.sv",
    "sch_gl_tb_top.sv",
]


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--test-module", default="test_gl_top")
    parser.add_argument("--testcase", default="random_traffic")
    parser.add_argument("--seed", type=int, default=211)
    args = parser.parse_args()

    netlist = args.netlist.resolve()
    if not netlist.is_file():
        print(f"no netlist at {netlist}", file=sys.stderr)
        return 1
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    sources = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v", netlist] + [GL / name for name in MODELS]

    simulator = cocotb_runner.get_runner("icarus")
    simulator.build(
        sources=sources,
        hdl_toplevel="sch_gl_tb_top",
        build_dir=BUILD / "test",
        timescale=("1ns", "1ps"),
        always=True,
    )

    # the runner hands its own search path to the simulator's Python
    sys.path[:0] = [str(GL), str(ROOT / "dv" / "tests"), str(ROOT / "dv")]
    results = simulator.test(
        test_module=args.test_module,
        hdl_toplevel="sch_gl_tb_top",
        testcase=args.testcase,
        seed=args.seed,
        build_dir=BUILD / "test",
        test_dir=BUILD / "test" / args.testcase,
    )

    tests, failed = get_results(results)
    print(f"{args.test_module}.{args.testcase} on {netlist.name}: {tests} run, {failed} failed")
    return 0 if tests > 0 and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
