#!/usr/bin/env python3
import argparse
import json
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import BLOCKS, ROOT, read_table, write_table

WORK = ROOT / "build" / "mutants"
FILE_LIST = "rtl/sch_top.f"
ACCEPTED_SURVIVORS = ("waived", "equivalent")


def prepare(folder, mutant=None):
    """Copy rtl/ and dv/ into folder and apply the mutant, if any."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    skip = shutil.ignore_patterns("__pycache__", ".pytest_cache", "mutants")
    shutil.copytree(ROOT / "rtl", folder / "rtl", ignore=skip)
    shutil.copytree(ROOT / "dv", folder / "dv", ignore=skip)
    if mutant is None:
        return True

    path = folder / mutant.file
    lines = path.read_text().splitlines(keepends=True)
    if mutant.line > len(lines) or lines[mutant.line - 1].strip() != mutant.old:
        return False
    line = lines[mutant.line - 1]
    indent = line[: len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[mutant.line - 1] = indent + mutant.new + ending
    path.write_text("".join(lines))
    return True


def execute(command, folder, log_name, environment, timeout):
    """Run command in folder, killing its whole process group at the time-out."""
    started = time.monotonic()
    with open(folder / log_name, "w") as log:
        process = subprocess.Popen(
            command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, env=environment, start_new_session=True
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - started


def built(folder):
    """False when a simulator build under folder has no executable."""
    builds = [path for path in (folder / "build" / "sim").glob("*-*") if path.is_dir()]
    for build in builds:
        toplevel = build.name.rsplit("-", 1)[0]
        if not (build / toplevel).is_file():
            return False
    return bool(builds)


def run_test(folder, test, timeout):
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", test]
    environment = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
    # plain builds, without coverage counters
    environment.pop("SCH_COVERAGE", None)
    code, seconds = execute(command, folder, "pytest.log", environment, timeout)
    if code is None:
        return "timeout", seconds
    if code == 0:
        return "survived", seconds
    if not built(folder):
        return "no-build", seconds
    if code != 1:
        return "error", seconds
    text = (folder / "pytest.log").read_text(errors="replace")
    return ("killed (assertion)" if "Assertion failed" in text else "killed"), seconds


def run_baseline(test, timeout):
    name = test.replace("/", "_").replace(":", "_").replace("[", "_").replace("]", "")
    folder = WORK / "baseline" / name
    prepare(folder)
    result, seconds = run_test(folder, test, timeout)
    return {"test": test, "result": "passed" if result == "survived" else result, "seconds": seconds}


def run_mutant(mutant, timeout):
    folder = WORK / mutant.ident
    if not prepare(folder, mutant):
        return {"id": mutant.ident, "result": "line gone", "seconds": 0.0}
    result, seconds = run_test(folder, mutant.test, timeout)
    if result.startswith("killed"):
        shutil.rmtree(folder / "build", ignore_errors=True)
    return {"id": mutant.ident, "result": result, "seconds": seconds}


def run_equivalence(mutant, timeout, jobs):
    """Prove the mutated unit equivalent to the design's with eqy."""
    folder = WORK / mutant.ident
    if not prepare(folder, mutant):
        return {"id": mutant.ident, "result": "line gone", "seconds": 0.0}
    # the RAM wrappers are alike on both sides, so they are boxed and compared at their ports
    boxes = "--blackboxed-module sch_ram_1p --blackboxed-module sch_ram_1r1w"
    config = []
    for side, file_list in (("gold", ROOT / FILE_LIST), ("gate", folder / FILE_LIST)):
        config += [
            f"[{side}]",
            f"read_slang --ignore-assertions -F {file_list} --top {mutant.unit} {boxes}",
            f"prep -top {mutant.unit}",
            "",
        ]
    config += ["[strategy sat]", "use sat", "depth 5", ""]
    (folder / "equivalence.eqy").write_text("\n".join(config))

    # abc inside yosys hangs on a long TMPDIR
    environment = dict(os.environ, TMPDIR="/tmp")
    command = ["eqy", "-j", str(jobs), "-f", "equivalence.eqy"]
    code, seconds = execute(command, folder, "eqy.log", environment, timeout)
    text = (folder / "eqy.log").read_text(errors="replace")
    if code is None:
        result = "timeout"
    elif code == 0 and "DONE (PASS" in text:
        result = "equivalent"
    elif "DONE (FAIL" in text:
        result = "not equivalent"
    else:
        result = "error"
    return {"id": mutant.ident, "result": result, "seconds": seconds}


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the RTL and run its test.")
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when none")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock seconds a run")
    parser.add_argument("--no-baseline", action="store_true", help="skip the runs on unmutated RTL")
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="rod", help="block whose table is run")
    args = parser.parse_args()

    global WORK, FILE_LIST
    table = BLOCKS[args.block]["table"]
    if args.block == "jtp":
        WORK = ROOT / "build" / "mutants-jtp"
        FILE_LIST = "rtl/jtp/sch_jtp_top.f"
    mutants = read_table(table)
    chosen = [mutant for mutant in mutants if not args.ids or mutant.ident in args.ids]
    missing = set(args.ids) - {mutant.ident for mutant in chosen}
    if missing:
        parser.error(f"no such mutant: {', '.join(sorted(missing))}")

    # rows shown equivalent are proved again instead of simulated
    to_prove = [mutant for mutant in chosen if mutant.result == "equivalent"]
    to_run = [mutant for mutant in chosen if mutant.result != "equivalent"]
    tests = [] if args.no_baseline else sorted({mutant.test for mutant in to_run})
    WORK.mkdir(parents=True, exist_ok=True)

    # A proof takes far longer than a simulation and its partitions run serially by default, so
    # proofs start first and get the jobs of the pool for their partitions.
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_equivalence, mutant, args.timeout, args.jobs) for mutant in to_prove]
        baselines = [pool.submit(run_baseline, test, args.timeout) for test in tests]
        runs += [pool.submit(run_mutant, mutant, args.timeout) for mutant in to_run]
        baseline_results = [future.result() for future in baselines]
        results = {result["id"]: result for result in (future.result() for future in runs)}

    failures = []
    for baseline in baseline_results:
        print(f"baseline  {baseline['result']:20} {baseline['seconds']:6.0f} s  {baseline['test']}")
        if baseline["result"] != "passed":
            failures.append(f"baseline of {baseline['test']} {baseline['result']}")

    for mutant in chosen:
        result = results[mutant.ident]["result"]
        seconds = results[mutant.ident]["seconds"]
        print(f"{mutant.ident:8}  {result:20} {seconds:6.0f} s  {mutant.unit}:{mutant.line}")
        accepted = result.startswith("killed") or result == "equivalent"
        if result == "survived" and mutant.result == "waived":
            accepted = True
        if not accepted:
            failures.append(f"{mutant.ident} {result}")

    waived = [mutant.ident for mutant in mutants if mutant.result == "waived"]
    if len(waived) > 2:
        failures.append(f"{len(waived)} rows waived: {', '.join(waived)}")

    (WORK / "results.json").write_text(
        json.dumps({"baselines": baseline_results, "mutants": list(results.values())}, indent=2) + "\n"
    )
    if args.update:
        for mutant in mutants:
            if mutant.ident in results and mutant.result not in ACCEPTED_SURVIVORS:
                mutant.result = results[mutant.ident]["result"]
        write_table(mutants, table)

    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
