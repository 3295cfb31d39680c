import fcntl
import hashlib
import json
import os
import re
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[2]
TOP_FILE_LIST = ROOT / "rtl" / "sch_top.f"
TB_TOP = ROOT / "dv" / "tb" / "sch_tb_top.sv"
JTP_FILE_LIST = ROOT / "rtl" / "jtp" / "sch_jtp_top.f"
JTP_TB_TOP = ROOT / "dv" / "jtp" / "tb" / "sch_jtp_tb_top.sv"
WAIVERS = ROOT / "rtl" / "lint" / "verilator.vlt"
SIM_ROOT = ROOT / "build" / "sim"
COVERAGE_ROOT = ROOT / "build" / "coverage"
COVER_POINTS = ROOT / "dv" / "coverage"
COVERAGE_WAIVERS = COVER_POINTS / "waivers.vlt"
JTP_COVERAGE_ROOT = COVERAGE_ROOT / "jtp"
JTP_COVER_POINTS = COVER_POINTS / "jtp"
JTP_COVERAGE_WAIVERS = JTP_COVER_POINTS / "waivers.vlt"
PYTHON_PATH = [ROOT / "dv" / "tests", ROOT / "dv"]
JTP_PYTHON_PATH = [ROOT / "dv" / "jtp" / "tests", ROOT / "dv"]

BUILD_JOBS = 2

# Verilator 5.052 has crashed now and then with an internal fault while verilating on several
# threads, so verilation runs on one thread. The generated C++ is still grouped into several files,
# because -j 1 would put it into one file that a single compiler job takes two minutes over.
BUILD_ARGS = [
    "--assert",
    "--verilate-jobs",
    "1",
    "--output-groups",
    "4",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]

# coverage builds count lines, branches and the cover points bound into the units
COVERAGE = os.environ.get("SCH_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# cocotb runs make with up to four jobs, too many on a machine shared by the team
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


class PortsOnlyVerilator(cocotb_runner.Verilator):
    # make only the toplevel's own signals public. cocotb makes every signal public, which stops
    # Verilator from optimizing and makes a full-size run about 1.6 times slower.
    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def read_file_list(path: Path) -> list[Path]:
    sources = []
    for line in path.read_text().splitlines():
        entry = line.split("//")[0].strip()
        if entry:
            sources.append((path.parent / entry).resolve())
    return sources


def build_folder(toplevel: str, settings: dict) -> Path:
    digest = hashlib.sha1(json.dumps(settings, sort_keys=True).encode()).hexdigest()
    return SIM_ROOT / f"{toplevel}-{digest[:10]}"


def run(
    test_module: str,
    toplevel: str,
    parameters: dict | None = None,
    file_list: Path | None = TOP_FILE_LIST,
    extra_sources: list[Path] | None = None,
    seed: int = 1,
    testcase: str | None = None,
    plusargs: list[str] | None = None,
    waves: bool = False,
    ports_only: bool = False,
    run_name: str | None = None,
    python_path: list[Path] | None = None,
) -> None:
    parameters = dict(parameters or {})
    sources = read_file_list(file_list) if file_list else []
    sources += [Path(source).resolve() for source in extra_sources or []]
    if not sources:
        raise ValueError("no sources to build")

    # Each block keeps its own cover points, waivers and data folder, and a build takes the jet
    # trigger processor's whenever it holds sch_jtp_pkg. The readout engine's cover points import
    # sch_pkg, so its builds without that package get none.
    jtp = any(source.name == "sch_jtp_pkg.sv" for source in sources)
    coverage_root = JTP_COVERAGE_ROOT if jtp else COVERAGE_ROOT
    coverage_waivers = JTP_COVERAGE_WAIVERS if jtp else COVERAGE_WAIVERS
    build_args = list(BUILD_ARGS)
    if COVERAGE:
        build_args += COVERAGE_ARGS
        if jtp:
            sources += sorted(JTP_COVER_POINTS.glob("*.sv"))
        elif any(source.name == "sch_pkg.sv" for source in sources):
            sources += sorted(COVER_POINTS.glob("*.sv"))

    settings = {
        "sources": [str(source) for source in sources],
        "parameters": {name: str(value) for name, value in parameters.items()},
        "build_args": build_args,
        "waves": waves,
    }
    if ports_only:
        settings["public"] = toplevel
    build_dir = build_folder(toplevel, settings)
    build_dir.mkdir(parents=True, exist_ok=True)

    simulator = cocotb_runner.get_runner("verilator")
    control_files = [cocotb_runner.VerilatorControlFile(WAIVERS)]
    if COVERAGE:
        control_files.append(cocotb_runner.VerilatorControlFile(coverage_waivers))
    if ports_only:
        simulator = PortsOnlyVerilator()
        control_files.append(cocotb_runner.VerilatorControlFile(build_dir / "public.vlt"))

    # parallel tests of one build wait here while the first one compiles it
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if ports_only:
            (build_dir / "public.vlt").write_text(f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n')
        build = dict(
            sources=control_files + sources,
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=build_args,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            waves=waves,
        )
        # a crash of the tool itself is tried once more, and a second crash fails the test
        try:
            simulator.build(**build)
        except RuntimeError as error:
            if "return code: 139" not in str(error):
                raise
            print(f"verilator crashed while building {build_dir.name}, building once more")
            simulator.build(**build, always=True)

    test_name = run_name or os.environ.get("PYTEST_CURRENT_TEST", test_module).split(" ")[0]
    run_dir = build_dir / re.sub(r"[^A-Za-z0-9_.-]+", "_", test_name)
    python_path = [str(path) for path in python_path or PYTHON_PATH]
    if os.environ.get("PYTHONPATH"):
        python_path.append(os.environ["PYTHONPATH"])

    plusargs = list(plusargs or [])
    if COVERAGE:
        coverage_root.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_root / build_dir.name}-{run_dir.name}.dat")

    results = simulator.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        plusargs=[
            "+verilator+rand+reset+2",
            f"+verilator+seed+{seed}",
        ]
        + plusargs,
        extra_env={"PYTHONPATH": os.pathsep.join(python_path)},
        build_dir=build_dir,
        test_dir=run_dir,
        waves=waves,
    )

    tests, failed = get_results(results)
    assert tests > 0, f"{test_module} ran no cocotb test"
    assert failed == 0, f"{failed} of {tests} cocotb tests failed"
