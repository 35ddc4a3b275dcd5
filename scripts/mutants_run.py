#!/usr/bin/env python3
"""Apply each mutant (a deliberate test bug) to a copy of the design and run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
RESULT_COLUMNS = ["id", "unit", "test", "class", "operator", "status", "seconds", "line",
                  "reason"]
ACCEPTED = ("killed", "waived", "equivalent")
MAX_WAIVERS = 2
SKIPPED_ENTRIES = {"build", ".git"}
SIM_STARTED = re.compile(r"^(run \S+|FAIL)$", re.M)
SIM_TIMED_OUT = re.compile(r"Error 124\b")
RUNNING = set()


class RunError(Exception):
    pass


def read_tsv(path, width, header=None):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is not None and fields == header:
            continue
        if len(fields) != width:
            raise RunError(f"{path}:{number}: expected {width} tab-separated fields")
        rows.append(fields)
    return rows


def enabled_units(config):
    enabled = set()
    for unit, _, _, _, ci in read_tsv(config, 5):
        if ci not in ("yes", "no"):
            raise RunError(f"{config}: ci column of {unit} must be yes or no")
        if ci == "yes":
            enabled.add(unit)
    return enabled


def read_waivers(path, table_ids):
    if not Path(path).exists():
        return {}
    waivers = {}
    for mutant, reason in read_tsv(path, 2, ["id", "reason"]):
        if mutant not in table_ids:
            raise RunError(f"{path}: waiver for {mutant}, which is not in the table")
        if not reason.strip():
            raise RunError(f"{path}: waiver for {mutant} gives no reason")
        waivers[mutant] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise RunError(f"{path}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def read_equivalents(path, table_ids):
    if not Path(path).exists():
        return {}
    equivalents = {}
    for mutant, method, command in read_tsv(path, 3, ["id", "method", "command"]):
        if mutant not in table_ids:
            raise RunError(f"{path}: proof for {mutant}, which is not in the table")
        if not method.strip() or not command.strip():
            raise RunError(f"{path}: proof for {mutant} gives no method or command")
        equivalents[mutant] = f"{method.strip()}: {command.strip()}"
    return equivalents


def make_copy(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in root.iterdir():
        if entry.name in SKIPPED_ENTRIES:
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, symlinks=True)
        else:
            shutil.copy2(entry, target / entry.name)


def locate(lines, row):
    """Line number of the old text: its own line, or else its one occurrence in the file."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply_mutant(copy, row):
    """Write the new text over the old one: returns the line used, or None when it is gone."""
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        return None
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")):]
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return number


