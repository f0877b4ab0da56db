#!/usr/bin/env python3

import argparse
import collections
import pathlib
import re
import subprocess
import sys

TARGET = 90.0
POINT = re.compile(r"^[+-](\d+)  point: type=(\S+) comment=(.*) hier=(\S*)$")
SOURCE = re.compile(r"^[ %~](?: {6}|\d{6,})(?: |$)")
COVER_NAME = re.compile(r"^\s*(c_\w+)\s*:\s*$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            fail(f"{path}:{number}: needs file, line or range, and a reason")
        first, _, last = fields[1].partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            fail(f"{path}:{number}: bad line range {fields[1]}")
        exclusions.append([fields[0], int(first), int(last or first), fields[2], 0])
    return exclusions


def collect_runs(entries, known_fail):
    runs, problems = [], []
    for entry in entries:
        name, _, directory = entry.partition("=")
        status_file = pathlib.Path(directory, "status")
        status = status_file.read_text().strip() if status_file.exists() else "FAIL no result"
        data = pathlib.Path(directory, "coverage.dat")
        if status == "PASS" and data.exists():
            runs.append(str(data))
        elif status == "PASS":
            problems.append(f"{name}: passed but wrote no coverage.dat")
        elif name in known_fail:
            print(f"{name:30s} {status}, known failure, data left out")
        else:
            problems.append(f"{name}: {status}, data left out")
    return runs, problems


def parse_annotation(path, source_lines):
    """Return {line: [(type, comment, hier, count)]} for one annotated file."""
    points = collections.defaultdict(list)
    line_number = 0
    lines = path.read_text(errors="replace").splitlines()
    for text in lines[1:]:
        match = POINT.match(text)
        if match:
            count, kind, comment, hier = match.groups()
            points[line_number].append((kind, comment, hier, int(count)))
        elif SOURCE.match(text):
            line_number += 1
        else:
            fail(f"unparsed line in {path}: {text!r}")
    if abs(line_number - source_lines) > 1:
        fail(f"{path} has {line_number} source lines, the source has {source_lines}")
    return points


def merge_instances(points):
    """Fold the points of one source line over instances and parameter sets.

    A point is identified by type, comment and its order among equal points
    of the same instance on that line, and counts as hit if any instance hit it.
    """
    merged = {}
    for hier in sorted({point[2] for point in points}):
        seen = collections.Counter()
        for kind, comment, point_hier, count in points:
            if point_hier != hier:
                continue
            key = (kind, comment, seen[(kind, comment)])
            seen[(kind, comment)] += 1
            merged[key] = merged.get(key, 0) + count
    return merged


def read_user_points(path):
    counts = collections.Counter()
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in body.split("\x01") if "\x02" in part)
        if fields.get("t") == "user":
            counts[(fields.get("f", ""), fields.get("o", ""))] += int(count)
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(hit, total):
    shown = f"{percent(hit, total):5.1f}%" if total else "     -"
    return f"{hit:6d}/{total:<6d}{shown}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("entries", nargs="+")
    args = parser.parse_args()

    out = pathlib.Path(args.dir)
    exclusions = read_exclusions(pathlib.Path(args.exclusions))
    runs, problems = collect_runs(args.entries, args.known_fail.split())
    if not runs:
        fail("no run left coverage data")

    # MERGE AND ANNOTATE
    merged = out / "merged.dat"
    annotated = out / "annotate"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + runs, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["rm", "-rf", str(annotated)], check=True)
    subprocess.run(["verilator_coverage", "--annotate-points", "--annotate-all", "--annotate",
                    str(annotated), str(merged)], check=True, stdout=subprocess.DEVNULL)

    # PER-FILE FIGURES
    # The annotation keeps base names only, so they must be unique under rtl.
    sources = [path for path in pathlib.Path("rtl").rglob("*") if path.suffix in (".v", ".vh")]
    rtl_files = {path.name: path for path in sources}
    if len(rtl_files) != len(sources):
        fail("two RTL files share a base name")
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = []
    for path in sorted(annotated.rglob("*")):
        if not path.is_file() or path.name not in rtl_files:
            continue
        source = rtl_files[path.name]
        points = parse_annotation(path, len(source.read_text().splitlines()))
        for line, line_points in sorted(points.items()):
            excluded = [item for item in exclusions
                        if item[0] == str(source) and item[1] <= line <= item[2]]
            for key, count in merge_instances(line_points).items():
                if key[0] not in ("line", "branch"):
                    continue
                if excluded:
                    excluded[0][4] += 1
                    continue
                column = 0 if key[0] == "line" else 2
                totals[str(source)][column] += 1
                totals[str(source)][column + 1] += count > 0
                if count == 0:
                    holes.append((str(source), line, key[0]))
    if not totals:
        fail(f"no RTL file found in {annotated}")

    print(f"\n{'file':40s} {'lines':>19s} {'branches':>19s}")
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name, (lines, lines_hit, branches, branches_hit) in sorted(totals.items()):
        print(f"{name:40s} {figures(lines_hit, lines)} {figures(branches_hit, branches)}")
        unit = str(pathlib.Path(name).parent)
        for column, value in enumerate((lines, lines_hit, branches, branches_hit)):
            units[unit][column] += value
    print(f"\n{'directory':40s} {'lines':>19s} {'branches':>19s}")
    for unit, (lines, lines_hit, branches, branches_hit) in sorted(units.items()):
        print(f"{unit:40s} {figures(lines_hit, lines)} {figures(branches_hit, branches)}")
    lines = sum(value[0] for value in totals.values())
    lines_hit = sum(value[1] for value in totals.values())
    branches = sum(value[2] for value in totals.values())
    branches_hit = sum(value[3] for value in totals.values())
    line_figure = percent(lines_hit, lines)
    branch_figure = percent(branches_hit, branches)
    print(f"{'total':40s} {figures(lines_hit, lines)} {figures(branches_hit, branches)}")

    for file_name, first, last, reason, count in exclusions:
        print(f"excluded {file_name}:{first}-{last}, {count} points ({reason})")

    # UNCOVERED REGIONS
    # Neighbouring holes of one file within three lines are shown as one range.
    ranges = []
    for file_name, line, kind in sorted(set(holes)):
        if ranges and ranges[-1][0] == file_name and line - ranges[-1][2] <= 3:
            ranges[-1][2] = line
            ranges[-1][3] += 1
        else:
            ranges.append([file_name, line, line, 1])
    ranges.sort(key=lambda item: -item[3])
    (out / "holes.txt").write_text(
        "".join(f"{name}:{first}-{last} {count}\n" for name, first, last, count in ranges))
    print(f"\nlargest uncovered regions (all in {out / 'holes.txt'}):")
    for name, first, last, count in ranges[:15]:
        print(f"  {name}:{first}-{last}  {count} points")

    # COVER POINTS
    cover_file = pathlib.Path(args.cover)
    names = [match.group(1) for match in map(COVER_NAME.match, cover_file.read_text().splitlines())
             if match]
    if not names:
        fail(f"no cover point found in {cover_file}")
    user = read_user_points(merged)
    print(f"\ncover points of {cover_file.name}:")
    unhit = []
    for name in names:
        count = sum(value for (file_name, point), value in user.items()
                    if point == name and file_name.endswith(cover_file.name))
        print(f"  {name:28s} {count}")
        if count == 0:
            unhit.append(name)

    print(f"\ncoverage from {len(runs)} runs: lines {line_figure:.1f}%, branches "
          f"{branch_figure:.1f}%, cover points {len(names) - len(unhit)}/{len(names)}")
    if line_figure < TARGET or branch_figure < TARGET:
        problems.append(f"lines {line_figure:.1f}% or branches {branch_figure:.1f}% below target")
    if unhit:
        problems.append("cover points not hit: " + " ".join(unhit))
    for problem in problems:
        print(f"coverage: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
