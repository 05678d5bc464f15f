#!/usr/bin/env python3
"""Merge the coverage runs of dv/run.py --coverage, one report per build: line and branch figures and cover points."""

import argparse
import fnmatch
import functools
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
OUT = REPO / "build" / "coverage"
GOAL = 90.0
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
DESIGN_DIRS = ("rtl/core/", "rtl/lib/")
AREA_GAP = 3
AREAS_SHOWN = 10


class ReportError(Exception):
    pass


def tool(*arguments):
    result = subprocess.run(["verilator_coverage", *arguments], cwd=REPO, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage {arguments[0]} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def design_sources(builds):
    sources = set()
    lists = [REPO / "rtl" / f"rsl_{build}.f" for build in builds]
    while lists:
        for line in lists.pop().read_text().splitlines():
            line = re.sub(r"//.*", "", line).strip()
            if line.startswith("-f "):
                lists.append(REPO / line[3:].strip())
            elif line.startswith(DESIGN_DIRS):
                sources.add(line)
    return sources


def changed_sources(data_files):
    """Repository sources edited after the Verilator run that built a model, from its skip-identical stamp."""
    changed, unchecked = set(), []
    for model in sorted({path.parent.parent for path in data_files}):
        stamp = model / "Vtop__verFiles.dat"
        if not stamp.is_file():
            unchecked.append(model)
            continue
        for line in stamp.read_text(errors="replace").splitlines():
            match = re.match(r'S\s+(\d+)\s+\d+\s+(\d+)\s+\d+\s+(\d+)\s+\d+\s+"[^"]*"\s+"([^"]+)"', line)
            if not match or not match.group(4).startswith(str(REPO) + "/"):
                continue
            source = Path(match.group(4))
            if not source.is_file():
                changed.add(source)
                continue
            status = source.stat()
            if status.st_size != int(match.group(1)) or int(status.st_mtime) > max(int(match.group(2)), int(match.group(3))):
                changed.add(source)
    return sorted(changed), unchecked


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path.name}:{number}: unreadable coverage record")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if not {"f", "l", "t"} <= fields.keys():
            raise ReportError(f"{path.name}:{number}: record without file, line or type")
        fields["count"] = int(match.group(2))
        fields["l"] = int(fields["l"])
        try:
            fields["f"] = str(Path(fields["f"]).resolve().relative_to(REPO))
        except ValueError:
            pass
        points.append(fields)
    if not points:
        raise ReportError(f"{path.name}: no coverage records")
    return points


def by_source(points):
    """One point per source location, hit when any instance in any run hit it."""
    merged = {}
    for point in points:
        # Covergroup bins share their line, so the bin path is part of the key
        bin_path = point.get("h") if point["t"] == "covergroup" else None
        key = (point["f"], point["l"], point.get("n"), point["t"], point.get("o"), bin_path)
        if key in merged:
            merged[key]["count"] += point["count"]
            merged[key]["instances"] += 1
            merged[key]["hit"] += point["count"] > 0
        else:
            merged[key] = dict(point, instances=1, hit=int(point["count"] > 0))
    return list(merged.values())


def procedural(path):
    text = (REPO / path).read_text(errors="replace") if (REPO / path).is_file() else ""
    return re.search(r"^\s*(always\w*|initial|function|task)\b", text, re.M) is not None


def tool_totals(text):
    totals = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if not match:
            raise ReportError(f"no {kind} figure in the verilator_coverage summary")
        totals[kind] = (int(match.group(1)), int(match.group(2)))
    return totals


def read_exclusions(builds):
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) < 3 or not all(fields):
            raise ReportError(f"exclusions.txt:{number}: expected '[build:] file | source text | reason'")
        build, _, path = fields[0].rpartition(":")
        if build and build not in builds:
            if build not in ("small", "large"):
                raise ReportError(f"exclusions.txt:{number}: unknown build '{build}'")
            continue
        entries.append({"file": path.strip(), "text": " | ".join(fields[1:-1]), "reason": fields[-1], "line": number, "used": 0})
    return entries


@functools.cache
def source_lines(path):
    full = REPO / path
    return full.read_text(errors="replace").splitlines() if full.is_file() else []


