#!/usr/bin/env python3
import os
import re
import shutil
import subprocess
import sys
import time

# deliberate test bugs: name, file, text in the product, text in the copy, bounded depth,
# engine, assertions checked
REPORT = ("a_bad_trigger_poisons", "a_pending_trigger_poisons")

PLANTED = [
    ("missing_verdict_good", "rtl/lpt_tx_frame.sv",
     "inverted_o  <= bad_i || !resolved_i;",
     "inverted_o  <= bad_i;", 24, "yices", REPORT),
    ("start_cycle_verdict_lost", "rtl/lpt_order_tx.sv",
     "flight_bad_q  <= slot_bad[read_slot_q];",
     "flight_bad_q  <= slot_bad_q[read_slot_q];", 24, "yices", REPORT),
    ("futures_trigger_ignored", "rtl/lpt_order_tx.sv",
     "cur_host_q ? cur_invert_q : |flight_bad_q;",
     "cur_host_q ? cur_invert_q : |flight_bad_q[1:0];", 24, "yices", REPORT),
    ("scoreboard_bad_ignored", "rtl/lpt_order_tx.sv",
     "!vsb_i[port].pending[frame_id] && vsb_i[port].bad[frame_id],",
     "!vsb_i[port].pending[frame_id] && 1'b0,", 24, "yices", REPORT),
    ("reused_id_good", "rtl/lpt_order_tx.sv",
     "return 2'b01;",
     "return 2'b00;", 24, "yices", REPORT),
    ("encoder_inversion_dropped", "rtl/lpt_tx_pcs.sv",
     "assign fcs = invert_i ? crc_part : ~crc_part;",
     "assign fcs = ~crc_part;", 24, "bitwuzla", ("a_line_fcs",)),
]

WRAPPER = "lpt_order_tx_formal"


def proof_script(sby_text):
    """Script and file list of the proof task."""
    sections = {}
    name = None
    for line in sby_text.splitlines():
        match = re.match(r"^\[(\w+)\]$", line.strip())
        if match:
            name = match.group(1)
            sections[name] = []
        elif name:
            sections[name].append(line)
    # the proof task and its groups, for lines given to some tasks only (name:) or to all
    # but some (~name:)
    names = {"proof"}
    for line in sections.get("tasks", []):
        words = line.split()
        if words and words[0] == "proof":
            names.update(words[1:])
    script = []
    for line in sections["script"]:
        task = re.match(r"^(~?)(\w+):\s*(.*)$", line)
        if task and ((task.group(2) in names) == (task.group(1) == "~")):
            continue
        script.append(task.group(3) if task else line)
    files = [line.strip() for line in sections["files"] if line.strip()]
    return script, files


def run(root, build, row):
    name, path, old, new, depth, engine, properties = row
    folder = os.path.join(build, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, "copy"))

    with open(os.path.join(root, path)) as source:
        text = source.read()
    if text.count(old) != 1:
        return f"ERROR planted {name}: '{old}' found {text.count(old)} times in {path}"
    copy = os.path.join(folder, "copy", os.path.basename(path))
    with open(copy, "w") as target:
        target.write(text.replace(old, new))

    with open(os.path.join(root, "dv/formal/order_tx.sby")) as sby:
        script, files = proof_script(sby.read())
    keep = f"{WRAPPER}/c:a_* " + " ".join(f"{WRAPPER}/c:{prop} %d" for prop in properties)
    prep = [index for index, line in enumerate(script) if line.startswith("prep ")]
    if len(prep) != 1:
        return f"ERROR planted {name}: proof script has no single prep line"
    script.insert(prep[0], f"chformal -assert -remove {keep}")
    listed = [copy if file == path else os.path.join(root, file) for file in files]
    if copy not in listed:
        return f"ERROR planted {name}: {path} is not read by the proof"

    config = os.path.join(folder, "planted.sby")
    with open(config, "w") as sby:
        sby.write(f"[options]\nmode bmc\ndepth {depth}\nvcd off\n\n[engines]\nsmtbmc {engine}\n\n")
        sby.write("[script]\n" + "\n".join(script) + "\n\n[files]\n" + "\n".join(listed) + "\n")

    start = time.time()
    result = subprocess.run(["sby", "-f", "--prefix", os.path.join(folder, "run"), config],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    seconds = time.time() - start
    with open(os.path.join(folder, "sby.log"), "w") as log:
        log.write(result.stdout)

    failed = re.search(r"Assert failed in \S+: (\w+)", result.stdout)
    step = re.search(r"failed assertion \S+ at \S+ step (\d+)", result.stdout)
    step_text = step.group(1) if step else "?"
    if "DONE (FAIL" in result.stdout and failed and failed.group(1) in properties:
        return f"KILLED planted {name}: {failed.group(1)} fails at step {step_text} ({seconds:.0f} s)"
    status = re.search(r"DONE \((\w+)", result.stdout)
    return f"NOT KILLED planted {name}: status {status.group(1) if status else 'none'} ({seconds:.0f} s)"


def main():
    root = os.path.abspath(sys.argv[1])
    build = os.path.abspath(sys.argv[2])
    os.makedirs(build, exist_ok=True)
    lines = [run(root, build, row) for row in PLANTED]
    for line in lines:
        print(line)
    with open(os.path.join(build, "summary.txt"), "w") as summary:
        summary.write("\n".join(lines) + "\n")
    killed = sum(line.startswith("KILLED") for line in lines)
    print(f"planted fcs: {killed} of {len(lines)} planted copies fail the proof")
    return 0 if killed == len(lines) else 1


if __name__ == "__main__":
    sys.exit(main())
