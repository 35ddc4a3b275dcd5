#!/usr/bin/env python3
"""Merge the simulations' coverage files and check line, branch and test-plan coverage"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME = re.compile(r"^\s*(?:\*\s+)?-\s+``([A-Za-z0-9_.]+)``\s*$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points(path):
    """Points of a coverage file as (fields, count), every line parsed or the run fails"""
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = POINT.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            body = match.group(1)
            if not body.startswith("\x01"):
                fail(f"{path}:{number}: unparsed point")
            fields = {}
            for item in body[1:].split("\x01"):
                key, separator, value = item.partition("\x02")
                if not separator:
                    fail(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    fail(f"{path}:{number}: point without {key}")
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """Rows of file, line, text and reason; line 'ifndef SYNTHESIS' takes every such region"""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if text.startswith("#") or not text.strip():
                continue
            columns = text.rstrip("\n").split("\t")
            if len(columns) != 4 or not columns[3].strip():
                fail(f"{path}:{number}: expected file, line, text and a reason, tab separated")
            rows.append({"file": columns[0], "line": columns[1], "text": columns[2].strip(),
                         "reason": columns[3], "where": f"{path}:{number}", "used": 0})
    return rows


def synthesis_regions(path):
    """Line ranges between `ifndef SYNTHESIS and its `endif"""
    regions = []
    depth = 0
    start = None
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            word = text.strip()
            if word.startswith("`ifndef SYNTHESIS"):
                if start is None:
                    start, depth = number, 0
            if start is not None:
                if word.startswith("`if"):
                    depth += 1
                elif word.startswith("`endif"):
                    depth -= 1
                    if depth == 0:
                        regions.append((start, number))
                        start = None
    if start is not None:
        fail(f"{path}: `ifndef SYNTHESIS without `endif")
    return regions


def excluded_lines(rows, files):
    """(file, line) to exclusion row, each line-specific row checked against its source text"""
    lines = {}
    for row in rows:
        matched = [name for name in files if fnmatch.fnmatch(name, row["file"])]
        if not matched:
            fail(f"{row['where']}: no covered file matches {row['file']}")
        for name in matched:
            if row["line"] == "ifndef SYNTHESIS":
                for first, last in synthesis_regions(name):
                    for number in range(first, last + 1):
                        lines.setdefault((name, number), row)
                continue
            if not row["line"].isdigit():
                fail(f"{row['where']}: line must be a number or 'ifndef SYNTHESIS'")
            number = int(row["line"])
            with open(name, encoding="utf-8") as source:
                text = [line.strip() for line in source.read().split("\n")]
            if number > len(text) or text[number - 1] != row["text"]:
                # Other edits move lines, so a line found once elsewhere in the file is taken
                found = [index + 1 for index, line in enumerate(text) if line == row["text"]]
                if len(found) != 1:
                    fail(f"{row['where']}: {name}:{number} no longer reads '{row['text']}'")
                print(f"coverage: {row['where']}: line {number} has moved to {found[0]}")
                number = found[0]
            lines[(name, number)] = row
    return lines


def top_files(args):
    """Files of the top-level cases of the groups. A known-failing case counts only if it passed,
    because a failed run stops without writing its file and a failed test earns no coverage."""
    if not args.top_index or not os.path.isfile(args.top_index):
        fail(f"case index {args.top_index} missing, run make test first")
    known = set()
    with open(args.top_known, encoding="utf-8") as listing:
        for text in listing:
            if not text.startswith("#") and ":" in text:
                known.add(text.split(":")[0].strip())
    groups = args.top_groups.split()
    files = []
    with open(args.top_index, encoding="utf-8") as index:
        for text in index:
            columns = text.split()
            if len(columns) != 3:
                fail(f"{args.top_index}: unparsed line {text.strip()!r}")
            name, group = columns[0], columns[1]
            if group not in groups:
                continue
            path = os.path.join(args.top_dir, f"{name}.dat")
            if name in known:
                log = os.path.join(args.top_dir, f"{name}.log")
                passed = False
                if os.path.isfile(log):
                    with open(log, encoding="utf-8", errors="replace") as run:
                        lines = run.read().split("\n")
                    passed = "PASS" in lines and not any("Assertion failed" in line for line in lines)
                if not passed:
                    print(f"coverage: known-failing case {name} did not pass and is not counted")
                    continue
            files.append(path)
    if not files:
        fail(f"no top-level cases of groups {args.top_groups} in {args.top_index}")
    return files


def plan_names(path):
    names = []
    with open(path, encoding="utf-8") as plan:
        for text in plan:
            match = PLAN_NAME.match(text)
            if match and "." in match.group(1):
                names.append(match.group(1))
    if not names:
        fail(f"{path}: no cover points found in the table")
    return names


def cover_name(fields):
    if fields["t"] == "covergroup":
        return fields["h"]
    # A parameterized module's page carries a suffix such as ldg_cover_reorder__Cz1
    module = fields.get("page", "").partition("/")[2].partition("__")[0]
    return f"{module}.{fields.get('o', '')}"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the merged file and the report")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--rtl", default="rtl/", help="prefix of the files whose code is measured")
    parser.add_argument("--cover", default="dv/cover/", help="prefix of the cover point files")
    parser.add_argument("--lane-dir", help="lane test folder, with tests.txt and one file per test")
    parser.add_argument("--top-dir", help="top-level case folder, one file per case")
    parser.add_argument("--top-index", help="case index: name, group, path")
    parser.add_argument("--top-known", help="known-failing case list")
    parser.add_argument("--top-groups", default="ci")
    parser.add_argument("files", nargs="*", help="coverage file of every other simulation")
    args = parser.parse_args()

    files = list(args.files)
    if args.lane_dir:
        listing = os.path.join(args.lane_dir, "tests.txt")
        if not os.path.isfile(listing):
            fail(f"{listing} missing, run make test first")
        with open(listing, encoding="utf-8") as tests:
            names = [text.split()[1] for text in tests if text.startswith("test ")]
        if not names:
            fail(f"{listing} lists no tests")
        files += [os.path.join(args.lane_dir, f"{name}.dat") for name in names]
    if args.top_dir:
        files += top_files(args)

    if not files:
        fail("no coverage files given")
    missing = [name for name in files if not os.path.isfile(name)]
    if missing:
        for name in missing:
            print(f"coverage: missing {name}")
        fail(f"{len(missing)} coverage files missing, run make test first")

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout)
        fail("verilator_coverage could not merge the files")
    points = read_points(merged)

    # Code points of the design, summed over instances, builds and runs
    code = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        name = os.path.normpath(fields["f"])
        if fields["t"] in ("line", "branch") and name.startswith(args.rtl):
            key = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            code[key] += count
        elif fields["t"] in ("user", "covergroup") and name.startswith(args.cover):
            covers[cover_name(fields)] += count
    if not code:
        fail(f"no line or branch points of {args.rtl} in the coverage files")

    rows = read_exclusions(args.exclusions)
    files = sorted({key[0] for key in code})
    exclude = excluded_lines(rows, files)

    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    excluded = []
    for key in sorted(code):
        name, line, _, kind, _ = key
        row = exclude.get((name, line))
        if row is not None:
            row["used"] += 1
            excluded.append((key, code[key], row))
            continue
        total = totals[name]
        base = 0 if kind == "line" else 2
        total[base] += 1
        if code[key] > 0:
            total[base + 1] += 1
        else:
            uncovered.append(key)
    unused = [row for row in rows if row["used"] == 0]
    for row in unused:
        print(f"coverage: {row['where']}: exclusion matches no point")

    report = []
    report.append(f"{'file':36} {'lines':^13} {'line %':>7} {'branches':^13} {'branch %':>8}")
    line_total = [0, 0]
    branch_total = [0, 0]
    for name in files:
        lines, lines_hit, branches, branches_hit = totals[name]
        line_total[0] += lines
        line_total[1] += lines_hit
        branch_total[0] += branches
        branch_total[1] += branches_hit
        report.append(f"{name:36} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):7.1f} "
                      f"{branches_hit:>6}/{branches:<6} {percent(branches_hit, branches):8.1f}")
    line_percent = percent(line_total[1], line_total[0])
    branch_percent = percent(branch_total[1], branch_total[0])
    report.append(f"{'total':36} {line_total[1]:>6}/{line_total[0]:<6} {line_percent:7.1f} "
                  f"{branch_total[1]:>6}/{branch_total[0]:<6} {branch_percent:8.1f}")
    report.append(f"excluded points: {len(excluded)}")

    # Test-plan cover points
    planned = plan_names(args.plan)
    report.append("")
    report.append("cover points")
    missed = []
    for name in planned:
        if name not in covers:
            missed.append(name)
            report.append(f"  MISSING {name} (not in any coverage file)")
        elif covers[name] == 0:
            missed.append(name)
            report.append(f"  MISS    {name}")
        else:
            report.append(f"  hit     {name} ({covers[name]})")
    unplanned = sorted(set(covers) - set(planned))
    for name in unplanned:
        report.append(f"  UNPLANNED {name} (in {args.cover} but not in the test plan)")

    report.append("")
    report.append("uncovered points")
    for name, line, column, kind, what in uncovered:
        report.append(f"  {name}:{line}:{column} {kind} {what}")

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "coverage.txt"), "w", encoding="utf-8") as out:
        out.write(text)
    summary = text.split("\nuncovered points\n")[0]
    print(summary)
    print(f"uncovered points are listed in {os.path.join(args.out, 'coverage.txt')}")

    problems = []
    if line_percent < LINE_TARGET:
        problems.append(f"line coverage {line_percent:.1f}% below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_percent:.1f}% below {BRANCH_TARGET:.0f}%")
    if missed:
        problems.append(f"{len(missed)} cover points never hit")
    if unplanned:
        problems.append(f"{len(unplanned)} cover points not in the test plan")
    if unused:
        problems.append(f"{len(unused)} exclusions match no point")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: line {line_percent:.1f}%, branch {branch_percent:.1f}%, "
          f"cover points {len(planned) - len(missed)}/{len(planned)}: "
          f"{'FAIL' if problems else 'PASS'}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
