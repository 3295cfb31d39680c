#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILE_LIST = ROOT / "rtl" / "sch_top.f"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
DATA_DIR = ROOT / "build" / "coverage"
COVER_DIR = ROOT / "dv" / "coverage"
TARGET = 90.0

EXCLUSION_LINE = re.compile(r"^(?P<file>\S+)\s+(?P<where>/(?:[^/\\]|\\.)+/|\d+(?:-\d+)?)\s+(?P<reason>\S.*)$")


@dataclass
class Point:
    kind: str
    comment: str
    line: int
    lines: set[int]
    count: int = 0
    excluded: bool = False

    @property
    def branch(self) -> bool:
        # case items and the arms of if and else-if chains come as line points
        return self.kind == "branch" or self.comment != "block"


@dataclass
class SourceFile:
    name: str
    points: dict = field(default_factory=dict)
    excluded_lines: set[int] = field(default_factory=set)


def read_file_list(path: Path) -> list[Path]:
    sources = []
    for line in path.read_text().splitlines():
        entry = line.split("//")[0].strip()
        if entry:
            sources.append((path.parent / entry).resolve())
    return sources


def parse_span(text: str, line: int) -> set[int]:
    if not text:
        return {line}
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged: Path):
    record = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")
    for text in merged.read_text(errors="replace").splitlines():
        match = record.match(text)
        if not match:
            continue
        fields = {}
        for item in match["key"].split("\x01"):
            name, _, value = item.partition("\x02")
            if name:
                fields[name] = value
        yield Path(fields.get("f", "")), fields, int(match["count"])


def load_exclusions(path: Path, files: dict[str, SourceFile], sources: dict[str, Path]) -> list[tuple]:
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION_LINE.match(text)
        if not match:
            raise SystemExit(f"{path.name}:{number}: expected a file, a line, range or /pattern/, and a reason")
        name = match["file"]
        if name not in files:
            raise SystemExit(f"{path.name}:{number}: {name} is not an RTL file of the build")
        source_lines = sources[name].read_text().splitlines()
        where = match["where"]
        if where.startswith("/"):
            pattern = re.compile(where[1:-1])
            lines = {index for index, line in enumerate(source_lines, 1) if pattern.search(line)}
        else:
            first, _, last = where.partition("-")
            lines = set(range(int(first), int(last or first) + 1))
        rules.append((number, name, where, match["reason"], lines))
    return rules


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def main() -> int:
    parser = argparse.ArgumentParser(description="line, branch and cover point coverage of the RTL")
    parser.add_argument("--data", type=Path, default=DATA_DIR, help="folder of coverage data files")
    parser.add_argument("--exclusions", type=Path, default=EXCLUSIONS)
    parser.add_argument("--target", type=float, default=TARGET, help="percent of lines and branches")
    args = parser.parse_args()

    runs = sorted(args.data.glob("*.dat"))
    if not runs:
        print(f"no coverage data in {args.data}", file=sys.stderr)
        return 1

    # merge and annotate
    report_dir = args.data / "report"
    report_dir.mkdir(parents=True, exist_ok=True)
    merged = report_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(run) for run in runs], check=True)
    subprocess.run(
        [
            "verilator_coverage",
            "--annotate",
            str(report_dir / "annotated"),
            "--annotate-all",
            "--annotate-min",
            "1",
            "--annotate-points",
            str(merged),
        ],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # points of every instance fold onto their source position
    sources = {path.name: path for path in read_file_list(FILE_LIST)}
    files = {name: SourceFile(name) for name in sources}
    covers = defaultdict(int)
    for path, fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind == "user" and path.parent.resolve() == COVER_DIR:
            covers[(path.name, int(fields["l"]), fields.get("o", ""))] += count
            continue
        if kind not in ("line", "branch") or path.name not in files or path.resolve() != sources[path.name]:
            continue
        line = int(fields["l"])
        key = (line, int(fields.get("n", 0)), kind, fields.get("o", ""))
        point = files[path.name].points.get(key)
        if point is None:
            point = Point(kind, fields.get("o", ""), line, parse_span(fields.get("S", ""), line))
            files[path.name].points[key] = point
        point.count += count

    # exclusions
    rules = load_exclusions(args.exclusions, files, sources)
    unused = []
    excluded = []
    for number, name, where, reason, lines in rules:
        points = [point for point in files[name].points.values() if point.line in lines]
        for point in points:
            point.excluded = True
        files[name].excluded_lines |= lines
        excluded.append((name, where, len(points), reason))
        if not points:
            unused.append(f"{args.exclusions.name}:{number}: {name} {where} matches no coverage point")

    # line and branch figures
    rows = []
    totals = [0, 0, 0, 0, 0, 0]
    for name in sources:
        source = files[name]
        attached = defaultdict(list)
        for point in source.points.values():
            for line in point.lines:
                attached[line].append(point)
        line_total = line_hit = line_excluded = 0
        for line, points in attached.items():
            if line in source.excluded_lines or all(point.excluded for point in points):
                line_excluded += 1
                continue
            line_total += 1
            line_hit += any(point.count > 0 for point in points if not point.excluded)
        branches = [point for point in source.points.values() if point.branch]
        branch_total = sum(not point.excluded for point in branches)
        branch_hit = sum(not point.excluded and point.count > 0 for point in branches)
        branch_excluded = len(branches) - branch_total
        rows.append((name, line_hit, line_total, line_excluded, branch_hit, branch_total, branch_excluded))
        for index, value in enumerate(rows[-1][1:]):
            totals[index] += value

    print(f"{'file':<24} {'lines':>15} {'excl':>5} {'branches':>15} {'excl':>5}")
    for name, line_hit, line_total, line_excluded, branch_hit, branch_total, branch_excluded in rows:
        short = " <" if min(percent(line_hit, line_total), percent(branch_hit, branch_total)) < args.target else ""
        print(
            f"{name:<24} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% {line_excluded:>4}"
            f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}% {branch_excluded:>4}{short}"
        )
    line_hit, line_total, line_excluded, branch_hit, branch_total, branch_excluded = totals
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(
        f"{'total':<24} {line_hit:>5}/{line_total:<5} {line_percent:5.1f}% {line_excluded:>4}"
        f" {branch_hit:>5}/{branch_total:<5} {branch_percent:5.1f}% {branch_excluded:>4}"
    )

    print(f"\n{'excluded':<24} {'points':>6}  reason")
    for name, where, count, reason in excluded:
        print(f"{name:<24} {count:>6}  {reason}")

    print("\nnot reached")
    for name in sources:
        text = sources[name].read_text().splitlines()
        points = files[name].points.values()
        for line, comment in sorted({(point.line, point.comment) for point in points if not point.excluded and point.count == 0}):
            print(f"{name}:{line}: {comment:<9} {text[line - 1].strip()}")

    # cover points
    print(f"\n{'cover point':<34} {'bound by':<22} {'hits':>10}")
    for (name, line, label), count in sorted(covers.items()):
        print(f"{label:<34} {name:<22} {count:>10}")
    missed = [label for (_, _, label), count in covers.items() if count == 0]

    print(f"\n{len(runs)} runs merged, annotated sources in {report_dir / 'annotated'}")
    failures = list(unused)
    if line_percent < args.target:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.target:g}%")
    if branch_percent < args.target:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.target:g}%")
    if not covers:
        failures.append("no cover point was built")
    if missed:
        failures.append(f"cover points never hit: {', '.join(sorted(missed))}")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
