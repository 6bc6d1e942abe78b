#!/usr/bin/env python3
"""Feed decoder reference model and test vectors, one pair of files per register access latency."""

import argparse
import bisect
import copy
import os
import random
import sys
from collections import defaultdict

UDP, TCP, NONE = 0, 1, 3
IGNORE, CASH, FUT, ACCEPTED, FILL, DONE, CANCEL, REJECT = range(8)
RESPONSE_KINDS = (ACCEPTED, FILL, DONE, CANCEL, REJECT)
F_ID, F_PRICE, F_SIZE, F_SIDE, F_ORDER, F_LEAVES = range(6)
NUM_FIELDS = 6
WIDTH = [4, 4, 4, 1, 8, 4]
FIELD_NAMES = ["id", "price", "size", "side", "order", "leaves"]
CAUSE_SHORT, CAUSE_EXTENT, CAUSE_STOPPED = 5, 6, 7

EV_GAP, EV_MALFORMED, EV_BAD_VERDICT = 0x10, 0x11, 0x12
EV_RANGE_OPEN, EV_RANGE_FILLED, EV_RANGE_FAULT = 0x14, 0x15, 0x16
PRIO_GAP, PRIO_MALFORMED, PRIO_HELD, PRIO_CAPTURE, PRIO_FILLED, PRIO_DEADLINE, PRIO_LOAD = range(7)
LINE_A, LINE_B = 0, 1

NUM_CH = 16
RESET_END = 4
CALIBRATION = 10
FIRST_TRAFFIC = 16
POST_RESET_SLACK = 2
MASK64 = (1 << 64) - 1
HALF64 = 1 << 63
LATENCIES = (0, 1, 2)

REQUIRED = {IGNORE: set(), CASH: {F_ID, F_PRICE}, FUT: {F_ID, F_SIDE, F_PRICE, F_SIZE}}
ALLOWED = {IGNORE: set(), CASH: {F_ID, F_PRICE}, FUT: {F_ID, F_SIDE, F_PRICE, F_SIZE}}
for _kind in RESPONSE_KINDS:
    REQUIRED[_kind] = {F_ORDER}
    ALLOWED[_kind] = {F_ORDER, F_PRICE, F_SIZE, F_LEAVES}

# register offsets
R_KIND, R_FIELD0, R_CMD, R_STATUS, R_EXTENT, R_VALID = 0x000, 0x004, 0x018, 0x01C, 0x020, 0x024
R_TYPE0, R_SEQ_LO, R_SEQ_HI, R_SEQ_CMD = 0x040, 0x080, 0x084, 0x088
R_FAULT, R_CLEAR, R_COUNT0, R_MASK0, R_SEQ0, R_CNT0 = 0x0C0, 0x0C4, 0x0D0, 0x0E0, 0x100, 0x200
R_LEAVES, R_RESP_RESET, R_RESP_STATE = 0x028, 0x240, 0x244
R_LOAD0 = 0x0F0
R_WINDOW, R_SELECT, R_FILL_STATE, R_FILL_LOW_LO, R_FILL_LOW_HI = 0x0A0, 0x0A4, 0x0A8, 0x0AC, 0x0B0
R_DEADLINE, R_FILL_OPEN, R_BLOCKED, R_LINE_CNT0 = 0x0B4, 0x0B8, 0x0BC, 0x260
LINE_CNT_NAMES = ["delivered_a", "delivered_b", "skipped_a", "skipped_b", "opened_a", "opened_b",
                  "fills_a", "fills_b", "skipped_bad_a", "skipped_bad_b"]
MAX_GAP = 65535


def line_name(name, line):
    return "%s_%s" % (name, "ab"[line])


def seq_after(a, b):
    return 0 < ((a - b) & MASK64) <= HALF64


def seq_later(a, b):
    """a when it lies after b, else b, with both modulo 2^64."""
    a, b = a & MASK64, b & MASK64
    return a if seq_after(a, b) else b


def range_fault(cause, line, length):
    return cause | (line << 4) | ((length & 0xFFFF) << 8)
CNT_NAMES = ["messages", "duplicates", "type_misses", "gaps", "malformed", "records",
             "bad_verdicts", "event_drops", "responses"]
R_RECORDS = R_CNT0 + 4 * CNT_NAMES.index("records")


class ModelError(Exception):
    pass


def le(data):
    return int.from_bytes(bytes(data), "little")


def field_addr(f):
    return R_LEAVES if f == F_LEAVES else R_FIELD0 + 4 * f


def template_code(kind, offsets, enables):
    enabled = {f for f in range(NUM_FIELDS) if enables[f]}
    if not REQUIRED[kind] <= enabled or not enabled <= ALLOWED[kind]:
        return 2
    if any(offsets[f] + WIDTH[f] - 1 > 65534 for f in enabled):
        return 3
    if any(offsets[f] < 3 for f in enabled):
        return 4
    used = set()
    for f in enabled:
        span = set(range(offsets[f], offsets[f] + WIDTH[f]))
        if used & span:
            return 5
        used |= span
    if kind in (CASH, FUT):
        price = offsets[F_PRICE]
        if price + 3 < 10:
            return 6
        if any(offsets[f] + WIDTH[f] - 1 > price + 11 for f in enabled):
            return 7
    return 0


def extent(offsets, enables):
    ends = [offsets[f] + WIDTH[f] for f in range(NUM_FIELDS) if enables[f]]
    return max(ends) if ends else 0


class Beat:
    __slots__ = ("sof", "eof", "data", "fid", "stamp", "ch", "kind", "pay", "pf", "ps", "pl", "pe",
                 "line")

    def __init__(self, **kw):
        for name in self.__slots__:
            setattr(self, name, kw.get(name, 0))

    def payload(self):
        return self.kind == UDP and self.pay

    def tcp(self):
        return self.kind == TCP and self.pay


class Template:
    def __init__(self, kind, fields):
        self.kind = kind
        self.offsets = [0] * NUM_FIELDS
        self.enables = [0] * NUM_FIELDS
        for f, off in fields.items():
            self.offsets[f] = off
            self.enables[f] = 1

    def extent(self):
        return extent(self.offsets, self.enables)


# scenario: the stimulus timeline

class Scenario:
    def __init__(self, name, seed, lat):
        self.name = name
        self.lat = lat
        self.rng = random.Random(seed)
        self.beats = {}
        self.vbus = {}
        self.link_down = set()
        self.reset = set(range(RESET_END))
        self.ops = [[RESET_END, 0, R_VALID, 0, None, POST_RESET_SLACK],
                    [CALIBRATION, 0, R_VALID, 0, None, 0]]
        self.cur = FIRST_TRAFFIC
        self.end = None
        self.reg_gap = 5

    # host accesses

    def op(self, write, addr, wdata=0, at=None, auto=None, slack=0):
        cycle = self.cur if at is None else at
        self.ops.append([cycle, write, addr, wdata & 0xFFFFFFFF, auto, slack])
        if at is None:
            self.cur += self.reg_gap
        return len(self.ops) - 1

    def read(self, addr, at=None, slack=0):
        index = self.op(0, addr, 0, at, slack=slack)
        if slack:
            self.cur = max(self.cur, self.ops[index][0] + 12)
        return index

    def write(self, addr, wdata, at=None):
        return self.op(1, addr, wdata, at)

    def stage(self, tmpl):
        self.write(R_KIND, tmpl.kind)
        for f in range(NUM_FIELDS):
            self.write(field_addr(f), (tmpl.enables[f] << 31) | tmpl.offsets[f])

    def load_template(self, index, tmpl):
        self.stage(tmpl)
        self.write(R_CMD, index)

    def set_type(self, entry, typ, valid=1):
        self.write(R_TYPE0 + 4 * entry, (valid << 8) | typ)

    def seq_load(self, ch, value):
        self.write(R_SEQ_LO, value & 0xFFFFFFFF)
        self.write(R_SEQ_HI, value >> 32)
        self.write(R_SEQ_CMD, ch)

    def clear(self, ch, at=None, snapshot=None, delta=0):
        """Fault clear with the count the channel had in cycle snapshot (the issue cycle by default)."""
        cycle = self.cur if at is None else at
        self.op(1, R_CLEAR, ch, at=at, auto=(ch, cycle if snapshot is None else snapshot, delta))

    def set_masks(self, masks):
        for word in range(4):
            value = 0
            for k in range(4):
                value |= (masks[4 * word + k] & 0xFF) << (8 * k)
            self.write(R_MASK0 + 4 * word, value)

    def read_state(self):
        self.read(R_VALID)
        self.read(R_FAULT)
        for word in range(4):
            self.read(R_COUNT0 + 4 * word)
        for ch in range(NUM_CH):
            for off in (0, 4, 8, 12):
                self.read(R_SEQ0 + 16 * ch + off)
        for k in range(len(CNT_NAMES)):
            self.read(R_CNT0 + 4 * k)

    # traffic

    def idle(self, cycles):
        self.cur += cycles

    def frame(self, payload, ch=0, fid=0, pay_start=2, header=5, tail=1, kind=UDP,
              bubbles=None, truncate=None, verdict="good", verdict_delay=1, stamp=None,
              noise=False, gap=3, line=0):
        """Append a frame; return its beat cycles and the cycle of its closing beat."""
        rng = self.rng
        stamp = rng.getrandbits(80) if stamp is None else stamp
        beats = []
        for k in range(header):
            beats.append(Beat(sof=int(k == 0), data=rng.getrandbits(64)))
        pos, first, pay_beats = 0, True, []
        while pos < len(payload):
            lane0 = pay_start if first else 0
            take = min(8 - lane0, len(payload) - pos)
            data = rng.getrandbits(64)
            for k in range(take):
                lane = lane0 + k
                data &= ~(0xFF << (8 * lane))
                data |= payload[pos + k] << (8 * lane)
            last = pos + take == len(payload)
            beat = Beat(data=data, pay=1, pf=int(first), ps=pay_start if first else rng.randrange(8),
                        pl=int(last), pe=(lane0 + take - 1) if last else rng.randrange(8))
            beats.append(beat)
            pay_beats.append(beat)
            pos += take
            first = False
        if truncate is not None:
            keep = len(beats) - len(pay_beats) + truncate
            beats = beats[:keep]
            if truncate:
                beats[-1].pl = 0
            beats.append(Beat(eof=1, data=rng.getrandbits(64)))
        elif tail:
            for _ in range(tail):
                beats.append(Beat(data=rng.getrandbits(64)))
            beats[-1].eof = 1
        else:
            beats[-1].eof = 1
        cycles = []
        cycle = self.cur
        for index, beat in enumerate(beats):
            if index and bubbles:
                cycle += bubbles(index)
            beat.kind, beat.ch, beat.fid, beat.stamp, beat.line = kind, ch, fid, stamp, line
            if noise and not beat.pf:
                beat.ch, beat.fid, beat.stamp = rng.randrange(16), rng.randrange(16), rng.getrandbits(80)
                beat.line = rng.randrange(2)
            if cycle in self.beats:
                raise ModelError("two beats in cycle %d" % cycle)
            self.beats[cycle] = beat
            cycles.append(cycle)
            cycle += 1
        sof = cycles[0]
        close = cycles[-1]
        if sof >= 1:
            self.broadcast(sof - 1, start=fid)
        if verdict in ("good", "bad"):
            self.broadcast(close + verdict_delay, done=fid, good=int(verdict == "good"))
        self.cur = close + 1 + gap
        info = {"cycles": cycles, "close": close, "fid": fid, "ch": ch}
        return info

    def broadcast(self, cycle, start=None, done=None, good=0):
        entry = self.vbus.setdefault(cycle, [0, 0, 0, 0, 0])
        if start is not None:
            if entry[0]:
                raise ModelError("two starts in cycle %d" % cycle)
            entry[0], entry[1] = 1, start
        if done is not None:
            if entry[2]:
                raise ModelError("two verdicts in cycle %d" % cycle)
            entry[2], entry[3], entry[4] = 1, done, good

    def finish(self, tail=60):
        last = max([self.cur] + list(self.beats) + list(self.vbus) + list(self.link_down)
                   + [o[0] for o in self.ops])
        self.end = last + tail

    def scoreboard(self):
        """Scoreboard per cycle, changed in the cycle after each broadcast."""
        pending, bad = 0, 0
        table = []
        for cycle in range(self.end + 1):
            table.append((pending, bad))
            entry = self.vbus.get(cycle)
            if entry:
                if entry[2]:
                    pending &= ~(1 << entry[3])
                    bad = (bad | (1 << entry[3])) if not entry[4] else (bad & ~(1 << entry[3]))
                if entry[0]:
                    pending |= 1 << entry[1]
                    bad &= ~(1 << entry[1])
        return table


def message(length, typ, tmpl, values, rng):
    body = bytearray(rng.getrandbits(8) for _ in range(max(length, 3)))
    body[0], body[1], body[2] = length & 0xFF, (length >> 8) & 0xFF, typ
    if tmpl is not None:
        for f in range(NUM_FIELDS):
            if tmpl.enables[f] and f in values:
                off = tmpl.offsets[f]
                raw = values[f].to_bytes(WIDTH[f], "little")
                for k in range(WIDTH[f]):
                    if off + k < len(body):
                        body[off + k] = raw[k]
    return bytes(body[:length]) if length >= 3 else bytes(body[:length])


def packet(seq, count, messages):
    return (seq & MASK64).to_bytes(8, "little") + count.to_bytes(2, "little") + b"".join(messages)


def field_values(rng):
    return {
        F_ID: rng.getrandbits(32),
        F_PRICE: rng.getrandbits(32),
        F_SIZE: rng.getrandbits(32),
        F_SIDE: rng.choice([0, 1, rng.getrandbits(8)]),
        F_ORDER: rng.getrandbits(64),
        F_LEAVES: rng.getrandbits(32),
    }


# reference model

class Capture:
    def __init__(self, pkt, ch, fid, newspec):
        self.pkt, self.ch, self.fid, self.newspec = pkt, ch, fid, newspec
        self.fill, self.whole, self.low = False, False, None


class Packet:
    pass


def new_stream():
    return {"buf": [], "tmpl": None, "stop": False}


