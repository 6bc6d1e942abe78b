#!/usr/bin/env python3
"""Figures and sign-off checks of a finished layout."""

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no figure {key}")
    return metrics[key]


def corner_slacks(path, corners):
    """Worst slack of each corner and check from the layout report, taking
    the least over its path groups."""
    slacks = {}
    section = None
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "corner":
            section = (words[1], words[2])
            slacks[section] = []
        elif section and len(words) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[1]):
            slacks[section].append(float(words[1]))
    result = {}
    for corner in corners:
        for check in ("setup", "hold"):
            values = slacks.get((corner, check))
            if not values:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
            result[(corner, check)] = min(values)
    return result


def layout_count(path, name):
    match = re.search(rf"^{name} (\d+)$", read_text(path), re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no line '{name}'")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path, help="reports folder of the flow")
    parser.add_argument("logs", type=Path, help="logs folder of the flow")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--output", type=Path, help="copy of the printed figures")
    args = parser.parse_args()

    try:
        final_path = args.logs / "6_report.json"
        route_path = args.logs / "5_2_route.json"
        layout_path = args.reports / "6_layout.rpt"
        drc_path = args.reports / "5_route_drc.rpt"
        final = read_metrics(final_path)
        route = read_metrics(route_path)

        figures = {
            "die area (um2)": metric(final, "finish__design__die__area", final_path),
            "core area (um2)": metric(final, "finish__design__core__area", final_path),
            "cell area (um2)": metric(final, "finish__design__instance__area", final_path),
            "utilization": metric(final, "finish__design__instance__utilization", final_path),
            "standard cells": metric(final, "finish__design__instance__count__stdcell", final_path),
            "macros": metric(final, "finish__design__instance__count__macros", final_path),
        }
        slacks = corner_slacks(layout_path, args.corners)

        # the router's report holds one entry per violation, and its count must agree
        drc_entries = len(re.findall(r"^\s*violation type", read_text(drc_path), re.MULTILINE))
        drc_errors = metric(route, "detailedroute__route__drc_errors", route_path)
        if drc_entries != drc_errors:
            raise ReportError(f"{drc_path}: {drc_entries} violations, the route log counts {drc_errors}")
        unrouted = layout_count(layout_path, "unrouted nets")
        signal_nets = layout_count(layout_path, "signal nets")
        if signal_nets == 0:
            raise ReportError(f"{layout_path}: no signal nets")
    except ReportError as error:
        print(f"layout check: {error}")
        return 1

    lines = []
    for name, value in figures.items():
        text = f"{value:.3f}" if name == "utilization" else f"{value:,.0f}" if isinstance(value, (int, float)) else str(value)
        lines.append(f"{name:<28} {text}")
    for (corner, check), slack in slacks.items():
        lines.append(f"{check + ' slack ' + corner + ' (ps)':<28} {slack:.1f}")
    lines.append(f"{'router DRC violations':<28} {drc_errors}")
    lines.append(f"{'unrouted nets':<28} {unrouted} of {signal_nets:,}")

    failures = []
    for (corner, check), slack in slacks.items():
        if slack < 0:
            failures.append(f"negative {check} slack at {corner}")
    if drc_errors:
        failures.append("router DRC violations")
    if unrouted:
        failures.append("unrouted nets")
    lines.append("layout check: " + ("failed: " + ", ".join(failures) if failures else "passed"))

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.output:
        args.output.write_text(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