def run_test(copy, test, limit):
    """Run one make target in a copy: returns (status, seconds)."""
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["make", "-C", str(copy), "--no-print-directory", "BUILD_DIR=build", "SIM_COVERAGE=",
               f"SIM_TIMEOUT={int(limit) + 60}", test]
    start = time.monotonic()
    with open(copy / "run.log", "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        RUNNING.add(process.pid)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
        finally:
            RUNNING.discard(process.pid)
    seconds = time.monotonic() - start
    output = (copy / "run.log").read_text(errors="replace")
    if code is None or (code != 0 and SIM_TIMED_OUT.search(output)):
        return "timeout", seconds
    if code == 0:
        return "survived", seconds
    if SIM_STARTED.search(output):
        return "killed", seconds
    return "no-build", seconds


def clean(copy, keep):
    if not keep and (copy / "build").exists():
        shutil.rmtree(copy / "build")


def run_baseline(root, out_dir, test, limit, keep):
    copy = out_dir / f"baseline{test.removeprefix('test')}"
    make_copy(root, copy)
    status, seconds = run_test(copy, test, limit)
    clean(copy, keep)
    passed = status == "survived"
    print(f"baseline {test}: {'pass' if passed else status} in {seconds:.0f} s", flush=True)
    return passed, seconds


def run_mutant(root, out_dir, row, limit, keep):
    copy = out_dir / row["id"]
    make_copy(root, copy)
    number = apply_mutant(copy, row)
    if number is None:
        return "line-gone", 0.0, None
    status, seconds = run_test(copy, row["test"], limit)
    clean(copy, keep)
    return status, seconds, number


def stop_running():
    # Stop the make process groups that this script started
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def main():
    try:
        run(parse_arguments())
    except KeyboardInterrupt:
        stop_running()
        sys.exit(130)


def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids (default: every row of a CI unit)")
    parser.add_argument("--all", action="store_true", help="run every row of the table")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--config", default="dv/mutants/units.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", "-j", type=int, default=3)
    parser.add_argument("--timeout", type=float,
                        help="wall-clock seconds per mutant (default: 3x the clean run, min 120)")
    parser.add_argument("--keep", action="store_true", help="keep each copy's build folder")
    return parser.parse_args()


def run(args):
    root = Path.cwd()
    out_dir = Path(args.out).resolve()
    try:
        if not Path(args.table).exists():
            raise RunError(f"{args.table} does not exist, draw it with scripts/mutants_draw.py")
        table = [dict(zip(COLUMNS, fields)) for fields in read_tsv(args.table, 9, COLUMNS)]
        if not table:
            raise RunError(f"{args.table} has no rows")
        by_id = {row["id"]: row for row in table}
        enabled = enabled_units(args.config)
        waivers = read_waivers(args.waivers, by_id)
        equivalents = read_equivalents(args.equivalent, by_id)
        both = sorted(set(waivers) & set(equivalents))
        if both:
            raise RunError(f"waived and proven equivalent at once: {' '.join(both)}")
        if args.ids:
            unknown = [mutant for mutant in args.ids if mutant not in by_id]
            if unknown:
                raise RunError(f"not in the table: {' '.join(unknown)}")
            rows = [by_id[mutant] for mutant in args.ids]
        elif args.all:
            rows = table
        else:
            rows = [row for row in table if row["unit"] in enabled]
        if not rows:
            raise RunError("no mutant selected (no unit has ci yes?)")
    except (RunError, OSError) as error:
        print(f"mutants_run: {error}", file=sys.stderr)
        sys.exit(1)

    # Clean runs first, since a test that fails unmutated would kill every mutant
    out_dir.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in rows})
    limits = {}
    broken = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {test: pool.submit(run_baseline, root, out_dir, test,
                                       3600, args.keep) for test in tests}
        for test, future in baselines.items():
            passed, seconds = future.result()
            if not passed:
                broken.add(test)
            limits[test] = args.timeout or max(120.0, 3.0 * seconds)

    results = {}
    runnable = [row for row in rows if row["test"] not in broken]
    for row in rows:
        if row["test"] in broken:
            results[row["id"]] = ("baseline-fail", 0.0, None)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_mutant, root, out_dir, row, limits[row["test"]], args.keep):
                   row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, seconds, number = future.result()
            if status == "survived" and row["id"] in waivers:
                status = "waived"
            elif status == "survived" and row["id"] in equivalents:
                status = "equivalent"
            results[row["id"]] = (status, seconds, number)
            where = f"{row['file']}:{row['line']}"
            if number is not None and number != int(row["line"]):
                where += f" moved to {number}"
            print(f"{row['id']}\t{status}\t{seconds:.0f} s\t{row['test']}\t{where}\t"
                  f"{row['new']}", flush=True)

    # Results table and summary
    counts = {}
    moved = 0
    failing = []
    with open(out_dir / "results.tsv", "w") as out:
        out.write("\t".join(RESULT_COLUMNS) + "\n")
        for row in rows:
            status, seconds, number = results[row["id"]]
            counts[status] = counts.get(status, 0) + 1
            if number is not None and number != int(row["line"]):
                moved += 1
            reason = {"waived": waivers, "equivalent": equivalents}.get(status, {})
            out.write("\t".join([row["id"], row["unit"], row["test"], row["class"],
                                 row["operator"], status, f"{seconds:.0f}",
                                 "" if number is None else str(number),
                                 reason.get(row["id"], "")]) + "\n")
            if row["unit"] in enabled and status not in ACCEPTED:
                failing.append(f"{row['id']} {status}")
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('waived', 0)} waived, {counts.get('equivalent', 0)} equivalent, "
          f"{counts.get('no-build', 0)} no-build, {counts.get('timeout', 0)} timeout, "
          f"{counts.get('line-gone', 0)} line gone, {moved} moved, "
          f"{counts.get('baseline-fail', 0)} not run (test fails unmutated)")
    if failing:
        print(f"mutants: FAIL ({', '.join(failing)})")
        sys.exit(1)
    print("mutants: PASS")


if __name__ == "__main__":
    main()
