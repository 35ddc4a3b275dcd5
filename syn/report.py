#!/usr/bin/env python3
"""Summary of make synth from the lane's and the top level's timing reports (one per corner)."""
import re
import sys

SLACK = r"(-?[\d.]+|none)"
DESIGN = re.compile(r"design (\S+) (setup|hold)$")
UNIT = re.compile(r"unit (\S+) cells (\d+) area ([\d.]+) macros (\d+) macro_area ([\d.]+)$")
TIMING = re.compile(rf"(setup|hold) (\S+) slack {SLACK} between {SLACK}$")
SINGLE = re.compile(rf"(setup|hold) (outputs|worst) slack {SLACK}$")


def read(path, check):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        sys.exit(f"{path}: {error}")
    report = {"units": {}, "timing": {}}
    for number, line in enumerate(lines, 1):
        if (match := DESIGN.match(line)) and match[2] == check:
            report["design"] = match[1]
        elif (match := SINGLE.match(line)) and match[1] == check:
            report[match[2]] = match[3]
        elif (match := TIMING.match(line)) and match[1] == check:
            report["timing"][match[2]] = (match[3], match[4])
        elif (match := UNIT.match(line)) and check == "setup":
            report["units"][match[1]] = (int(match[2]), float(match[3]), int(match[4]),
                                         float(match[5]))
        else:
            sys.exit(f"{path}:{number}: unparsed line: {line}")
    for section in ("design", "outputs", "worst"):
        if section not in report:
            sys.exit(f"{path}: no {section} line")
    if not report["timing"]:
        sys.exit(f"{path}: no unit timing")
    if check == "setup" and set(report["units"]) != set(report["timing"]):
        sys.exit(f"{path}: unit and timing lines do not match")
    return report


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
    print(f"\nPaths to the outputs: setup {setup['outputs']} ps, hold {hold['outputs']} ps.\n")
    return total


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: report.py lane_wc lane_bc top_wc top_bc")
    lane_setup, lane_hold = read(sys.argv[1], "setup"), read(sys.argv[2], "hold")
    top_setup, top_hold = read(sys.argv[3], "setup"), read(sys.argv[4], "hold")
    lane_total = table(f"{lane_setup['design']}, synthesized once", lane_setup, lane_hold)
    lanes = {unit: lane_total for unit in top_setup["units"] if unit.endswith("u_lane")}
    if not lanes:
        sys.exit(f"{sys.argv[3]}: no lane unit")
    table(f"{top_setup['design']}, each lane linked as the lane's timing model", top_setup,
          top_hold, lanes)
    slacks = [lane_setup["worst"], lane_hold["worst"], top_setup["worst"], top_hold["worst"]]
    failing = any(slack != "none" and float(slack) < 0 for slack in slacks)
    print("3.0 ns clock: " + ("fails" if failing else "met"))


if __name__ == "__main__":
    main()
