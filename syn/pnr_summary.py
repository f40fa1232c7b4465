#!/usr/bin/env python3
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
# Detailed routing adds no cell, and its own metrics give no size or power, so those come from
# the flow's metrics after global routing.
METRICS = "5_1_grt.json"
SLOW = "WC"
FAST = "BC"


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    wanted = {
        "cells": "globalroute__design__instance__count__stdcell",
        "area": "globalroute__design__instance__area",
        "utilization": "globalroute__design__instance__utilization",
        "macros": "globalroute__design__instance__count__macros",
        "power": "globalroute__power__total",
    }
    result = {}
    for name, key in wanted.items():
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        result[name] = float(metrics[key])
    return result


def read_timing(path):
    """Slack, routing and DRC lines of the route report written by syn/report_timing.tcl."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    result = {}
    for corner, setup, hold in re.findall(
        r"^corner (\S+) setup_ws (\S+) hold_ws (\S+)$", text, re.M
    ):
        result[corner] = {"setup_ws": float(setup), "hold_ws": float(hold)}
    for corner, setup, hold in re.findall(
        r"^corner (\S+) setup_tns (\S+) hold_tns (\S+)$", text, re.M
    ):
        result.setdefault(corner, {}).update(setup_tns=float(setup), hold_tns=float(hold))
    for corner in (SLOW, FAST):
        if "setup_ws" not in result.get(corner, {}):
            raise ReportError(f"{path}: no slack line for corner {corner}")

    # A report without per-corner totals still gives the total over both corners, which is
    # the slow corner's total only when it is zero.
    if "setup_tns" not in result[SLOW]:
        match = re.search(r"^tns max (\S+)$", text, re.M)
        if not match:
            raise ReportError(f"{path}: no setup TNS line")
        if float(match.group(1)) != 0.0:
            raise ReportError(f"{path}: setup TNS {match.group(1)} is not given per corner")
        result[SLOW]["setup_tns"] = 0.0

    match = re.search(r"^nets (\d+) unrouted (\d+) router_drc (\d+)$", text, re.M)
    if not match:
        raise ReportError(f"{path}: no routing line")
    result["nets"], result["unrouted"], result["drc"] = (int(value) for value in match.groups())

    match = re.search(r"^recovery_removal on WC (\S+) BC (\S+)$", text, re.M)
    if match:
        result["recovery"] = f"recovery {match.group(1)} ps (WC), removal {match.group(2)} ps (BC)"
    else:
        result["recovery"] = "recovery and removal not reported"
    return result


def summary(base, design):
    reports = base / design / "reports" / PLATFORM / design / "base"
    logs = base / design / "logs" / PLATFORM / design / "base"
    metrics = read_metrics(logs / METRICS)
    timing = read_timing(reports / "route_timing.rpt")
    route = logs / "5_2_route.json"
    if not route.exists():
        raise ReportError(f"missing {route}")
    router_drc = json.loads(route.read_text()).get("detailedroute__route__drc_errors")
    if router_drc != timing["drc"]:
        raise ReportError(f"{route}: router reports {router_drc} DRC violations, "
                          f"the route report {timing['drc']}")
    passed = (
        timing["unrouted"] == 0
        and timing["drc"] == 0
        and all(timing[corner]["setup_ws"] >= 0 and timing[corner]["hold_ws"] >= 0
                for corner in (SLOW, FAST))
    )
    return (
        f"{design}: cells {metrics['cells']:.0f}, area {metrics['area']:.0f} um2, "
        f"utilization {100 * metrics['utilization']:.1f}%, macros {metrics['macros']:.0f}, "
        f"setup WNS {timing[SLOW]['setup_ws']:+.1f} ps and TNS {timing[SLOW]['setup_tns']:.1f} ps "
        f"({SLOW}), hold WNS {timing[FAST]['hold_ws']:+.1f} ps ({FAST}), "
        f"routed nets {timing['nets'] - timing['unrouted']} of {timing['nets']}, "
        f"DRC {timing['drc']}, power {1000 * metrics['power']:.2f} mW, "
        f"{timing['recovery']}, {'pass' if passed else 'FAIL'}"
    )


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py FLOW_WORK DESIGN...")
    base = pathlib.Path(sys.argv[1])
    status = 0
    for design in sys.argv[2:]:
        try:
            print(summary(base, design))
        except ReportError as error:
            print(f"{design}: {error}", file=sys.stderr)
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
