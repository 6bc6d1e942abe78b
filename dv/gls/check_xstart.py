#!/usr/bin/env python3
"""Outputs of the X-start testbench against the list of output ports."""

import re
import sys
from pathlib import Path


def read_table(path, columns):
    rows = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) != columns:
            sys.exit(f"{path}:{number}: cannot read '{line}'")
        rows[words[0]] = words[1]
    return rows


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_xstart.py PORT_LIST DUMP")
    ports = read_table(sys.argv[1], 2)
    if not ports:
        sys.exit(f"{sys.argv[1]}: no ports")
    if not Path(sys.argv[2]).is_file():
        sys.exit(f"{sys.argv[2]}: missing, the testbench did not finish")
    dump = read_table(sys.argv[2], 2)

    # outputs known before the reset would mean that the run did not start from x
    failures = []
    start = re.search(r"^# unknown_at_start (\d+)$", Path(sys.argv[2]).read_text(), re.MULTILINE)
    if not start:
        failures.append("no count of unknown outputs before reset")
    elif int(start.group(1)) == 0:
        failures.append("every output was known before reset, so the run did not start from x")
    else:
        print(f"outputs unknown before reset: {start.group(1)} groups")
    for name, kind in ports.items():
        if kind not in ("control", "data"):
            failures.append(f"{name}: unknown kind {kind}")
            continue
        if name not in dump:
            failures.append(f"{name}: not in the dump")
            continue
        cycles = int(dump[name])
        state = "known" if cycles == 0 else f"unknown in {cycles} cycles"
        print(f"{name:<16} {kind:<8} {state}")
        if kind == "control" and cycles:
            failures.append(f"{name}: control output unknown after reset")
    for name in dump:
        if name not in ports:
            failures.append(f"{name}: in the dump but not in the port list")

    for failure in failures:
        print(f"xstart: {failure}")
    print("xstart: " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
