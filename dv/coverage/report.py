#!/usr/bin/env python3
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DATA = ROOT / "build" / "coverage"
REPORT = DATA / "report"
TARGET = 90.0


@dataclass
class Block:
    name: str
    title: str
    data: Path
    cover_points: Path
    waivers: Path
    # cover points that may stay at zero hits, by label, each with its reason
    waived_cover_points: dict[str, str]


BLOCKS = [
    Block(
        name="rod",
        title="readout engine",
        data=DATA,
        cover_points=ROOT / "dv" / "coverage",
        waivers=ROOT / "dv" / "coverage" / "waivers.vlt",
        waived_cover_points={},
    ),
    Block(
        name="jtp",
        title="jet trigger processor",
        data=DATA / "jtp",
        cover_points=ROOT / "dv" / "coverage" / "jtp",
        waivers=ROOT / "dv" / "coverage" / "jtp" / "waivers.vlt",
        waived_cover_points={},
    ),
]

WAIVER = re.compile(r'^coverage_off -file "\*/(?P<file>\S+)" -lines (?P<line>\d+)\S*\s+// (?P<text>.+)$')
SUMMARY = re.compile(r"^\s+(?P<kind>line|branch|user)\s+: \S+% \(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)$", re.M)
RECORD = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
LABEL = re.compile(r"^\s*(?P<label>\w+)\s*:\s*\n\s*cover property", re.M)


def stale_waivers(block: Block) -> list[str]:
    # line waivers of files that change often must still sit on the text they name
    failures = []
    for text in block.waivers.read_text().splitlines():
        match = WAIVER.match(text)
        if not match:
            continue
        lines = (ROOT / match["file"]).read_text().splitlines()
        line = int(match["line"])
        if line > len(lines) or lines[line - 1].strip() != match["text"].strip():
            failures.append(f"waiver of {match['file']} line {line} no longer sits on '{match['text']}'")
    return failures


def read_points(path: Path) -> list[tuple[dict[str, str], int]]:
    points = []
    for text in path.read_text().splitlines():
        match = RECORD.match(text)
        if match:
            fields = dict(field.split("\x02", 1) for field in match["key"].split("\x01") if field)
            points.append((fields, int(match["count"])))
    return points


def source_path(fields: dict[str, str]) -> Path:
    path = Path(fields["f"])
    return path.resolve().relative_to(ROOT) if path.is_absolute() else path


def merge(block: Block, report: Path) -> str | None:
    runs = sorted(path for path in block.data.glob("*.dat") if path.stat().st_size)
    if not runs:
        return None
    report.mkdir(parents=True)
    command = ["verilator_coverage", "--write", str(report / "merged.dat"), "--write-info", str(report / "coverage.info")]
    subprocess.run(command + [str(run) for run in runs], check=True)
    annotated = report / "annotated"
    command = ["verilator_coverage", "--annotate", str(annotated), "--annotate-all", "--annotate-points", "--annotate-min", "1"]
    summary = subprocess.run(command + [str(report / "merged.dat")], check=True, capture_output=True, text=True).stdout
    print(f"{block.title}: {len(runs)} runs merged, annotated sources in {annotated}")
    print(summary)
    return summary


def check(block: Block, results: dict[str, tuple[int, int, int, int, int, int]]) -> list[str]:
    report = REPORT / block.name
    summary = merge(block, report)
    if summary is None:
        return [f"no coverage data of the {block.title} in {block.data}, run make test COVERAGE=1 first"]
    failures = stale_waivers(block)

    # line and branch points of the RTL, by source file
    points = read_points(report / "merged.dat")
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    hits = defaultdict(int)
    for fields, count in points:
        path = source_path(fields)
        if fields["t"] in ("line", "branch") and path.parts[0] == "rtl":
            figure = files[path][fields["t"]]
            figure[0] += count > 0
            figure[1] += 1
        elif fields["t"] == "user" and path.parent == block.cover_points.relative_to(ROOT):
            hits[(path.name, fields["o"])] += count

    print(f"{'file':<34} {'lines':>11} {'branches':>11}")
    for path, figure in sorted(files.items()):
        print(f"{str(path):<34} {'%d/%d' % tuple(figure['line']):>11} {'%d/%d' % tuple(figure['branch']):>11}")

    # the RTL figures must agree with those of verilator_coverage, or points were left out
    shares = []
    verilator = {match["kind"]: (int(match["hit"]), int(match["total"])) for match in SUMMARY.finditer(summary)}
    for kind in ("line", "branch"):
        hit = sum(figure[kind][0] for figure in files.values())
        total = sum(figure[kind][1] for figure in files.values())
        shares += [hit, total]
        if not total:
            failures.append(f"no {kind} points of the {block.title} in the coverage data")
        elif 100.0 * hit < TARGET * total:
            failures.append(f"{block.title} {kind} coverage {100.0 * hit / total:.1f}% is below {TARGET:g}%")
        if verilator.get(kind) != (hit, total):
            failures.append(f"{block.title} {kind} points {hit}/{total} differ from verilator_coverage's {verilator.get(kind)}")

    # cover points, summed over instances, and every one declared in a checker must be in the data
    declared = {
        (path.name, match["label"])
        for path in sorted(block.cover_points.glob("*_cover.sv"))
        for match in LABEL.finditer(path.read_text())
    }
    if not declared:
        failures.append(f"no cover point declared in {block.cover_points}")
    for name, label in sorted(declared - hits.keys()):
        failures.append(f"cover point {label} of {name} is not in the coverage data")
    for (name, label), count in sorted(hits.items()):
        waived = label in block.waived_cover_points
        print(f"{label:<34} {name:<26} {count:>10}{'  waived' if waived and not count else ''}")
        if not count and not waived:
            failures.append(f"cover point {label} of the {block.title} never hit")
    reached = sum(1 for count in hits.values() if count)
    print()

    results[block.name] = (*shares, reached, len(hits))
    return failures


def main() -> int:
    shutil.rmtree(REPORT, ignore_errors=True)
    failures = []
    results = {}
    for block in BLOCKS:
        failures += check(block, results)

    print(f"{'block':<24} {'lines':>18} {'branches':>18} {'cover points':>14}")
    for block in BLOCKS:
        if block.name not in results:
            continue
        line_hit, line_total, branch_hit, branch_total, reached, points = results[block.name]
        lines = f"{line_hit}/{line_total} {100.0 * line_hit / max(line_total, 1):5.1f}%"
        branches = f"{branch_hit}/{branch_total} {100.0 * branch_hit / max(branch_total, 1):5.1f}%"
        print(f"{block.title:<24} {lines:>18} {branches:>18} {f'{reached}/{points}':>14}")

    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
