#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pnr_report.py : layout figures from the flow's reports
# -----------------------------------------------------------------------------

import json
import re
import sys
from pathlib import Path

FLOW_PATH = "ihp-sg13g2/htd/base"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_report.py <flow work folder>")
    work = Path(sys.argv[1])
    logs = work / "logs" / FLOW_PATH
    reports = work / "reports" / FLOW_PATH

    # design figures
    metrics = json.loads(read(logs / "6_report.json"))
    figures = {}
    for name in ("count", "area", "utilization"):
        key = f"finish__design__instance__{name}"
        if key not in metrics:
            fail(f"6_report.json has no {key}")
        figures[name] = float(metrics[key])

    # router violations after the last iteration
    route_log = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)\.", route_log)
    if not counts:
        fail("5_2_route.log reports no violation count")
    violations = int(counts[-1])

    # slack per corner and routed nets
    slack = {}
    routed = None
    for line in read(reports / "6_corners.rpt").splitlines():
        match = re.fullmatch(r"corner (\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)", line)
        if match:
            slack[(match[1], match[2])] = (float(match[3]), float(match[4]))
            continue
        match = re.fullmatch(r"nets routed (\d+) of (\d+)", line)
        if match:
            routed = (int(match[1]), int(match[2]))
            continue
        fail(f"unparsed line in 6_corners.rpt: {line!r}")
    if routed is None:
        fail("6_corners.rpt has no routed-net count")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slack]
    if missing:
        fail(f"6_corners.rpt lacks {', '.join(missing)}")

    # summary
    print(f"pnr: cells {int(figures['count'])}")
    print(f"pnr: area {figures['area']:.0f} um2")
    print(f"pnr: utilisation {100 * figures['utilization']:.1f} %")
    print(f"pnr: routed nets {routed[0]} of {routed[1]}")
    print(f"pnr: router DRC violations {violations}")
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slack[(corner, check)]
            print(f"pnr: {corner} {check} WNS {wns:.3f} ns TNS {tns:.3f} ns")

    passed = routed[0] == routed[1] and violations == 0
    passed &= all(wns >= 0.0 for wns, _ in slack.values())
    print("pnr: " + ("pass" if passed else "FAIL"))
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
