#!/usr/bin/env python3
"""Prove with Yosys that a mutant's module, with its submodules cut out, equals the original."""

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
from mutants_equiv import design_files  # noqa: E402
from mutants_run import COLUMNS, RunError, locate, read_tsv  # noqa: E402


def side(name, top, files):
    # Every submodule instance becomes ports of the module (expose -evert): its outputs are
    # inputs shared by gold and gate, and its inputs are outputs that must match. So only the
    # module's own logic is compared, and equal port signals stand for equal submodules.
    names = " ".join(str(path) for path in files)
    return (f"read_slang -D SYNTHESIS --keep-hierarchy --top {top} {names}\n"
            f"hierarchy -top {top}\n"
            f"expose -evert {top}/t:* {top}/t:$* %d\n"
            f"prep -top {top}\n"
            "async2sync\n"
            "memory_map\n"
            "opt_clean\n"
            f"rename {top} {name}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id from the table")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--design", default="rtl/ldg.f", help="file list of the design")
    parser.add_argument("--out", default="build/mutants-equiv")
    parser.add_argument("--timeout", type=float, default=600.0, help="wall-clock seconds")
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
        lines = source.read_text().splitlines(keepends=True)
        number = locate(lines, row)
        # In a mutant's copy the file holds the new text, and the gold design gets the old back
        mutated = number is None
        if mutated:
            number = locate(lines, dict(row, old=row["new"]))
        if number is None:
            raise RunError(f"{args.id}: neither the old nor the new text is in {row['file']}")
    except (RunError, OSError) as error:
        print(f"equiv_scoped: {error}", file=sys.stderr)
        sys.exit(1)

    # The other design: the same files with the one line changed
    work = (root / args.out / f"{args.id}-scoped").resolve()
    (work / "changed").mkdir(parents=True, exist_ok=True)
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["old" if mutated else "new"] + line[len(line.rstrip("\r\n")):]
    changed_source = work / "changed" / source.name
    changed_source.write_text("".join(lines))
    changed_files = [changed_source if path == source else path for path in gold_files]
    if mutated:
        gold_files, gate_files = changed_files, gold_files
    else:
        gate_files = changed_files

    # Registers pair up by name, so equiv_simple and equiv_induct give an unbounded proof.
    # equiv_struct first pairs the cells that the two sides share, so that SAT never has to
    # match two copies of a multiplier or shifter. Its pairs are only further cells to prove,
    # so a wrong pair leaves the proof unproven and never passes it. Multiplexers are paired
    # forwards only, because pairing them backwards pairs the select of a mutated compare
    # even where the two selects differ and the outputs are still equal.
    script = work / f"{top}.ys"
    script.write_text(side("gold", top, gold_files) + "design -stash gold\n" +
                      side("gate", top, gate_files) +
                      "design -copy-from gold -as gold gold\n"
                      "equiv_make gold gate equiv\n"
                      "hierarchy -top equiv\n"
                      "equiv_struct -icells -fwonly $mux -fwonly $pmux\n"
                      "equiv_simple\n"
                      "equiv_induct\n"
                      "equiv_status -assert\n")
    where = "mutated copy" if mutated else "original"
    print(f"{args.id}: {top} with its submodules cut out, {row['file']}:{number} ({where})",
          flush=True)
    log_path = work / "yosys.log"
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log_path), str(script)],
                                stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                                env=env, timeout=args.timeout, check=False)
    except subprocess.TimeoutExpired:
        print(f"{args.id}: TIMEOUT after {args.timeout:.0f} s, see {log_path}")
        sys.exit(1)
    seconds = time.monotonic() - start
    log = log_path.read_text(errors="replace")
    if result.returncode == 0 and "Equivalence successfully proven!" in log:
        print(f"{args.id}: PASS in {seconds:.0f} s")
        return
    print(f"{args.id}: FAIL (yosys exit {result.returncode}) in {seconds:.0f} s, see {log_path}")
    sys.exit(1)


if __name__ == "__main__":
    main()
