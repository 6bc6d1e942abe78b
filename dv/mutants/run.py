#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the sources and run its test."""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

import equiv

# the variable of each test target that restricts it to one test
SELECTORS = {
    "tb-test": "TB_ONLY",
    "test-feed-decoder": "FD_TESTS",
    "test-index-est": "INDEX_EST_ONLY",
    "test-order-tx": "ORDER_TX_TEST",
    "test-kalman": "KALMAN_SEEDS",
    "test-failover": "FAILOVER_TEST",
    "test-resp-decoder": "RESP_DECODER_BENCHES",
    "test-fut-book": "FUT_BOOK_SEEDS",
}

# The order transmitter target names each run on its summary line ("seed1: order_tx: 1 passed,
# 0 failed") or on its exit line, and stops at the first failure, which can also be the capture
# check after a passing summary.
def order_tx_runs(copy, code, output):
    runs = []
    for line in output.split("\n"):
        passed = re.match(r"^(\w+): order_tx: [1-9]\d* passed, 0 failed$", line)
        failed = re.match(r"^(\w+): exit status \d+$", line)
        if passed:
            runs.append([True, os.path.join(copy, "build/order_tx", passed.group(1) + ".log")])
        elif failed:
            runs.append([False, os.path.join(copy, "build/order_tx", failed.group(1) + ".log")])
    if code != 0 and runs and runs[-1][0]:
        runs[-1][0] = False
    return [(passed, None if passed else log) for passed, log in runs]


# The failover unit target runs one bench and prints only its summary line, so the whole
# target is one run and its log is the bench's own.
def failover_runs(copy, code, output):
    passed = code == 0 and re.search(r"^failover: [1-9]\d* passed, 0 failed$", output, re.M)
    return [(True, None)] if passed else [(False, os.path.join(copy, "build/failover/failover.log"))]


SUMMARIES = {"test-order-tx": order_tx_runs, "test-failover": failover_runs}

COPIED = ["Makefile", "tools", "syn", "sw", "doc", "rtl", "dv"]
MAX_WAIVERS = 2
RESULT_COLUMNS = ["id", "unit", "class", "test", "status", "detail", "seconds"]


