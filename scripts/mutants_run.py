#!/usr/bin/env python3
"""Apply each mutant (a deliberate test bug) to a copy of the design and run its test."""

import argparse
import concurrent.futures
import hashlib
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
                  "reason", "decided_by"]
ACCEPTED = ("killed", "waived", "equivalent")
MAX_WAIVERS = 2
SKIPPED_ENTRIES = {"build", ".git"}


def skipped(name):
    return name in SKIPPED_ENTRIES or name.startswith("build-")


SIM_STARTED = re.compile(r"^(run \S+|FAIL)$", re.M)
SIM_TIMED_OUT = re.compile(r"Error 124\b")
# The first failed check of a unit testbench. Every testbench counts it and fails at its end.
FIRST_FAILURE = re.compile(r"^(lane \S+|[\w-]+): (mismatch at )?cycle \d+: ", re.M)
OBJECT_DIR = re.compile(r"--Mdir\s+(\S+)")
INCREMENTAL = Path(__file__).resolve().parent.parent / "dv" / "mutants" / "verilator_incremental.py"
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


def read_cases(path, table_ids):
    if not Path(path).exists():
        return {}
    cases = {}
    for mutant, case in read_tsv(path, 2, ["id", "case"]):
        if mutant not in table_ids:
            raise RunError(f"{path}: case for {mutant}, which is not in the table")
        if not case.strip():
            raise RunError(f"{path}: no case given for {mutant}")
        cases[mutant] = case.strip()
    return cases


def source_files(root):
    for entry in sorted(root.iterdir()):
        if skipped(entry.name):
            continue
        if entry.is_dir() and not entry.is_symlink():
            for path in sorted(entry.rglob("*")):
                if path.is_file() and "__pycache__" not in path.parts:
                    yield path
        elif entry.is_file():
            yield entry


def tree_digest(root):
    """Digest of every file that a copy takes, to tie make test's results to one checkout."""
    total = hashlib.sha256()
    for path in source_files(root):
        total.update(str(path.relative_to(root)).encode() + b"\0")
        total.update(hashlib.sha256(path.read_bytes()).digest())
    return total.hexdigest()


def make_copy(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in root.iterdir():
        if skipped(entry.name):
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, symlinks=True)
        else:
            shutil.copy2(entry, target / entry.name)


def copy_builds(copy, targets, builds):
    """Copy make test's simulator builds that the targets use into the copy's own build folder."""
    if builds is None:
        return
    env = clean_environment()
    for target in targets:
        dry = subprocess.run(["make", "-n", "-C", str(copy), "--no-print-directory",
                              "BUILD_DIR=build", target],
                             capture_output=True, text=True, env=env, check=False)
        for folder in sorted(set(OBJECT_DIR.findall(dry.stdout))):
            relative = Path(folder)
            if relative.is_absolute() or not relative.parts or relative.parts[0] != "build":
                continue
            source = builds.joinpath(*relative.parts[1:])
            if source.is_dir() and not (copy / relative).exists():
                shutil.copytree(source, copy / relative, symlinks=True)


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


def clean_environment():
    return {key: value for key, value in os.environ.items()
            if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def kill_session(session):
    """Kill every process of a run's session, the simulation under timeout included.

    GNU timeout moves itself and the simulation into a process group of their own, so killing
    make's group alone leaves the simulation running and writing into the copy.
    """
    for _ in range(10):
        members = []
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                stat = (entry / "stat").read_text()
            except OSError:
                continue
            # The fields after the command name, which is in parentheses: state, ppid, pgrp, session
            fields = stat[stat.rindex(")") + 2:].split()
            if fields[0] != "Z" and int(fields[3]) == session:
                members.append(int(entry.name))
        if not members:
            return
        for pid in members:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(0.2)


def run_test(copy, test, limit, log_name="run.log", first_failure=False):
    """Run one make target in a copy: returns (status, seconds).

    With first_failure, the run is stopped at the first failed check that the testbench prints,
    since the testbench would fail at its end anyway.
    """
    env = clean_environment()
    env["MUTANTS_VERILATOR"] = env.get("VERILATOR", "verilator")
    command = ["make", "-C", str(copy), "--no-print-directory", "BUILD_DIR=build",
               f"VERILATOR={INCREMENTAL}", f"SIM_TIMEOUT={int(limit) + 60}", test]
    log_path = copy / log_name
    start = time.monotonic()
    stopped = False
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        RUNNING.add(process.pid)
        try:
            code = None
            while code is None:
                try:
                    code = process.wait(timeout=2.0)
                except subprocess.TimeoutExpired:
                    if time.monotonic() - start > limit:
                        break
                    if first_failure:
                        output = log_path.read_text(errors="replace")
                        if SIM_STARTED.search(output) and FIRST_FAILURE.search(output):
                            stopped = True
                            break
            if code is None:
                kill_session(process.pid)
                process.wait()
        finally:
            RUNNING.discard(process.pid)
    seconds = time.monotonic() - start
    output = log_path.read_text(errors="replace")
    if stopped:
        with open(log_path, "a") as log:
            log.write("mutants_run: stopped at the first failed check\n")
        return "killed", seconds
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


def run_mutant(root, out_dir, row, case, limit, builds, keep):
    """Run the mutant's first-kill case, then its whole test if the case passes.

    Returns (status, seconds, line, the target that decided).
    """
    copy = out_dir / row["id"]
    make_copy(root, copy)
    number = apply_mutant(copy, row)
    if number is None:
        return "line-gone", 0.0, None, ""
    targets = [case, row["test"]] if case else [row["test"]]
    copy_builds(copy, targets, builds)
    total = 0.0
    for target in targets:
        status, seconds = run_test(copy, target, limit, f"run-{target}.log", first_failure=True)
        total += seconds
        if status != "survived":
            break
    clean(copy, keep)
    return status, total, number, target


def stop_running():
    # Stop the sessions that this script started
    for pid in list(RUNNING):
        kill_session(pid)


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
    parser.add_argument("--cases", default="dv/mutants/kill_cases.tsv",
                        help="first-kill case of a mutant, run before its whole test")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--tests", metavar="DIR",
                        help="make test's build folder: its results on the same sources are the "
                             "clean runs, and its simulator builds are copied into each mutant's")
    parser.add_argument("--jobs", "-j", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float,
                        help="wall-clock seconds per mutant (default: 3x the clean run, min 120)")
    parser.add_argument("--keep", action="store_true", help="keep each copy's build folder")
    parser.add_argument("--digest", action="store_true",
                        help="print the digest of the sources that a copy takes, and stop")
    return parser.parse_args()


