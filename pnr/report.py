#!/usr/bin/env python3
"""Figures of finished unit layouts: report.py BUILD_DIR UNIT.."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"^slack (setup|hold) (\w+) (-?[0-9.]+) (\S+) (\S+)$")
NETS_LINE = re.compile(r"^nets (\d+) (\d+)$")
TIMES_LINE = re.compile(r"^(synth|flow|eq) (\d+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metrics(path, keys):
    metrics = json.loads(read_text(path))
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in {path}")
    return metrics


def unit_figures(build, unit):
    design = f"nd_{unit}"
    flow = build / unit / "flow"
    logs = flow / "logs" / "asap7" / design / "base"
    reports = flow / "reports" / "asap7" / design / "base"
    figures = {"unit": design}

    finish = read_metrics(logs / "6_report.json", (
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area"))
    figures["cells"] = (finish["finish__design__instance__count__stdcell"]
                        + finish["finish__design__instance__count__macros"])
    figures["macros"] = finish["finish__design__instance__count__macros"]
    figures["area"] = finish["finish__design__instance__area"]

    route = read_metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    figures["drc"] = route["detailedroute__route__drc_errors"]

    slacks = {}
    for line in read_text(reports / "6_corners.rpt").splitlines():
        if match := SLACK_LINE.match(line):
            check, corner, slack, start, end = match.groups()
            slacks[check, corner] = (float(slack), start, end)
        elif match := NETS_LINE.match(line):
            figures["routed"], figures["nets"] = map(int, match.groups())
        else:
            raise ReportError(f"unparsed line in {reports / '6_corners.rpt'}: {line!r}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                raise ReportError(f"no {check} slack at {corner} for {design}")
    if "nets" not in figures:
        raise ReportError(f"no net count for {design}")
    figures["slacks"] = slacks

    figures["eq"] = read_text(build / unit / "eq" / "result.txt").strip()
    if not figures["eq"]:
        raise ReportError(f"empty equivalence result for {design}")

    figures["minutes"] = 0.0
    for line in read_text(build / unit / "times.txt").splitlines():
        if not (match := TIMES_LINE.match(line)):
            raise ReportError(f"unparsed line in {build / unit / 'times.txt'}: {line!r}")
        figures["minutes"] += int(match.group(2)) / 60
    return figures


def router_faults(build, unit):
    route = build / unit / "flow" / "logs" / "asap7" / f"nd_{unit}" / "base" / "5_2_route.json"
    try:
        return f" ({json.loads(route.read_text())['detailedroute__route__drc_errors']} router faults)"
    except (OSError, ValueError, KeyError):
        return ""


def closed(figures):
    return (figures["routed"] == figures["nets"] and figures["drc"] == 0
            and all(slack >= 0 for slack, _, _ in figures["slacks"].values())
            and figures["eq"].startswith("equal"))


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build = Path(sys.argv[1])
    status = 0
    header = ("unit", "cells", "area um2", "setup WC", "setup BC", "hold WC", "hold BC",
              "nets routed", "DRC", "equivalence", "min")
    print("{:<11} {:>7} {:>9} {:>9} {:>9} {:>8} {:>8} {:>15} {:>4}  {:<20} {:>5}".format(*header))
    worst = []
    for unit in sys.argv[2:]:
        try:
            figures = unit_figures(build, unit)
        except (ReportError, ValueError) as error:
            print(f"nd_{unit:<8} FAILED: {error}{router_faults(build, unit)}")
            status = 1
            continue
        slacks = figures["slacks"]
        print("{:<11} {:>7} {:>9.1f} {:>9.1f} {:>9.1f} {:>8.1f} {:>8.1f} {:>15} {:>4}  {:<20} {:>5.1f}".format(
            figures["unit"], figures["cells"], figures["area"],
            slacks["setup", "WC"][0], slacks["setup", "BC"][0],
            slacks["hold", "WC"][0], slacks["hold", "BC"][0],
            f"{figures['routed']}/{figures['nets']}", figures["drc"], figures["eq"],
            figures["minutes"]))
        if not closed(figures):
            status = 1
            for (check, corner), (slack, start, end) in sorted(slacks.items()):
                if slack < 0:
                    worst.append(f"{figures['unit']}: {check} at {corner} {slack:.1f} ps, {start} to {end}")
    for line in worst:
        print(line)
    print("pnr: every unit closed" if status == 0 else "pnr: NOT closed, see the lines above")
    return status


if __name__ == "__main__":
    sys.exit(main())