class Model:
    def __init__(self, sc, port):
        self.sc = sc
        self.port = port
        self.lat = sc.lat
        self.valid_cycles = sorted(sc.beats)
        self.vsb = sc.scoreboard()
        self.records = {}
        self.events = defaultdict(list)
        self.fault_events = defaultdict(set)
        self.counts = defaultdict(lambda: defaultdict(int))
        self.captures = defaultdict(list)
        self.analyses = defaultdict(list)
        self.inhibit = {}
        self.pulse = {}
        self.event_out = {}
        self.responses = {}
        self.flags = {}
        self.losts = {}
        self.resp_captures = defaultdict(list)
        self.results = []
        self.coverage = defaultdict(int)
        self.reset_state()

    def reset_state(self):
        self.staging = Template(IGNORE, {})
        self.status = 0
        self.tmpl = [Template(IGNORE, {}) for _ in range(16)]
        self.tmpl_valid = [0] * 16
        self.types = [(0, 0)] * 16
        self.seq_lo = self.seq_hi = 0
        self.committed = [0] * NUM_CH
        self.spec = [0] * NUM_CH
        self.load_count = [0] * NUM_CH
        self.fault = [0] * NUM_CH
        self.fcount = [0] * NUM_CH
        self.mask = [0] * NUM_CH
        self.counters = {name: 0 for name in CNT_NAMES + LINE_CNT_NAMES}
        self.window = 0
        self.select = 0
        self.fill_shadow = 0
        self.rng_open = [0] * NUM_CH
        self.rng_lo = [0] * NUM_CH
        self.rng_hi = [0] * NUM_CH
        self.rng_line = [0] * NUM_CH
        self.rng_deadline = [0] * NUM_CH
        self.fill_records = []
        self.opens = defaultdict(list)
        self.checks = defaultdict(list)
        self.fill_updates = []
        self.shadow = 0
        self.held = None
        self.open = []
        self.pending = None
        self.stream = new_stream()
        self.committed_stream = new_stream()
        self.held_stream = None
        self.stopped = False
        self.segment = {"fid": 0, "ch": 0, "stamp": 0, "first": -1, "open": False}
        self.restore_cycle = None

    def purge(self, cycle):
        for table in (self.records, self.events, self.fault_events, self.counts,
                      self.captures, self.analyses, self.event_out, self.pulse,
                      self.responses, self.flags, self.losts, self.resp_captures):
            for key in [k for k in table if k >= cycle]:
                del table[key]

    # type lookup and packet framing

    def lookup(self, typ):
        for entry in range(16):
            valid, value = self.types[entry][0], self.types[entry][1]
            if valid and self.tmpl_valid[entry] and value == typ:
                return entry
        return None

    def collect(self, first):
        pkt = Packet()
        pkt.first = first
        head = self.sc.beats[first]
        pkt.ch, pkt.fid, pkt.stamp, pkt.line = head.ch, head.fid, head.stamp, head.line
        pkt.data, pkt.byte_cycle, pkt.closing = [], [], set()
        index = bisect.bisect_left(self.valid_cycles, first)
        while True:
            if index >= len(self.valid_cycles):
                raise ModelError("packet at %d never ends" % first)
            cycle = self.valid_cycles[index]
            beat = self.sc.beats[cycle]
            if beat.payload():
                lane0 = beat.ps if cycle == first else 0
                lane1 = beat.pe if beat.pl else 7
                for lane in range(lane0, lane1 + 1):
                    pkt.data.append((beat.data >> (8 * lane)) & 0xFF)
                    pkt.byte_cycle.append(cycle)
                if beat.pl or beat.eof:
                    pkt.closing.add(cycle)
            if (beat.payload() and beat.pl) or beat.eof:
                pkt.end = cycle
                return pkt
            index += 1

    def next_valid(self, cycle):
        index = bisect.bisect_right(self.valid_cycles, cycle)
        if index >= len(self.valid_cycles):
            raise ModelError("no beat after the price beat at %d" % cycle)
        return self.valid_cycles[index]

    def analyze(self, pkt, cycle):
        ch, data, bc, e = pkt.ch, pkt.data, pkt.byte_cycle, pkt.end
        size = len(data)
        E = self.spec[ch]
        findings, messages = [], []
        K, S, N, gap = 0, None, None, False
        case, F0, F1, L = None, 0, 0, pkt.line
        if size < 10:
            findings.append((e + 1, 0, 3))
        else:
            S, N = le(data[0:8]), le(data[8:10])
            rise = seq_after(S, E)
            behind = (E - S) & MASK64
            if S == E:
                K = 0
            elif rise:
                gap = True
                self.coverage["seq_gap"] += 1
            elif behind >= N:
                K = N
                self.coverage["seq_duplicate"] += 1
            else:
                K = behind
                self.coverage["seq_overlap"] += 1
            if S == E:
                self.coverage["seq_in_order"] += 1
            # compares that the order of plain integers would decide the other way
            if (S - E) & MASK64 == HALF64:
                self.coverage["seq_half_apart_%s" % ("above" if S > E else "below")] += 1
            elif S != E and rise != (S > E):
                self.coverage["seq_%s_across_wrap" % ("gap" if rise else "behind")] += 1
            # fill cases, from the range, fault and window of the compare cycle
            lo, hi = self.rng_lo[ch], self.rng_hi[ch]
            if self.rng_open[ch]:
                gap = False
                if rise:
                    case = "second"
                elif L != self.rng_line[ch] and (lo - S) & MASK64 < N:
                    case = "fill"
                    F0, F1 = (lo - S) & MASK64, min((hi + 1 - S) & MASK64, N)
                elif L != self.rng_line[ch] and seq_after(S, lo):
                    case = "lost"
            elif gap and not self.fault[ch] and self.window:
                gap = False
                case = "open" if (S - E) & MASK64 <= MAX_GAP else "long"
            if case:
                self.coverage["fill_case_" + case] += 1
                if case == "fill" and S > E:
                    self.coverage["fill_after_wrap"] += 1
                if self.rng_open[ch] and hi < lo:
                    self.coverage["range_across_wrap"] += 1
                if case == "lost" and S < lo:
                    self.coverage["lost_across_wrap"] += 1
            compare = bc[9] + 2
            self.checks[compare].append((ch, self.rng_open[ch], self.fault[ch], bool(self.window),
                                         rise))
            offset, index = 10, 0
            while True:
                if offset >= size:
                    if index < N:
                        findings.append((e + 1, index, 4))
                    break
                found = []
                if index >= N:
                    found.append((bc[offset] + 1, N, 4))
                if offset + 1 >= size:
                    found.append((e + 1, index, 3))
                else:
                    length = data[offset] | (data[offset + 1] << 8)
                    if length < 8:
                        found.append((bc[offset + 1] + 1, index, 1))
                    if offset + 2 >= size:
                        found.append((e + 1, index, 3))
                    else:
                        typ = data[offset + 2]
                        entry = self.lookup(typ)
                        if entry is not None and length < self.tmpl[entry].extent():
                            found.append((bc[offset + 2] + 1, index, 2))
                        if offset + length > size:
                            found.append((e + 1, index, 3))
                        messages.append((index, offset, length, entry))
                if found:
                    findings.extend(found)
                    break
                offset += length
                index += 1
        malformed = min(findings) if findings else None
        if findings and sum(1 for f in findings if f[0] == malformed[0]) > 1:
            self.coverage["findings_coincide"] += 1
        for (_, offset, _, entry), (_, following, _, _) in zip(messages, messages[1:]):
            if entry is not None and self.tmpl[entry].kind in (CASH, FUT):
                price_last = offset + self.tmpl[entry].offsets[F_PRICE] + 3
                if bc[price_last] == bc[following + 2]:
                    self.coverage["two_messages_in_beat"] += 1
        m = malformed[1] if malformed else None
        if malformed:
            self.coverage["malformed_cause_%d" % malformed[2]] += 1
            if case == "fill" and not seq_after(S + m, lo) and hi & HALF64:
                self.coverage["fill_malformed_by_low_high_half"] += 1

        # records
        pkt.record_cycles = []
        for index, offset, length, entry in messages:
            fill = int(index < K and F0 <= index < F1)
            if entry is None or (index < K and not fill):
                continue
            tmpl = self.tmpl[entry]
            if tmpl.kind not in (CASH, FUT):
                continue
            ends = [offset + tmpl.offsets[f] + WIDTH[f] - 1 for f in range(NUM_FIELDS) if tmpl.enables[f]]
            price_last = offset + tmpl.offsets[F_PRICE] + 3
            if max(ends) >= size:
                continue
            price_beat = bc[price_last]
            if price_beat in pkt.closing:
                when = price_beat + 3
            else:
                trigger = self.next_valid(price_beat)
                when = trigger + 2
                if trigger > price_beat + 1:
                    self.coverage["bubble_after_price_beat"] += 1
            optional = 0
            if m is not None and index >= m:
                if when > malformed[0]:
                    continue
                optional = 1
            values = []
            for f in (F_ID, F_PRICE, F_SIZE, F_SIDE):
                if tmpl.enables[f]:
                    start = offset + tmpl.offsets[f]
                    values.append(le(data[start:start + WIDTH[f]]))
                    lane = (pkt.lane0 + start) % 8
                    straddle = int(lane + WIDTH[f] > 8)
                    self.coverage["align_%s_%s_%d" % ("cash" if tmpl.kind == CASH else "fut",
                                                      FIELD_NAMES[f], lane)] += 1
                    if straddle:
                        self.coverage["straddle_%s" % FIELD_NAMES[f]] += 1
                else:
                    values.append(0)
            if when in self.records:
                raise ModelError("two records in cycle %d" % when)
            if when - 1 in self.records:
                self.coverage["records_back_to_back"] += 1
            self.records[when] = (tmpl.kind, pkt.ch, pkt.fid, pkt.stamp) + tuple(values) + \
                (fill, (S + index) & MASK64, self.load_count[ch], optional)
            if not optional:
                self.counts[when]["records"] += 1
                pkt.record_cycles.append(when)
                if fill:
                    self.counts[when][line_name("fills", L)] += 1
            else:
                self.coverage["optional_record"] += 1
            if fill:
                self.fill_records.append((when, ch, optional, L))
                self.coverage["fill_record"] += 1

        # counters
        for index, offset, length, entry in messages:
            when = bc[offset + 2] + 1
            if m is not None and index >= m and malformed[0] <= when:
                continue
            if index < K and not F0 <= index < F1:
                self.counts[when]["duplicates"] += 1
            elif entry is not None:
                self.counts[when]["messages"] += 1
            else:
                self.counts[when]["type_misses"] += 1
                self.coverage["type_miss"] += 1

        # faults and events
        if gap:
            when = bc[9] + 3
            self.fault_events[when].add(ch)
            self.events[when].append((PRIO_GAP, EV_GAP, ch, pkt.fid, S & ((1 << 40) - 1)))
            self.counts[when]["gaps"] += 1
        if case in ("second", "lost", "long"):
            when = bc[9] + 3
            self.fault_events[when].add(ch)
            if case == "long":
                high = range_fault(4, L, 0)
            else:
                high = range_fault(2 if case == "second" else 3, self.rng_line[ch],
                                   self.rng_hi[ch] - self.rng_lo[ch] + 1)
            self.events[when].append((PRIO_GAP, EV_RANGE_FAULT, ch, pkt.fid, high))
            if case != "lost":
                self.counts[when]["gaps"] += 1
        if case == "open":
            self.opens[bc[9] + 2].append((pkt, E, S, L))
            self.counts[bc[9] + 3]["gaps"] += 1
        if malformed:
            when = malformed[0] + 1
            self.fault_events[when].add(ch)
            self.events[when].append((PRIO_MALFORMED, EV_MALFORMED, ch, pkt.fid,
                                      (malformed[2] << 16) | m, "packet"))
            self.counts[when]["malformed"] += 1
            self.flag(when, pkt.fid)

        if S is None:
            newspec = E
        else:
            done = m if malformed else N
            newspec = seq_later(S + done, E)
        capture = Capture(pkt, ch, pkt.fid, newspec)
        if S is not None:
            capture.whole = S != E and not rise and behind >= N and case != "fill"
            if case == "fill":
                capture.fill = True
                capture.low = seq_later(S + done, self.rng_lo[ch])
        self.captures[e + 4].append(capture)

    def lose(self, cycle, fid, cause):
        if cycle in self.losts:
            raise ModelError("two lost pulses in cycle %d" % cycle)
        self.losts[cycle] = (fid, cause)

    def flag(self, cycle, fid):
        if cycle in self.flags:
            raise ModelError("two flags in cycle %d" % cycle)
        self.flags[cycle] = fid

    # order response stream

    def tcp_beat(self, cycle, beat, first):
        st = self.stream
        saved = copy.deepcopy(st)
        lo = beat.ps if first else 0
        hi = beat.pe if beat.pl else 7
        finding = None
        for lane in range(lo, hi + 1):
            buf = st["buf"]
            buf.append((beat.data >> (8 * lane)) & 0xFF)
            count = len(buf)
            if count == 1:
                st["start"] = self.segment["first"]
            length = buf[0] | (buf[1] << 8) if count >= 2 else None
            if count == 2 and length < 8:
                finding = CAUSE_SHORT
                break
            if count == 3:
                entry = self.lookup(buf[2])
                if entry is not None and length < self.tmpl[entry].extent():
                    finding = CAUSE_EXTENT
                    break
                st["tmpl"] = None if entry is None else copy.deepcopy(self.tmpl[entry])
            if length is not None and count == length:
                tmpl = st["tmpl"]
                if tmpl is not None and tmpl.kind in RESPONSE_KINDS:
                    values = []
                    for f in (F_ORDER, F_PRICE, F_SIZE, F_LEAVES):
                        if tmpl.enables[f]:
                            start = tmpl.offsets[f]
                            values.append(le(buf[start:start + WIDTH[f]]))
                        else:
                            values.append(0)
                    when = cycle + 3
                    if when in self.responses:
                        raise ModelError("two responses in cycle %d" % when)
                    self.responses[when] = (tmpl.kind, self.segment["fid"], self.segment["stamp"]) + \
                        tuple(values)
                    self.counts[when]["responses"] += 1
                    self.coverage["response_kind_%d" % tmpl.kind] += 1
                    if st.get("start") != self.segment["first"]:
                        self.coverage["response_split"] += 1
                st["buf"], st["tmpl"] = [], None
        if finding is not None:
            self.stream = saved
            self.stream["stop"] = True
            when = cycle + 2
            self.events[when].append((PRIO_MALFORMED, EV_MALFORMED, self.segment["ch"],
                                      self.segment["fid"], finding << 16))
            self.counts[when]["malformed"] += 1
            self.flag(when, self.segment["fid"])
            self.lose(cycle + 1, self.segment["fid"], finding)
            self.coverage["response_cause_%d" % finding] += 1

    def resp_verdicts(self, cycle):
        """Segment verdicts of this cycle; returns True when the stream is restored."""
        captures = self.resp_captures.pop(cycle, [])
        if len(captures) > 1:
            raise ModelError("two segment captures in cycle %d" % cycle)
        held_good = held_bad = held_resolved = False
        if self.held_stream is not None:
            verdict = self.verdict_now(cycle, self.held_stream[0])
            if verdict is not None:
                held_resolved = True
                held_good, held_bad = verdict, not verdict
        committed = self.committed_stream
        if held_good:
            committed = self.held_stream[1]
        restore = held_bad
        live = copy.deepcopy(self.stream)
        new_held = None if held_resolved else self.held_stream
        for fid in captures:
            if self.held_stream is not None and not held_resolved:
                if not self.stopped:
                    self.lose(cycle + 1, fid, CAUSE_STOPPED)
                self.stopped = True
                self.coverage["response_stopped"] += 1
            pending, badmask = self.vsb[cycle]
            if not (pending >> fid) & 1:
                verdict = not (badmask >> fid) & 1
            else:
                verdict = self.verdict_now(cycle, fid)
            if verdict is None:
                new_held = (fid, live)
                self.coverage["response_held"] += 1
            elif verdict:
                if held_bad:
                    raise ModelError("good segment behind a bad one in cycle %d" % cycle)
                committed = live
                self.coverage["response_commit"] += 1
            else:
                restore = True
        self.held_stream = new_held
        self.committed_stream = copy.deepcopy(committed)
        if restore:
            self.stream = copy.deepcopy(committed)
            for when in (cycle + 1, cycle + 2):
                if self.responses.pop(when, None) is not None:
                    self.counts[when]["responses"] -= 1
                    self.coverage["response_dropped"] += 1
            self.coverage["response_restore"] += 1
        return restore

    def stop_behind_bad(self, cycle, fid):
        if not self.stopped:
            self.lose(cycle + 1, fid, CAUSE_STOPPED)
        self.stopped = True
        self.coverage["response_stop_behind_bad"] += 1

    def resp_reset(self, cycle):
        self.stream = new_stream()
        self.committed_stream = new_stream()
        self.held_stream = None
        self.stopped = False
        if self.losts.get(cycle + 1, (0, 0))[1] == CAUSE_STOPPED:
            del self.losts[cycle + 1]
        for when in (cycle + 1, cycle + 2):
            if self.responses.pop(when, None) is not None:
                self.counts[when]["responses"] -= 1
        for when in range(cycle + 1, cycle + 5):
            self.resp_captures.pop(when, None)

    def resp_state(self):
        return (int(self.stopped) << 3) | (int(self.stream["stop"]) << 2) | \
            (int(self.held_stream is not None) << 1) | int(len(self.stream["buf"]) != 0)

    # verdicts

    def verdict_now(self, cycle, fid):
        entry = self.sc.vbus.get(cycle)
        if entry:
            if entry[2] and entry[3] == fid:
                return bool(entry[4])
            if entry[0] and entry[1] == fid:
                self.coverage["verdict_id_reuse"] += 1
                return False
        return None

    # register map

    def read_reg(self, addr):
        if addr == R_KIND:
            return self.staging.kind, 0
        if R_FIELD0 <= addr < R_FIELD0 + 20 or addr == R_LEAVES:
            f = F_LEAVES if addr == R_LEAVES else (addr - R_FIELD0) // 4
            return (self.staging.enables[f] << 31) | self.staging.offsets[f], 0
        if addr in (R_CMD, R_SEQ_CMD, R_CLEAR, R_RESP_RESET):
            return 0, 0
        if addr == R_RESP_STATE:
            return self.resp_state(), 0
        if addr == R_STATUS:
            return self.status | (int(self.pending is not None) << 8), 0
        if addr == R_EXTENT:
            return extent(self.staging.offsets, self.staging.enables) & 0xFFFF, 0
        if addr == R_VALID:
            return sum(v << k for k, v in enumerate(self.tmpl_valid)), 0
        if R_TYPE0 <= addr < R_TYPE0 + 64:
            valid, typ = self.types[(addr - R_TYPE0) // 4]
            return (valid << 8) | typ, 0
        if addr == R_SEQ_LO:
            return self.seq_lo, 0
        if addr == R_SEQ_HI:
            return self.seq_hi, 0
        if addr == R_FAULT:
            return sum(v << k for k, v in enumerate(self.fault)), 0
        if R_COUNT0 <= addr < R_COUNT0 + 16:
            word = (addr - R_COUNT0) // 4
            return sum(self.fcount[4 * word + k] << (8 * k) for k in range(4)), 0
        if R_MASK0 <= addr < R_MASK0 + 16:
            word = (addr - R_MASK0) // 4
            return sum(self.mask[4 * word + k] << (8 * k) for k in range(4)), 0
        if R_LOAD0 <= addr < R_LOAD0 + 16:
            word = (addr - R_LOAD0) // 4
            return sum(self.load_count[4 * word + k] << (8 * k) for k in range(4)), 0
        ch = self.select
        if addr == R_WINDOW:
            return self.window, 0
        if addr == R_SELECT:
            return self.select, 0
        if addr == R_FILL_STATE:
            length = (self.rng_hi[ch] - self.rng_lo[ch] + 1) & 0xFFFF if self.rng_open[ch] else 0
            return self.rng_open[ch] | (self.rng_line[ch] << 4) | (length << 16), 0
        if addr == R_FILL_LOW_LO:
            self.next_fill_shadow = self.rng_lo[ch] >> 32
            return self.rng_lo[ch] & 0xFFFFFFFF, 0
        if addr == R_FILL_LOW_HI:
            return self.fill_shadow, 0
        if addr == R_DEADLINE:
            return self.rng_deadline[ch], 0
        if addr == R_FILL_OPEN:
            return sum(v << k for k, v in enumerate(self.rng_open)), 0
        if addr == R_BLOCKED:
            return sum((self.rng_open[k] | self.fault[k]) << k for k in range(NUM_CH)), 0
        if R_LINE_CNT0 <= addr < R_LINE_CNT0 + 4 * len(LINE_CNT_NAMES):
            return self.counters[LINE_CNT_NAMES[(addr - R_LINE_CNT0) // 4]] & 0xFFFFFFFF, 0
        if R_SEQ0 <= addr < R_SEQ0 + 256:
            ch, kind = (addr - R_SEQ0) // 16, (addr - R_SEQ0) % 16
            value = self.committed[ch] if kind < 8 else self.spec[ch]
            if kind in (0, 8):
                self.next_shadow = value >> 32
                return value & 0xFFFFFFFF, 0
            return self.shadow, 0
        if R_CNT0 <= addr < R_CNT0 + 4 * len(CNT_NAMES):
            return self.counters[CNT_NAMES[(addr - R_CNT0) // 4]] & 0xFFFFFFFF, 0
        return 0, 1

    def write_reg(self, addr, wdata, nxt):
        """Apply a write at the edge; returns err."""
        if addr == R_KIND:
            nxt["staging_kind"] = wdata & 7
        elif R_FIELD0 <= addr < R_FIELD0 + 20 or addr == R_LEAVES:
            f = F_LEAVES if addr == R_LEAVES else (addr - R_FIELD0) // 4
            nxt["staging_field"] = (f, wdata >> 31, wdata & 0xFFFF)
        elif addr == R_CMD:
            index, opcode = wdata & 15, (wdata >> 8) & 3
            if opcode in (0, 2) and self.pending is not None:
                self.coverage["deferred_refused"] += 1
                return 1
            if opcode == 0:
                code = template_code(self.staging.kind, self.staging.offsets, self.staging.enables)
                nxt["status"] = code
                self.sc_coverage_code(code)
                stored = Template(self.staging.kind, {})
                stored.offsets, stored.enables = list(self.staging.offsets), list(self.staging.enables)
                nxt["pending"] = {"tmpl": (index, stored) if not code else None,
                                  "tmpl_valid": (index, int(not code))}
                if code:
                    return 1
            elif opcode == 1:
                nxt["readback"] = index
            elif opcode == 2:
                nxt["pending"] = {"tmpl_valid": (index, 0)}
            else:
                return 1
        elif R_TYPE0 <= addr < R_TYPE0 + 64:
            if self.pending is not None:
                self.coverage["deferred_refused"] += 1
                return 1
            nxt["pending"] = {"type": ((addr - R_TYPE0) // 4, (wdata >> 8) & 1, wdata & 0xFF)}
        elif addr == R_SEQ_LO:
            nxt["seq_lo"] = wdata
        elif addr == R_SEQ_HI:
            nxt["seq_hi"] = wdata
        elif addr == R_SEQ_CMD:
            if self.pending is not None:
                self.coverage["deferred_refused"] += 1
                return 1
            nxt["pending"] = {"seq_load": (wdata & 15, (self.seq_hi << 32) | self.seq_lo)}
        elif addr == R_RESP_RESET:
            nxt["resp_reset"] = True
        elif addr == R_WINDOW:
            nxt["window"] = wdata & 0xFFFFFF
        elif addr == R_SELECT:
            nxt["select"] = wdata & 15
        elif addr == R_CLEAR:
            nxt["clear"] = (wdata & 15, (wdata >> 8) & 0xFF)
        elif R_MASK0 <= addr < R_MASK0 + 16:
            word = (addr - R_MASK0) // 4
            nxt["mask"] = [(4 * word + k, (wdata >> (8 * k)) & 0xFF) for k in range(4)]
        elif addr in (R_STATUS, R_EXTENT, R_VALID, R_FAULT, R_RESP_STATE) or \
                R_COUNT0 <= addr < R_COUNT0 + 16 or R_SEQ0 <= addr < R_SEQ0 + 256 or \
                R_LOAD0 <= addr < R_LOAD0 + 16 or \
                R_FILL_STATE <= addr <= R_BLOCKED or \
                R_LINE_CNT0 <= addr < R_LINE_CNT0 + 4 * len(LINE_CNT_NAMES) or \
                R_CNT0 <= addr < R_CNT0 + 4 * len(CNT_NAMES):
            pass
        else:
            return 1
        return 0

    def sc_coverage_code(self, code):
        self.coverage["template_code_%d" % code] += 1

    # fill ranges at the edge that ends the cycle, with the fault events of that edge

    def fill_edge(self, cycle, hits):
        pending = self.events.get(cycle + 1, [])
        for k, entry in enumerate(pending):
            if len(entry) == 6:
                prio, code, ch, fid, high, _ = entry
                if self.rng_open[ch]:
                    code, high = EV_RANGE_FAULT, range_fault(
                        7, self.rng_line[ch], self.rng_hi[ch] - self.rng_lo[ch] + 1)
                    self.coverage["range_fault_7"] += 1
                pending[k] = (prio, code, ch, fid, high)
        closed = []
        updates = {c.ch: c for c in self.fill_updates}
        for ch in range(NUM_CH):
            if not self.rng_open[ch]:
                continue
            if ch in hits:
                closed.append(ch)
                continue
            if ch in updates:
                self.rng_lo[ch] = seq_later(updates[ch].low, self.rng_lo[ch])
                if seq_after(self.rng_lo[ch], self.rng_hi[ch]):
                    closed.append(ch)
                    self.events[cycle + 1].append((PRIO_FILLED, EV_RANGE_FILLED, ch, updates[ch].fid,
                                                   updates[ch].pkt.line))
                    self.coverage["range_filled"] += 1
                    if self.rng_deadline[ch] == 1:
                        self.coverage["filled_at_deadline"] += 1
                    continue
            self.rng_deadline[ch] -= 1
        for ch in closed:
            self.rng_open[ch] = 0
            self.rng_deadline[ch] = 0
            # fill records that would leave after the close are not sent
            for entry in list(self.fill_records):
                when, rch, optional, line = entry
                if rch == ch and when >= cycle + 2:
                    self.fill_records.remove(entry)
                    if self.records.pop(when, None) is not None and not optional:
                        self.counts[when]["records"] -= 1
                        self.counts[when][line_name("fills", line)] -= 1
                    self.coverage["fill_record_dropped"] += 1
        for pkt, E, S, L in self.opens.pop(cycle, []):
            ch = pkt.ch
            if ch in hits:
                self.coverage["open_lost_to_fault"] += 1
                continue
            self.rng_open[ch], self.rng_lo[ch], self.rng_hi[ch] = 1, E, (S - 1) & MASK64
            self.rng_line[ch], self.rng_deadline[ch] = L, self.window
            self.events[cycle + 1].append((PRIO_GAP, EV_RANGE_OPEN, ch, pkt.fid,
                                           (L << 16) | ((S - E) & MASK64)))
            self.counts[cycle][line_name("opened", L)] += 1
            self.coverage["range_open"] += 1

    # main loop

    def run(self):
        sc = self.sc
        ops = sc.ops
        op_index, op_issue, last_ack = 0, None, -10
        ignore_until = -1
        in_progress = None
        was_reset = False
        self.inhibit[0] = 0
        snapshots = defaultdict(list)
        for op in ops:
            if op[4] is not None:
                snapshots[op[4][1]].append(op)
        for cycle in range(sc.end):
            beat = sc.beats.get(cycle)
            if cycle in sc.reset:
                if not was_reset:
                    self.purge(cycle)
                    if in_progress is not None and in_progress.end >= cycle:
                        ignore_until = max(ignore_until, in_progress.end)
                    in_progress = None
                    if op_issue is not None:
                        raise ModelError("register access open at reset %d" % cycle)
                was_reset = True
                self.reset_state()
                if beat is not None and beat.payload() and beat.pf:
                    ignore_until = max(ignore_until, self.collect(cycle).end)
                self.inhibit[cycle] = 0
                self.inhibit[cycle + 1] = 0
                continue
            was_reset = False
            for op in snapshots.get(cycle, []):
                ch, _, delta = op[4]
                op[3] = ch | (((self.fcount[ch] + delta) & 0xFF) << 8)
            nxt = {}
            commits, restores, spec_writes = {}, set(), {}
            bad_now = []

            # new packet
            if beat is not None and beat.payload() and cycle > ignore_until:
                if beat.pf:
                    pkt = self.collect(cycle)
                    pkt.lane0 = beat.ps
                    pkt.applied = None
                    in_progress = pkt
                    self.open.append(pkt)
                    self.analyses[cycle + 1].append(pkt)
            if in_progress is not None and in_progress.end < cycle:
                in_progress = None

            for pkt in self.analyses.pop(cycle, []):
                self.analyze(pkt, cycle)
            # the model classifies at the first beat, which holds while nothing changes up to the compare
            for ch, was_open, fault, window, rise in self.checks.pop(cycle, []):
                if self.rng_open[ch] != was_open or \
                        (rise and not was_open and (self.fault[ch], bool(self.window)) != (fault, window)):
                    raise ModelError("fill state of channel %d changed before the compare in %d" % (ch, cycle))
            self.fill_updates = []
            load_close = None

            # verdicts
            def apply(capture, good, held):
                capture.pkt.applied = cycle
                if not good and capture.whole and self.window:
                    self.counts[cycle][line_name("skipped_bad", capture.pkt.line)] += 1
                    self.coverage["skipped_bad"] += 1
                    return
                if good:
                    if capture.ch in commits:
                        raise ModelError("two commits of one channel in cycle %d" % cycle)
                    commits[capture.ch] = capture.newspec
                else:
                    restores.add(capture.ch)
                    bad_now.append((capture, held))

            if self.held is not None:
                verdict = self.verdict_now(cycle, self.held.fid)
                if verdict is not None:
                    apply(self.held, verdict, True)
                    self.coverage["verdict_broadcast_late"] += 1
                    self.held = None
            for capture in self.captures.pop(cycle, []):
                if self.held is not None:
                    apply(self.held, False, True)
                    self.coverage["held_replaced"] += 1
                    self.held = None
                pending, badmask = self.vsb[cycle]
                if not (pending >> capture.fid) & 1:
                    apply(capture, not (badmask >> capture.fid) & 1, False)
                    self.coverage["verdict_scoreboard"] += 1
                else:
                    verdict = self.verdict_now(cycle, capture.fid)
                    if verdict is not None:
                        apply(capture, verdict, False)
                        self.coverage["verdict_broadcast_capture"] += 1
                    else:
                        self.held = capture
                        self.coverage["verdict_held"] += 1
                spec_writes[capture.ch] = capture.newspec
                line = capture.pkt.line
                if any(c in self.records and not self.records[c][-1] for c in capture.pkt.record_cycles):
                    self.counts[cycle][line_name("delivered", line)] += 1
                if capture.whole:
                    self.counts[cycle][line_name("skipped", line)] += 1
                if capture.fill and self.rng_open[capture.ch]:
                    self.fill_updates.append(capture)
            for capture, held in bad_now:
                self.fault_events[cycle + 1].add(capture.ch)
                ch = capture.ch
                if self.rng_open[ch]:
                    self.events[cycle + 1].append((
                        PRIO_HELD if held else PRIO_CAPTURE, EV_RANGE_FAULT, ch, capture.fid,
                        range_fault(6, self.rng_line[ch], self.rng_hi[ch] - self.rng_lo[ch] + 1)))
                    self.coverage["range_fault_6"] += 1
                else:
                    self.events[cycle + 1].append((PRIO_HELD if held else PRIO_CAPTURE,
                                                   EV_BAD_VERDICT, ch, capture.fid, 0))
                self.counts[cycle + 1]["bad_verdicts"] += 1
            if commits.keys() & restores:
                raise ModelError("commit and restore of one channel in cycle %d" % cycle)

            # host access
            clear = None
            self.next_shadow = None
            self.next_fill_shadow = None
            if op_issue is None and op_index < len(ops) and cycle >= max(ops[op_index][0], last_ack + 2):
                op_issue = cycle
            busy = any(p.applied is None or p.applied == cycle for p in self.open) or \
                (beat is not None and beat.pay and beat.kind in (UDP, TCP))
            apply_pending = self.pending is not None and not busy
            if op_issue is not None and cycle >= op_issue + self.lat:
                _, write, addr, wdata, _, _ = ops[op_index]
                if True:
                    if write:
                        rdata, err = 0, self.write_reg(addr, wdata, nxt)
                    else:
                        rdata, err = self.read_reg(addr)
                    self.results.append((op_index, cycle, err, rdata, 0 if write else 1, addr,
                                         ops[op_index][5]))
                    clear = nxt.get("clear")
                    last_ack = cycle
                    if ops[op_index][5] and op_index + 1 < len(ops) and \
                            ops[op_index + 1][0] < cycle + ops[op_index][5] + 2:
                        raise ModelError("access %d follows a loosely timed one too soon" % (op_index + 1))
                    op_issue = None
                    op_index += 1

            # segment verdicts, then the beat unless a restore or a stream reset drops it
            resp_reset = self.port == 2 and nxt.get("resp_reset", False)
            restored = self.resp_verdicts(cycle) if self.port == 2 else False
            if self.port == 2 and beat is not None:
                tcp_first = beat.tcp() and beat.pf
                if tcp_first:
                    self.segment = {"fid": beat.fid, "ch": beat.ch, "stamp": beat.stamp, "first": cycle,
                                    "open": False}
                ends = (beat.tcp() and beat.pl) or beat.eof
                # a segment open across a restore, or starting in the cycle after it, stops the stream
                across = restored and (self.segment["open"] or tcp_first) and not ends
                after = tcp_first and self.restore_cycle == cycle - 1
                if (across or after) and not resp_reset:
                    self.stop_behind_bad(cycle, self.segment["fid"])
                if beat.tcp() and not restored and not resp_reset and not self.stopped \
                        and not self.stream["stop"]:
                    self.tcp_beat(cycle, beat, tcp_first)
                if (self.segment["open"] or tcp_first) and ends and not resp_reset:
                    self.resp_captures[cycle + 4].append(self.segment["fid"])
                self.segment["open"] = (self.segment["open"] or tcp_first) and not ends
            if self.port == 2:
                self.restore_cycle = cycle if restored else None
            if resp_reset:
                self.resp_reset(cycle)

            # deferred command
            if apply_pending:
                nxt.update({k: v for k, v in self.pending.items() if v is not None})
                if cycle > self.pending_ack + 1:
                    self.coverage["deferred_waited"] += 1
                self.pending = None
            if "pending" in nxt:
                self.pending = nxt["pending"]
                self.pending_ack = cycle

            # sequence copies
            for ch, value in spec_writes.items():
                if ch not in restores:
                    if seq_after(self.spec[ch], value):
                        self.coverage["spec_moved_back"] += 1
                    self.spec[ch] = value
            for ch in restores:
                self.spec[ch] = self.committed[ch]
            for ch, value in commits.items():
                self.committed[ch] = value
            if "seq_load" in nxt:
                ch, value = nxt["seq_load"]
                self.spec[ch] = self.committed[ch] = value
                self.load_count[ch] = (self.load_count[ch] + 1) & 0xFF
                if self.rng_open[ch]:
                    load_close = ch

            # faults
            events = set(self.fault_events.pop(cycle + 1, set()))
            if cycle in sc.link_down and (cycle - 1 not in sc.link_down or cycle - 1 in sc.reset):
                events |= set(range(NUM_CH))
                self.coverage["link_outage"] += 1
                if any(self.rng_open):
                    self.coverage["range_link_loss"] += 1
            passing = {c.ch for c in self.fill_updates
                       if seq_after(seq_later(c.low, self.rng_lo[c.ch]), self.rng_hi[c.ch])}
            for ch in range(NUM_CH):
                if self.rng_open[ch] and self.rng_deadline[ch] == 1 and ch not in passing:
                    events.add(ch)
                    self.events[cycle + 1].append((PRIO_DEADLINE, EV_RANGE_FAULT, ch, 0, range_fault(
                        1, self.rng_line[ch], self.rng_hi[ch] - self.rng_lo[ch] + 1)))
                    self.coverage["range_fault_1"] += 1
            if load_close is not None:
                ch = load_close
                events.add(ch)
                self.events[cycle + 1].append((PRIO_LOAD, EV_RANGE_FAULT, ch, 0, range_fault(
                    5, self.rng_line[ch], self.rng_hi[ch] - self.rng_lo[ch] + 1)))
                self.coverage["range_fault_5"] += 1
            self.fill_edge(cycle, events)
            if clear is not None:
                ch, count = clear
                if cycle in sc.link_down:
                    self.coverage["clear_link_down"] += 1
                elif self.fcount[ch] == count and ch not in events:
                    self.fault[ch] = 0
                    self.coverage["clear_taken"] += 1
                elif ch in events and self.fcount[ch] == count:
                    self.coverage["clear_lost_to_fault"] += 1
                else:
                    self.coverage["clear_stale"] += 1
            for ch in events:
                self.fault[ch] = 1
                self.fcount[ch] = (self.fcount[ch] + 1) & 0xFF
            for ch, value in nxt.get("mask", []):
                self.mask[ch] = value

            # other register writes
            if "staging_kind" in nxt:
                self.staging.kind = nxt["staging_kind"]
            if "staging_field" in nxt:
                f, en, off = nxt["staging_field"]
                self.staging.enables[f], self.staging.offsets[f] = en, off
            if "status" in nxt:
                self.status = nxt["status"]
            if "tmpl" in nxt:
                index, tmpl = nxt["tmpl"]
                self.tmpl[index] = tmpl
            if "tmpl_valid" in nxt:
                index, valid = nxt["tmpl_valid"]
                self.tmpl_valid[index] = valid
            if "readback" in nxt:
                src = self.tmpl[nxt["readback"]]
                self.staging.kind = src.kind
                self.staging.offsets, self.staging.enables = list(src.offsets), list(src.enables)
            if "type" in nxt:
                entry, valid, typ = nxt["type"]
                self.types[entry] = (valid, typ)
            if "seq_lo" in nxt:
                self.seq_lo = nxt["seq_lo"]
            if "seq_hi" in nxt:
                self.seq_hi = nxt["seq_hi"]
            if self.next_shadow is not None:
                self.shadow = self.next_shadow
            if self.next_fill_shadow is not None:
                self.fill_shadow = self.next_fill_shadow
            if "window" in nxt:
                self.window = nxt["window"]
            if "select" in nxt:
                self.select = nxt["select"]

            # outputs of the next cycle
            inhibit = pulse = 0
            for ch in range(NUM_CH):
                if self.fault[ch] or self.rng_open[ch]:
                    inhibit |= self.mask[ch]
                if ch in events:
                    pulse |= self.mask[ch]
            self.inhibit[cycle + 1] = inhibit
            if pulse:
                self.pulse[cycle + 1] = pulse
            pending_events = sorted(self.events.pop(cycle + 1, []))
            if pending_events:
                self.event_out[cycle + 1] = pending_events[0]
                if len(pending_events) > 1:
                    self.counts[cycle + 1]["event_drops"] += len(pending_events) - 1
                    self.coverage["event_dropped"] += 1
            for name, value in self.counts.pop(cycle, {}).items():
                self.counters[name] += value
            self.open = [p for p in self.open if p.applied is None or p.applied > cycle]
        if op_index < len(ops):
            raise ModelError("%d register accesses left at the end" % (len(ops) - op_index))
        self.records = {k: v for k, v in self.records.items() if k < sc.end}
        self.event_out = {k: v for k, v in self.event_out.items() if k < sc.end}


def write_files(sc, models, outdir):
    lat = sc.lat
    model = models[0]
    with open(os.path.join(outdir, "stim_%d.txt" % lat), "w") as out:
        for cycle in sorted(sc.beats):
            if cycle < FIRST_TRAFFIC:
                raise ModelError("beat before the first traffic cycle")
            b = sc.beats[cycle]
            out.write("B %d %d %d %x %x %x %x %x %d %d %d %d %d %d\n" % (
                cycle, b.sof, b.eof, b.data, b.fid, b.stamp, b.ch, b.kind, b.pay, b.pf, b.ps,
                b.pl, b.pe, b.line))
        for cycle in sorted(sc.vbus):
            entry = sc.vbus[cycle]
            out.write("V %d %d %x %d %x %d\n" % ((cycle,) + tuple(entry)))
        table = model.vsb
        last = (0, 0)
        for cycle in range(sc.end):
            if table[cycle] != last:
                out.write("S %d %x %x\n" % (cycle, table[cycle][0], table[cycle][1]))
                last = table[cycle]
        level = 1
        for cycle in range(sc.end):
            now = 0 if cycle in sc.link_down else 1
            if now != level:
                out.write("L %d %d\n" % (cycle, now))
                level = now
        level = 1
        for cycle in range(RESET_END, sc.end):
            now = 0 if cycle in sc.reset else 1
            if now != level:
                if cycle < FIRST_TRAFFIC:
                    raise ModelError("reset change before the first traffic cycle")
                out.write("R %d %d\n" % (cycle, now))
                level = now
        for cycle, write, addr, wdata, _, _ in sc.ops[2:]:
            if cycle < FIRST_TRAFFIC:
                raise ModelError("register access before the first traffic cycle")
            out.write("Q %d %d %x %x\n" % (cycle, write, addr, wdata))
        out.write("E %d\n" % sc.end)
    for model in models:
        write_expected(sc, model, os.path.join(outdir, "exp_%d_p%d.txt" % (lat, model.port)))


def write_expected(sc, model, name):
    optional = 0
    with open(name, "w") as out:
        for cycle in sorted(model.records):
            r = model.records[cycle]
            optional += r[-1]
            out.write("T %d %d %x %x %x %x %x %x %x %d %x %x %d\n" % ((cycle,) + r))
        for cycle in sorted(model.event_out):
            _, code, ch, fid, high = model.event_out[cycle]
            data = (high << 8) | (fid << 4) | ch
            out.write("V %d %x %x\n" % (cycle, code, data))
        last = None
        for cycle in sorted(model.inhibit):
            if cycle >= sc.end:
                continue
            if model.inhibit[cycle] != last:
                out.write("I %d %x\n" % (cycle, model.inhibit[cycle]))
                last = model.inhibit[cycle]
        for cycle in sorted(model.pulse):
            if cycle < sc.end:
                out.write("P %d %x\n" % (cycle, model.pulse[cycle]))
        for index, cycle, err, rdata, check, addr, slack in model.results:
            if addr == R_RECORDS and check:
                check = 2
            out.write("A %d %d %d %x %d %d\n" % (index, cycle, err, rdata, check, slack))
        for cycle in sorted(model.responses):
            if cycle < sc.end:
                out.write("R %d %d %x %x %x %x %x %x\n" % ((cycle,) + model.responses[cycle]))
        for cycle in sorted(model.flags):
            if cycle < sc.end:
                out.write("F %d %x\n" % (cycle, model.flags[cycle]))
        for cycle in sorted(model.losts):
            if cycle < sc.end:
                out.write("L %d %x %d\n" % ((cycle,) + model.losts[cycle]))
        out.write("O %d\n" % optional)


# default configuration

TYPE_CASH, TYPE_FUT, TYPE_CASH_LATE, TYPE_FUT_WIDE, TYPE_DR10, TYPE_IGNORE, TYPE_FILL, TYPE_FUT_EARLY = \
    0x41, 0x42, 0x43, 0x44, 0x45, 0x46, 0x47, 0x48

TEMPLATES = {
    0: (TYPE_CASH, Template(CASH, {F_ID: 3, F_PRICE: 7})),
    1: (TYPE_FUT, Template(FUT, {F_SIDE: 3, F_ID: 4, F_PRICE: 8, F_SIZE: 12})),
    2: (TYPE_CASH_LATE, Template(CASH, {F_PRICE: 16, F_ID: 20})),
    3: (TYPE_FUT_WIDE, Template(FUT, {F_SIDE: 3, F_PRICE: 10, F_ID: 14, F_SIZE: 18})),
    4: (TYPE_DR10, Template(CASH, {F_ID: 32, F_PRICE: 36})),
    5: (TYPE_IGNORE, Template(IGNORE, {})),
    6: (TYPE_FILL, Template(FILL, {F_ORDER: 3, F_PRICE: 11, F_SIZE: 15})),
    7: (TYPE_FUT_EARLY, Template(FUT, {F_SIDE: 3, F_SIZE: 4, F_ID: 8, F_PRICE: 12})),
}
RECORD_ENTRIES = [0, 1, 2, 3, 4, 7]


def configure(sc, entries=None, masks=None):
    for entry in (entries if entries is not None else TEMPLATES):
        typ, tmpl = TEMPLATES[entry]
        sc.load_template(entry, tmpl)
        sc.set_type(entry, typ)
    masks = masks or [sc.rng.randrange(1, 256) for _ in range(NUM_CH)]
    sc.set_masks(masks)
    sc.idle(10)


class Feed:
    """Per-channel sequence numbers and random messages for a scenario."""

    def __init__(self, sc):
        self.sc = sc
        self.seq = [0] * NUM_CH
        self.fid = 0

    def next_fid(self):
        fid = self.fid
        self.fid = (self.fid + 1) % 16
        return fid

    def random_message(self, entry=None, length=None, extra=None):
        rng = self.sc.rng
        if entry is None:
            entry = rng.choice(list(TEMPLATES) + ["miss"])
        if entry == "miss":
            typ = rng.choice([0x00, 0x7F, 0xFF, 0x30])
            return message(length or rng.randrange(8, 40), typ, None, {}, rng)
        typ, tmpl = TEMPLATES[entry]
        need = max(tmpl.extent(), 8)
        if length is None:
            length = need + (extra if extra is not None else rng.choice([0, 0, 1, 3, 7, rng.randrange(30)]))
        return message(length, typ, tmpl, field_values(rng), rng)

    def send(self, ch, messages, seq=None, count=None, advance=True, **kw):
        seq = self.seq[ch] if seq is None else seq
        count = len(messages) if count is None else count
        payload = packet(seq, count, messages)
        kw.setdefault("fid", self.next_fid())
        info = self.sc.frame(payload, ch=ch, **kw)
        if advance:
            self.seq[ch] = max(self.seq[ch], seq + len(messages))
        return info


# tests

def random_traffic(sc, feed, frames, bubble_rate=0.0, noise=False, channels=range(NUM_CH),
                   lanes=range(8), late_rate=0.0):
    rng = sc.rng
    for _ in range(frames):
        ch = rng.choice(list(channels))
        msgs = [feed.random_message() for _ in range(rng.randrange(1, 12))]
        bubbles = None
        if bubble_rate:
            bubbles = lambda index: rng.randrange(1, 4) if rng.random() < bubble_rate else 0
        delay = rng.randrange(-1, 4)
        if rng.random() < late_rate:
            delay = rng.randrange(4, 12)
        feed.send(ch, msgs, pay_start=rng.choice(list(lanes)), bubbles=bubbles, noise=noise,
                  tail=rng.randrange(0, 3), verdict_delay=delay, gap=rng.randrange(2, 6))


def test_align(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    for lane in range(8):
        for entry in RECORD_ENTRIES:
            for extra in range(8):
                msgs = [feed.random_message(entry, extra=extra) for _ in range(3)]
                feed.send(rng.randrange(16), msgs, pay_start=lane, tail=1)
    two = [feed.random_message(0, length=11) for _ in range(6)]
    feed.send(0, two, pay_start=0)
    sc.idle(20)
    sc.read_state()


def test_rate11(sc):
    configure(sc, entries=[0])
    feed = Feed(sc)
    for lane in range(8):
        msgs = [feed.random_message(0, length=11) for _ in range(130)]
        feed.send(lane, msgs, pay_start=lane, tail=0, gap=1)
    sc.idle(20)
    sc.read_state()


def test_rate32(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    for index in range(24):
        entry = [0, 1, 2, 3, 7][index % 5]
        msgs = [feed.random_message(entry, length=32) for _ in range(46)]
        feed.send(index % 3, msgs, pay_start=rng.choice([2, 6]), header=5, tail=1, gap=1,
                  verdict_delay=rng.randrange(0, 3))
    sc.idle(20)
    sc.read_state()


def test_bubbles(sc):
    configure(sc)
    feed = Feed(sc)
    random_traffic(sc, feed, 90, bubble_rate=0.3)
    sc.idle(20)
    sc.read_state()


def test_seq(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice([0, 1, 3, "miss"]))
    for ch in range(4):
        start = [0, 1000, (1 << 63) + 5, MASK64 - 3][ch]
        sc.seq_load(ch, start)
        feed.seq[ch] = start
    sc.idle(10)
    for ch in range(4):
        base = feed.seq[ch]
        feed.send(ch, [msg() for _ in range(3)])
        feed.send(ch, [msg() for _ in range(3)], seq=base, advance=False)
        feed.send(ch, [msg() for _ in range(2)], seq=base + 1, advance=False)
        feed.send(ch, [msg() for _ in range(5)], seq=base + 1)
        feed.send(ch, [msg() for _ in range(4)], seq=feed.seq[ch] + 7)
        feed.send(ch, [msg() for _ in range(2)])
        feed.send(ch, [], seq=feed.seq[ch])
        feed.send(ch, [], seq=feed.seq[ch] + 2)
        feed.send(ch, [msg() for _ in range(3)], seq=feed.seq[ch] - 3, advance=False)
    sc.idle(20)
    sc.read_state()


def test_seqclose(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    for k in range(40):
        ch = k % 2 if k < 20 else 0
        msgs = [feed.random_message(rng.choice([0, 1])) for _ in range(rng.randrange(1, 4))]
        feed.send(ch, msgs, header=1, tail=rng.randrange(0, 2), gap=rng.randrange(0, 4),
                  pay_start=rng.randrange(8), verdict_delay=rng.randrange(0, 3))
    sc.idle(20)
    sc.read_state()


def test_verdict(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice([0, 1, 3]))
    # scoreboard, broadcast at capture, broadcast later
    for delay in range(-1, 9):
        for good in ("good", "bad"):
            ch = rng.randrange(8)
            feed.send(ch, [msg() for _ in range(3)], verdict=good, verdict_delay=delay, gap=12)
            if good == "bad":
                feed.seq[ch] -= 3
    # verdict before the end of the packet
    for ch in range(2):
        payload = packet(feed.seq[ch], 6, [msg() for _ in range(6)])
        fid = feed.next_fid()
        info = sc.frame(payload, ch=ch, fid=fid, verdict=None, gap=12)
        sc.broadcast(info["cycles"][8], done=fid, good=0)
    # DR-9 corrupted sequence in a bad frame, then the channel carries on in order
    ch = 9
    corrupt = feed.seq[ch] ^ (1 << 40)
    feed.send(ch, [msg() for _ in range(4)], seq=corrupt, advance=False, verdict="bad",
              verdict_delay=2, gap=12)
    feed.send(ch, [msg() for _ in range(4)], gap=12)
    sc.read(R_FAULT)
    sc.clear(ch)
    sc.read(R_FAULT)
    feed.send(ch, [msg() for _ in range(4)], gap=12)
    # verdict missing, applied as bad when the next packet captures
    feed.send(3, [msg() for _ in range(2)], verdict=None, gap=6)
    feed.seq[3] -= 2
    feed.send(4, [msg() for _ in range(2)], gap=12)
    # held capture applied as bad together with a bad verdict at the next capture
    feed.send(7, [msg() for _ in range(2)], verdict=None, gap=6)
    feed.seq[7] -= 2
    feed.send(8, [msg() for _ in range(2)], verdict="bad", verdict_delay=0, gap=12)
    feed.seq[8] -= 2
    # ID reuse resolves a held capture as bad
    fid = feed.next_fid()
    feed.send(5, [msg() for _ in range(2)], fid=fid, verdict=None, gap=6)
    feed.seq[5] -= 2
    feed.send(6, [msg() for _ in range(2)], fid=fid, verdict_delay=8, gap=12)
    sc.idle(30)
    sc.read_state()


def test_malformed(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    good = lambda: feed.random_message(rng.choice([0, 1, 3]))
    cases = []
    # cause 1: length below 8
    for length in (0, 3, 7):
        cases.append(([good(), message(length, TYPE_CASH, None, {}, rng) + bytes(8), good()], None))
    # cause 2: shorter than the template extent (DR-10: price at bytes 36 to 39, 12-byte message)
    cases.append(([good(), feed.random_message(4, length=12), good(), good()], None))
    cases.append(([feed.random_message(1, length=15), good()], None))
    cases.append(([feed.random_message(6, length=18)], None))
    # cause 3: cut header, cut message
    cases.append(("cut", 6))
    cases.append(("cut", 9))
    cases.append(("cut", 10))
    cases.append(("cut", 11))
    cases.append(("cut", 12))
    cases.append(("cut", 27))
    # cause 4: message at index N, or the payload ends after fewer than N
    cases.append(([good(), good(), good()], 2))
    cases.append(([good(), good()], 3))
    cases.append(([], 1))
    cases.append(([good()], 0))
    for lane in (0, 3, 7):
        for msgs, count in cases:
            ch = rng.randrange(16)
            if msgs == "cut":
                body = [good() for _ in range(3)]
                payload = packet(feed.seq[ch], 3, body)[:count]
                sc.frame(payload, ch=ch, fid=feed.next_fid(), pay_start=lane, gap=4)
                continue
            feed.send(ch, msgs, count=count, pay_start=lane, gap=4)
    # a long message cut two beats or more after its fields
    for lane in range(8):
        ch = rng.randrange(16)
        long = feed.random_message(0, length=70)
        payload = packet(feed.seq[ch], 2, [good(), long])[:-20]
        sc.frame(payload, ch=ch, fid=feed.next_fid(), pay_start=lane, gap=4)
    # messages with index N and a cut message ending in the same beat
    for lane in range(8):
        ch = rng.randrange(16)
        payload = packet(feed.seq[ch], 1, [good(), feed.random_message(0, length=11)])[:-3]
        sc.frame(payload, ch=ch, fid=feed.next_fid(), pay_start=lane, gap=4)
    # frames ended by eof before the last payload byte
    for keep in (1, 2, 3, 5):
        ch = rng.randrange(16)
        payload = packet(feed.seq[ch], 5, [good() for _ in range(5)])
        sc.frame(payload, ch=ch, fid=feed.next_fid(), pay_start=rng.randrange(8), truncate=keep,
                 verdict="bad", verdict_delay=1, gap=4)
    # type miss and ignore kinds frame the following message
    sc.seq_load(2, 5000)
    feed.seq[2] = 5000
    feed.send(2, [feed.random_message("miss"), feed.random_message(5), good(),
                  feed.random_message(6), good()])
    sc.idle(20)
    sc.read_state()


def test_templates(sc):
    configure(sc)
    rng = sc.rng
    cases = [
        Template(6, {F_ID: 3, F_PRICE: 7}),
        Template(7, {}),
        Template(CASH, {F_PRICE: 7}),
        Template(CASH, {F_ID: 3, F_PRICE: 7, F_SIZE: 11}),
        Template(FUT, {F_ID: 3, F_PRICE: 7, F_SIZE: 11}),
        Template(IGNORE, {F_ID: 3}),
        Template(FILL, {F_PRICE: 3}),
        Template(ACCEPTED, {F_ORDER: 3, F_ID: 11}),
        Template(CASH, {F_ID: 65531, F_PRICE: 7}),
        Template(CASH, {F_ID: 3, F_PRICE: 65532}),
        Template(DONE, {F_ORDER: 65527}),
        Template(CASH, {F_ID: 2, F_PRICE: 7}),
        Template(FUT, {F_SIDE: 0, F_ID: 4, F_PRICE: 8, F_SIZE: 12}),
        Template(CASH, {F_PRICE: 6, F_ID: 10}),
        Template(CASH, {F_PRICE: 3, F_ID: 7}),
        Template(FUT, {F_PRICE: 4, F_SIDE: 3, F_ID: 8, F_SIZE: 12}),
        Template(FUT, {F_SIDE: 7, F_ID: 4, F_PRICE: 8, F_SIZE: 12}),
        Template(FILL, {F_ORDER: 3, F_PRICE: 10}),
        Template(CASH, {F_ID: 3, F_PRICE: 5}),
        Template(CASH, {F_ID: 11, F_PRICE: 7}),
        Template(CASH, {F_ID: 12, F_PRICE: 7}),
        Template(FUT, {F_SIDE: 3, F_ID: 4, F_PRICE: 8, F_SIZE: 12}),
        Template(CASH, {F_ID: 3, F_PRICE: 7}),
        Template(CASH, {F_PRICE: 7, F_ID: 16}),
        Template(CASH, {F_PRICE: 7, F_ID: 15}),
        Template(FUT, {F_PRICE: 7, F_ID: 11, F_SIZE: 15, F_SIDE: 19}),
        Template(FUT, {F_PRICE: 7, F_ID: 11, F_SIZE: 15, F_SIDE: 18}),
        Template(FUT, {F_PRICE: 7, F_ID: 11, F_SIZE: 16, F_SIDE: 15}),
        Template(CASH, {F_ID: 3, F_PRICE: 65531}),
        Template(FILL, {F_ORDER: 65527, F_PRICE: 3}),
        Template(IGNORE, {}),
        Template(ACCEPTED, {F_ORDER: 20, F_PRICE: 3, F_SIZE: 7}),
    ]
    for k, tmpl in enumerate(cases):
        index = 8 + k % 8
        sc.load_template(index, tmpl)
        sc.read(R_STATUS)
        sc.read(R_VALID)
        if extent(tmpl.offsets, tmpl.enables) <= 0xFFFF:
            sc.read(R_EXTENT)
        sc.write(R_CMD, (1 << 8) | index)
        for f in range(NUM_FIELDS):
            sc.read(field_addr(f))
        sc.read(R_KIND)
    sc.write(R_CMD, (3 << 8) | 2)
    sc.write(R_CMD, (2 << 8) | 1)
    sc.read(R_VALID)
    sc.write(R_CMD, (1 << 8) | 1)
    sc.read(R_FIELD0 + 4 * F_PRICE)
    # type table: lowest matching entry wins, invalid template is skipped
    feed = Feed(sc)
    sc.set_type(9, TYPE_CASH)
    sc.load_template(9, Template(FUT, {F_SIDE: 3, F_ID: 4, F_PRICE: 8, F_SIZE: 12}))
    sc.set_type(10, 0x55)
    sc.load_template(10, Template(CASH, {F_ID: 3, F_PRICE: 7}))
    sc.set_type(11, 0x56, valid=0)
    sc.load_template(11, Template(CASH, {F_ID: 3, F_PRICE: 7}))
    sc.idle(8)
    for k in range(4):
        msgs = [feed.random_message(0), message(20, 0x55, TEMPLATES[0][1], field_values(rng), rng),
                message(20, 0x56, TEMPLATES[0][1], field_values(rng), rng),
                feed.random_message(1), message(20, TYPE_FUT, TEMPLATES[1][1], field_values(rng), rng)]
        feed.send(k, msgs, pay_start=rng.randrange(8))
    sc.write(R_CMD, (2 << 8) | 0)
    sc.write(R_CMD, (2 << 8) | 10)
    sc.set_type(1, TYPE_FUT, valid=0)
    sc.idle(8)
    for k in range(4):
        msgs = [feed.random_message(0), message(20, 0x55, TEMPLATES[0][1], field_values(rng), rng),
                feed.random_message(1), feed.random_message(2)]
        feed.send(k, msgs, pay_start=rng.randrange(8))
    for k in range(16):
        sc.read(R_TYPE0 + 4 * k)
    for addr in (0x02C, 0x03C, 0x08C, 0x0BC, 0x0C8, 0x0CC, 0x0F0, 0x0FC, 0x224, 0x248, 0x3FFC):
        sc.read(addr)
        sc.write(addr, 0xFFFFFFFF)
    for addr in (R_STATUS, R_EXTENT, R_VALID, R_FAULT, R_COUNT0, R_SEQ0, R_CNT0):
        sc.write(addr, 0xFFFFFFFF)
        sc.read(addr)
    for addr in (R_CMD, R_SEQ_CMD, R_CLEAR):
        sc.read(addr)
    sc.write(R_SEQ_LO, 0x12345678)
    sc.write(R_SEQ_HI, 0x9ABCDEF0)
    sc.read(R_SEQ_LO)
    sc.read(R_SEQ_HI)
    sc.write(R_KIND, 0xFFFFFFFF)
    sc.write(R_FIELD0, 0xFFFFFFFF)
    sc.write(R_TYPE0 + 60, 0xFFFFFFFF)
    sc.read(R_KIND)
    sc.read(R_FIELD0)
    sc.read(R_TYPE0 + 60)
    sc.idle(20)
    sc.read_state()


def test_faults(sc):
    masks = [1 << (ch % 8) for ch in range(NUM_CH)]
    configure(sc, masks=masks)
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice([0, 1]))
    # gap on channel 3, cleared with its count
    feed.send(3, [msg()], seq=5)
    sc.idle(10)
    sc.read(R_FAULT)
    sc.read(R_COUNT0)
    sc.clear(3)
    sc.read(R_FAULT)
    # stale counts are ignored
    feed.send(4, [msg()], seq=9)
    sc.idle(10)
    sc.clear(4, delta=-1)
    sc.read(R_FAULT)
    sc.clear(4, delta=1)
    sc.read(R_FAULT)
    sc.clear(4)
    sc.read(R_FAULT)
    # link loss faults every channel, one count per cycle
    sc.idle(5)
    for k in range(3):
        sc.link_down.add(sc.cur + k)
    sc.idle(10)
    sc.read(R_FAULT)
    for word in range(4):
        sc.read(R_COUNT0 + 4 * word)
    # the access is acknowledged lat cycles after its issue, so the link loss below hits the
    # channel in the acknowledge cycle itself
    issue = sc.cur + 20
    sc.clear(0, at=issue)
    sc.link_down.add(issue + sc.lat)
    sc.cur = issue + 30
    sc.read(R_FAULT)
    sc.read(R_COUNT0)
    issue = sc.cur + 20
    sc.clear(0, at=issue)
    sc.link_down.add(issue + sc.lat + 1)
    sc.cur = issue + 30
    sc.read(R_FAULT)
    issue = sc.cur + 20
    sc.clear(0, at=issue, snapshot=issue - 6)
    sc.link_down.add(issue - 3)
    sc.cur = issue + 30
    sc.read(R_FAULT)
    # a gap fault set on the pins in the cycle after the clear's acknowledge wins
    issue = sc.cur + 20
    info = feed.send(0, [msg()], seq=feed.seq[0] + 9, pay_start=0)
    gap_pins = info["cycles"][6] + 3
    sc.clear(0, at=gap_pins - 1 - sc.lat, snapshot=gap_pins - 1 - sc.lat)
    sc.cur = max(sc.cur, gap_pins + 30)
    sc.read(R_FAULT)
    # clear every channel, then masks change under a fault
    for ch in range(NUM_CH):
        sc.clear(ch)
    sc.read(R_FAULT)
    feed.send(7, [msg()], seq=feed.seq[7] + 100)
    sc.idle(10)
    sc.write(R_MASK0 + 4, 0x00FF0000)
    sc.write(R_MASK0 + 4, 0x81000000)
    sc.write(R_MASK0 + 4, 0)
    sc.write(R_MASK0 + 4, 0x80000000)
    # link loss in the middle of a packet only faults the channels
    info = feed.send(5, [msg() for _ in range(12)])
    sc.link_down.add(info["cycles"][9])
    sc.link_down.add(info["cycles"][10])
    sc.idle(10)
    # a mask write acknowledged in the cycle of a link loss
    for value in (0x0F0F0F0F, 0xF0F0F0F0):
        issue = sc.cur + 20
        sc.write(R_MASK0, value, at=issue)
        sc.link_down.add(issue + sc.lat)
        sc.cur = issue + 30
    # a long outage counts once, and a clear with the count read during it is refused
    for k in range(300):
        sc.link_down.add(sc.cur + k)
    sc.idle(20)
    for word in range(4):
        sc.read(R_COUNT0 + 4 * word)
    sc.clear(1)
    sc.read(R_FAULT)
    sc.cur = max(sc.cur, max(sc.link_down) + 5)
    for word in range(4):
        sc.read(R_COUNT0 + 4 * word)
    sc.clear(1)
    sc.read(R_FAULT)
    # gap and malformed on one packet, fault counted once per cycle
    for lane in range(8):
        ch = 10 + lane % 4
        feed.send(ch, [message(3, TYPE_CASH, None, {}, rng) + bytes(8)], seq=feed.seq[ch] + 1,
                  pay_start=lane)
    # bad verdicts on every channel in a row
    for ch in range(NUM_CH):
        feed.send(ch, [msg()], verdict="bad", verdict_delay=rng.randrange(0, 6), gap=2)
        feed.seq[ch] -= 1
    sc.idle(20)
    sc.read_state()


def test_host(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    # waiting writes issued in the middle of packets
    for k in range(12):
        ch = k % 4
        msgs = [feed.random_message(rng.choice([0, 1, 2])) for _ in range(10)]
        info = feed.send(ch, msgs, verdict_delay=rng.randrange(0, 10), gap=rng.randrange(3, 9),
                         pay_start=rng.randrange(8))
        middle = info["cycles"][len(info["cycles"]) // 2]
        choice = k % 4
        if choice == 0:
            sc.write(R_TYPE0 + 4 * 2, (1 << 8) | (TYPE_CASH_LATE if k % 8 else 0x77), at=middle)
        elif choice == 1:
            sc.write(R_SEQ_LO, feed.seq[ch] + 50, at=middle)
            sc.write(R_SEQ_HI, 0, at=middle + 1)
            sc.write(R_SEQ_CMD, ch, at=middle + 2)
            feed.seq[ch] += 50
        elif choice == 2 and k % 8 == 2:
            sc.write(R_CMD, (2 << 8) | 3, at=middle)
        elif choice == 2:
            sc.write(R_CMD, (1 << 8) | 1, at=middle)
            sc.read(R_FIELD0 + 4 * F_SIZE, at=middle + 1)
            sc.write(R_CMD, (3 << 8) | 1, at=middle + 2)
            sc.write(R_KIND, 7, at=middle + 3)
            sc.write(R_CMD, 12, at=middle + 4)
            sc.read(R_STATUS, at=middle + 5)
        else:
            sc.write(R_KIND, FUT, at=middle)
            sc.write(R_FIELD0 + 4 * F_PRICE, (1 << 31) | 10, at=middle + 1)
            sc.write(R_FIELD0 + 4 * F_ID, (1 << 31) | 14, at=middle + 2)
            sc.write(R_FIELD0 + 4 * F_SIZE, (1 << 31) | 18, at=middle + 3)
            sc.write(R_FIELD0 + 4 * F_SIDE, (1 << 31) | 22, at=middle + 4)
            sc.write(R_CMD, 3, at=middle + 5)
    # a second deferred command while one waits is refused, the first lands after the packet
    msgs = [feed.random_message(0, length=11) for _ in range(30)]
    info = feed.send(1, msgs, gap=2)
    middle = info["cycles"][8]
    sc.write(R_TYPE0 + 4 * 3, (1 << 8) | TYPE_CASH_LATE, at=middle)
    sc.write(R_TYPE0 + 4 * 2, (1 << 8) | 0x78, at=middle + 2)
    sc.read(R_STATUS, at=middle + 4)
    sc.write(R_SEQ_CMD, 1, at=middle + 6)
    sc.read(R_TYPE0 + 4 * 3, at=middle + 8)
    sc.cur = max(sc.cur, info["close"] + 20)
    sc.read(R_STATUS)
    sc.read(R_TYPE0 + 4 * 3)
    sc.read(R_TYPE0 + 4 * 2)
    # a read of the low word latches the high word
    sc.idle(10)
    sc.seq_load(6, 0x1111111122222222)
    sc.read(R_SEQ0 + 16 * 6)
    sc.seq_load(6, 0x3333333344444444)
    sc.read(R_SEQ0 + 16 * 6 + 12)
    sc.read(R_SEQ0 + 16 * 6 + 8)
    sc.read(R_SEQ0 + 16 * 5 + 4)
    # masks and the sequence load meet a back-to-back stream
    for k in range(6):
        msgs = [feed.random_message(0, length=11) for _ in range(40)]
        info = feed.send(k % 2, msgs, gap=1, tail=0)
        sc.write(R_MASK0, rng.getrandbits(32), at=info["cycles"][10])
        sc.write(R_TYPE0, (1 << 8) | TYPE_CASH, at=info["cycles"][12])
    sc.idle(20)
    sc.read_state()


def test_reset(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    random_traffic(sc, feed, 8)
    # reset in the middle of a packet
    msgs = [feed.random_message(rng.choice([0, 1])) for _ in range(12)]
    info = feed.send(2, msgs, verdict_delay=1)
    start = info["cycles"][8]
    for cycle in range(start, start + 3):
        sc.reset.add(cycle)
    sc.cur = max(sc.cur, start + 3)
    sc.read(R_VALID, at=start + 3, slack=POST_RESET_SLACK)
    sc.read(R_FAULT)
    feed.seq = [0] * NUM_CH
    configure(sc)
    random_traffic(sc, feed, 6)
    # a packet whose first payload beat arrives during reset
    msgs = [feed.random_message(0) for _ in range(8)]
    info = feed.send(1, msgs)
    first = info["cycles"][5]
    for cycle in range(first - 2, first + 1):
        sc.reset.add(cycle)
    sc.read(R_CNT0, at=first + 1, slack=POST_RESET_SLACK)
    feed.seq = [0] * NUM_CH
    configure(sc)
    random_traffic(sc, feed, 6)
    # reset while a capture is held and faults are set
    feed.send(3, [feed.random_message(0)], seq=44, verdict=None)
    sc.idle(4)
    for cycle in range(sc.cur, sc.cur + 2):
        sc.reset.add(cycle)
    sc.idle(2)
    sc.read(R_FAULT, at=sc.cur, slack=POST_RESET_SLACK)
    feed.seq = [0] * NUM_CH
    configure(sc)
    random_traffic(sc, feed, 6)
    sc.idle(20)
    sc.read_state()


def test_tcp(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    for k in range(20):
        if k % 3 == 0:
            body = b"".join(feed.random_message(6) for _ in range(5))
            sc.frame(body, ch=rng.randrange(16), fid=feed.next_fid(), kind=TCP,
                     pay_start=rng.randrange(8))
            sc.write(R_TYPE0 + 4 * 7, (1 << 8) | TYPE_FUT_EARLY, at=sc.cur - 8)
        elif k % 3 == 1:
            sc.frame(bytes(rng.getrandbits(8) for _ in range(40)), ch=rng.randrange(16),
                     fid=feed.next_fid(), kind=NONE, pay_start=rng.randrange(8))
        else:
            feed.send(rng.randrange(16), [feed.random_message() for _ in range(5)],
                      pay_start=rng.randrange(8))
    sc.idle(20)
    sc.read_state()


RESPONSE_TEMPLATES = {
    8: (0x50, Template(ACCEPTED, {F_ORDER: 3, F_PRICE: 11, F_SIZE: 15, F_LEAVES: 19})),
    9: (0x51, Template(FILL, {F_SIZE: 3, F_ORDER: 8, F_PRICE: 20, F_LEAVES: 30})),
    10: (0x52, Template(DONE, {F_ORDER: 3})),
    11: (0x53, Template(CANCEL, {F_LEAVES: 3, F_ORDER: 7})),
    12: (0x54, Template(REJECT, {F_ORDER: 40, F_PRICE: 4})),
}


def response_stream(sc, count, short=False):
    """Response messages back to back, with a few of other kinds and type misses."""
    rng = sc.rng
    out = []
    for _ in range(count):
        pick = rng.random()
        if short:
            typ, tmpl = RESPONSE_TEMPLATES[10]
            out.append(message(11, typ, tmpl, field_values(rng), rng))
        elif pick < 0.8:
            typ, tmpl = RESPONSE_TEMPLATES[rng.choice(list(RESPONSE_TEMPLATES))]
            length = max(tmpl.extent(), 8) + rng.choice([0, 0, 1, 5, rng.randrange(40)])
            out.append(message(length, typ, tmpl, field_values(rng), rng))
        elif pick < 0.9:
            typ, tmpl = TEMPLATES[1]
            out.append(message(tmpl.extent() + 2, typ, tmpl, field_values(rng), rng))
        else:
            out.append(message(rng.randrange(8, 30), 0x3F, None, {}, rng))
    return b"".join(out)


def send_segments(sc, feed, data, sizes=(1, 40), verdicts=None, **kw):
    """Cut the stream into segments and send each as a session segment on channel 0."""
    rng = sc.rng
    pos, infos = 0, []
    while pos < len(data):
        size = min(len(data) - pos, rng.randrange(sizes[0], sizes[1] + 1))
        verdict = verdicts.pop(0) if verdicts else "good"
        infos.append(sc.frame(data[pos:pos + size], ch=0, fid=feed.next_fid(), kind=TCP,
                              pay_start=rng.randrange(8), header=6, verdict=verdict,
                              verdict_delay=kw.get("verdict_delay", rng.randrange(0, 4)),
                              gap=kw.get("gap", rng.randrange(1, 4)), tail=rng.randrange(0, 2)))
        pos += size
    return infos


def test_responses(sc):
    configure(sc)
    for entry, (typ, tmpl) in RESPONSE_TEMPLATES.items():
        sc.load_template(entry, tmpl)
        sc.set_type(entry, typ)
    sc.idle(10)
    feed = Feed(sc)
    rng = sc.rng
    # split at every alignment, with market data packets between segments
    for _ in range(6):
        send_segments(sc, feed, response_stream(sc, 8))
        feed.send(rng.randrange(16), [feed.random_message(rng.choice([0, 1])) for _ in range(3)])
    sc.read(R_RESP_STATE)
    # back-to-back 11-byte responses at full rate
    send_segments(sc, feed, response_stream(sc, 60, short=True), sizes=(100, 300), gap=1)
    # a bad segment with a split message, then its retransmission
    for delay in (0, 2, 7):
        data = response_stream(sc, 6)
        cut = len(data) // 2 + rng.randrange(-5, 5)
        send_segments(sc, feed, data[:cut], sizes=(cut, cut))
        info = sc.frame(data[cut:], ch=0, fid=feed.next_fid(), kind=TCP, pay_start=rng.randrange(8),
                        header=6, verdict="bad", verdict_delay=delay, gap=20)
        sc.read(R_RESP_STATE)
        send_segments(sc, feed, data[cut:], sizes=(8, 30))
    # a chained segment behind a bad one, both sent again
    data = response_stream(sc, 10)
    cut = len(data) // 3
    send_segments(sc, feed, data[:cut], verdicts=["bad"], sizes=(cut, cut), verdict_delay=9, gap=1)
    send_segments(sc, feed, data[cut:], verdicts=["bad"] * 8, sizes=(len(data), len(data)),
                  verdict_delay=1, gap=20)
    sc.read(R_RESP_STATE)
    sc.write(R_RESP_RESET, 1)
    send_segments(sc, feed, data, sizes=(10, 60))
    # the restore drops the responses of the chained segment in flight, and the stream stops
    first = response_stream(sc, 3)
    second = response_stream(sc, 20, short=True)
    send_segments(sc, feed, first, verdicts=["bad"], sizes=(len(first), len(first)), verdict_delay=11,
                  gap=0)
    send_segments(sc, feed, second, verdicts=["bad"], sizes=(len(second), len(second)),
                  verdict_delay=1, gap=20)
    sc.read(R_RESP_STATE)
    sc.write(R_RESP_RESET, 1)
    send_segments(sc, feed, first + second, sizes=(20, 80))
    # malformed streams: a short length, then a length below the template's extent
    for bad in (message(5, 0x52, None, {}, rng) + bytes(12),
                message(12, 0x54, RESPONSE_TEMPLATES[12][1], field_values(rng), rng)):
        head = response_stream(sc, 2)
        sc.frame(head + bad + response_stream(sc, 2), ch=0, fid=feed.next_fid(), kind=TCP,
                 pay_start=rng.randrange(8), header=6, verdict="bad", verdict_delay=1, gap=10)
        sc.read(R_RESP_STATE)
        send_segments(sc, feed, response_stream(sc, 4))
    # a missing verdict stops the stream until the host resets it
    partial = response_stream(sc, 3)
    send_segments(sc, feed, partial[:-4], verdicts=[None], sizes=(len(partial), len(partial)), gap=4)
    send_segments(sc, feed, partial[-4:] + response_stream(sc, 2), sizes=(200, 200), gap=10)
    sc.read(R_RESP_STATE)
    send_segments(sc, feed, response_stream(sc, 3))
    sc.write(R_RESP_RESET, 1)
    sc.read(R_RESP_STATE)
    send_segments(sc, feed, response_stream(sc, 6))
    # reset in the middle of a message, the next byte starts one
    data = response_stream(sc, 4)
    send_segments(sc, feed, data[:-3], sizes=(len(data), len(data)), gap=10)
    sc.read(R_RESP_STATE)
    sc.write(R_RESP_RESET, 0)
    send_segments(sc, feed, response_stream(sc, 5))
    sc.idle(20)
    sc.read(R_RESP_STATE)
    sc.read(R_CNT0 + 4 * CNT_NAMES.index("responses"))
    sc.read_state()


def test_random(sc):
    configure(sc)
    feed = Feed(sc)
    rng = sc.rng
    for _ in range(14):
        random_traffic(sc, feed, 12, bubble_rate=0.1, noise=True, late_rate=0.1)
        ch = rng.randrange(16)
        mode = rng.randrange(9)
        if mode == 0:
            feed.send(ch, [feed.random_message() for _ in range(3)], seq=feed.seq[ch] + 3)
        elif mode == 1:
            feed.send(ch, [feed.random_message(), message(5, 0x41, None, {}, rng) + bytes(9)])
        elif mode == 2:
            feed.send(ch, [feed.random_message() for _ in range(3)], verdict="bad",
                      verdict_delay=rng.randrange(-3, 8))
            feed.seq[ch] -= 3
        elif mode == 3:
            sc.link_down.add(sc.cur + 2)
            sc.idle(5)
        elif mode == 4:
            payload = packet(feed.seq[ch], 6, [feed.random_message() for _ in range(6)])
            sc.frame(payload, ch=ch, fid=feed.next_fid(), pay_start=rng.randrange(8),
                     truncate=rng.randrange(1, 6), verdict="bad", verdict_delay=rng.randrange(0, 3))
        elif mode == 5:
            info = feed.send(ch, [feed.random_message() for _ in range(8)],
                             pay_start=rng.randrange(8))
            entry = rng.choice(list(TEMPLATES))
            at = info["cycles"][rng.randrange(len(info["cycles"]))]
            sc.write(R_TYPE0 + 4 * entry, (rng.randrange(2) << 8) | TEMPLATES[entry][0], at=at)
        elif mode == 6:
            feed.send(ch, [feed.random_message() for _ in range(4)], seq=feed.seq[ch] - 2)
        elif mode == 7:
            sc.idle(5)
            sc.clear(rng.randrange(16), delta=rng.choice([0, 0, -1]))
        else:
            feed.send(ch, [feed.random_message(rng.choice(RECORD_ENTRIES), extra=rng.randrange(60))
                           for _ in range(3)], pay_start=rng.randrange(8), count=rng.choice([2, 3, 4]))
        sc.idle(10)
        sc.read(R_COUNT0 + 4 * (ch // 4))
    for ch in range(NUM_CH):
        sc.clear(ch)
    sc.idle(20)
    sc.read_state()


def read_fill(sc, ch, at=None):
    """Fill state of one channel, then every channel at once."""
    sc.write(R_SELECT, ch, at=at)
    for addr in (R_FILL_STATE, R_FILL_LOW_LO, R_FILL_LOW_HI, R_DEADLINE, R_FILL_OPEN, R_BLOCKED):
        sc.read(addr)


def read_lines(sc):
    for k in range(len(LINE_CNT_NAMES)):
        sc.read(R_LINE_CNT0 + 4 * k)
    for word in range(4):
        sc.read(R_LOAD0 + 4 * word)
    for k in range(len(CNT_NAMES)):
        sc.read(R_CNT0 + 4 * k)


def pay_cycles(start, size, pay_start=2, header=5):
    """Input cycles of payload byte 9 and of the payload's last beat for a frame from start."""
    first = start + header
    return first + (pay_start + 9) // 8, first + (pay_start + size - 1) // 8


def test_lines(sc):
    # both lines with gap fill off: the later copy is skipped whole, as on one line
    configure(sc, masks=[1 << (ch % 8) for ch in range(NUM_CH)])
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice(RECORD_ENTRIES))
    for k in range(24):
        ch = rng.randrange(4)
        msgs = [msg() for _ in range(rng.randrange(1, 6))]
        seq = feed.seq[ch]
        lines = [LINE_A, LINE_B] if rng.random() < 0.5 else [LINE_B, LINE_A]
        feed.send(ch, msgs, seq=seq, line=lines[0], pay_start=rng.randrange(8))
        if rng.random() < 0.8:
            feed.send(ch, msgs, seq=seq, line=lines[1], pay_start=rng.randrange(8),
                      verdict=rng.choice(["good", "good", "bad"]))
        if k % 6 == 5:
            feed.send(ch, [msg()], seq=feed.seq[ch] + 2, line=rng.randrange(2))
    sc.idle(20)
    read_fill(sc, 0)
    read_lines(sc)


def test_fill(sc):
    masks = [1 << (ch % 8) for ch in range(NUM_CH)]
    configure(sc, masks=masks)
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice(RECORD_ENTRIES))
    sc.write(R_WINDOW, 3000)

    def opened(ch, before, gap, line=LINE_A, count=2):
        """Traffic on one line, then a gap that opens [E, E + gap - 1]."""
        feed.send(ch, [msg() for _ in range(before)], line=line)
        base = feed.seq[ch]
        feed.send(ch, [msg() for _ in range(count)], seq=base + gap, line=line)
        return base

    # open, fill in one packet, close filled
    base = opened(0, 3, 2)
    read_fill(sc, 0)
    feed.send(0, [msg() for _ in range(2)], seq=base, line=LINE_B, advance=False)
    sc.idle(10)
    read_fill(sc, 0)
    # shrink from below in two packets, the second one overlapping the live numbers
    base = opened(1, 2, 7, line=LINE_B)
    feed.send(1, [msg() for _ in range(3)], seq=base, line=LINE_A, advance=False)
    read_fill(sc, 1)
    feed.send(1, [msg() for _ in range(feed.seq[1] - base - 1)], seq=base + 2, line=LINE_A)
    sc.idle(10)
    read_fill(sc, 1)
    # fill, skipped and live messages in one packet
    base = opened(2, 2, 3)
    feed.send(2, [msg() for _ in range(8)], seq=base, line=LINE_B)
    # a copy on the range's own line and a later copy of a filled number fill nothing
    base = opened(12, 2, 4)
    feed.send(12, [msg() for _ in range(2)], seq=base, line=LINE_A, advance=False)
    feed.send(12, [msg() for _ in range(1)], seq=base, line=LINE_B, advance=False)
    feed.send(12, [msg() for _ in range(2)], seq=base, line=LINE_B, advance=False)
    read_fill(sc, 12)
    feed.send(12, [msg() for _ in range(4)], seq=base, line=LINE_B, advance=False)
    # second gap
    opened(3, 2, 3)
    feed.send(3, [msg()], seq=feed.seq[3] + 2)
    # lost on both lines
    base = opened(4, 2, 6)
    feed.send(4, [msg() for _ in range(2)], seq=base + 2, line=LINE_B, advance=False)
    # gap too long
    feed.send(5, [msg()], line=LINE_B)
    feed.send(5, [msg()], seq=feed.seq[5] + MAX_GAP + 1, line=LINE_B)
    feed.send(5, [msg()], line=LINE_B)
    feed.send(5, [msg()], seq=feed.seq[5] + 3, line=LINE_B)
    feed.send(13, [msg()])
    feed.send(13, [msg()], seq=feed.seq[13] + MAX_GAP)
    read_fill(sc, 13)
    # sequence load while open
    base = opened(7, 1, 4)
    sc.idle(10)
    sc.seq_load(7, base + 100)
    feed.seq[7] = base + 100
    sc.idle(10)
    feed.send(7, [msg() for _ in range(2)])
    # bad verdict on a fill packet
    base = opened(8, 1, 3)
    feed.send(8, [msg() for _ in range(3)], seq=base, line=LINE_B, advance=False, verdict="bad")
    # bad verdict on a packet that opened its range, held until after its capture
    feed.send(14, [msg()])
    feed.send(14, [msg()], seq=feed.seq[14] + 2, verdict="bad", verdict_delay=8)
    # malformed packet on a channel with an open range
    opened(9, 1, 2)
    payload = packet(feed.seq[9], 3, [msg() for _ in range(2)])
    sc.frame(payload, ch=9, fid=feed.next_fid())
    # a packet skipped whole with a bad verdict is only counted, with the range still open
    base = opened(11, 3, 2)
    feed.send(11, [msg() for _ in range(2)], seq=base - 3, line=LINE_B, advance=False, verdict="bad")
    feed.send(11, [msg() for _ in range(3)], seq=base - 3, line=LINE_A, advance=False, verdict="bad")
    read_fill(sc, 11)
    feed.send(11, [msg() for _ in range(2)], seq=base, line=LINE_B, advance=False)
    # a malformed finding of the opening packet in its compare cycle keeps the range shut
    feed.send(6, [msg()])
    short = bytearray(msg())
    short[0], short[1] = 5, 0
    payload = packet(feed.seq[6] + 3, 2, [bytes(short)])
    sc.frame(payload, ch=6, fid=feed.next_fid(), pay_start=6)
    feed.seq[6] += 3
    sc.idle(10)
    sc.clear(6)
    # link loss closes every open range without an event
    opened(10, 1, 5)
    opened(15, 1, 5, line=LINE_B)
    read_fill(sc, 10)
    sc.idle(5)
    sc.link_down.add(sc.cur)
    sc.idle(10)
    read_fill(sc, 15)
    read_lines(sc)
    # window off: new gaps fault, a bad verdict on a packet skipped whole is one again
    # link loss in the compare cycle of an opening packet keeps the range shut
    for ch in range(NUM_CH):
        sc.clear(ch)
    feed.send(0, [msg()])
    h, _ = pay_cycles(sc.cur, len(packet(0, 1, [msg()])))
    feed.send(0, [msg()], seq=feed.seq[0] + 2)
    sc.link_down.add(h + 2)
    sc.idle(10)
    read_fill(sc, 0)
    sc.write(R_WINDOW, 0)
    for ch in range(NUM_CH):
        sc.clear(ch)
    feed.send(6, [msg()])
    feed.send(6, [msg()], seq=feed.seq[6] + 4)
    feed.send(6, [msg()], seq=feed.seq[6] - 1, line=LINE_B, advance=False, verdict="bad")
    sc.idle(20)
    read_fill(sc, 6)
    read_lines(sc)
    sc.read_state()


def test_deadline(sc):
    configure(sc, masks=[1 << (ch % 8) for ch in range(NUM_CH)])
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(0, extra=0)
    size = len(msg()) * 2 + 10
    # the fill packet's capture in the range's last cycle, one cycle late, then in its middle
    for ch, late in ((0, 0), (1, 1), (2, 9)):
        feed.send(ch, [msg()])
        sc.idle(10)
        sc.write(R_SELECT, ch)
        base = feed.seq[ch]
        window_at = sc.cur
        start = window_at + sc.reg_gap
        h, _ = pay_cycles(start, size)
        close = start + 5 + (2 + size - 1) // 8 + 1
        fill_start = close + 1 + 3
        count = 2 if late < 2 else 12
        fill_size = len(msg()) * count + 10
        _, e = pay_cycles(fill_start, fill_size)
        window = e - h + 2 - late
        sc.write(R_WINDOW, window)
        assert sc.cur == start
        feed.send(ch, [msg() for _ in range(2)], seq=base + count, line=LINE_A)
        assert sc.cur == fill_start
        sc.read(R_DEADLINE, at=h + 3 - sc.lat)
        feed.send(ch, [msg() for _ in range(count)], seq=base, line=LINE_B, advance=False)
        if late < 2:
            sc.read(R_DEADLINE, at=h + 3 + window - 1 - sc.lat)
            sc.read(R_FILL_OPEN, at=h + 3 + window - sc.lat)
        sc.idle(20)
        read_fill(sc, ch)
    # deadlines of several channels in one cycle
    sc.write(R_WINDOW, 80)
    for ch in (5, 3):
        feed.send(ch, [msg()])
    sc.idle(5)
    h5, _ = pay_cycles(sc.cur, size, header=1)
    feed.send(5, [msg()], seq=feed.seq[5] + 2, gap=10, header=1)
    h3, _ = pay_cycles(sc.cur, size, header=1)
    sc.write(R_WINDOW, 80 - (h3 - h5), at=h5 + 4)
    feed.send(3, [msg()], seq=feed.seq[3] + 2, header=1)
    sc.idle(100)
    read_lines(sc)
    sc.read_state()


def test_fill_random(sc):
    # both lines carry every packet, line B some frames later, and each line drops some
    configure(sc, masks=[1 << (ch % 8) for ch in range(NUM_CH)])
    feed = Feed(sc)
    rng = sc.rng
    sc.write(R_WINDOW, rng.choice([300, 800, 3000]))
    channels = [0, 1]
    delayed = []
    for k in range(90):
        ch = rng.choice(channels)
        msgs = [feed.random_message(rng.choice(RECORD_ENTRIES)) for _ in range(rng.randrange(1, 5))]
        seq = feed.seq[ch]
        feed.seq[ch] += len(msgs)
        lines = [LINE_A, LINE_B] if rng.random() < 0.7 else [LINE_B, LINE_A]
        if rng.random() < 0.8:
            feed.send(ch, msgs, seq=seq, line=lines[0], advance=False, pay_start=rng.randrange(8),
                      verdict=rng.choice(["good"] * 12 + ["bad"]), gap=rng.randrange(3, 6))
        if rng.random() < 0.85:
            delayed.append((k + rng.randrange(1, 5), ch, msgs, seq, lines[1]))
        for entry in sorted(e for e in delayed if e[0] <= k):
            delayed.remove(entry)
            feed.send(entry[1], entry[2], seq=entry[3], line=entry[4], advance=False,
                      pay_start=rng.randrange(8), gap=rng.randrange(3, 6))
        if k % 10 == 9:
            sc.idle(30)
            for c in channels:
                if k % 30 == 29:
                    read_fill(sc, c)
                sc.clear(c)
    sc.idle(20)
    read_lines(sc)
    sc.read_state()


def test_wrap(sc):
    masks = [1 << (ch % 8) for ch in range(NUM_CH)]
    configure(sc, masks=masks)
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice([0, 1]))
    cash = lambda: feed.random_message(0, extra=0)

    def both_lines(ch):
        sc.seq_load(ch, v1)
        sc.idle(10)
        for line in (LINE_A, LINE_B):
            feed.send(ch, [msg() for _ in range(3)], seq=v1, line=line)

    # in order across 2^64
    v1 = MASK64 - 1
    sc.seq_load(0, v1)
    sc.idle(10)
    feed.send(0, [msg() for _ in range(3)], seq=v1)
    for s in (1, 4, 7, 10):
        feed.send(0, [msg() for _ in range(3)], seq=s)
    sc.idle(20)
    sc.read_state()

    # loaded at 2^64 - 1
    sc.seq_load(3, MASK64)
    sc.idle(10)
    feed.send(3, [msg() for _ in range(3)], seq=MASK64)
    feed.send(3, [msg() for _ in range(2)], seq=2)
    sc.idle(20)

    # held verdict of a packet across 2^64, given before the next packet's compare and then
    # between that compare and its capture, where a bad one leaves the channel after the next
    # packet's own expected number. Messages of fixed length keep these cycles.
    for ch, gap, delay, good in ((4, 2, 7, 0), (5, 0, 12, 0), (6, 0, 12, 1)):
        sc.seq_load(ch, v1)
        sc.idle(10)
        fid = feed.next_fid()
        info = feed.send(ch, [cash() for _ in range(3)], seq=v1, fid=fid, verdict=None, gap=gap)
        feed.send(ch, [cash() for _ in range(3)], seq=1)
        sc.broadcast(info["close"] + delay, done=fid, good=good)
        sc.idle(30)
    sc.read_state()

    # late copy on the other line of a packet across 2^64
    both_lines(7)
    feed.send(7, [msg()], seq=0, line=LINE_B)
    sc.idle(20)

    # fill packet across 2^64
    sc.write(R_WINDOW, 5000)
    v = MASK64 - 11
    sc.seq_load(1, v)
    sc.seq_load(2, v)
    sc.idle(10)
    feed.send(1, [msg() for _ in range(2)], seq=v, line=LINE_A)
    feed.send(1, [msg() for _ in range(3)], seq=v + 4, line=LINE_A)
    read_fill(sc, 1)
    feed.send(1, [msg() for _ in range(12)], seq=v + 2, line=LINE_B)
    sc.idle(10)
    read_fill(sc, 1)
    feed.send(1, [msg() for _ in range(3)], seq=2, line=LINE_A)
    sc.idle(10)
    read_fill(sc, 1)

    # a live packet carries E past 2^64 - 1 while the range is open, and line B still fills it
    feed.send(2, [msg() for _ in range(2)], seq=v, line=LINE_A)
    feed.send(2, [msg() for _ in range(3)], seq=v + 4, line=LINE_A)
    feed.send(2, [msg() for _ in range(10)], seq=v + 7, line=LINE_A)
    read_fill(sc, 2)
    feed.send(2, [msg() for _ in range(2)], seq=v + 2, line=LINE_B)
    sc.idle(20)
    read_fill(sc, 2)
    feed.send(2, [msg() for _ in range(2)], seq=5, line=LINE_A)

    # late copy on the other line of a packet across 2^64, gap fill on
    both_lines(8)
    sc.idle(20)
    read_fill(sc, 8)
    read_lines(sc)
    sc.read_state()


def test_wrap_order(sc):
    configure(sc, masks=[1 << (ch % 8) for ch in range(NUM_CH)])
    feed = Feed(sc)
    rng = sc.rng
    msg = lambda: feed.random_message(rng.choice(RECORD_ENTRIES))
    top = MASK64 - 1
    v = MASK64 - 11

    def loaded(ch, value):
        sc.seq_load(ch, value)
        sc.idle(10)

    def read_spec(ch):
        sc.read(R_SEQ0 + 16 * ch + 8)
        sc.read(R_SEQ0 + 16 * ch + 12)

    # gap across 2^64 - 1 with the window off, then in order
    loaded(0, top)
    for seq in (1, 4, 7):
        feed.send(0, [msg() for _ in range(3)], seq=seq)
    sc.idle(20)
    read_spec(0)

    # exactly 2^63 apart is a gap on either side of E, one number nearer a duplicate or a gap
    for ch, expected, distance in ((4, top, HALF64), (5, 5, HALF64), (6, HALF64 + 5, HALF64),
                                   (9, top, HALF64 + 1), (10, top, HALF64 - 1)):
        loaded(ch, expected)
        feed.send(ch, [msg() for _ in range(2)], seq=expected + distance)
        sc.idle(10)
        read_spec(ch)
    sc.read_state()

    sc.write(R_WINDOW, 5000)

    # exactly 2^63 is a gap too long to open a range
    for ch, expected in ((11, top), (12, HALF64 + 5)):
        loaded(ch, expected)
        feed.send(ch, [msg()], seq=expected + HALF64, line=LINE_B)
        sc.idle(10)
        read_fill(sc, ch)

    # line B's copy of the packet that passes 2^64 - 1 is a duplicate
    loaded(1, top)
    for seq in (top, 1):
        msgs = [msg() for _ in range(3)]
        for line in (LINE_A, LINE_B):
            feed.send(1, msgs, seq=seq, line=line)
    sc.idle(20)
    read_fill(sc, 1)

    # range open while line A carries E past 2^64 - 1, filled by line B
    loaded(2, v)
    feed.send(2, [msg() for _ in range(2)], seq=v, line=LINE_A)
    feed.send(2, [msg() for _ in range(3)], seq=v + 4, line=LINE_A)
    feed.send(2, [msg() for _ in range(8)], seq=v + 7, line=LINE_A)
    read_fill(sc, 2)
    feed.send(2, [msg() for _ in range(2)], seq=v + 2, line=LINE_B)
    sc.idle(20)
    read_fill(sc, 2)
    feed.send(2, [msg()], seq=3, line=LINE_A)
    sc.idle(10)
    read_spec(2)

    # range [2^64 - 2, 1] filled in two packets, lo passing 2^64 - 1 between them
    loaded(3, top)
    feed.send(3, [msg() for _ in range(2)], seq=2, line=LINE_A)
    feed.send(3, [msg() for _ in range(2)], seq=top, line=LINE_B)
    sc.idle(10)
    read_fill(sc, 3)
    feed.send(3, [msg() for _ in range(3)], seq=0, line=LINE_B)
    sc.idle(20)
    read_fill(sc, 3)

    # fill records numbered after 2^64 - 1, behind messages that match no template
    loaded(7, MASK64 - 3)
    head = [feed.random_message(0)] + [feed.random_message("miss") for _ in range(4)]
    feed.send(7, head, seq=MASK64 - 3, line=LINE_A)
    feed.send(7, [msg()], seq=3, line=LINE_A)
    feed.send(7, [feed.random_message(0) for _ in range(2)], seq=1, line=LINE_B)
    sc.idle(20)
    read_fill(sc, 7)

    # lost on both lines, the packet lying after lo across 2^64 - 1
    loaded(13, top)
    feed.send(13, [msg() for _ in range(2)], seq=2, line=LINE_A)
    feed.send(13, [msg()], seq=0, line=LINE_B)
    sc.idle(10)
    read_fill(sc, 13)

    # second gap across 2^64 - 1
    loaded(14, v)
    feed.send(14, [msg()], seq=v, line=LINE_A)
    feed.send(14, [msg() for _ in range(2)], seq=v + 3, line=LINE_A)
    feed.send(14, [msg()], seq=2, line=LINE_A)
    sc.idle(10)
    read_fill(sc, 14)

    # line B packets malformed at or before lo, on ranges whose hi has bit 63 set
    for low, high, start, cut in ((HALF64 - 1, HALF64 + 1, HALF64 - 1, 0),
                                  (MASK64 - 6, MASK64 - 3, MASK64 - 8, 1),
                                  (MASK64 - 6, MASK64 - 3, MASK64 - 8, 2)):
        loaded(8, low - 1)
        feed.send(8, [msg()], seq=low - 1, line=LINE_A)
        feed.send(8, [msg()], seq=high + 1, line=LINE_A)
        sc.idle(10)
        read_fill(sc, 8)
        msgs = [msg() for _ in range(cut + 3)]
        short = bytearray(msgs[cut])
        short[0], short[1] = 5, 0
        msgs[cut] = bytes(short)
        # Lane 6 puts the first length in the beat after byte 9, so that a short first message
        # is found after the compare and the packet is still taken as a fill.
        feed.send(8, msgs, seq=start, line=LINE_B, pay_start=6)
        sc.idle(10)
        read_fill(sc, 8)
        sc.clear(8)
        sc.idle(10)

    # A copy that reads E in the capture cycle of the packet that passes 2^64 - 1, so that its
    # own capture moves E back. It comes last because such close packets turn off the range
    # checkers for the rest of the run.
    loaded(15, top)
    msgs = [msg() for _ in range(3)]
    feed.send(15, msgs, seq=top, header=1, tail=0, gap=1)
    feed.send(15, msgs[:1], seq=top, header=1, line=LINE_B)
    sc.idle(10)
    read_spec(15)
    read_lines(sc)
    sc.read_state()


TESTS = {
    "align": test_align,
    "rate11": test_rate11,
    "rate32": test_rate32,
    "bubbles": test_bubbles,
    "seq": test_seq,
    "seqclose": test_seqclose,
    "verdict": test_verdict,
    "malformed": test_malformed,
    "templates": test_templates,
    "faults": test_faults,
    "host": test_host,
    "reset": test_reset,
    "tcp": test_tcp,
    "responses": test_responses,
    "random": test_random,
    "lines": test_lines,
    "fill": test_fill,
    "deadline": test_deadline,
    "fill_random": test_fill_random,
    "wrap": test_wrap,
    "wrap_order": test_wrap_order,
}

REQUIRED_COVERAGE = {
    "align": ["align_%s_%s_%d" % (k, f, lane) for k in ("cash", "fut")
              for f in ("id", "price") for lane in range(8)]
             + ["align_fut_%s_%d" % (f, lane) for f in ("size", "side") for lane in range(8)]
             + ["straddle_id", "straddle_price", "straddle_size"],
    "bubbles": ["bubble_after_price_beat"],
    "seq": ["seq_in_order", "seq_duplicate", "seq_overlap", "seq_gap"],
    "rate11": ["two_messages_in_beat", "records_back_to_back"],
    "verdict": ["verdict_scoreboard", "verdict_broadcast_capture", "verdict_broadcast_late",
                "verdict_held", "held_replaced", "verdict_id_reuse", "event_dropped"],
    "malformed": ["malformed_cause_%d" % c for c in (1, 2, 3, 4)]
                 + ["type_miss", "findings_coincide", "optional_record"],
    "templates": ["template_code_%d" % c for c in (0, 2, 3, 4, 5, 6, 7)],
    "faults": ["clear_taken", "clear_stale", "clear_lost_to_fault", "event_dropped",
               "clear_link_down", "link_outage"],
    "host": ["deferred_waited", "deferred_refused"],
    "fill": ["fill_case_%s" % c for c in ("open", "long", "second", "lost", "fill")]
            + ["range_fault_%d" % c for c in (5, 6, 7)]
            + ["range_open", "range_filled", "fill_record", "skipped_bad", "range_link_loss",
               "open_lost_to_fault"],
    "fill_random": ["range_open", "range_filled", "fill_record", "fill_case_lost"],
    "deadline": ["range_fault_1", "range_filled", "filled_at_deadline", "fill_record_dropped",
                 "event_dropped"],
    "wrap": ["seq_behind_across_wrap", "fill_after_wrap", "range_filled"],
    "wrap_order": ["seq_gap_across_wrap", "seq_behind_across_wrap", "seq_half_apart_above",
                   "seq_half_apart_below", "fill_after_wrap", "range_across_wrap",
                   "lost_across_wrap", "range_filled", "spec_moved_back",
                   "fill_malformed_by_low_high_half", "range_fault_7"]
                  + ["fill_case_%s" % c for c in ("fill", "long", "lost", "second")],
    "responses": ["response_kind_%d" % k for k in RESPONSE_KINDS]
                 + ["response_split", "response_restore", "response_held", "response_commit",
                    "response_stopped", "response_dropped", "response_cause_5", "response_cause_6",
                    "response_stop_behind_bad"],
}


def build(name, seed, lat):
    sc = Scenario(name, seed, lat)
    TESTS[name](sc)
    sc.finish()
    models = []
    for port in (0, 2):
        model = Model(sc, port)
        model.run()
        models.append(model)
    return sc, models


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--coverage", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for lat in LATENCIES:
        sc, models = build(args.test, args.seed, lat)
        write_files(sc, models, args.out)
        model = models[1]
        missing = [k for k in REQUIRED_COVERAGE.get(args.test, []) if not model.coverage.get(k)]
        if missing:
            sys.exit("%s: stimulus misses %s" % (args.test, ", ".join(missing)))
        if args.coverage and lat == 1:
            for key in sorted(model.coverage):
                print("%-40s %d" % (key, model.coverage[key]))
    print("%s seed %d: %d cycles, %d records, %d events, %d accesses" % (
        args.test, args.seed, sc.end, len(model.records), len(model.event_out), len(model.results)))


if __name__ == "__main__":
    main()
