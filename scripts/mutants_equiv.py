#!/usr/bin/env python3
"""Prove with eqy that a mutant's module is equivalent to the original one."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutants_run import COLUMNS, RunError, locate, read_tsv  # noqa: E402

RAM_WRAPPERS = ("ldg_ram_1p", "ldg_ram_1r1w")
EQY_RESULT = re.compile(r"^EQY .*DONE \((\w+),", re.M)


def design_files(file_list, root):
    files = []
    for line in Path(file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//", "-", "+")):
            files.append((root / line).resolve())
    if not files:
        raise RunError(f"{file_list} lists no files")
    return files


def write_config(work, top, gold_files, gate_files, depth):
    # RAM wrappers stay black boxes, so their ports are compared instead of the arrays behind
    # them. Equal port signals give equal contents, and mapping a large array takes too long.
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in RAM_WRAPPERS if name != top)

    def side(files):
        names = " ".join(str(path) for path in files)
        return (f"read_slang -D SYNTHESIS --top {top} {blackboxes} {names}\n"
                f"prep -top {top}\n"
                "memory_map\n"
                "opt_clean\n")

    config = work / f"{top}.eqy"
    config.write_text("[gold]\n" + side(gold_files) + "\n"
                      "[gate]\n" + side(gate_files) + "\n"
                      "[strategy sat]\n"
                      "use sat\n"
                      f"depth {depth}\n")
    return config


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id from the table")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--design", default="rtl/ldg.f", help="file list of the design")
    parser.add_argument("--out", default="build/mutants-equiv")
    parser.add_argument("--depth", type=int, default=10, help="induction depth of the sat strategy")
    parser.add_argument("--timeout", type=float, default=600.0, help="wall-clock seconds")
    parser.add_argument("--jobs", "-j", type=int, default=2)
    args = parser.parse_args()

    root = Path.cwd()
    try:
        rows = {fields[0]: dict(zip(COLUMNS, fields))
                for fields in read_tsv(args.table, 9, COLUMNS)}
        if args.id not in rows:
            raise RunError(f"{args.id} is not in {args.table}")
        row = rows[args.id]
        source = (root / row["file"]).resolve()
        top = source.stem
        gold_files = design_files(args.design, root)
        if source not in gold_files:
            raise RunError(f"{row['file']} is not in {args.design}")

        # Gate design: the same files with the one line changed
        lines = source.read_text().splitlines(keepends=True)
        number = locate(lines, row)
        if number is None:
            raise RunError(f"{args.id}: old text not found in {row['file']}")
        line = lines[number - 1]
        lines[number - 1] = line[: len(line) - len(line.lstrip())] + row["new"] + \
            line[len(line.rstrip("\r\n")):]
        work = (root / args.out / args.id).resolve()
        if work.exists():
            shutil.rmtree(work)
        (work / "gate").mkdir(parents=True)
        gate_source = work / "gate" / source.name
        gate_source.write_text("".join(lines))
        gate_files = [gate_source if path == source else path for path in gold_files]
    except (RunError, OSError) as error:
        print(f"mutants_equiv: {error}", file=sys.stderr)
        sys.exit(1)

    moved = "" if number == int(row["line"]) else f", moved to line {number}"
    print(f"{args.id}: {top} at its default configuration, {row['file']}:{row['line']}{moved}",
          flush=True)
    config = write_config(work, top, gold_files, gate_files, args.depth)
    log_path = work / "eqy.log"
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_path, "w") as log:
        process = subprocess.Popen(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"),
                                    str(config)], stdout=log, stderr=subprocess.STDOUT,
                                   cwd=work, env=env, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            print(f"{args.id}: TIMEOUT after {args.timeout:.0f} s, see {log_path}")
            sys.exit(1)
    found = EQY_RESULT.findall(log_path.read_text(errors="replace"))
    result = found[-1] if found else "no result"
    if code == 0 and result == "PASS":
        print(f"{args.id}: PASS")
        return
    print(f"{args.id}: FAIL (eqy {result}, exit {code}), see {log_path}")
    sys.exit(1)


if __name__ == "__main__":
    main()
