#!/usr/bin/env python3
# Layout sign-off table

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup_worst", "setup_total", "hold_worst", "hold_total")
SLACK_TOLERANCE = 1.0


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is {value!r}, not a number")
    return value


def number(text, line, path):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"cannot parse '{line}' in {path}") from error


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    corners = {}
    unrouted = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[:1] == ["corner"]:
            if len(fields) != 2 + 2 * len(CHECKS) or fields[2::2] != list(CHECKS):
                raise ReportError(f"cannot parse '{line}' in {path}")
            corners[fields[1]] = {
                name: number(value, line, path) for name, value in zip(fields[2::2], fields[3::2])
            }
        elif fields[:1] == ["unrouted_nets"]:
            if len(fields) != 2 or not fields[1].isdigit():
                raise ReportError(f"cannot parse '{line}' in {path}")
            unrouted = int(fields[1])
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"no timing of corner {corner} in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    return corners, unrouted


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return len(re.findall(r"^\s*violation type:", path.read_text(), re.MULTILINE))


def read_unit(work):
    designs = sorted(work.glob("reports/asap7/*/base"))
    if len(designs) != 1:
        raise ReportError(f"expected one design under {work}/reports/asap7, found {len(designs)}")
    name = designs[0].parent.name
    reports = designs[0]
    logs = work / "logs/asap7" / name / "base"

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    corners, unrouted = read_corners(logs / "6_corners.log")

    # Check the corner run against the flow's own worst slack over both corners
    for check in ("setup", "hold"):
        flow_worst = metric(finish, f"finish__timing__{check}__ws", finish_path)
        corner_worst = min(corners[corner][f"{check}_worst"] for corner in CORNERS)
        if abs(flow_worst - corner_worst) > SLACK_TOLERANCE:
            raise ReportError(
                f"worst {check} slack {corner_worst:.2f} ps over the corners, "
                f"{flow_worst:.2f} ps in {finish_path}"
            )

    # Compare the router's count with the violations left in its report
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    drc_listed = count_drc(reports / "5_route_drc.rpt")
    if drc_listed != drc:
        raise ReportError(
            f"{route_path} counts {drc} DRC violations, {reports / '5_route_drc.rpt'} lists {drc_listed}"
        )

    return {
        "unit": name,
        "cells": int(
            metric(finish, "finish__design__instance__count__stdcell", finish_path)
            - metric(finish, "finish__design__instance__count__class:tap_cell", finish_path)
        ),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "macros": int(metric(finish, "finish__design__instance__count__macros", finish_path)),
        "corners": corners,
        "drc": int(drc),
        "unrouted": unrouted,
    }


def problems(unit):
    found = []
    for corner in CORNERS:
        figures = unit["corners"][corner]
        for check in ("setup", "hold"):
            if figures[f"{check}_worst"] < 0:
                found.append(
                    f"{check} slack {figures[check + '_worst']:.2f} ps at {corner}, "
                    f"total {figures[check + '_total']:.2f} ps"
                )
    if unit["drc"] > 0:
        found.append(f"{unit['drc']} router DRC violations")
    if unit["unrouted"] > 0:
        found.append(f"{unit['unrouted']} unrouted nets")
    return found


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py WORK_DIR...")

    # Read every unit and collect its failures
    units = []
    failures = []
    failed = set()
    for argument in sys.argv[1:]:
        work = Path(argument)
        print(f"read {work}", flush=True)
        try:
            unit = read_unit(work)
        except ReportError as error:
            failures.append(f"FAIL {work.name}: {error}")
            failed.add(work)
            continue
        units.append(unit)
        for text in problems(unit):
            failures.append(f"FAIL {unit['unit']}: {text}")
            failed.add(work)

    # Print one row per unit
    header = f"{'unit':<10} {'cells':>7} {'area um2':>10} {'macros':>6}"
    for corner in CORNERS:
        header += f" {corner + ' setup':>17} {corner + ' hold':>17}"
    header += f" {'DRC':>5} {'unrouted':>8}"
    print()
    print(header)
    for unit in units:
        row = f"{unit['unit']:<10} {unit['cells']:>7} {unit['area']:>10.1f} {unit['macros']:>6}"
        for corner in CORNERS:
            figures = unit["corners"][corner]
            for check in ("setup", "hold"):
                pair = f"{figures[check + '_worst']:.1f} / {figures[check + '_total']:.1f}"
                row += f" {pair:>17}"
        row += f" {unit['drc']:>5} {unit['unrouted']:>8}"
        print(row)
    print("Slack is worst / total in ps. Cells exclude fillers and tap cells, area includes macros.")
    print()

    # List the failures
    for line in failures:
        print(line)
    print(f"{len(sys.argv) - 1 - len(failed)} units clean, {len(failed)} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
