#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    metrics = json.loads(path.read_text())
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
        try:
            values[key] = float(metrics[key])
        except (TypeError, ValueError):
            raise ReportError(f"{path}: {key} is not a number ({metrics[key]!r})")
    return values


def read_route_checks(path, corners):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    if not lines or lines[0].split() != ["corner", "setup_ps", "hold_ps"]:
        raise ReportError(f"{path}: no corner table")
    slacks = {}
    unrouted = None
    for line in lines[1:]:
        words = line.split()
        if len(words) == 3 and words[0] in corners:
            try:
                slacks[words[0]] = (float(words[1]), float(words[2]))
            except ValueError:
                raise ReportError(f"{path}: unparsed line {line!r}")
        elif len(words) == 2 and words[0] == "unrouted_nets" and words[1].isdigit():
            unrouted = int(words[1])
        else:
            raise ReportError(f"{path}: unparsed line {line!r}")
    for corner in corners:
        if corner not in slacks:
            raise ReportError(f"{path}: no slack for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return slacks, unrouted


def count_drc_markers(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    count = len(re.findall(r"^violation type:", text, re.MULTILINE))
    boxes = len(re.findall(r"^\s*bbox = ", text, re.MULTILINE))
    if boxes != count:
        raise ReportError(f"{path}: {count} violations but {boxes} boxes")
    return count


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_summary.py WORK_HOME CORNERS")
    work = Path(sys.argv[1])
    corners = sys.argv[2].split()
    logs = work / "logs/asap7/mkh_home/base"
    reports = work / "reports/asap7/mkh_home/base"

    try:
        finish = read_metrics(logs / "6_report.json", [
            "finish__design__die__area",
            "finish__design__core__area",
            "finish__design__instance__area",
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area__macros",
            "finish__design__instance__utilization",
        ])
        route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        slacks, unrouted = read_route_checks(reports / "6_route_checks.rpt", corners)
        markers = count_drc_markers(reports / "5_route_drc.rpt")
    except (ReportError, json.JSONDecodeError) as error:
        print(f"FAIL pnr summary: {error}")
        return 1

    violations = int(route["detailedroute__route__drc_errors"])
    if violations != markers:
        print(f"FAIL pnr summary: the router counts {violations} violations "
              f"and its report lists {markers}")
        return 1

    rows = [
        ("die area", f"{finish['finish__design__die__area']:.0f} um2"),
        ("core area", f"{finish['finish__design__core__area']:.0f} um2"),
        ("cell area", f"{finish['finish__design__instance__area']:.0f} um2"),
        ("macro area", f"{finish['finish__design__instance__area__macros']:.0f} um2"),
        ("standard cells", f"{finish['finish__design__instance__count__stdcell']:.0f}"),
        ("macros", f"{finish['finish__design__instance__count__macros']:.0f}"),
        ("utilization", f"{100 * finish['finish__design__instance__utilization']:.1f} %"),
    ]
    for corner in corners:
        setup, hold = slacks[corner]
        rows.append((f"setup slack {corner}", f"{setup:.1f} ps"))
        rows.append((f"hold slack {corner}", f"{hold:.1f} ps"))
    rows.append(("router violations", str(violations)))
    rows.append(("unrouted nets", str(unrouted)))
    for name, value in rows:
        print(f"{name:20s} {value}")

    worst = min(min(pair) for pair in slacks.values())
    if violations or unrouted or worst < 0:
        print("FAIL pnr: violations, unrouted nets or negative slack")
        return 1
    print("PASS pnr")
    return 0


if __name__ == "__main__":
    sys.exit(main())