def recorded_baselines(root, tests, folder):
    """Clean runs that make test recorded for these sources: {test: (passed, seconds)}."""
    if folder is None:
        return {}
    logs = Path(folder) / "logs"
    stamp = logs / "tree.digest"
    if not stamp.exists() or stamp.read_text().strip() != tree_digest(root):
        print("mutants: no make test results for these sources, running the clean runs here",
              flush=True)
        return {}
    recorded = {}
    for test in tests:
        code = logs / f"{test}.rc"
        seconds = logs / f"{test}.seconds"
        if code.exists() and seconds.exists():
            passed = code.read_text().strip() == "0"
            recorded[test] = (passed, float(seconds.read_text().strip()))
            print(f"baseline {test}: {'pass' if passed else 'fail'} in make test, "
                  f"{recorded[test][1]:.0f} s", flush=True)
    return recorded


def run(args):
    root = Path.cwd()
    if args.digest:
        print(tree_digest(root))
        return
    out_dir = Path(args.out).resolve()
    builds = Path(args.tests).resolve() if args.tests else None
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
        cases = read_cases(args.cases, by_id)
        for mutant, case in cases.items():
            # A case is a part of the mutant's own unit test, named after it
            if not case.startswith("mutant-case-" + by_id[mutant]["test"].removeprefix("test-")):
                raise RunError(f"{args.cases}: {case} is not a part of {by_id[mutant]['test']}")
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

    # Clean runs first, since a test that fails unmutated would kill every mutant. Those that
    # make test ran on the same sources are taken from its results.
    out_dir.mkdir(parents=True, exist_ok=True)
    tests = sorted({row["test"] for row in rows})
    baselines = recorded_baselines(root, tests, builds)
    missing = [test for test in tests if test not in baselines]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {test: pool.submit(run_baseline, root, out_dir, test, 3600, args.keep)
                   for test in missing}
        for test, future in futures.items():
            baselines[test] = future.result()
    broken = {test for test, (passed, _) in baselines.items() if not passed}
    limits = {test: args.timeout or max(120.0, 3.0 * seconds)
              for test, (_, seconds) in baselines.items()}

    # The longest runs start first, so that the last to finish is a short one. Those are the
    # accepted survivors, which run their whole test, and then the mutants of the longest tests.
    results = {}
    runnable = [row for row in rows if row["test"] not in broken]
    runnable.sort(key=lambda row: (row["id"] in waivers or row["id"] in equivalents,
                                   baselines[row["test"]][1]), reverse=True)
    for row in rows:
        if row["test"] in broken:
            results[row["id"]] = ("baseline-fail", 0.0, None, "")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_mutant, root, out_dir, row, cases.get(row["id"]),
                               limits[row["test"]], builds, args.keep): row
                   for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, seconds, number, decided = future.result()
            # A failing equivalence proof means the mutant differs, and no test caught it
            if status == "killed" and row["test"].startswith("mutant-equiv-"):
                status = "not-equivalent"
            if status == "survived" and row["id"] in waivers:
                status = "waived"
            elif status == "survived" and row["id"] in equivalents:
                status = "equivalent"
            results[row["id"]] = (status, seconds, number, decided)
            where = f"{row['file']}:{row['line']}"
            if number is not None and number != int(row["line"]):
                where += f" moved to {number}"
            print(f"{row['id']}\t{status}\t{seconds:.0f} s\t{decided or row['test']}\t{where}\t"
                  f"{row['new']}", flush=True)

    # Results table and summary
    counts = {}
    moved = 0
    failing = []
    with open(out_dir / "results.tsv", "w") as out:
        out.write("\t".join(RESULT_COLUMNS) + "\n")
        for row in rows:
            status, seconds, number, decided = results[row["id"]]
            counts[status] = counts.get(status, 0) + 1
            if number is not None and number != int(row["line"]):
                moved += 1
            reason = {"waived": waivers, "equivalent": equivalents}.get(status, {})
            out.write("\t".join([row["id"], row["unit"], row["test"], row["class"],
                                 row["operator"], status, f"{seconds:.0f}",
                                 "" if number is None else str(number),
                                 reason.get(row["id"], ""), decided]) + "\n")
            if row["unit"] in enabled and status not in ACCEPTED:
                failing.append(f"{row['id']} {status}")
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('waived', 0)} waived, {counts.get('equivalent', 0)} equivalent, "
          f"{counts.get('not-equivalent', 0)} not equivalent, "
          f"{counts.get('no-build', 0)} no-build, {counts.get('timeout', 0)} timeout, "
          f"{counts.get('line-gone', 0)} line gone, {moved} moved, "
          f"{counts.get('baseline-fail', 0)} not run (test fails unmutated)")
    if failing:
        print(f"mutants: FAIL ({', '.join(failing)})")
        sys.exit(1)
    print("mutants: PASS")


if __name__ == "__main__":
    main()
