#!/usr/bin/env python3
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DATA = ROOT / "build" / "coverage"
REPORT = DATA / "report"
WAIVERS = ROOT / "dv" / "coverage" / "waivers.vlt"
TARGET = 90.0

# cover points that may stay at zero hits, by label, each with its reason
WAIVED_COVER_POINTS: dict[str, str] = {}

WAIVER = re.compile(r'^coverage_off -file "\*/(?P<file>\S+)" -lines (?P<line>\d+)\S*\s+// (?P<text>.+)$')
SUMMARY = re.compile(r"^\s+(?P<kind>line|branch|user)\s+: \S+% \(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)$", re.M)
POINT = re.compile(r"^[-+](?P<count>\d+)\s+point: type=user comment=(?P<label>\S+)", re.M)


def stale_waivers() -> list[str]:
    # line waivers of files that change often must still sit on the text they name
    failures = []
    for text in WAIVERS.read_text().splitlines():
        match = WAIVER.match(text)
        if not match:
            continue
        lines = (ROOT / match["file"]).read_text().splitlines()
        line = int(match["line"])
        if line > len(lines) or lines[line - 1].strip() != match["text"].strip():
            failures.append(f"waiver of {match['file']} line {line} no longer sits on '{match['text']}'")
    return failures


def main() -> int:
    runs = sorted(path for path in DATA.glob("*.dat") if path.stat().st_size)
    if not runs:
        print(f"no coverage data in {DATA}, run make test COVERAGE=1 first", file=sys.stderr)
        return 1

    shutil.rmtree(REPORT, ignore_errors=True)
    REPORT.mkdir(parents=True)
    command = ["verilator_coverage", "--write", str(REPORT / "merged.dat"), "--write-info", str(REPORT / "coverage.info")]
    subprocess.run(command + [str(run) for run in runs], check=True)
    annotated = REPORT / "annotated"
    command = ["verilator_coverage", "--annotate", str(annotated), "--annotate-all", "--annotate-points", "--annotate-min", "1"]
    summary = subprocess.run(command + [str(REPORT / "merged.dat")], check=True, capture_output=True, text=True).stdout
    print(summary)

    figures = {match["kind"]: (int(match["hit"]), int(match["total"])) for match in SUMMARY.finditer(summary)}
    failures = stale_waivers()
    for kind in ("line", "branch"):
        hit, total = figures.get(kind, (0, 0))
        if not total:
            failures.append(f"no {kind} points in the coverage data")
        elif 100.0 * hit < TARGET * total:
            failures.append(f"{kind} coverage {100.0 * hit / total:.1f}% is below {TARGET:g}%")

    # cover points, summed over instances
    hits = defaultdict(int)
    for path in sorted(annotated.glob("*_cover.sv")):
        for match in POINT.finditer(path.read_text()):
            hits[(path.name, match["label"])] += int(match["count"])
    if not hits:
        failures.append("no cover point in the coverage data")
    for (name, label), count in sorted(hits.items()):
        print(f"{label:<34} {name:<22} {count:>10}")
        if not count and label not in WAIVED_COVER_POINTS:
            failures.append(f"cover point {label} never hit")

    print(f"\n{len(runs)} runs merged, annotated sources in {annotated}")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
