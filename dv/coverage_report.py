#!/usr/bin/env python3
"""Line and branch figures of each unit from Verilator's merged coverage."""

import argparse
import re
import sys

# RTL files of each unit of the default build, as named in the unit descriptions
UNITS = {
    "rx_pcs": ["lpt_rx_pcs"],
    "rx_mac": ["lpt_rx_mac"],
    "tx_idle": ["lpt_tx_idle"],
    "hdr_parser": ["lpt_hdr_pkg", "lpt_hdr_groups", "lpt_hdr_tcp", "lpt_hdr_walk", "lpt_hdr_regs",
                   "lpt_hdr_parser"],
    "feed_decoder": ["lpt_tmpl_table", "lpt_tmpl_regs", "lpt_feed_framer", "lpt_feed_extract", "lpt_seq_tracker",
                     "lpt_feed_faults", "lpt_feed_regs", "lpt_feed_resp", "lpt_feed_decoder"],
    "session": ["lpt_tcp_session"],
    "resp_decoder": ["lpt_resp_decoder", "lpt_resp_decoder_regs"],
    "failover": ["lpt_failover"],
    "inst_lookup": ["lpt_inst_lookup"],
    "index_est": ["lpt_est_pkg", "lpt_est_mul", "lpt_est_acc", "lpt_est_fresh", "lpt_est_lane", "lpt_est_host",
                  "lpt_index_est"],
    "fut_book": ["lpt_fut_book"],
    "kalman": ["lpt_kalman_obs", "lpt_kalman_seed", "lpt_kalman_mul", "lpt_kalman_recip", "lpt_kalman_engine",
               "lpt_kalman"],
    "decision": ["lpt_decision_mult", "lpt_decision_lane", "lpt_decision_regs", "lpt_decision"],
    "risk_gate": ["lpt_resp_queue", "lpt_risk_regs", "lpt_risk_resp", "lpt_risk_events", "lpt_risk_gate"],
    "order_tx": ["lpt_tx_regs", "lpt_tx_csum", "lpt_tx_frame", "lpt_tx_pcs", "lpt_order_tx"],
    "event_log": ["lpt_log_queue", "lpt_event_queue", "lpt_event_log"],
    "csr": ["lpt_csr"],
    "time": ["lpt_time"],
    "memories": ["lpt_fifo", "lpt_ram_1rw", "lpt_ram_1r1w"],
    "top": ["lpt_pkg", "lpt_crc_pkg", "lpt_reset_sync", "lpt_top"],
}


