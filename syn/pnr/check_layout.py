#!/usr/bin/env python3
"""Figures and sign-off checks of the finished layouts of the blocks."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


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
    if metrics.get(key) is None:
        raise ReportError(f"{path}: no figure {key}")
    return metrics[key]


def corner_slacks(path, corners):
    """Worst slack of each corner and check, the least over its path groups."""
    slacks = {}
    section = None
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "corner":
            section = (words[1], words[2])
            slacks[section] = []
        elif len(words) == 3 and words[1] == "nets":
            section = None
        elif section is None or not words or words == ["Group", "Slack"] or re.fullmatch(r"-+", line.strip()):
            continue
        elif len(words) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[1]):
            slacks[section].append(float(words[1]))
        else:
            raise ReportError(f"{path}: unreadable line in the {section[0]} {section[1]} slacks: '{line.strip()}'")
    result = {}
    for corner in corners:
        for check in CHECKS:
            values = slacks.get((corner, check))
            if not values:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
            result[(corner, check)] = min(values)
    return result


def layout_count(text, path, name):
    match = re.search(rf"^{name} (\d+)$", text, re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no line '{name}'")
    return int(match.group(1))


def block_figures(build, block, corners):
    flow = build / block / "flow"
    run = Path(PLATFORM) / block / "base"
    reports = flow / "reports" / run
    logs = flow / "logs" / run
    results = flow / "results" / run

    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    layout_path = reports / "6_layout.rpt"
    drc_path = reports / "5_route_drc.rpt"
    gds_path = results / "6_final.gds"
    final = read_metrics(final_path)
    route = read_metrics(route_path)
    layout = read_text(layout_path)

    if not gds_path.is_file() or gds_path.stat().st_size == 0:
        raise ReportError(f"missing or empty GDS {gds_path}")
    if "parasitics extracted" not in layout.splitlines():
        raise ReportError(f"{layout_path}: final report not timed from extracted parasitics")

    # the router's report holds one entry per violation, and its count must agree
    drc_entries = len(re.findall(r"^\s*violation type", read_text(drc_path), re.MULTILINE))
    drc_errors = metric(route, "detailedroute__route__drc_errors", route_path)
    if drc_entries != drc_errors:
        raise ReportError(f"{drc_path}: {drc_entries} violations, the route log counts {drc_errors}")

    signal_nets = layout_count(layout, layout_path, "signal nets")
    if signal_nets == 0:
        raise ReportError(f"{layout_path}: no signal nets")

    return {
        "area": metric(final, "finish__design__die__area", final_path),
        "utilization": metric(final, "finish__design__instance__utilization", final_path),
        "cells": metric(final, "finish__design__instance__count__stdcell", final_path),
        "macros": metric(final, "finish__design__instance__count__macros", final_path),
        "slacks": corner_slacks(layout_path, corners),
        "drc": drc_errors,
        "unrouted": layout_count(layout, layout_path, "unrouted nets"),
        "nets": signal_nets,
    }


def failures_of(figures):
    failures = []
    for (corner, check), slack in figures["slacks"].items():
        if slack < 0:
            failures.append(f"{check} {corner}")
    if figures["drc"]:
        failures.append("DRC")
    if figures["unrouted"]:
        failures.append("unrouted")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path, help="layout build folder, one folder a block")
    parser.add_argument("blocks", nargs="+")
    parser.add_argument("--corners", nargs="+", default=list(CORNERS))
    parser.add_argument("--output", type=Path, help="copy of the printed table")
    args = parser.parse_args()

    header = ["block", "area um2", "util", "cells", "macros"]
    header += [f"{check} {corner}" for corner in args.corners for check in CHECKS]
    header += ["DRC", "unrouted", "result"]
    rows = []
    failed = 0
    for block in args.blocks:
        try:
            figures = block_figures(args.build, block, args.corners)
        except ReportError as error:
            rows.append([block] + ["-"] * (len(header) - 2) + [f"failed: {error}"])
            failed += 1
            continue
        failures = failures_of(figures)
        failed += bool(failures)
        row = [
            block,
            f"{figures['area']:,.0f}",
            f"{figures['utilization'] * 100:.1f}%",
            f"{figures['cells']:,}",
            str(figures["macros"]),
        ]
        row += [f"{figures['slacks'][(corner, check)]:.1f}" for corner in args.corners for check in CHECKS]
        row += [str(figures["drc"]), f"{figures['unrouted']} of {figures['nets']:,}"]
        row.append("failed: " + ", ".join(failures) if failures else "passed")
        rows.append(row)

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header) - 1)]
    lines = []
    for row in [header] + rows:
        cells = [text.rjust(width) if column else text.ljust(width) for column, (text, width) in enumerate(zip(row, widths))]
        lines.append("  ".join(cells + [row[-1]]))
    lines.append(f"layout check: {len(args.blocks) - failed} passed, {failed} failed")

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.output:
        args.output.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
