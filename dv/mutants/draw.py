#!/usr/bin/env python3
"""Draw the mutant lines of the shipped RTL and write the mutant table."""

import argparse
import csv
import os
import re
import subprocess
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
SEED = "lapis"

# rows that left the table because their mutant does not build, so their ids are never reused
REMOVED = {
    "m17": ("rtl/lpt_reset_sync.sv", 19, "sync_q[Stages+1] indexes past the synchronizer and does not elaborate"),
    "m47": ("rtl/lpt_tx_regs.sv", 461, "host_buf_q[2*word-1] indexes below the buffer for word 0 and does not elaborate"),
    "m80": ("rtl/lpt_seq_tracker.sv", 396, "'0 assigned to the enum next_line_q does not elaborate"),
    "m90": ("rtl/lpt_risk_gate.sv", 758, "held_q[3] indexes past the three held releases and does not elaborate"),
}
# constant tables written by a generator, left out of the draw
GENERATED = {"rtl/lpt_kalman_seed.sv"}
COUNT_PER_CLASS = 15
CAP_PER_UNIT = 3

UNITS = {
    "lpt_csr": "csr",
    "lpt_time": "time",
    "lpt_event_log": "event_log",
    "lpt_rx_pcs": "rx_pcs",
    "lpt_rx_mac": "rx_mac",
    "lpt_tx_idle": "tx_idle",
    "lpt_hdr_groups": "hdr_parser",
    "lpt_hdr_parser": "hdr_parser",
    "lpt_hdr_regs": "hdr_parser",
    "lpt_hdr_tcp": "hdr_parser",
    "lpt_hdr_walk": "hdr_parser",
    "lpt_tcp_session": "session",
    "lpt_resp_decoder": "resp_decoder",
    "lpt_resp_decoder_regs": "resp_decoder",
    "lpt_failover": "failover",
    "lpt_tmpl_table": "feed_decoder",
    "lpt_tmpl_regs": "feed_decoder",
    "lpt_feed_framer": "feed_decoder",
    "lpt_feed_extract": "feed_decoder",
    "lpt_seq_tracker": "feed_decoder",
    "lpt_feed_faults": "feed_decoder",
    "lpt_feed_regs": "feed_decoder",
    "lpt_feed_decoder": "feed_decoder",
    "lpt_feed_resp": "feed_decoder",
    "lpt_inst_lookup": "inst_lookup",
    "lpt_est_mul": "index_est",
    "lpt_est_acc": "index_est",
    "lpt_est_lane": "index_est",
    "lpt_est_host": "index_est",
    "lpt_est_fresh": "index_est",
    "lpt_index_est": "index_est",
    "lpt_fut_book": "fut_book",
    "lpt_kalman_obs": "kalman",
    "lpt_kalman": "kalman",
    "lpt_kalman_engine": "kalman",
    "lpt_kalman_mul": "kalman",
    "lpt_kalman_recip": "kalman",
    "lpt_decision_mult": "decision",
    "lpt_decision_lane": "decision",
    "lpt_decision_regs": "decision",
    "lpt_decision": "decision",
    "lpt_risk_gate": "risk_gate",
    "lpt_risk_regs": "risk_gate",
    "lpt_risk_resp": "risk_gate",
    "lpt_risk_events": "risk_gate",
    "lpt_resp_queue": "risk_gate",
    "lpt_event_queue": "event_log",
    "lpt_log_queue": "event_log",
    "lpt_tx_regs": "order_tx",
    "lpt_tx_csum": "order_tx",
    "lpt_tx_frame": "order_tx",
    "lpt_tx_pcs": "order_tx",
    "lpt_order_tx": "order_tx",
    "lpt_ram_1rw": "memories",
    "lpt_ram_1r1w": "memories",
    "lpt_fifo": "common",
    "lpt_reset_sync": "common",
    "lpt_top": "top",
}