def read_exclusions(path):
    """Lines taken out of the figures, missed cover points and unwritten plan points, each with a reason."""
    excluded = {}
    covers = {}
    unwritten = []
    errors = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            line_entry = re.match(r"^(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
            cover_entry = re.match(r"^cover\s+(\S+)\s+(\S.*)$", text)
            plan_entry = re.match(r"^unwritten\s+(\S+)\s+(\S.*)$", text)
            if line_entry:
                first = int(line_entry.group(2))
                last = int(line_entry.group(3) or first)
                excluded[(line_entry.group(1), first, last)] = line_entry.group(4)
            elif cover_entry:
                covers[cover_entry.group(1)] = cover_entry.group(2)
            elif plan_entry:
                unwritten.append((plan_entry.group(1), plan_entry.group(2)))
            else:
                errors.append(f"{path}:{number}: neither FILE:LINE[-LINE], cover NAME nor unwritten NAME, with a reason")
    return excluded, covers, unwritten, errors


def read_points(path):
    """Every point of the data file as (fields, count)."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                yield fields, int(match.group(2))


def line_ranges(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            yield from range(int(first), int(last or first) + 1)


def read_code_points(path):
    """Per file, the hit count of each line and of each branch arm, summed over the instances."""
    lines = {}
    branches = {}
    for fields, count in read_points(path):
        name = fields.get("f", "")
        if fields.get("t") == "line":
            covered = list(line_ranges(fields.get("S", ""))) or [int(fields["l"])]
            for line in covered:
                lines.setdefault(name, {})
                lines[name][line] = lines[name].get(line, 0) + count
        elif fields.get("t") == "branch":
            key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches.setdefault(name, {})
            branches[name][key] = branches[name].get(key, 0) + count
    return lines, branches


def read_user_points(path):
    """Cover properties and covergroup bins, as {name: [count, file]} summed over the runs."""
    points = {}
    for fields, count in read_points(path):
        if fields.get("t") in ("line", "branch", "toggle", "expr"):
            continue
        if fields.get("t") == "covergroup":
            name = fields.get("h", "")
        else:
            name = ".".join(part for part in (fields.get("h", ""), fields.get("o", "")) if part)
        entry = points.setdefault(name, [0, fields.get("f", "")])
        entry[0] += count
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--files", required=True, help="RTL files of the default build, one a line")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    failures = []
    excluded, cover_waivers, unwritten, errors = read_exclusions(args.exclusions)
    failures += errors
    lines, branches = read_code_points(args.dat)
    with open(args.files) as handle:
        files = [name.strip() for name in handle if name.strip()]

    unit_of = {}
    for unit, modules in UNITS.items():
        for module in modules:
            unit_of[f"rtl/{module}.sv"] = unit
    for name in files:
        if name not in unit_of:
            failures.append(f"{name}: in no unit")

    def exclusion(name, line):
        return next((key for key in excluded if key[0] == name and key[1] <= line <= key[2]), None)

    used = set()
    per_unit = {unit: [0, 0, 0, 0, 0] for unit in UNITS}
    print(f"{'file':34} {'lines':>16} {'branches':>16} {'excluded':>8}")
    for name in files:
        branches.setdefault(name, {})
        if name not in lines or not lines[name]:
            print(f"{name:34} {'-':>16} {'-':>16}  no line or branch to count")
            continue
        line_total = line_hit = branch_total = branch_hit = dropped = 0
        for line, count in lines[name].items():
            key = exclusion(name, line)
            if key:
                used.add(key)
                dropped += 1
                continue
            line_total += 1
            line_hit += count > 0
        for (line, _, _), count in branches[name].items():
            key = exclusion(name, line)
            if key:
                used.add(key)
                continue
            branch_total += 1
            branch_hit += count > 0
        print(f"{name:34} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}% {dropped:5}")
        figures = per_unit[unit_of.get(name, "top")]
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total, dropped)):
            figures[index] += value

    for key, reason in excluded.items():
        if key not in used:
            failures.append(f"exclusion {key[0]}:{key[1]}-{key[2]} ({reason}) matches no coverage point")

    print()
    print(f"{'unit':16} {'lines':>16} {'branches':>16} {'excluded':>8}")
    totals = [0, 0, 0, 0, 0]
    for unit, (line_hit, line_total, branch_hit, branch_total, dropped) in per_unit.items():
        if line_total == 0:
            print(f"{unit:16} {'-':>16} {'-':>16}  missing")
            failures.append(f"unit {unit}: no figure")
            continue
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        note = ""
        if line_pct < args.min or branch_pct < args.min:
            note = f"  below {args.min:g}%"
            failures.append(f"unit {unit}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        print(f"{unit:16} {line_hit:6}/{line_total:<6} {line_pct:5.1f}% {branch_hit:6}/{branch_total:<6} "
              f"{branch_pct:5.1f}% {dropped:5}{note}")
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total, dropped)):
            totals[index] += value
    print(f"{'total':16} {totals[0]:6}/{totals[1]:<6} {percent(totals[0], totals[1]):5.1f}% "
          f"{totals[2]:6}/{totals[3]:<6} {percent(totals[2], totals[3]):5.1f}% {totals[4]:5}")

    print()
    points = read_user_points(args.dat)
    if not any(source.endswith("lpt_tb_cover.sv") for _, source in points.values()):
        failures.append("no cover point of the test plan in the coverage data")
    print(f"{'cover point':64} {'count':>10}")
    missed = 0
    used_waivers = set()
    for name, (count, _) in sorted(points.items()):
        note = ""
        if count == 0:
            missed += 1
            waiver = next((key for key in cover_waivers if re.search(key, name)), None)
            if waiver:
                used_waivers.add(waiver)
                note = f"  missed: {cover_waivers[waiver]}"
            else:
                note = "  missed"
                failures.append(f"cover point {name}: missed")
        print(f"{name[-64:]:64} {count:10}{note}")
    for key in cover_waivers:
        if key not in used_waivers:
            failures.append(f"cover waiver {key} matches no missed cover point")
    for name, reason in unwritten:
        print(f"{name:64} {'-':>10}  not written: {reason}")
    print(f"cover points: {len(points) - missed} hit, {missed} missed, {len(unwritten)} not written")

    print()
    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'passed' if not failures else 'failed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
