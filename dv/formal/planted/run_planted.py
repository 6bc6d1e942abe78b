#!/usr/bin/env python3
"""Run each proof on a copy of the sources with one deliberate test bug, and fail unless every copy fails."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def plant(row, root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    for part in ("rtl", "dv/formal"):
        shutil.copytree(os.path.join(root, part), os.path.join(folder, part))
    path = os.path.join(folder, row["file"])
    with open(path) as source:
        text = source.read()
    count = text.count(row["old"])
    if count != 1:
        raise RuntimeError(f"{row['name']}: {row['file']} holds the line {count} times")
    with open(path, "w") as source:
        source.write(text.replace(row["old"], row["new"]))


def bounded_copy(row, folder):
    # the task runs as a bounded check, so that a failure is a trace from reset
    path = os.path.join(folder, "dv/formal", row["proof"] + ".sby")
    with open(path) as proof:
        text = proof.read()
    task = row["task"]
    text, modes = re.subn(rf"^{task}: mode \w+$", f"{task}: mode bmc", text, flags=re.M)
    text, depths = re.subn(rf"^{task}: depth \d+$", f"{task}: depth {row['depth']}", text, flags=re.M)
    # pdr proves only, so a task that runs it takes the bounded engine of abc instead
    text = re.sub(rf"^{task}: abc pdr$", f"{task}: abc bmc3", text, flags=re.M)
    if modes != 1 or depths != 1:
        raise RuntimeError(f"{row['name']}: no mode and depth of task {task} in {row['proof']}.sby")
    with open(path, "w") as proof:
        proof.write(text)
    return path


def run(row, root, build, timeout):
    folder = os.path.join(build, row["name"])
    try:
        plant(row, root, folder)
        sby = bounded_copy(row, folder)
    except (OSError, RuntimeError) as fault:
        return row["name"], False, str(fault), 0.0
    prefix = os.path.join(folder, "run")
    start = time.monotonic()
    env = dict(os.environ, TMPDIR="/tmp")
    with open(os.path.join(folder, "sby.log"), "w") as log:
        try:
            subprocess.run(["sby", "-f", "--prefix", prefix, os.path.relpath(sby, folder), row["task"]],
                           cwd=folder, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, env=env)
        except subprocess.TimeoutExpired:
            return row["name"], False, f"timed out after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    task_dir = f"{prefix}_{row['task']}"
    try:
        with open(os.path.join(task_dir, "status")) as status:
            result = status.read().split()[0]
        with open(os.path.join(task_dir, "logfile.txt")) as logfile:
            lines = logfile.read().splitlines()
    except (OSError, IndexError):
        return row["name"], False, "no status", seconds
    failed = [line for line in lines if "Assert failed in" in line]
    if result != "FAIL" or not failed:
        return row["name"], False, f"status {result}, no counterexample", seconds
    where = failed[0].split("Assert failed in ")[-1]
    steps = [line for line in lines if "Checking assertions in step" in line]
    last = steps[-1].split("step ")[-1].rstrip(".") if steps else "?"
    return row["name"], True, f"{where} at step {last}", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    root = os.getcwd()
    with open(args.table, newline="") as table:
        rows = list(csv.DictReader(table))
    if args.only:
        rows = [row for row in rows if row["name"] in args.only]
    if not rows:
        print("formal-planted: no rows to run")
        return 1
    os.makedirs(args.build, exist_ok=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run(row, root, os.path.abspath(args.build), args.timeout), rows))

    missed = 0
    for name, caught, detail, seconds in results:
        print(f"{'FAILED AS PLANTED' if caught else 'NOT SHOWN'} {name}: {detail} ({seconds:.0f} s)")
        missed += not caught
    print(f"formal-planted: {len(results) - missed} of {len(results)} planted copies fail their proof")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