def copy_sources(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for name in COPIED:
        source = os.path.join(root, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, name),
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif os.path.exists(source):
            shutil.copy2(source, target)
        else:
            raise SystemExit(f"{source} is missing")


def apply_mutant(copy, row):
    """Change the one line in the copy; return None or the reason it could not be applied."""
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if moved:
            return f"old text not on line {number}, found on line(s) {' '.join(map(str, moved))}"
        return f"old text not on line {number} and not in the file"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def elaborates(copy, slang, log):
    """Elaborate the whole design of the copy, which is the build check of a mutant."""
    macros = sorted(os.path.join("rtl/macros", name)
                    for name in os.listdir(os.path.join(copy, "rtl/macros")) if name.endswith(".sv"))
    command = [slang, "--quiet", "--top", "lpt_top", *macros, "-f", "rtl/lpt.f"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0


def run_test(copy, test, timeout, log):
    """Run the make target of one test in the copy; return (return code or None, output)."""
    target, name = (test.split() + [None])[:2]
    if target not in SELECTORS:
        raise SystemExit(f"no selector for make target {target}")
    command = ["make", "--no-print-directory", target, f"BUILD={copy}/build"]
    if name:
        command.append(f"{SELECTORS[target]}={name}")
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    with open(log) as handle:
        return code, handle.read()


def check_messages(copy):
    """Patterns of the messages that the testbench and RTL checks print."""
    patterns = []
    call = re.compile(r'\$(?:error|fatal|warning|display|info)\s*\(\s*(?:\d+\s*,\s*)?"((?:[^"\\]|\\.)*)"')
    for folder in ("dv", "rtl"):
        for path in glob.glob(os.path.join(copy, folder, "**", "*.sv*"), recursive=True):
            with open(path, errors="replace") as handle:
                for message in call.findall(handle.read()):
                    parts = re.split(r"%[-0-9]*[a-zA-Z]", message)
                    if sum(len(part.strip()) for part in parts) < 8:
                        continue
                    patterns.append(".*?".join(re.escape(part) for part in parts))
    return re.compile("|".join(sorted(set(patterns)))) if patterns else None


def runs_of(copy, test, code, output):
    """Result of each run of the target in order, as (passed, log or None)."""
    target, name = (test.split() + [None])[:2]
    if target in SUMMARIES:
        return SUMMARIES[target](copy, code, output)
    runs = []
    for line in re.findall(r"^(?:PASS|FAIL) .*$", output, re.M):
        if name and not re.search(rf"\b{re.escape(name)}\b", line.split("(")[0]):
            continue
        if line.startswith("PASS"):
            runs.append((True, None))
        else:
            path = re.search(r"\(([^)]+)\)\s*$", line)
            runs.append((False, path.group(1) if path else None))
    return runs


def reached_check(copy, name, path):
    """True when the log shows that a testbench or RTL check ran and reported."""
    if path is None:
        return False
    full = path if os.path.isabs(path) else os.path.join(copy, path)
    try:
        with open(full, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return False
    test_name = re.escape(name) if name else r"\S+"
    if re.search(rf"TEST {test_name} (PASSED|FAILED)|watchdog", text):
        return True
    messages = check_messages(copy)
    return bool(messages and messages.search(text))


def verdict(copy, test, code, output, baseline=None):
    """Classify a finished target against the runs that pass on the unchanged design."""
    name = (test.split() + [None])[1]
    if code is None:
        return "time-out", "stopped by the wall-clock limit", []
    runs = runs_of(copy, test, code, output)
    if baseline is None:
        if runs and all(passed for passed, _ in runs) and code == 0:
            return "passed", f"{len(runs)} run(s) passed", runs
        return "failed", f"{sum(not passed for passed, _ in runs)} of {len(runs)} run(s) failed", runs
    usable = [index for index, (passed, _) in enumerate(baseline) if passed]
    skipped = len(baseline) - len(usable)
    note = f", {skipped} run(s) failing on the unchanged design not counted" if skipped else ""
    killers = [runs[index][1] for index in usable
               if index < len(runs) and not runs[index][0] and reached_check(copy, name, runs[index][1])]
    if killers:
        return "killed", f"first failing run {os.path.relpath(killers[0], copy)}{note}", runs
    if len(runs) == len(baseline) and all(runs[index][0] for index in usable):
        return "survived", f"{len(usable)} run(s) passed{note}", runs
    if len(runs) != len(baseline):
        return "no verdict", f"{len(runs)} run(s) reported, {len(baseline)} on the unchanged design", runs
    return "no verdict", f"failing runs reached no test verdict{note}", runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--slang", default=os.environ.get("SLANG", "slang"))
    parser.add_argument("--test", default="",
                        help="run the selected rows against this target and test instead, as a probe "
                             "(a target alone runs all its tests); results go to probe.csv")
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle))
    files = {row["id"]: row["file"] for row in rows}
    waived = {row["id"]: row["waiver"].strip() for row in rows if row.get("waiver", "").strip()}
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waivers in {args.table}, at most {MAX_WAIVERS} are allowed")
    if args.test and not args.only:
        sys.exit("--test needs --only")
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
        if wanted - {row["id"] for row in rows}:
            sys.exit(f"unknown ids: {' '.join(sorted(wanted - {row['id'] for row in rows}))}")

    # one snapshot of the sources feeds every copy, so edits during the run change nothing
    snapshot = os.path.join(build, "snapshot")
    copy_sources(root, snapshot)
    root = snapshot

    # baseline: the unchanged design must build and pass every test in use, each in its own copy
    base = os.path.join(build, "baseline")
    copy_sources(root, base)
    if not elaborates(base, args.slang, os.path.join(base, "elab.log")):
        sys.exit(f"the unchanged design does not elaborate, see {base}/elab.log")
    tests = sorted({row["test"] for row in rows})

    def baseline(test):
        copy = os.path.join(base, test.replace(" ", "."))
        copy_sources(root, copy)
        code, output = run_test(copy, test, args.timeout, os.path.join(copy, "test.log"))
        status, detail, runs = verdict(copy, test, code, output)
        return test, status, detail, runs

    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, status, detail, runs in pool.map(baseline, tests):
            baselines[test] = runs if status != "time-out" else []
            print(f"baseline {test}: {status}, {detail}", flush=True)

    def one(row):
        started = time.time()
        copy = os.path.join(build, row["id"])
        if not any(passed for passed, _ in baselines[row["test"]]):
            return row, "not run", "no run of the test passes on the unchanged design", 0
        copy_sources(root, copy)
        problem = apply_mutant(copy, row)
        if problem:
            return row, "not applied", problem, 0
        if not elaborates(copy, args.slang, os.path.join(copy, "elab.log")):
            return row, "build error", f"elaboration fails, see {copy}/elab.log", 0
        code, output = run_test(copy, row["test"], args.timeout, os.path.join(copy, "test.log"))
        status, detail, _ = verdict(copy, row["test"], code, output, baselines[row["test"]])
        return row, status, detail, round(time.time() - started)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, detail, seconds in pool.map(one, rows):
            results.append({"id": row["id"], "unit": row["unit"], "class": row["class"],
                            "test": row["test"], "status": status, "detail": detail,
                            "seconds": seconds})
            print(f"{row['id']} {row['unit']:<12} {status:<12} {row['test']}: {detail}", flush=True)

    # a partial run replaces its own rows of an earlier results file
    output = os.path.join(build, "probe.csv" if args.test else "results.csv")
    if args.only and not args.test and os.path.exists(output):
        with open(output) as handle:
            earlier = [row for row in csv.DictReader(handle) if row["id"] not in wanted]
        results = sorted(earlier + results, key=lambda row: int(row["id"][1:]))
    with open(output, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=RESULT_COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(results)

    # survivors proved equivalent by the equivalence runs, for every build they list
    proved = {}
    lists = [os.path.join(os.path.dirname(args.table), name)
             for name in ("equivalent.txt", "equivalent_long.txt")]
    long_proofs = {name for name, _, _ in equiv.read_list(lists[1])} if os.path.exists(lists[1]) else set()
    listed_proofs = [proof for listed in lists if os.path.exists(listed) and not args.test
                     for proof in equiv.read_list(listed)]
    for name, listed_builds, context in listed_proofs:
        if name not in {result["id"] for result in results}:
            continue
        record = os.path.join(build, "equiv", f"{name}.proved")
        builds = " ".join(listed_builds or ["default"])
        # rows of an earlier run that --only left out count too
        source = files.get(name)
        expected = [builds, equiv.source_digest(root, source, context)] if source else None
        if expected and os.path.exists(record) and open(record).read().split("\n")[:2] == expected:
            proved[name] = builds
        elif name not in long_proofs:
            print(f"{name} is listed as equivalent, but {record} does not record a proof "
                  f"of every build ({builds}) on these sources")

    # survivors whose proof runs outside CI, reported as known
    known = {}
    known_list = os.path.join(os.path.dirname(args.table), "known.txt")
    if os.path.exists(known_list):
        with open(known_list) as handle:
            for line in handle:
                fields = line.split("#")[0].split(None, 1)
                if fields:
                    known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""

    counts = {}
    for result in results:
        counts[result["status"]] = counts.get(result["status"], 0) + 1
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    open_rows = [r["id"] for r in results
                 if r["status"] != "killed" and r["id"] not in waived
                 and not (r["status"] == "survived" and (r["id"] in proved or r["id"] in known))]
    for result in results:
        if result["status"] != "killed" and result["id"] in waived:
            print(f"{result['id']} {result['status']}, waived: {waived[result['id']]}")
        elif result["status"] == "survived" and result["id"] in proved:
            print(f"{result['id']} survived, proved equivalent ({proved[result['id']]})")
        elif result["status"] == "survived" and result["id"] in known:
            print(f"KNOWN {result['id']} survived, not proved in this run: {known[result['id']]}")
    if open_rows:
        print(f"not killed and not waived: {' '.join(open_rows)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
