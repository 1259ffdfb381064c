#!/usr/bin/env python3

import argparse
import glob
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_FILE = re.compile(r"^rtl/[^/]+\.v$")


def read_points(paths):
    """Sums the counts of every point over its instances and over files."""
    points = {}
    for path in paths:
        with open(path) as data:
            for text in data:
                if not text.startswith("C '"):
                    continue
                key, count = text[3:].rstrip().rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
                point = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                         fields.get("o", ""), fields.get("S", ""))
                points[point] = points.get(point, 0) + int(count)
    return points


def span_lines(point):
    lines = []
    for part in point[5].split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines or [point[1]]


def normalize(code):
    return " ".join(code.split())


class Sources:
    def __init__(self, root):
        self.root = root
        self.files = {}

    def lines(self, name):
        if name not in self.files:
            with open(os.path.join(self.root, name)) as source:
                self.files[name] = source.read().split("\n")
        return self.files[name]

    def line(self, name, number):
        lines = self.lines(name)
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def function_of(self, name, number):
        """Name of the function whose body holds the line, or an empty string."""
        lines = self.lines(name)
        for index in range(min(number, len(lines)) - 1, -1, -1):
            if re.match(r"\s*endfunction\b", lines[index]) and index != number - 1:
                return ""
            match = re.match(r"\s*function\b.*?(\w+)\s*\(", lines[index])
            if match:
                return match.group(1)
        return ""


def read_exclusions(path):
    """Rows 'file | kind part | code | reason', 'file | function | name | reason' and
    'cover | name | reason'."""
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if fields[0] == "cover" and len(fields) == 3 and fields[2]:
                rows.append({"where": number, "cover": fields[1], "reason": fields[2], "used": 0})
            elif len(fields) == 4 and fields[3] and RTL_FILE.match(fields[0]):
                kind, _, part = fields[1].partition(" ")
                rows.append({"where": number, "file": fields[0], "kind": kind, "part": part,
                             "code": normalize(fields[2]), "reason": fields[3], "used": 0})
            else:
                sys.exit(f"{path}:{number}: cannot parse exclusion: {text}")
    return rows


def excluded(point, rows, sources):
    for row in rows:
        if "cover" in row:
            if point[3] == "user" and point[4] == row["cover"]:
                row["used"] += 1
                return True
            continue
        if row["kind"] == "function":
            if (point[0] == row["file"] and point[3] in ("line", "branch")
                    and sources.function_of(point[0], point[1]) == row["code"]):
                row["used"] += 1
                return True
            continue
        if (point[0] == row["file"] and point[3] == row["kind"]
                and (not row["part"] or point[4] == row["part"])
                and normalize(sources.line(point[0], point[1])) == row["code"]):
            row["used"] += 1
            return True
    return False


def measure(points, files):
    """Line and branch figures of the RTL points in files."""
    line_hits = {}
    branch_total = 0
    branch_hit = 0
    for point, count in points.items():
        if point[0] not in files or point[3] not in ("line", "branch"):
            continue
        for line in span_lines(point):
            where = (point[0], line)
            line_hits[where] = max(line_hits.get(where, 0), count)
        if point[3] == "branch":
            branch_total += 1
            branch_hit += count > 0
    lines_hit = sum(1 for count in line_hits.values() if count > 0)
    return lines_hit, len(line_hits), branch_hit, branch_total


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def file_list(path):
    with open(path) as listing:
        return {name.strip() for name in listing if RTL_FILE.match(name.strip())}