# test per unit: the unit testbench where one exists, otherwise a top-level test
UNIT_BENCH_TESTS = {
    "feed_decoder": ("dv/feed_decoder/tb.sv", "test-feed-decoder", "random", {
        "lpt_seq_tracker": "seq",
        "lpt_feed_faults": "faults",
        "lpt_tmpl_table": "templates",
        "lpt_feed_regs": "host",
        "lpt_tmpl_regs": "host",
        "lpt_feed_extract": "align",
    }),
    "index_est": ("dv/index_est/tb_index_est.sv", "test-index-est", "random", {}),
    "inst_lookup": ("dv/index_est/tb_index_est.sv", "test-index-est", "lookup", {}),
    "memories": ("dv/index_est/tb_index_est.sv", "test-index-est", "random", {}),
    "order_tx": ("dv/order_tx/tb_order_tx.sv", "test-order-tx", "random_traffic", {
        "lpt_tx_csum": "checksum_layouts",
        "lpt_tx_regs": "reg_access",
    }),
    "failover": ("dv/failover/tb_failover.sv", "test-failover", "", {}),
    "resp_decoder": ("dv/resp_decoder/tb_resp_decoder.sv", "test-resp-decoder", "", {}),
}
TOP_TESTS = {
    "csr": "reg_access",
    "time": "time",
    "event_log": "event_queue_full",
    "rx_pcs": "pcs_lock",
    "rx_mac": "crc_lengths",
    "tx_idle": "pcs_lock",
    "hdr_parser": "parser_layouts",
    "feed_decoder": "feed_align",
    "inst_lookup": "orders_random",
    "index_est": "orders_random",
    "memories": "orders_random",
    "fut_book": "orders_random",
    "kalman": "kalman_random",
    "session": "session_random",
    "decision": "orders_random",
    "risk_gate": "orders_directed",
    "order_tx": "orders_random",
    "common": "reset_mid_traffic",
    "top": "orders_random",
}
TOP_KEYWORDS = [
    ("rx_pcs", r"ber", "hi_ber"),
    ("rx_pcs", r"descr|scram|payload|xgmii", "crc_lengths"),
    ("time", r"stamp", "stamps"),
]

KEYWORDS = set("""
always always_comb always_ff always_latch and assign automatic begin bit byte case casex casez
default else end endcase endfunction endgenerate endmodule for foreach function generate genvar
if initial inside int integer localparam logic longint module negedge or parameter posedge
priority return shortint signed type typedef unique unsigned var void while wire
""".split())

CONTROL_WORDS = set("""
valid ready ack req en enable state count counter cnt busy lock locked flag kill halt pass refuse
fail failed error err gap hit match sel select done start sof eof last first full empty ptr push
pop grant stall write we wr rd read free pending active armed inhibit drop poison bad good ok stop
fire trigger slip strobe tick mode phase swap load clear hold wait idle run bank epoch seq sync
arm rearm allow block
""".split())


def strip_comment(text, in_block):
    """Remove comments; return (code, still inside a block comment)."""
    out = ""
    i = 0
    in_string = False
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_block = False
            continue
        c = text[i]
        if in_string:
            out += c
            if c == "\\" and i + 1 < len(text):
                out += text[i + 1]
                i += 2
                continue
            if c == '"':
                in_string = False
            i += 1
            continue
        if c == '"':
            in_string = True
            out += c
            i += 1
            continue
        if text.startswith("//", i):
            break
        if text.startswith("/*", i):
            in_block = True
            i += 2
            continue
        out += c
        i += 1
    return out, in_block


