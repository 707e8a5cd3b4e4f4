#!/usr/bin/env python3
"""Print the layout figures of each unit folder under build/pnr; a missing or unparsed report fails,
and so does a unit whose routed netlist is not proved equal to its RTL."""

import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF_LINE = re.compile(r"^(?:slack (WC|BC) (setup|hold) (-?\d+(?:\.\d+)?)|(nets|unrouted) (\d+))$")


class ReportError(Exception):
    pass


def read_text(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read()
    except OSError as error:
        raise ReportError(f"cannot read {path} ({error.strerror})") from error


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except ValueError as error:
        raise ReportError(f"{path} is not JSON") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def read_signoff(path):
    slacks = {}
    counts = {}
    for line in read_text(path).splitlines():
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        if match.group(1):
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
        else:
            counts[match.group(4)] = int(match.group(5))
    expected = {(corner, check) for corner in CORNERS for check in ("setup", "hold")}
    if set(slacks) != expected or set(counts) != {"nets", "unrouted"}:
        raise ReportError(f"{path} lacks a corner's slack or the net counts")
    return slacks, counts


def unit_figures(folder):
    unit = os.path.basename(os.path.normpath(folder))
    base = f"asap7/{unit}/base"
    reports = os.path.join(folder, "flow", "reports", base)
    logs = os.path.join(folder, "flow", "logs", base)
    slacks, counts = read_signoff(os.path.join(reports, "6_signoff.rpt"))
    finish_path = os.path.join(logs, "6_report.json")
    finish = read_metrics(finish_path)
    route_path = os.path.join(logs, "5_2_route.json")
    route = read_metrics(route_path)
    drc_report = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.isfile(drc_report):
        raise ReportError(f"{drc_report} is missing")
    figures = {
        "unit": unit,
        "size": read_text(os.path.join(folder, "size")).strip(),
        "commit": read_text(os.path.join(folder, "commit")).strip(),
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "macros": int(metric(finish, "finish__design__instance__count__macros", finish_path)),
        "area": float(metric(finish, "finish__design__instance__area", finish_path)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "slacks": slacks,
        "unrouted": counts["unrouted"],
    }
    eq_result = os.path.join(folder, "eq", "result")
    figures["equivalence"] = "not run"
    if os.path.isfile(eq_result):
        result = read_text(eq_result)
        # A proof with x as don't-care is marked; the result file names its findings
        words = result.split()
        if not words:
            raise ReportError(f"{eq_result} is empty")
        figures["equivalence"] = words[0] + ("*" if "golden_x dont_care" in result else "")
    figures["pass"] = (figures["drc"] == 0 and figures["unrouted"] == 0
                       and min(slacks.values()) >= 0
                       and figures["equivalence"].startswith("equivalent"))
    return figures


def main():
    folders = sys.argv[1:]
    if not folders:
        print("pnr: no unit folder given")
        return 1
    failed = []
    any_dont_care = False
    print(f"{'unit':<16} {'cells':>9} {'macros':>6} {'area um2':>10} "
          f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} {'DRC':>5} {'unrouted':>8}  {'equivalence':<11}  result")
    for folder in folders:
        unit = os.path.basename(os.path.normpath(folder))
        try:
            row = unit_figures(folder)
        except ReportError as error:
            print(f"{unit:<16} no result: {error}")
            failed.append(unit)
            continue
        slack = row["slacks"]
        result = "pass" if row["pass"] else "FAIL"
        print(f"{unit:<16} {row['cells']:>9} {row['macros']:>6} {row['area']:>10.1f} "
              f"{slack['WC', 'setup']:>9.1f} {slack['WC', 'hold']:>8.1f} "
              f"{slack['BC', 'setup']:>9.1f} {slack['BC', 'hold']:>8.1f} "
              f"{row['drc']:>5} {row['unrouted']:>8}  {row['equivalence']:<11}  {result} ({row['size']}, {row['commit']})")
        any_dont_care = any_dont_care or row["equivalence"].endswith("*")
        if not row["pass"]:
            failed.append(unit)
    if any_dont_care:
        print("* proved with x of the reference as don't-care (see the unit's eq/result)")
    if failed:
        print(f"pnr: {len(failed)} of {len(folders)} units fail: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
