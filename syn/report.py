#!/usr/bin/env python3
"""Summary of make synth from the lane's and the top level's timing reports and fanout listings."""
import argparse
import contextlib
import io
import re
import sys
from pathlib import Path

SLACK = r"(-?[\d.]+|none)"
DESIGN = re.compile(r"design (\S+) (setup|hold)$")
UNIT = re.compile(r"unit (\S+) cells (\d+) area ([\d.]+) macros (\d+) macro_area ([\d.]+)$")
TIMING = re.compile(rf"(setup|hold) (\S+) slack {SLACK} between {SLACK}$")
SINGLE = re.compile(rf"(setup|hold) (outputs|worst) slack {SLACK}$")
FAILING = re.compile(r"failing (setup|hold) endpoint (\S+) cell (\S+) from (\S+) "
                     r"start (register|port|black_box|other) slack (-[\d.]+)$")
FAILING_COUNT = re.compile(r"(setup|hold) failing endpoints (\d+)$")
INPUT_MIN = re.compile(r"input_min ([\d.]+)$")
FANOUT_HEAD = re.compile(r"design (\S+) fanout_limit (\d+)$")
FANOUT_NET = re.compile(r"net (\S+) driver (\S+) cell (\S+) loads (\d+) kind (data|clock|reset)$")

# Write-data buses of the RAM macros, where a hold miss is left to the layout's hold repair
MACRO_CELL = re.compile(r"fake(ram|regfile)")
WRITE_DATA = {"wd_in", "wdata_in"}


def lines_of(path):
    try:
        return Path(path).read_text().splitlines()
    except OSError as error:
        sys.exit(f"{path}: {error}")


def read(path, check):
    report = {"units": {}, "timing": {}, "failing": []}
    for number, line in enumerate(lines_of(path), 1):
        if (match := DESIGN.match(line)) and match[2] == check:
            report["design"] = match[1]
        elif (match := SINGLE.match(line)) and match[1] == check:
            report[match[2]] = match[3]
        elif (match := TIMING.match(line)) and match[1] == check:
            report["timing"][match[2]] = (match[3], match[4])
        elif (match := UNIT.match(line)) and check == "setup":
            report["units"][match[1]] = (int(match[2]), float(match[3]), int(match[4]),
                                         float(match[5]))
        elif (match := FAILING.match(line)) and match[1] == check:
            report["failing"].append({"endpoint": match[2], "cell": match[3], "start": match[5],
                                      "from": match[4], "slack": float(match[6])})
        elif (match := FAILING_COUNT.match(line)) and match[1] == check:
            report["failing_count"] = int(match[2])
        elif match := INPUT_MIN.match(line):
            report["input_min"] = match[1]
        else:
            sys.exit(f"{path}:{number}: unparsed line: {line}")
    for section in ("design", "outputs", "worst", "failing_count", "input_min"):
        if section not in report:
            sys.exit(f"{path}: no {section} line")
    if not report["timing"]:
        sys.exit(f"{path}: no unit timing")
    if check == "setup" and set(report["units"]) != set(report["timing"]):
        sys.exit(f"{path}: unit and timing lines do not match")
    endpoints = {path["endpoint"] for path in report["failing"]}
    if len(endpoints) != report["failing_count"]:
        sys.exit(f"{path}: {report['failing_count']} failing endpoints counted, "
                 f"{len(endpoints)} listed")
    worst_fails = report["worst"] != "none" and float(report["worst"]) < 0
    if worst_fails != bool(endpoints):
        sys.exit(f"{path}: worst slack {report['worst']} disagrees with the failing endpoints")
    return report


def read_fanout(path, design):
    lines = lines_of(path)
    if not lines or not (head := FANOUT_HEAD.match(lines[0])):
        sys.exit(f"{path}: no fanout_limit line")
    if head[1] != design:
        sys.exit(f"{path}: listing of {head[1]}, not {design}")
    if lines[-1] != "end":
        sys.exit(f"{path}: listing does not end")
    nets = []
    for number, line in enumerate(lines[1:-1], 2):
        if not (match := FANOUT_NET.match(line)):
            sys.exit(f"{path}:{number}: unparsed line: {line}")
        nets.append({"net": match[1], "driver": match[2], "cell": match[3],
                     "loads": int(match[4]), "kind": match[5]})
    return int(head[2]), nets


