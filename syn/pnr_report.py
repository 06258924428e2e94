#!/usr/bin/env python3
"""Layout figures of each unit from the flow's reports."""
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class MissingReport(Exception):
    pass


def flow_dir(unit_dir, kind):
    """Find the one flow folder of a kind (logs, reports) under a unit folder."""
    found = glob.glob(os.path.join(unit_dir, kind, "asap7", "*", "base"))
    if len(found) != 1:
        raise MissingReport(f"{kind} folder of the flow ({len(found)} found)")
    return found[0]


def metric(metrics, key, source):
    if key not in metrics:
        raise MissingReport(f"{key} in {source}")
    return metrics[key]


def read_json(path):
    if not os.path.isfile(path):
        raise MissingReport(os.path.basename(path))
    try:
        with open(path) as handle:
            return json.load(handle)
    except ValueError as error:
        raise MissingReport(f"readable {os.path.basename(path)}: {error}")


def count_drc(path):
    """Count the violations the router wrote out, zero for an empty report."""
    if not os.path.isfile(path):
        raise MissingReport(os.path.basename(path))
    count = 0
    with open(path) as handle:
        for line in handle:
            if re.match(r"\s*violation type:", line):
                count += 1
            elif line.strip() and not re.match(r"\s*(srcs|bbox|comment|layer|cell)\b", line):
                raise MissingReport(f"a parse of {os.path.basename(path)}: {line.strip()}")
    return count


def read_corners(path):
    """Read the corner slacks that syn/corners.tcl wrote after the final report."""
    if not os.path.isfile(path):
        raise MissingReport(os.path.basename(path))
    slacks = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3 or fields[1] not in CHECKS:
                raise MissingReport(f"a parse of {os.path.basename(path)}: {line.strip()}")
            if fields[2] == "none":
                raise MissingReport(f"a constrained {fields[1]} path at {fields[0]}")
            slacks[(fields[0], fields[1])] = float(fields[2])
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise MissingReport(f"{check} slack at {corner} in {os.path.basename(path)}")
    return slacks


def unit_figures(unit_dir):
    logs = flow_dir(unit_dir, "logs")
    reports = flow_dir(unit_dir, "reports")
    route = read_json(os.path.join(logs, "5_2_route.json"))
    finish = read_json(os.path.join(logs, "6_report.json"))

    figures = {
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", "6_report.json")),
        "macros": int(metric(finish, "finish__design__instance__count__macros", "6_report.json")),
        "area": float(metric(finish, "finish__design__instance__area", "6_report.json")),
        "utilization": float(metric(finish, "finish__design__instance__utilization",
                                    "6_report.json")),
        "nets": int(metric(route, "detailedroute__route__net", "5_2_route.json")),
        "drc": int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json")),
    }

    # Cross-check the router's count against its violation list
    listed = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    if listed != figures["drc"]:
        raise MissingReport(f"agreement on DRC count: metrics {figures['drc']}, report {listed}")

    figures["slack"] = read_corners(os.path.join(reports, "6_corners.rpt"))
    return figures


def main(unit_dirs):
    if not unit_dirs:
        print("pnr_report: FAIL, no unit folders given")
        return 1
    header = ("| unit | cells | macros | area (um2) | utilization | nets routed | DRC "
              "| setup WC | hold WC | setup BC | hold BC |")
    rows = []
    failed = False
    for unit_dir in unit_dirs:
        unit = os.path.basename(os.path.normpath(unit_dir))
        print(f"pnr_report: reading {unit}")
        try:
            f = unit_figures(unit_dir)
        except MissingReport as missing:
            print(f"pnr_report: FAIL, {unit} has no {missing}")
            failed = True
            continue
        slack = f["slack"]
        rows.append(f"| {unit} | {f['cells']:,} | {f['macros']} | {f['area']:,.1f} "
                    f"| {f['utilization']:.1%} | {f['nets']:,} | {f['drc']} "
                    f"| {slack[('WC', 'setup')]:+.1f} | {slack[('WC', 'hold')]:+.1f} "
                    f"| {slack[('BC', 'setup')]:+.1f} | {slack[('BC', 'hold')]:+.1f} |")
        if f["drc"] or min(slack.values()) < 0:
            print(f"pnr_report: FAIL, {unit} has DRC violations or negative slack")
            failed = True

    # Print the table, slacks in picoseconds
    print(header)
    print("|" + "---|" * header.count(" | ") + "---|")
    for row in rows:
        print(row)
    print("pnr_report: FAIL" if failed else "pnr_report: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