def source_line(path, number):
    lines = source_lines(path)
    return lines[number - 1] if 0 < number <= len(lines) else ""


def span_text(point):
    """The source lines a point stands for, joined with single spaces."""
    numbers = [point["l"]]
    for part in point.get("S", "").split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            numbers += range(int(first), int(last or first) + 1)
    lines = [source_line(point["f"], number).strip() for number in sorted(set(numbers))]
    return " ".join(line for line in lines if line)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def areas(points):
    """Runs of uncovered points in one file with no covered point between them."""
    runs = []
    by_file = {}
    for point in points:
        by_file.setdefault(point["f"], []).append(point)
    for path, group in by_file.items():
        group.sort(key=lambda point: (point["l"], int(point.get("n", 0))))
        current = None
        for point in group:
            if point["count"]:
                current = None
                continue
            last = max(int(number) for number in re.findall(r"\d+", point.get("S", "")) + [point["l"]])
            if current and point["l"] - current["last"] <= AREA_GAP:
                current["points"] += 1
                current["last"] = max(current["last"], last)
            else:
                current = {"file": path, "first": point["l"], "last": last, "points": 1}
                runs.append(current)
    return sorted(runs, key=lambda run: (-run["points"], -(run["last"] - run["first"]), run["file"], run["first"]))


def point_name(point):
    if point["t"] == "covergroup":
        return point.get("h", "")
    return point.get("o") or source_line(point["f"], point["l"]).strip()[:60]