def liberty_group(text, start):
    depth = 0
    for index in range(text.index("{", start), len(text)):
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        if depth == 0:
            return text[start:index + 1]
    raise ValueError("unbalanced braces")


def hold_time(liberty_dir, cell, bus, cache={}):
    """Smallest hold_rising constraint of a macro pin from its liberty, in ps."""
    if (cell, bus) in cache:
        return cache[cell, bus]
    path = Path(liberty_dir) / f"{cell}.lib"
    try:
        text = path.read_text()
    except OSError as error:
        sys.exit(f"{path}: {error}")
    unit = re.search(r'time_unit\s*:\s*"1(ns|ps)"', text)
    pin = re.search(rf"\b(bus|pin)\s*\(\s*{re.escape(bus)}\s*\)", text)
    if not unit or not pin:
        sys.exit(f"{path}: no time_unit or no pin {bus}")
    group = liberty_group(text, pin.start())
    values = []
    for timing in re.finditer(r"\btiming\s*\(\s*\)", group):
        arc = liberty_group(group, timing.start())
        if re.search(r"timing_type\s*:\s*hold_rising\s*;", arc):
            for table in re.findall(r"values\s*\(([^)]*)\)", arc):
                values += [float(value) for value in re.findall(r"-?\d+(?:\.\d*)?", table)]
    if not values:
        sys.exit(f"{path}: no hold_rising constraint on {bus}")
    cache[cell, bus] = min(values) * (1000.0 if unit[1] == "ns" else 1.0)
    return cache[cell, bus]


def split_hold(report, liberty_dir):
    """Failing hold endpoints in the macro write-data class, and all other failing endpoints."""
    by_endpoint = {}
    for path in report["failing"]:
        by_endpoint.setdefault(path["endpoint"], []).append(path)
    repaired, failing, limits = {}, {}, set()
    for endpoint, paths in by_endpoint.items():
        cell = paths[0]["cell"]
        bus = re.sub(r"\[\d+\]$", "", endpoint.rsplit("/", 1)[-1])
        inside = False
        if MACRO_CELL.match(cell) and bus in WRITE_DATA:
            limit = hold_time(liberty_dir, cell, bus)
            inside = all(path["start"] == "register" and path["slack"] > -limit
                         for path in paths)
            if inside:
                limits.add(f"{cell} {bus} {limit:.0f}")
        (repaired if inside else failing)[endpoint] = paths
    return repaired, failing, sorted(limits)


def table(title, setup, hold, expand=None):
    if set(setup["timing"]) != set(hold["timing"]):
        sys.exit(f"{title}: setup and hold reports name different units")
    print(f"{title}\n")
    print("| unit | cells | area (um2) | macros | macro area (um2) | setup slack (ps) "
          "| hold slack (ps) | setup from other units (ps) | hold from other units (ps) |")
    print("| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |")
    total = [0, 0.0, 0, 0.0]
    for unit, figures in setup["units"].items():
        if expand and unit in expand:
            figures = expand[unit]
        total = [a + b for a, b in zip(total, figures)]
        s_all, s_between = setup["timing"][unit]
        h_all, h_between = hold["timing"][unit]
        print(f"| {unit} | {figures[0]:,} | {figures[1]:,.0f} | {figures[2]} | {figures[3]:,.0f} "
              f"| {s_all} | {h_all} | {s_between} | {h_between} |")
    print(f"| total | {total[0]:,} | {total[1]:,.0f} | {total[2]} | {total[3]:,.0f} "
          f"| {setup['worst']} | {hold['worst']} | | |")
    print(f"\nPaths to the outputs: setup {setup['outputs']} ps, hold {hold['outputs']} ps. "
          f"Minimum input delay {hold['input_min']} ps.\n")
    return total


