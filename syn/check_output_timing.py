#!/usr/bin/env python3
"""Setup and hold slack at the outputs of a netlist, from syn/output_timing.tcl."""

import argparse
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_report(path):
    header = {}
    paths = {}
    untimed = {}
    errors = []
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return None, None, None, [f"{path}: {error.strerror}"]

    ended = False
    in_detail = False
    for number, line in enumerate(lines, 1):
        words = line.split()
        if line == "end":
            ended = True
            break
        if in_detail:
            continue
        if not words:
            errors.append(f"{path}:{number}: empty line in the table")
        elif words[0] in ("netlist", "sdc") and len(words) == 2:
            header[words[0]] = words[1]
        elif words[0] == "outputs" and len(words) == 2 and words[1].isdigit():
            header["outputs"] = int(words[1])
        elif words[0] == "path" and len(words) == 6 and words[1] in CORNERS and words[2] in CHECKS:
            try:
                slack = float(words[4])
            except ValueError:
                errors.append(f"{path}:{number}: slack not a number: {line}")
                continue
            key = (words[1], words[2])
            if words[3] in paths.setdefault(key, {}):
                errors.append(f"{path}:{number}: output timed twice: {line}")
            paths[key][words[3]] = (slack, words[5])
        elif words[0] == "untimed" and len(words) in (5, 6) and words[1] in CORNERS and words[2] in CHECKS:
            untimed.setdefault((words[1], words[2]), {})[words[3]] = " ".join(words[4:])
        elif words[0] == "report" and len(words) == 3:
            in_detail = True
        else:
            errors.append(f"{path}:{number}: line not understood: {line}")

    if not ended:
        errors.append(f"{path}: report cut off, no end line")
    for field in ("netlist", "sdc", "outputs"):
        if field not in header:
            errors.append(f"{path}: no {field} line")
    return header, paths, untimed, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("--output", help="summary file, written beside the printout")
    parser.add_argument("--worst", type=int, default=5, help="paths listed for each corner and check")
    args = parser.parse_args()

    header, paths, untimed, errors = read_report(args.report)
    out = []
    if header is not None and not errors:
        outputs = header["outputs"]
        if outputs == 0:
            errors.append("no output port in the design")
        out.append(f"netlist {header['netlist']}, constraints {header['sdc']}, {outputs} outputs")
        out.append(f"{'corner':<7}{'check':<7}{'timed':>7}{'constant':>10}{'worst (ps)':>12}  output, from")
        failing = []
        for corner in CORNERS:
            for check in CHECKS:
                timed = paths.get((corner, check), {})
                rest = untimed.get((corner, check), {})
                both = set(timed) & set(rest)
                if both:
                    errors.append(f"{corner} {check}: {len(both)} outputs both timed and untimed")
                if len(timed) + len(rest) != outputs:
                    errors.append(f"{corner} {check}: {len(timed) + len(rest)} of {outputs} outputs in the report")
                open_outputs = [name for name, source in rest.items() if source != "constant"]
                for name in sorted(open_outputs):
                    errors.append(f"{corner} {check}: {name} is not timed and not constant ({rest[name]})")
                if not timed:
                    errors.append(f"{corner} {check}: no output path timed")
                    out.append(f"{corner:<7}{check:<7}{0:>7}{len(rest) - len(open_outputs):>10}{'-':>12}")
                    continue
                ranked = sorted(timed.items(), key=lambda item: item[1][0])
                name, (slack, start) = ranked[0]
                constant = len(rest) - len(open_outputs)
                out.append(f"{corner:<7}{check:<7}{len(timed):>7}{constant:>10}{slack:>12.1f}  {name}, {start}")
                negative = [(name, slack, start) for name, (slack, start) in ranked if slack < 0]
                if negative:
                    failing.append((corner, check, negative))
        for corner, check, negative in failing:
            out.append(f"{corner} {check}: {len(negative)} outputs with a negative slack, worst first")
            for name, slack, start in negative[: args.worst]:
                out.append(f"  {slack:8.1f}  {name}  from {start}")
            if len(negative) > args.worst:
                out.append(f"  ... {len(negative) - args.worst} more in {args.report}")
            errors.append(f"{corner} {check}: {len(negative)} outputs with a negative slack")

    if errors:
        out.extend(f"error: {error}" for error in errors)
        out.append("output timing: failed")
    else:
        out.append("output timing: passed, no negative slack at any output")
    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