def depth_scan(text):
    """Net paren/bracket/brace depth of a piece of text."""
    return sum({"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(c, 0) for c in text)


def find_assignment(code):
    """Index and operator of the assignment at depth zero, or None."""
    depth = 0
    i = 0
    while i < len(code):
        c = code[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", i):
            return i, "<="
        elif depth == 0 and c == "=":
            before = code[i - 1] if i else ""
            after = code[i + 1] if i + 1 < len(code) else ""
            if before not in "<>!=" and after != "=":
                return i, "="
        i += 1
    return None


LVALUE = re.compile(r"^[\w.\[\]:+\-*' ]+$|^\{[\w.\[\]:+\-' ,]+\}$")


# --- operators -------------------------------------------------------------

def op_eq_ne(region):
    m = re.search(r"(?<![=!<>])(==|!=)(?!=)", region)
    if not m:
        return None
    return m.start(), m.end(), "!=" if m.group(1) == "==" else "=="


def op_lt_le(region):
    for m in re.finditer(r"<<<|>>>|<<|>>|->|=>|<=|>=|<|>", region):
        token = m.group(0)
        if token in ("<<<", ">>>", "<<", ">>", "->", "=>"):
            continue
        if m.start() and region[m.start() - 1] in "|-=":
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[token]
        return m.start(), m.end(), swap
    return None


def op_and_or(region):
    m = re.search(r"&&|\|\|", region)
    if not m:
        return None
    return m.start(), m.end(), "||" if m.group(0) == "&&" else "&&"


def op_drop_not(region):
    m = re.search(r"!(?!=)", region)
    if not m:
        return None
    return m.start(), m.end(), ""


def in_part_select(region, index):
    """True when index falls inside a [msb:lsb] or [base+:width] select."""
    depth = 0
    start = None
    for i, c in enumerate(region):
        if c == "[":
            if depth == 0:
                start = i
            depth += 1
        elif c == "]" and depth:
            depth -= 1
            if depth == 0 and start < index < i and ":" in region[start:i]:
                return True
    return False


ONE = r"(?:\d+'[sS]?[dDhHbB]0*1|'[dDhHbB]0*1|1|\w+'\(\s*1\s*\))"


def op_off_by_one(region):
    for m in re.finditer(r"([+\-])(?![+\-:])\s*(" + ONE + r")(?![\w'.])", region):
        start = m.start(1)
        if region[start + 1:start + 2] in ("+", "-", ":"):
            continue
        before = region[:start].rstrip()
        if not before or before[-1] in "([{,=?:&|^!~<>" or in_part_select(region, start):
            continue
        return start, start + 1, "-" if m.group(1) == "+" else "+"
    return None


def op_ternary_swap(region):
    question = region.find("?")
    if question < 0:
        return None
    depth = 0
    nested = 0
    colon = None
    i = question + 1
    while i < len(region):
        c = region[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
            if depth < 0:
                return None
        elif depth == 0 and c == "?":
            nested += 1
        elif depth == 0 and c == ":":
            if nested:
                nested -= 1
            else:
                colon = i
                break
        i += 1
    if colon is None:
        return None
    depth = 0
    end = None
    i = colon + 1
    while i < len(region):
        c = region[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
            if depth < 0:
                end = i
                break
        elif depth == 0 and c in ";,":
            end = i
            break
        i += 1
    if end is None:
        return None
    true_arm = region[question + 1:colon].strip()
    false_arm = region[colon + 1:end].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return None
    if "?" in false_arm:
        false_arm = "(" + false_arm + ")"
    return question, end, "? " + false_arm + " : " + true_arm


ZERO = r"(?:'0|1'b0|\d+'[dDhHbB]0+|0)"


def op_invert_const(region):
    m = re.match(r"^(\s*)(" + ZERO + r"|'1|1'b1)(\s*;\s*)$", region)
    if not m:
        return None
    value = m.group(2)
    new = {"'0": "'1", "1'b0": "1'b1", "'1": "'0", "1'b1": "1'b0"}.get(value, "'1")
    return m.start(2), m.end(2), new


def op_add_sub(region):
    for m in re.finditer(r"[+\-]", region):
        i = m.start()
        if region[i + 1:i + 2] in ("+", "-", ":", ">") or region[i - 1:i] in ("+", "-", "|"):
            continue
        before = region[:i].rstrip()
        if not before or not (before[-1].isalnum() or before[-1] in "_)]'") \
                or in_part_select(region, i):
            continue
        return i, i + 1, "-" if m.group(0) == "+" else "+"
    return None


def op_bitwise(region):
    for m in re.finditer(r"[\^|&]", region):
        i = m.start()
        c = m.group(0)
        neighbours = region[i - 1:i] + region[i + 1:i + 2]
        if any(n in "|&^~=-" for n in neighbours if n):
            continue
        before = region[:i].rstrip()
        if not before or not (before[-1].isalnum() or before[-1] in "_)]'}"):
            continue
        return i, i + 1, {"^": "|", "|": "&", "&": "|"}[c]
    return None


def op_bit_flip(region):
    m = re.search(r"\[(\d+)\]", region)
    if not m:
        return None
    value = int(m.group(1))
    return m.start(1), m.end(1), str(value ^ 1)


def op_signal_zero(region):
    brace = 0
    i = 0
    while i < len(region):
        c = region[i]
        if c == "{":
            brace += 1
        elif c == "}":
            brace -= 1
        elif c == "'" or c.isdigit():
            m = re.match(r"[\w']+", region[i:])
            i += len(m.group(0)) if m else 1
            continue
        elif c == "$":
            m = re.match(r"\$\w+", region[i:])
            i += len(m.group(0))
            continue
        elif c.isalpha() or c == "_":
            m = re.match(r"[A-Za-z_]\w*(?:::\w+)?", region[i:])
            name = m.group(0)
            end = i + len(name)
            rest = region[end:]
            is_call = re.match(r"\s*\(", rest) is not None
            is_cast = rest.startswith("'(")
            if (brace == 0 and name not in KEYWORDS and name[0].islower() and "::" not in name
                    and not is_call and not is_cast):
                while True:
                    m2 = re.match(r"\.[A-Za-z_]\w*", region[end:])
                    if m2:
                        end += len(m2.group(0))
                        continue
                    if region[end:end + 1] == "[":
                        depth = 0
                        j = end
                        while j < len(region):
                            depth += {"[": 1, "]": -1}.get(region[j], 0)
                            if depth == 0:
                                break
                            j += 1
                        end = j + 1
                        continue
                    break
                return i, end, "'0"
            i = end
            continue
        i += 1
    return None


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("lt_le", op_lt_le),
    ("and_or", op_and_or),
    ("drop_not", op_drop_not),
    ("off_by_one", op_off_by_one),
    ("ternary_swap", op_ternary_swap),
    ("invert_const", op_invert_const),
    ("add_sub", op_add_sub),
    ("bitwise", op_bitwise),
    ("bit_flip", op_bit_flip),
    ("signal_zero", op_signal_zero),
]


def check_operator_list(path):
    names = [line.split()[0] for line in open(path) if line.strip() and not line.startswith("#")]
    if names != [name for name, _ in OPERATORS]:
        sys.exit(f"{path} does not list the operators of this script in order: {names}")


# --- candidate lines -------------------------------------------------------

def control_name(lhs):
    # the field when the target is a struct member, else the whole name
    names = re.findall(r"(?<![\w'])[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs))
    if not names:
        return False
    name = names[-1] if "." in lhs else " ".join(names)
    words = re.split(r"[_ ]", name)
    return any(word in CONTROL_WORDS for word in words)


def steering(region):
    return re.search(r"==|!=|&&|\|\||!(?!=)|(?<![<>=])[<>]=?(?![<>])", region) is not None


def candidates(path):
    """Yield (line number, raw text, class, region start, region end) for candidate lines."""
    lines = open(path).read().split("\n")
    in_block = False
    skip_until = None
    initial_depth = 0
    constant_function = False
    reset_depth = 0
    pending = None
    for number, raw in enumerate(lines, start=1):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        if "// assertions" in raw:
            skip_until = "endmodule"
            continue
        if skip_until == "endmodule":
            if stripped.startswith("endmodule"):
                skip_until = None
            continue
        if skip_until == "header":
            if re.match(r"^\);", stripped):
                skip_until = None
            continue
        if skip_until == "semicolon":
            if ";" in stripped:
                skip_until = None
            continue
        if skip_until == "instance":
            if stripped == ");":
                skip_until = None
            continue
        if constant_function:
            constant_function = not stripped.startswith("endfunction")
            continue
        if initial_depth:
            initial_depth += len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            continue
        if not stripped:
            continue

        if reset_depth:
            reset_depth -= len(re.findall(r"\bend\b", stripped))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", stripped))
            else:
                reset_depth = 0

        # continuation of a statement
        if pending is not None:
            kind, klass = pending
            if kind == "assign":
                if ";" in stripped:
                    pending = None
            else:
                pending_depth = depth_scan(stripped)
                pending = None if pending_depth < 0 or stripped.endswith("begin") else pending
            start = raw.find(stripped)
            yield number, raw, klass, start, start + len(stripped)
            continue

        # skipped constructs
        if re.match(r"^module\b", stripped):
            if not re.match(r"^\);", stripped):
                skip_until = "header"
            continue
        if re.match(r"^initial\b", stripped):
            initial_depth = max(1, len(re.findall(r"\bbegin\b", stripped)))
            continue
        if re.match(r"^(\w+\s*:\s*)?(assert|assume|cover|restrict)\b|^(property|sequence)\b", stripped) \
                or re.match(r"^\w+\s*:$", stripped) or stripped.startswith("else $"):
            if ";" not in stripped and not re.match(r"^\w+\s*:$", stripped) \
                    and not stripped.startswith("else $"):
                skip_until = "semicolon"
            continue
        if re.match(r"^function\s+(automatic\s+)?int\b", stripped):
            constant_function = True
            continue
        if re.match(r"^(typedef|logic|wire|reg|bit|byte|int|integer|longint|shortint|localparam|parameter"
                    r"|genvar|input|output|inout|var|string|real|import)\b", stripped) \
                or re.match(r"^[\w:]+_t\b(\s*\[[^\]]*\])*\s+[A-Za-z_]", stripped) \
                or re.match(r"^function\b|^endfunction\b", stripped):
            if re.match(r"^(typedef|localparam|parameter)\b", stripped) and ";" not in stripped:
                skip_until = "semicolon"
            continue
        if re.match(r"^(lpt_\w+|fakeram\w*|fakeregfile\w*)\b", stripped):
            if stripped != ");":
                skip_until = "instance"
            continue
        if re.match(r"^for\b|^always", stripped) or re.search(r"begin\s*:", stripped):
            continue
        if re.match(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_ni\s*\)", stripped):
            reset_depth = 1 if stripped.endswith("begin") else 0
            continue

        # conditions
        m = re.match(r"^(end\s+)?(else\s+)?if\s*\(|^(unique\s+|priority\s+)?case[zx]?\s*\(", stripped)
        if m:
            start = raw.find(stripped) + m.end() - 1
            if depth_scan(stripped) > 0:
                pending = ("cond", "control")
            yield number, raw, "control", start, len(raw.rstrip())
            continue

        # case item with a statement after the label
        body = stripped
        m = re.match(r"^((?:[\w']+\s*,\s*)*[\w']+)\s*:(?!:)\s*(.*)$", stripped)
        if m:
            body = m.group(2)
            if not body or body == "begin":
                continue

        if body.startswith("return "):
            region_text = body[len("return "):]
            klass = "control" if steering(region_text) else "data"
            start = raw.rfind(region_text)
            if ";" not in body:
                pending = ("assign", klass)
            yield number, raw, klass, start, start + len(region_text)
            continue

        assign = body[len("assign "):] if body.startswith("assign ") else body
        found = find_assignment(assign)
        if not found:
            continue
        position, operator = found
        lhs = assign[:position].strip()
        if not LVALUE.match(lhs):
            continue
        region_text = assign[position + len(operator):]
        klass = "control" if (reset_depth or control_name(lhs) or steering(region_text)) else "data"
        start = raw.rfind(region_text)
        if ";" not in body:
            pending = ("assign", klass)
        yield number, raw, klass, start, start + len(region_text)


def mutate(raw, start, end):
    region = raw[start:end]
    for name, operator in OPERATORS:
        found = operator(region)
        if found:
            a, b, text = found
            new = raw[:start] + region[:a] + text + region[b:] + raw[end:]
            if new != raw:
                return name, new
    return None


def choose_test(unit, module, old):
    if unit in UNIT_BENCH_TESTS:
        bench, target, default, overrides = UNIT_BENCH_TESTS[unit]
        if os.path.exists(bench):
            return f"{target} {overrides.get(module, default)}".strip()
    test = TOP_TESTS[unit]
    for keyword_unit, pattern, keyword_test in TOP_KEYWORDS:
        if unit == keyword_unit and re.search(pattern, old):
            test = keyword_test
            break
    return f"tb-test {test}"


def collect(file_list):
    pool = []
    for path in open(file_list).read().split():
        if not path.endswith(".sv") or path.endswith("_pkg.sv") or path in GENERATED:
            continue
        module = os.path.basename(path)[:-3]
        if module not in UNITS:
            sys.exit(f"{path} has no unit in the draw script")
        for number, raw, klass, start, end in candidates(path):
            mutation = mutate(raw, start, end)
            if mutation is None:
                continue
            operator, new = mutation
            pool.append({
                "unit": UNITS[module],
                "module": module,
                "file": path,
                "line": number,
                "class": klass,
                "old": raw.strip(),
                "new": new.strip(),
                "operator": operator,
            })
    return pool


def shuffled(pool, seed):
    keys = "\n".join(f"{row['file']}:{row['line']}" for row in pool) + "\n"
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"], input=keys,
                            capture_output=True, text=True, check=True)
    order = result.stdout.split()
    by_key = {f"{row['file']}:{row['line']}": row for row in pool}
    return [by_key[key] for key in order]


def draw(pool, taken, quota, cap, present):
    counts = {"control": 0, "data": 0}
    units = {}
    chosen = []
    for unit in present:
        units[unit] = units.get(unit, 0) + 1

    def take(row):
        chosen.append(row)
        counts[row["class"]] += 1
        units[row["unit"]] = units.get(row["unit"], 0) + 1

    def open_row(row):
        key = (row["file"], row["line"])
        return key not in taken and row not in chosen and counts[row["class"]] < quota[row["class"]]

    # one line per unit first, then the rest under a cap per unit, then without it
    for row in pool:
        if open_row(row) and row["unit"] not in units:
            take(row)
    for limit in (cap, None):
        for row in pool:
            if open_row(row) and (limit is None or units.get(row["unit"], 0) < limit):
                take(row)
    return chosen, counts


def changed_lines(revision, paths):
    """Line numbers of each file that differ from the revision, new files whole."""
    changed = {}
    for path in sorted(paths):
        known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"], capture_output=True)
        if known.returncode != 0:
            with open(path) as handle:
                changed[path] = set(range(1, len(handle.read().split("\n")) + 1))
            continue
        diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True,
                              text=True, check=True).stdout
        lines = set()
        for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            first = int(start)
            lines |= set(range(first, first + (1 if count == "" else int(count))))
        changed[path] = lines
    return changed


def moved_line(revision, path, number):
    """Line that line number of the file at the revision has now, or None when it was changed."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True,
                          text=True, check=True).stdout
    shift = 0
    for old_start, old_count, new_start, new_count in re.findall(
            r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_first = int(old_start)
        old_lines = 1 if old_count == "" else int(old_count)
        new_lines = 1 if new_count == "" else int(new_count)
        # a pure insertion names the line before it
        if old_lines == 0:
            if old_first < number:
                shift += new_lines
            continue
        if old_first + old_lines - 1 < number:
            shift += new_lines - old_lines
        elif old_first <= number:
            return None
    return number + shift


def follow(table, revision=None):
    """Point each row at the line holding its old text.

    With a revision, the row's line is carried through the diff from that revision, so a text that
    stands on several lines keeps its own. Without one, the nearest line holding the text is taken.
    """
    with open(table) as handle:
        rows = list(csv.DictReader(handle))
    earlier = {}
    if revision:
        text = subprocess.run(["git", "show", f"{revision}:{table}"], capture_output=True, text=True,
                              check=True).stdout
        earlier = {row["id"]: row for row in csv.DictReader(text.splitlines())}
    gone = []
    for row in rows:
        with open(row["file"]) as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if revision:
            # the line from the table at the revision, as the table may have moved since
            start = earlier.get(row["id"])
            if start is None or start["file"] != row["file"] or start["old"] != row["old"]:
                if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
                    gone.append(row["id"])
                continue
            moved = moved_line(revision, row["file"], int(start["line"]))
            if moved is not None and moved <= len(lines) and lines[moved - 1].strip() == row["old"]:
                row["line"] = str(moved)
            else:
                gone.append(row["id"])
            continue
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            continue
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            gone.append(row["id"])
            continue
        row["line"] = str(min(found, key=lambda line: abs(line - number)))
    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    if gone:
        sys.exit(f"old text no longer in its file: {' '.join(gone)}")


def check(table):
    """Fail unless every row's old text stands on its line."""
    with open(table) as handle:
        rows = list(csv.DictReader(handle))
    wrong = []
    for row in rows:
        try:
            with open(row["file"]) as handle:
                lines = handle.read().split("\n")
        except OSError:
            wrong.append(f"{row['id']}: {row['file']} cannot be read")
            continue
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            found = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
            where = f"found on line(s) {' '.join(map(str, found))}" if found else "not in the file"
            wrong.append(f"{row['id']}: old text not on {row['file']}:{number}, {where}")
    for line in wrong:
        print(line)
    if wrong:
        sys.exit(f"{table}: {len(wrong)} of {len(rows)} rows off their line")
    print(f"{table}: every one of {len(rows)} rows holds its old text on its line")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", default="rtl/lpt.f")
    parser.add_argument("--operators", default="dv/mutants/operators.txt")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--add-control", type=int, default=0,
                        help="append this many control lines to an existing table")
    parser.add_argument("--add-data", type=int, default=0,
                        help="append this many data lines to an existing table")
    parser.add_argument("--count", type=int, default=2 * COUNT_PER_CLASS,
                        help="rows of a new table, half of them control lines")
    parser.add_argument("--exclude", metavar="TABLE",
                        help="leave out the lines that already have a row in this table")
    parser.add_argument("--prefix", default="m", help="letter of the row ids of a new table")
    parser.add_argument("--list", action="store_true", help="print every candidate line and stop")
    parser.add_argument("--new-since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    parser.add_argument("--follow", action="store_true",
                        help="move each row to the line that now holds its old text and stop")
    parser.add_argument("--since", metavar="REV",
                        help="with --follow, carry each row's line through the diff from this revision, "
                             "at which the table was last right")
    parser.add_argument("--check", action="store_true",
                        help="fail when a row's old text is not on its line, and change nothing")
    args = parser.parse_args()

    if args.check:
        check(args.table)
        return
    if args.follow:
        follow(args.table, args.since)
        return

    check_operator_list(args.operators)
    pool = collect(args.files)
    if args.new_since:
        changed = changed_lines(args.new_since, {row["file"] for row in pool})
        pool = [row for row in pool if row["line"] in changed.get(row["file"], set())]
    if args.list:
        for row in pool:
            print(f"{row['file']}:{row['line']} {row['unit']} {row['class']} {row['operator']}: "
                  f"{row['old']}  ->  {row['new']}")
        return

    existing = []
    adding = args.add_control or args.add_data
    if os.path.exists(args.table):
        if not adding:
            sys.exit(f"{args.table} exists: a table is drawn once, and --add-control or --add-data "
                     "appends to it")
        with open(args.table) as handle:
            existing = list(csv.DictReader(handle))
    elif adding:
        sys.exit(f"{args.table} does not exist, so there is nothing to add to")
    quota = {"control": args.add_control, "data": args.add_data} if adding else \
        {"control": args.count // 2, "data": args.count - args.count // 2}
    taken = {(row["file"], int(row["line"])) for row in existing}
    if args.exclude:
        with open(args.exclude) as handle:
            taken |= {(row["file"], int(row["line"])) for row in csv.DictReader(handle)}
    taken |= {(path, line) for path, line, _ in REMOVED.values()}

    order = shuffled(pool, args.seed)
    chosen, counts = draw(order, taken, quota, CAP_PER_UNIT, [row["unit"] for row in existing])
    if counts != quota:
        sys.exit(f"only {counts['control']} control and {counts['data']} data lines available")

    chosen.sort(key=lambda row: (row["file"], row["line"]))
    rows = list(existing)
    retired = list(REMOVED) if args.prefix == "m" else []
    next_id = max(int(name[1:]) for name in [row["id"] for row in existing] + retired + ["m0"]) + 1
    for row in chosen:
        module = row["module"]
        rows.append({
            "id": f"{args.prefix}{next_id:02d}",
            "unit": row["unit"],
            "file": row["file"],
            "line": row["line"],
            "class": row["class"],
            "operator": row["operator"],
            "old": row["old"],
            "new": row["new"],
            "test": choose_test(row["unit"], module, row["old"]),
            "waiver": "",
        })
        next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)

    units = sorted({row["unit"] for row in rows})
    print(f"{len(rows)} rows in {args.table} ({len(pool)} candidate lines, seed {args.seed}), "
          f"units: {' '.join(units)}")


if __name__ == "__main__":
    main()
