#!/usr/bin/env python3
"""Layout figures of each unit, from the reports of the OpenROAD flow."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"

# The timer gives a slack of 1e30 ps or more where a corner times no path at all, as when no clock was
# created, so a slack this large fails the unit instead of passing it
NO_PATH_SLACK = 1e6
SLACK_KEYS = ("setup wns WC", "setup tns WC", "hold wns BC", "hold tns BC", "hold wns WC", "setup wns BC")

# Counts of the wiring and constraint checks, each of which must be 0 for the unit to pass
FAULT_KEYS = ("open nets", "unclocked register pins", "unconstrained endpoints", "inputs without delay",
              "outputs without delay")
COUNT_KEYS = ("signal nets", "unrouted nets") + FAULT_KEYS


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    try:
        return float(metrics[key])
    except (TypeError, ValueError) as error:
        raise ReportError(f"cannot parse {key} in {path}") from error


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    slack_pattern = "|".join(SLACK_KEYS)
    count_pattern = "|".join(COUNT_KEYS)
    for line in path.read_text().splitlines():
        match = (re.fullmatch(rf"({slack_pattern}) (-?[0-9]+(\.[0-9]+)?)", line.strip())
                 or re.fullmatch(rf"({count_pattern}) ([0-9]+)", line.strip()))
        if not match:
            raise ReportError(f"cannot parse '{line}' in {path}")
        key = match.group(1)
        if key in figures:
            raise ReportError(f"'{key}' twice in {path}")
        figures[key] = float(match.group(2))
    for key in SLACK_KEYS + COUNT_KEYS:
        if key not in figures:
            raise ReportError(f"no '{key}' in {path}")
    for key in SLACK_KEYS:
        if abs(figures[key]) >= NO_PATH_SLACK:
            raise ReportError(f"no timed path for '{key}' in {path}")
    return figures


def unit_figures(build, unit, design):
    home = build / unit
    logs = home / "logs" / PLATFORM / design / unit
    reports = home / "reports" / PLATFORM / design / unit
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    corners = read_corners(reports / "6_corners.rpt")
    drc_path = reports / "5_route_drc.rpt"
    if not drc_path.is_file():
        raise ReportError(f"missing {drc_path}")

    # Take a violation in the router's final report as one, whatever count the metrics give
    if drc_path.read_text().strip():
        raise ReportError(f"violations listed in {drc_path}")
    return {
        "cells": metric(finish, "finish__design__instance__count__stdcell", finish_path)
        + metric(finish, "finish__design__instance__count__macros", finish_path),
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "utilization": metric(finish, "finish__design__instance__utilization", finish_path),
        "setup_wns": corners["setup wns WC"],
        "setup_tns": corners["setup tns WC"],
        "hold_wns": corners["hold wns BC"],
        "hold_wns_wc": corners["hold wns WC"],
        "setup_wns_bc": corners["setup wns BC"],
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "unrouted": corners["unrouted nets"],
        "faults": {key: corners[key] for key in FAULT_KEYS},
    }


def route_note(build, unit, design):
    route_path = build / unit / "logs" / PLATFORM / design / unit / "5_2_route.json"
    try:
        drc = metric(read_json(route_path), "detailedroute__route__drc_errors", route_path)
    except ReportError:
        return ""
    return f" (the router left {drc:.0f} DRC violations)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path, help="folder of the unit layouts")
    parser.add_argument("units", nargs="+", help="unit:design pairs")
    arguments = parser.parse_args()

    print(f"{'unit':<10} {'cells':>8} {'macros':>6} {'area_um2':>9} {'util':>5} {'wns_WC':>8} "
          f"{'tns_WC':>9} {'hold_BC':>8} {'hold_WC':>8} {'wns_BC':>8} {'drc':>5} {'unrouted':>8} "
          f"{'opens':>5} {'gaps':>5} result")
    failed = False
    for pair in arguments.units:
        unit, _, design = pair.partition(":")
        try:
            figures = unit_figures(arguments.build, unit, design)
        except ReportError as error:
            print(f"{unit:<10} failed: {error}{route_note(arguments.build, unit, design)}")
            failed = True
            continue
        faults = figures["faults"]
        passed = (figures["setup_wns"] >= 0 and figures["hold_wns"] >= 0
                  and figures["hold_wns_wc"] >= 0 and figures["setup_wns_bc"] >= 0
                  and figures["drc"] == 0 and figures["unrouted"] == 0
                  and all(count == 0 for count in faults.values()))
        gaps = sum(count for key, count in faults.items() if key != "open nets")
        failed = failed or not passed
        print(f"{unit:<10} {figures['cells']:>8.0f} {figures['macros']:>6.0f} {figures['area']:>9.0f} "
              f"{figures['utilization'] * 100:>4.0f}% {figures['setup_wns']:>8.1f} "
              f"{figures['setup_tns']:>9.1f} {figures['hold_wns']:>8.1f} {figures['hold_wns_wc']:>8.1f} "
              f"{figures['setup_wns_bc']:>8.1f} {figures['drc']:>5.0f} "
              f"{figures['unrouted']:>8.0f} {faults['open nets']:>5.0f} {gaps:>5.0f} "
              f"{'passed' if passed else 'failed'}")
        for key, count in faults.items():
            if count:
                print(f"{unit:<10} {key}: {count:.0f}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
