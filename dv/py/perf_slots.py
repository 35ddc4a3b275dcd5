#!/usr/bin/env python3
"""Throughput and latency table of the top-level performance cases, from their perf lines"""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from perf_cases import BUNDLE_SIZES, CASES  # noqa: E402

THROUGHPUT_TARGET = 0.31
LATENCY_TARGET = 640
CHECKED = ("perf_slots_shared_12", "perf_slots_disjoint_12")
KINDS = (
    ("perf_bundle", "one preloaded slot, whole slot"),
    ("perf_slots_shared", "three slots on shared bundles, middle slot"),
    ("perf_slots_disjoint", "three slots on disjoint bundles, middle slot"),
)

TOTAL = re.compile(r"^perf (\S+): (\d+) REs, (\d+) cycles from first rx beat to last LLR beat, ([\d.]+) RE/cycle")
LATENCY = re.compile(r"^perf (\S+): worst latency (\d+) cycles")
JOB = re.compile(r"^perf (\S+): job (\d+): (\d+) REs, first rx beat (-?\d+), last output beat (-?\d+)"
                 r"(?:, channel beats (-?\d+) to (-?\d+))?")


def read_log(path):
    """Figures of one case log, or None where a line is missing"""
    figures = {"jobs": {}}
    with open(path) as log:
        for line in log:
            if match := TOTAL.match(line):
                figures["throughput"] = float(match[4])
            elif match := LATENCY.match(line):
                figures["latency"] = int(match[2])
            elif match := JOB.match(line):
                figures["jobs"][int(match[2])] = (int(match[3]), int(match[4]), int(match[5]),
                                                  int(match[7] or -1))
            elif line.strip() == "PASS":
                figures["passed"] = True
    return figures


def middle_slot(jobs):
    """REs of slot 1 over the cycles between the last output beats of slots 0 and 1"""
    if sorted(jobs) != [0, 1, 2] or min(job[2] for job in jobs.values()) < 0:
        return None
    return jobs[1][0] / (jobs[1][2] - jobs[0][2])


def channel_lead(jobs):
    """Cycles from slot 1's last channel beat to slot 0's last output beat"""
    if sorted(jobs) != [0, 1, 2] or jobs[1][3] < 0:
        return None
    return jobs[0][2] - jobs[1][3]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", help="folder of the case logs")
    parser.add_argument("known", help="known-failing list")
    parser.add_argument("--only", default="", help="case names that were run, all when empty")
    args = parser.parse_args()
    only = args.only.split()
    with open(args.known) as known_file:
        known = {line.split(":")[0] for line in known_file if ":" in line and not line.startswith("#")}

    failures = []
    rows = []
    for prefix, title in KINDS:
        throughputs, latencies, leads = [], [], []
        for size in BUNDLE_SIZES:
            name = f"{prefix}_{size}"
            assert name in CASES
            path = os.path.join(args.logs, name + ".log")
            if only and name not in only:
                throughputs.append("not run")
                latencies.append("not run")
                leads.append("not run")
                continue
            figures = read_log(path) if os.path.exists(path) else {"jobs": {}}
            if prefix == "perf_bundle":
                throughput = figures.get("throughput")
            else:
                throughput = middle_slot(figures["jobs"])
            latency = figures.get("latency")
            lead = channel_lead(figures["jobs"])
            leads.append("-" if lead is None else str(lead))
            throughputs.append("missing" if throughput is None else f"{throughput:.4f}")
            latencies.append("missing" if latency is None else str(latency))
            if not figures.get("passed"):
                failures.append(f"{name}: the case did not pass, see {path}")
            elif throughput is None or latency is None:
                failures.append(f"{name}: perf lines missing or incomplete in {path}")
            elif name in CHECKED:
                if throughput < THROUGHPUT_TARGET:
                    failures.append(f"{name}: middle-slot throughput {throughput:.4f} below {THROUGHPUT_TARGET}")
                if latency > LATENCY_TARGET:
                    failures.append(f"{name}: worst latency {latency} above {LATENCY_TARGET}")
        rows.append(f"{title}")
        rows.append("  bundle size          " + "".join(f"{size:>10}" for size in BUNDLE_SIZES))
        rows.append("  RE/cycle             " + "".join(f"{value:>10}" for value in throughputs))
        rows.append("  worst latency        " + "".join(f"{value:>10}" for value in latencies))
        if prefix != "perf_bundle":
            rows.append("  channel lead         " + "".join(f"{value:>10}" for value in leads))
    print("\n".join(rows))

    failed = False
    for failure in failures:
        name = failure.split(":")[0]
        if name in known:
            print(f"FAIL {failure} (known failing)")
        else:
            print(f"FAIL {failure}")
            failed = True
    print("perf slots: " + ("targets missed" if failed else "targets met or listed as known failing"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