def main():
    parser = argparse.ArgumentParser(
        description="Line, branch and cover-point report of Verilator coverage data")
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--logs", required=True, help="folder of the coverage run logs")
    parser.add_argument("--group", action="append", nargs="+", required=True,
                        help="NAME FILELIST DATA=RESULT ..., FILELIST - for every RTL file")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sources = Sources(args.root)
    rows = read_exclusions(args.exclusions)
    report = []
    failures = []

    # FIGURES PER GROUP AND MERGED
    every_path = []
    every_file = set()
    for group in args.group:
        name, listing, runs = group[0], group[1], group[2:]
        paths = []
        for run in runs:
            path, result = run.split("=", 1)
            state = open(result).read().split(" ", 1)[0] if os.path.exists(result) else "NOT RUN"
            if state == "PASS" and os.path.exists(path):
                paths.append(path)
            else:
                report.append(f"NO DATA {path}: {os.path.basename(result)} {state}")
        if not paths:
            failures.append(f"{name}: no coverage data of a passing run")
            continue
        points = read_points(paths)
        files = file_list(listing) if listing != "-" else {
            point[0] for point in points if RTL_FILE.match(point[0])}
        every_path.extend(paths)
        every_file |= files
        kept = {point: count for point, count in points.items()
                if not excluded(point, rows, sources)}
        lines_hit, lines, branches_hit, branches = measure(kept, files)
        report.append(f"GROUP {name}: lines {lines_hit}/{lines} "
                      f"{percent(lines_hit, lines):.1f}%, branches {branches_hit}/{branches} "
                      f"{percent(branches_hit, branches):.1f}%, {len(paths)} of {len(runs)} runs")

    for row in rows:
        row["used"] = 0
    points = read_points(every_path)
    kept_all = {point: count for point, count in points.items()
                if not excluded(point, rows, sources)}
    lines_hit, lines, branches_hit, branches = measure(kept_all, every_file)
    line_figure = percent(lines_hit, lines)
    branch_figure = percent(branches_hit, branches)
    report.append(f"MERGED: lines {lines_hit}/{lines} {line_figure:.1f}%, "
                  f"branches {branches_hit}/{branches} {branch_figure:.1f}%, "
                  f"{len(every_file)} RTL files")
    if not lines or line_figure < LINE_TARGET:
        failures.append(f"line coverage {line_figure:.1f}% is below {LINE_TARGET:.0f}%")
    if not branches or branch_figure < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_figure:.1f}% is below {BRANCH_TARGET:.0f}%")

    # EXCLUSIONS
    for row in rows:
        what = row.get("cover") or f"{row['file']} {row['kind']} {row['part']} {row['code']}"
        report.append(f"EXCLUDED {row['used']} points: {what}: {row['reason']}")
        if row["used"] == 0:
            failures.append(f"exclusion on line {row['where']} matches no point")

    # UNCOVERED RTL
    for point in sorted(kept_all):
        if point[0] in every_file and point[3] in ("line", "branch") and kept_all[point] == 0:
            code = sources.line(point[0], point[1]).strip()
            report.append(f"UNCOVERED {point[0]}:{point[1]} {point[3]} {point[4]} "
                          f"(lines {point[5] or point[1]}): {code}")

    # COVER POINTS OF THE CHECKERS
    covers = {}
    for point, count in points.items():
        if point[3] == "user":
            name = f"{os.path.basename(point[0]).split('.')[0]}.{point[4]}"
            covers[name] = covers.get(name, 0) + count
    if not covers:
        failures.append("no cover point in the coverage data")
    for name in sorted(covers):
        label = name.split(".", 1)[1]
        waived = any(row.get("cover") == label for row in rows)
        state = "hit" if covers[name] else ("excluded" if waived else "MISSED")
        report.append(f"COVER {name} {covers[name]} {state}")
        if state == "MISSED":
            failures.append(f"cover point {name} never hit")

    # COVER POINTS OF THE TESTBENCH, checked by each test against its own list
    bench = {}
    for log in sorted(glob.glob(os.path.join(args.logs, "*.log"))):
        with open(log) as text:
            for match in re.finditer(r"^COVER (\S+) (\d+)$", text.read(), re.M):
                bench[match.group(1)] = bench.get(match.group(1), 0) + int(match.group(2))
    for name in sorted(bench):
        report.append(f"TESTBENCH COVER {name} {bench[name]}")

    for failure in failures:
        report.append(f"FAIL {failure}")
    with open(args.out, "w") as out:
        out.write("\n".join(report) + "\n")
    for text in report:
        if not text.startswith(("UNCOVERED", "TESTBENCH", "COVER", "EXCLUDED")):
            print(text)
    uncovered = sum(1 for text in report if text.startswith("UNCOVERED"))
    missed = sum(1 for text in report if text.endswith("MISSED"))
    print(f"{uncovered} uncovered points and {missed} missed cover points, listed in {args.out}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
