#!/usr/bin/env python3
"""Prove a mutant equivalent to the unchanged module with eqy, at each build listed."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys

FILE_LIST = "rtl/lpt.f"


def packages(root="."):
    with open(os.path.join(root, FILE_LIST)) as handle:
        return [path for path in handle.read().split() if path.endswith("_pkg.sv")]


CONTEXT_KEYS = ("top", "list", "match", "nomatch", "blackbox", "wrapper", "lemma", "driver", "first")


def read_list(path):
    """Rows of the list of equivalent mutants, as (id, builds, context)."""
    proofs = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                context = dict(field.split("=", 1) for field in fields[1:]
                               if "=" in field and field.split("=", 1)[0] in CONTEXT_KEYS)
                builds = [field for field in fields[1:] if field.split("=", 1)[0] not in context]
                proofs.append((fields[0], builds, context))
    return proofs


def proof_files(root, context):
    """Files other than the module that a proof reads: wrapper, lemma and the units' lists."""
    files = [context[key] for key in ("wrapper", "lemma") if key in context]
    for key in ("list", "driver"):
        if key in context:
            with open(os.path.join(root, context[key])) as handle:
                files += [path for path in handle.read().split() if path.startswith("rtl/")]
    return files


def source_digest(root, path, context=None):
    """Digest of the packages and the files that a proof reads, to tie the proof to the sources."""
    digest = hashlib.sha256()
    for name in packages(root) + [path] + proof_files(root, context or {}):
        with open(os.path.join(root, name), "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def prepare(side, source, row, mutate):
    """Copy the packages and the module, without the assertions, which the reader does not take."""
    os.makedirs(side, exist_ok=True)
    for package in packages():
        shutil.copy(package, side)
    with open(source) as handle:
        lines = handle.read().split("\n")
    if mutate:
        number = int(row["line"])
        if lines[number - 1].strip() != row["old"]:
            sys.exit(f"{row['id']}: old text not on {row['file']} line {number}")
        text = lines[number - 1]
        lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    text = "\n".join(lines)
    start = text.find("  // assertions")
    if start >= 0:
        text = text[:start] + text[text.rindex("endmodule"):]

    # the build defines reach the module through BuildCfg
    text = text.replace("parameter cfg_t Cfg = DefaultCfg", "parameter cfg_t Cfg = BuildCfg")
    with open(os.path.join(side, os.path.basename(source)), "w") as handle:
        handle.write(text)


def strip_assertions(text, path):
    """Cut the concurrent assertions at the end of a module, and fail if anything else would go."""
    lines = text.split("\n")
    first = next((index for index, line in enumerate(lines) if "assert property" in line), None)
    if first is None:
        return text
    if first > 0 and re.match(r"^\s*\w+\s*:\s*$", lines[first - 1]):
        first -= 1
    end = max(index for index, line in enumerate(lines) if line.strip() == "endmodule")
    removed = re.sub(r"//[^\n]*", "", "\n".join(lines[first:end]))
    if any(part.strip() and "assert property" not in part for part in removed.split(";")):
        sys.exit(f"{path}: code follows the first concurrent assertion, which the lemma cannot cut")
    return "\n".join(lines[:first] + lines[end:])


def run_bounded(command, folder, log, timeout):
    """Run a solver in a process group of its own, so a time-out stops all of it; None on time-out."""
    with open(log, "w") as handle:
        # abc can hang with a long TMPDIR
        process = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def prove_lemma(lemma, driver, defines, folder, timeout):
    """Prove with abc pdr that the unchanged unit driving the module keeps the wrapper's rule."""
    top = os.path.basename(lemma)[:-3]
    os.makedirs(folder)
    with open(driver) as handle:
        sources = [path for path in handle.read().split() if path.startswith("rtl/")]
    names = []
    for path in sources + [lemma]:
        with open(path) as handle:
            text = handle.read()
        if path != lemma:
            text = strip_assertions(text, path)
            text = text.replace("parameter cfg_t Cfg = DefaultCfg", "parameter cfg_t Cfg = BuildCfg")
        names.append(os.path.basename(path))
        with open(os.path.join(folder, names[-1]), "w") as handle:
            handle.write(text)
    flags = "".join(f" -D {define}" for define in defines)
    with open(os.path.join(folder, "lemma.sby"), "w") as handle:
        handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n")
        handle.write(f"read_slang{flags} --top {top} {' '.join(names)}\n")
        handle.write(f"prep -flatten -top {top}\n\n[files]\n" + "\n".join(names) + "\n")
    log = os.path.join(folder, "sby.log")
    code = run_bounded(["sby", "-f", "lemma.sby"], folder, log, timeout)
    with open(log) as handle:
        text = handle.read()
    if code is None:
        return False, f"lemma time-out after {timeout} s, see {log}"
    if code != 0 or "DONE (PASS, rc=0)" not in text:
        return False, f"lemma not proved (exit {code}), see {log}"
    return True, f"lemma {top} proved, see {log}"


def prove(row, defines, folder, jobs, timeout, context):
    source = row["file"]
    module = os.path.basename(source)[:-3]
    with open(source) as handle:
        body = handle.read()
    top = context.get("top", module)
    sources = [source]
    if "list" in context:
        with open(context["list"]) as handle:
            sources = [path for path in handle.read().split()
                       if path.startswith("rtl/") and not path.endswith("_pkg.sv")]
        if source not in sources:
            sys.exit(f"{row['id']}: {source} is not in {context['list']}")
    elif "wrapper" in context:
        # the wrapper holds the module and keeps its inputs to the rule of the unit that drives it
        top = os.path.basename(context["wrapper"])[:-3]
        sources = [source, context["wrapper"]]
    elif re.search(r"^\s*lpt_\w+\s*(#|\w+\s*\()", body, re.M):
        sys.exit(f"{row['id']}: {module} instantiates other modules, which this proof does not read")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for side, mutate in (("gold", False), ("gate", True)):
        for path in sources:
            prepare(os.path.join(folder, side), path, row, mutate and path == source)

    flags = " ".join(f"-D {define}" for define in defines)
    files = [os.path.basename(package) for package in packages()] + \
        [os.path.basename(path) for path in sources]
    config = os.path.join(folder, "proof.eqy")
    with open(config, "w") as handle:
        for side in ("gold", "gate"):
            handle.write(f"[{side}]\n")
            keep = "--keep-hierarchy " if "blackbox" in context else ""
            handle.write(f"read_slang --ignore-assertions {keep}{flags} --top {top} "
                         + " ".join(f"{side}/{name}" for name in files) + "\n")
            if "blackbox" in context:
                # unchanged submodules stay cells, which the proof matches by name
                handle.write("blackbox " + " ".join(f"{name}*" for name in context["blackbox"].split(","))
                             + f"\nprep -top {top}\n\n")
            elif "list" in context or "wrapper" in context:
                handle.write(f"prep -flatten -top {top}\n\n")
            else:
                handle.write(f"prep -top {top}\n\n")
        # the changed signal differs inside the module by design, so it is left to the partitions
        # around it instead of being matched by name, and so are the signals that a proof in the
        # enclosing unit needs in one partition
        target = re.match(r"^\s*(?:\w+\s*:\s*)?(?:assign\s+)?([A-Za-z_]\w*)", row["old"])
        unmatched = context["nomatch"].split(",") if "nomatch" in context else []
        if target and ("list" not in context and "wrapper" not in context or "blackbox" in context):
            unmatched.append(target.group(1))
        kept = context["match"].split(",") if "match" in context else []
        if unmatched:
            handle.write(f"[match {top}]\n")
            for name in kept:
                handle.write(f"final-gold-match {name}\n")
            for name in unmatched:
                handle.write(f"gold-nomatch {name}\ngate-nomatch {name}\n")
            handle.write("\n")
        # the SAT-based induction settles most partitions fastest, but not the CRC, which falls
        # through to pdr, where structural hashing settles it at once. A row can put pdr first
        # where the induction would unroll a large register file in every partition
        strategies = {"sat": "[strategy sat]\nuse sat\ndepth 5\ntimeout 60\n",
                      "pdr": "[strategy pdr]\nuse sby\nengine abc pdr\ntimeout 600\n"}
        first = context.get("first", "sat")
        if first not in strategies:
            sys.exit(f"{row['id']}: first={first} names no strategy")
        order = [first] + [name for name in strategies if name != first]
        handle.write("\n".join(strategies[name] for name in order))
    log = os.path.join(folder, "eqy.log")
    code = run_bounded(["eqy", "-j", str(jobs), "-f", "proof.eqy"], folder, log, timeout)
    with open(log) as handle:
        text = handle.read()
    if code is None:
        return False, f"time-out after {timeout} s, see {log}"
    if code != 0 or "Successfully proved designs equivalent" not in text:
        return False, f"not proved (exit {code}), see {log}"
    if "lemma" in context:
        proved, detail = prove_lemma(context["lemma"], context["driver"], defines,
                                     os.path.join(folder, "lemma"), timeout)
        return proved, f"proved, see {log}; {detail}" if proved else detail
    return True, f"proved, see {log}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--list", default="dv/mutants/equivalent.txt")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    proofs = read_list(args.list)
    if args.only:
        proofs = [proof for proof in proofs if proof[0] in args.only.split(",")]
        if not proofs:
            print(f"none of {args.only} is listed in {args.list}")
            return
    if not proofs:
        sys.exit(f"no proof selected from {args.list}")

    failed = []
    os.makedirs(args.build, exist_ok=True)
    for name, builds, context in proofs:
        if name not in rows:
            sys.exit(f"{name} is not in {args.table}")
        record = os.path.join(args.build, f"{name}.proved")
        if os.path.exists(record):
            os.remove(record)
        proved_all = True
        for build in builds or ["default"]:
            defines = [] if build == "default" else build.split(",")
            folder = os.path.join(args.build, f"{name}.{build.replace(',', '.').replace('=', '')}")
            proved, detail = prove(rows[name], defines, folder, args.jobs, args.timeout, context)
            print(f"{name} {build}: {detail}", flush=True)
            if not proved:
                failed.append(f"{name}/{build}")
                proved_all = False

        # the mutant run accepts a survivor only with this record of every build proved
        if proved_all:
            with open(record, "w") as handle:
                handle.write(" ".join(builds or ["default"]) + "\n")
                handle.write(source_digest(".", rows[name]["file"], context) + "\n")
    if failed:
        print(f"not proved: {' '.join(failed)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