def figure(slack):
    return "" if slack is None else f"{slack:.1f}"


def failing_section(netlists, liberty_dir):
    print("Failing paths by netlist. A hold miss at a RAM macro's write data counts apart when "
          "every failing path into the pin starts at a register and misses by less than the "
          "macro's hold time from its liberty. Clocks are ideal before the clock tree, and the "
          "layout's hold repair buffers these paths.\n")
    print("| netlist | setup endpoints failing | worst setup (ps) | hold endpoints failing "
          "| worst hold (ps) | macro write-data pins left to hold repair | paths "
          "| worst of those (ps) | macro hold time (ps) |")
    print("| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |")
    failed = False
    for design, setup, hold in netlists:
        repaired, failing, limits = split_hold(hold, liberty_dir)
        setup_worst = min((path["slack"] for path in setup["failing"]), default=None)
        hold_worst = min((path["slack"] for paths in failing.values() for path in paths),
                         default=None)
        repaired_paths = [path for paths in repaired.values() for path in paths]
        repaired_worst = min((path["slack"] for path in repaired_paths), default=None)
        print(f"| {design} | {setup['failing_count']} | {figure(setup_worst)} | {len(failing)} "
              f"| {figure(hold_worst)} | {len(repaired)} | {len(repaired_paths)} "
              f"| {figure(repaired_worst)} | {', '.join(limits)} |")
        failed = failed or setup["failing_count"] > 0 or bool(failing)
    print()
    return failed


def fanout_section(design, limit, nets):
    data = sorted((net for net in nets if net["kind"] == "data"), key=lambda net: -net["loads"])
    left_out = [net for net in nets if net["kind"] != "data"]
    print(f"Nets of {design} with more than {limit} loads, clock and reset nets left out: "
          f"{len(data)}.\n")
    if data:
        print("| net | driver | cell | loads |")
        print("| --- | --- | --- | ---: |")
        for net in data:
            print(f"| {net['net']} | {net['driver']} | {net['cell']} | {net['loads']:,} |")
        print()
    if left_out:
        names = ", ".join(f"{net['net']} ({net['kind']}, {net['loads']:,})" for net in left_out)
        print(f"Left out: {names}.\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty-dir", required=True, help="folder of the macros' liberty files")
    parser.add_argument("--out", required=True, help="summary file, written only when complete")
    parser.add_argument("lane_wc")
    parser.add_argument("lane_bc")
    parser.add_argument("top_wc")
    parser.add_argument("top_bc")
    parser.add_argument("lane_fanout")
    parser.add_argument("top_fanout")
    args = parser.parse_args()

    lane_setup, lane_hold = read(args.lane_wc, "setup"), read(args.lane_bc, "hold")
    top_setup, top_hold = read(args.top_wc, "setup"), read(args.top_bc, "hold")
    lane_fanout = read_fanout(args.lane_fanout, lane_setup["design"])
    top_fanout = read_fanout(args.top_fanout, top_setup["design"])

    summary = io.StringIO()
    with contextlib.redirect_stdout(summary):
        lane_total = table(f"{lane_setup['design']}, synthesized once", lane_setup, lane_hold)
        lanes = {unit: lane_total for unit in top_setup["units"] if unit.endswith("u_lane")}
        if not lanes:
            sys.exit(f"{args.top_wc}: no lane unit")
        table(f"{top_setup['design']}, each lane linked as the lane's timing model", top_setup,
              top_hold, lanes)
        failed = failing_section([(lane_setup["design"], lane_setup, lane_hold),
                                  (top_setup["design"], top_setup, top_hold)], args.liberty_dir)
        fanout_section(lane_setup["design"], *lane_fanout)
        fanout_section(top_setup["design"], *top_fanout)
        print("3.0 ns clock: " + ("fails" if failed else "passes"))
    Path(args.out).write_text(summary.getvalue())
    print(summary.getvalue(), end="")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