def report(build):
    problems = []
    out = OUT / build
    manifest = OUT / "sim" / f"coverage_files_{build}.txt"
    if not manifest.is_file():
        raise ReportError(f"{manifest.relative_to(REPO)} is missing, run dv/run.py --coverage --build {build} first")

    # Data files of every cocotb run
    listed = [REPO / line for line in manifest.read_text().split()]
    present = [path for path in listed if path.is_file()]
    for path in listed:
        if path not in present:
            problems.append(f"no coverage data from {path.relative_to(REPO)}")
    if not present:
        raise ReportError(f"no coverage data at all for the {build} build")

    # Annotation and exclusions read today's sources, so a source edited since its model was built spoils them
    changed, unchecked = changed_sources(present)
    for source in changed:
        problems.append(f"{source.relative_to(REPO)} changed after its coverage model was built, run make coverage again")
    for model in unchecked:
        problems.append(f"no Verilator file stamp in {model.relative_to(REPO)}, cannot tell whether its sources changed")

    # Merge and annotate
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    tool("--write", str(merged), *map(str, present))
    shutil.rmtree(out / "annotated", ignore_errors=True)
    tool("--annotate", str(out / "annotated"), "--annotate-points", str(merged))
    totals = tool_totals(tool("--report", "summary", str(merged)))
    tool("--write-info", str(out / "merged.info"), str(merged))

    points = read_points(merged)
    for kind, (hit, total) in totals.items():
        mine = [point for point in points if point["t"] == kind]
        if (sum(point["count"] > 0 for point in mine), len(mine)) != (hit, total):
            raise ReportError(f"{kind} points in merged.dat disagree with the verilator_coverage summary")

    # Exclusions, matched on the source text of a line or branch and on the name of a cover point
    exclusions = read_exclusions([build])
    kept, excluded = [], []
    for point in by_source(points):
        if point["t"] in ("line", "branch"):
            text = span_text(point)
        else:
            text = point_name(point)
        match = next((entry for entry in exclusions if fnmatch.fnmatch(point["f"], entry["file"]) and entry["text"] in text), None)
        if match:
            match["used"] += 1
            excluded.append(point)
            # An excluded point that a test reaches means the written reason is wrong
            if point["count"]:
                problems.append(f"exclusions.txt:{match['line']}: {point['f']}:{point['l']} {point_name(point) if point['t'] not in ('line', 'branch') else ''} is excluded but was hit {point['count']} times")
        else:
            kept.append(point)
    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"exclusions.txt:{entry['line']}: matches no coverage point ({entry['file']}: {entry['text']})")

    # Per-file line and branch figures
    required = design_sources([build])
    design = [point for point in kept if point["f"].startswith(DESIGN_DIRS) and point["t"] in ("line", "branch")]
    files = sorted({point["f"] for point in design} | required)
    rows, sums = [], {"line": [0, 0], "branch": [0, 0]}
    for path in files:
        row = [path]
        for kind in ("line", "branch"):
            mine = [point for point in design if point["f"] == path and point["t"] == kind]
            hit = sum(point["count"] > 0 for point in mine)
            sums[kind][0] += hit
            sums[kind][1] += len(mine)
            row += [f"{hit}/{len(mine)}", percent(hit, len(mine))]
        row.append(str(sum(point["f"] == path for point in excluded)))
        rows.append(row)
        if path in required and procedural(path) and not any(point["f"] == path for point in design + excluded):
            problems.append(f"no coverage points for {path}")

    width = max(len(row[0]) for row in rows)
    lines = [f"Coverage of the {build} build, {len(present)} runs merged", ""]
    lines.append(f"{'file':{width}}  {'lines':>9} {'':6}  {'branches':>9} {'':6}  excluded")
    for row in rows:
        lines.append(f"{row[0]:{width}}  {row[1]:>9} {row[2]:6}  {row[3]:>9} {row[4]:6}  {row[5]:>8}")
    line_hit, line_total = sums["line"]
    branch_hit, branch_total = sums["branch"]
    lines.append(f"{'total':{width}}  {f'{line_hit}/{line_total}':>9} {percent(line_hit, line_total):6}  "
                 f"{f'{branch_hit}/{branch_total}':>9} {percent(branch_hit, branch_total):6}  {len(excluded):>8}")
    for kind, (hit, total) in sums.items():
        if not total or 100.0 * hit / total < GOAL:
            problems.append(f"{kind} coverage of rtl/core and rtl/lib is {percent(hit, total).strip()}, below {GOAL:.0f}%")

    lines += ["", "Exclusions (points, file, source text or cover point)"]
    for entry in exclusions:
        lines.append(f"{entry['used']:4}  {entry['file']}  {entry['text']}")

    # Biggest uncovered areas
    lines += ["", "Largest uncovered areas (points, file:lines, first line)"]
    for run in areas(design)[:AREAS_SHOWN]:
        text = source_line(run["file"], run["first"]).strip()
        lines.append(f"{run['points']:4}  {run['file']}:{run['first']}-{run['last']}  {text[:70]}")

    # Cover properties and covergroup bins of the checkers, every one of which must be hit
    covers = sorted((point for point in kept if point["t"] in ("user", "covergroup")),
                    key=lambda point: (point["f"], point["l"], point_name(point)))
    missed = [point for point in covers if not point["count"]]
    hit_by = {}
    for path in present:
        for point in read_points(path):
            if point["t"] in ("user", "covergroup") and point["count"]:
                hit_by.setdefault((point["f"], point["l"], point_name(point)), set()).add(path.parent.name)
    lines += ["", f"Cover points ({len(covers) - len(missed)} of {len(covers)} hit; count, cover point, source, test modules that hit it)"]
    for point in covers:
        modules = ", ".join(sorted(hit_by.get((point["f"], point["l"], point_name(point)), ())))
        lines.append(f"{point['count']:>10}  {point_name(point)}  {point['f']}:{point['l']}  {modules}")
    for point in missed:
        problems.append(f"cover point not hit: {point_name(point)} ({point['f']}:{point['l']})")
    if not covers:
        problems.append("no cover points in the data")

    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)
    print(text)
    print(f"annotated sources in {(out / 'annotated').relative_to(REPO)}, lcov data in {(out / 'merged.info').relative_to(REPO)}")
    for problem in problems:
        print(f"coverage {build}: {problem}", file=sys.stderr)
    return not problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+", choices=("small", "large"))
    args = parser.parse_args()
    if shutil.which("verilator_coverage") is None:
        raise ReportError("verilator_coverage is not on PATH")
    passed = True
    for build in args.builds:
        try:
            passed = report(build) and passed
        except (ReportError, OSError) as error:
            print(f"coverage {build}: {error}", file=sys.stderr)
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        sys.exit(1)
