#!/usr/bin/env python3
"""Kaimai-PCC layout checks"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr_check: FAILED, {message}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        fail(f"{path} is not JSON ({error})")


def metric(metrics, path, key):
    if key not in metrics:
        fail(f"no {key} in {path}")
    try:
        return float(metrics[key])
    except (TypeError, ValueError):
        fail(f"{key} in {path} is not a number: {metrics[key]!r}")


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_check.py FLOW_WORK_DIR")
    work = Path(sys.argv[1])
    found = sorted(work.glob("logs/asap7/*/base/5_2_route.json"))
    if len(found) != 1:
        fail(f"expected one routed design under {work}/logs, found {len(found)}")
    logs = found[0].parent
    reports = work / "reports" / logs.relative_to(work / "logs")
    problems = []

    # Detailed router violations
    route_json = logs / "5_2_route.json"
    drc = metric(read_metrics(route_json), route_json, "detailedroute__route__drc_errors")
    print(f"pnr_check: router DRC violations {drc:.0f}")
    if drc != 0:
        problems.append(f"{drc:.0f} router DRC violations")

    # Slack per corner and unrouted nets
    corners_path = reports / "6_corners.rpt"
    text = read_text(corners_path)
    number = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)"
    worst_of = {check: None for check in CHECKS}
    for corner in CORNERS:
        for check in CHECKS:
            pattern = rf"^corner {corner} {check} worst_slack {number} tns {number}$"
            match = re.search(pattern, text, re.MULTILINE)
            if not match:
                fail(f"no {check} slack at {corner} in {corners_path}")
            worst, tns = float(match.group(1)), float(match.group(2))
            print(f"pnr_check: {corner} {check} worst slack {worst:.2f} ps, TNS {tns:.2f} ps")
            if worst_of[check] is None or worst < worst_of[check]:
                worst_of[check] = worst
            if worst < 0 or tns < 0:
                problems.append(f"negative {check} slack at {corner} ({worst:.2f} ps)")
    # Paths into (write, address) and out of (read data) every placed macro
    for macro in re.findall(r"^macro (\S+) placed ", text, re.MULTILINE):
        print(f"pnr_check: macro {macro} placed")
        for corner in CORNERS:
            for check in CHECKS:
                for way in ("to", "from"):
                    pattern = rf"^macro {re.escape(macro)} corner {corner} {check} {way} worst_slack {number}$"
                    match = re.search(pattern, text, re.MULTILINE)
                    if not match:
                        fail(f"no timed {check} path {way} macro {macro} at {corner} in {corners_path}")
                    worst = float(match.group(1))
                    print(f"pnr_check: macro {macro} {corner} {check} {way} worst slack {worst:.2f} ps")
                    if worst < 0:
                        problems.append(f"negative {check} slack {way} macro {macro} at {corner}")
    match = re.search(r"^nets signal ([0-9]+) unrouted ([0-9]+)$", text, re.MULTILINE)
    if not match:
        fail(f"no net count in {corners_path}")
    nets, unrouted = int(match.group(1)), int(match.group(2))
    print(f"pnr_check: {nets} signal nets, {unrouted} unrouted")
    if nets == 0:
        problems.append("no signal nets in the routed design")
    if unrouted != 0:
        problems.append(f"{unrouted} unrouted nets")

    # The flow's own final report gives the worst slack over both corners
    final_json = logs / "6_report.json"
    final = read_metrics(final_json)
    for check in CHECKS:
        flow_worst = metric(final, final_json, f"finish__timing__{check}__ws")
        print(f"pnr_check: flow final report {check} worst slack {flow_worst:.2f} ps")
        if abs(flow_worst - worst_of[check]) > 0.5:
            fail(f"{check} slack per corner disagrees with the flow ({worst_of[check]:.2f} ps "
                 f"against {flow_worst:.2f} ps)")

    # Size of the final design
    cells = metric(final, final_json, "finish__design__instance__count__stdcell")
    area = metric(final, final_json, "finish__design__instance__area__stdcell")
    print(f"pnr_check: {cells:.0f} standard cells, {area:.1f} um2")

    if problems:
        fail(", ".join(problems))
    print("pnr_check: PASSED, every net routed, no router DRC violation, "
          "no negative setup or hold slack at WC and BC")


if __name__ == "__main__":
    main()
