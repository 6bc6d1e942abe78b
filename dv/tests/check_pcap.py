#!/usr/bin/env python3
"""Checks checksums, TCP sequence and acknowledgment numbers of an order port's capture with tshark. Each order
port carries one session, so every segment of a capture must have the four-tuple of the first."""

import argparse
import os
import subprocess
import sys

FIELDS = ["frame.number", "eth.fcs.status", "ip.checksum.status", "tcp.checksum.status", "tcp.seq_raw", "tcp.len",
          "tcp.ack_raw", "frame.time_epoch", "ip.src", "ip.dst", "tcp.srcport", "tcp.dstport"]
RX_FIELDS = ["frame.number", "eth.fcs.status", "tcp.checksum.status", "tcp.seq_raw", "tcp.len", "tcp.flags.reset",
             "tcp.flags.syn", "tcp.flags.fin", "frame.time_epoch"]
GOOD = {"1", "Good"}
BAD = {"0", "Bad"}
FLAG_SET = {"1", "True"}
FLAG_CLEAR = {"0", "False"}

# a segment that ended this long before an order's start block is in its acknowledgment, and one that ended
# closer is an error of the test, because the pointer read may fall either side of it
SETTLED_NS = 512


def run_tshark(path, fields):
    command = ["tshark", "-r", path, "-n",
               "-o", "eth.fcs:TRUE", "-o", "eth.check_fcs:TRUE",
               "-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE",
               "-o", "tcp.relative_sequence_numbers:FALSE",
               "-o", "tcp.analyze_sequence_numbers:FALSE",
               "-T", "fields", "-E", "separator=,", "-E", "occurrence=f"]
    for field in fields:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"{path}: tshark failed: {result.stderr.strip()}")
    return [line.split(",") for line in result.stdout.splitlines() if line.strip()]


def nanoseconds(epoch):
    seconds, _, fraction = epoch.partition(".")
    return int(seconds) * 1_000_000_000 + int((fraction + "000000000")[:9])


def receive_pointer_steps(path, errors):
    """Receive pointer after each venue segment, with the time the segment ended."""
    steps = []
    for row in run_tshark(path, RX_FIELDS):
        if len(row) != len(RX_FIELDS) or any(value == "" for value in row):
            errors.append(f"rx frame {row[0]}: unparsed line {','.join(row)}")
            continue
        number, fcs, tcp_status, seq, length, reset, syn, fin, epoch = row
        if fcs not in GOOD | BAD or tcp_status not in GOOD | BAD or \
                any(flag not in FLAG_SET | FLAG_CLEAR for flag in (reset, syn, fin)):
            errors.append(f"rx frame {number}: unparsed status {','.join(row)}")
            continue
        steps.append((int(number), nanoseconds(epoch), fcs in GOOD and tcp_status in GOOD, int(seq),
                      int(length), reset in FLAG_SET or syn in FLAG_SET, fin in FLAG_SET))
    return steps


def expected_ack(start, steps, before_ns, errors):
    """Receive pointer after the segments that ended by before_ns: a good segment that starts at or below the
    pointer and ends above it, counting one for a FIN, moves it to its end. A good reset, an admitted FIN or a gap
    halts the session until the host clears it, which the capture does not show, so a segment after a halt cannot
    be checked."""
    pointer = start
    halted = None
    for number, end_ns, good, seq, length, reset, fin in steps:
        if end_ns > before_ns:
            break
        if halted is not None:
            errors.append(f"rx frame {number}: follows the halt of rx frame {halted}, pointer unknown")
            break
        if not good:
            continue
        gap = (seq - pointer) % (1 << 32)
        end = (seq + length + (1 if fin else 0)) % (1 << 32)
        if reset or (gap and gap < (1 << 31)):
            halted = number
        elif (pointer - seq) % (1 << 32) < (end - seq) % (1 << 32):
            pointer = end
            if fin:
                halted = number
    return pointer


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pcap")
    parser.add_argument("--allow-empty", action="store_true")
    parser.add_argument("--rx", help="capture of the venue's segments, default PCAP.rx where it exists")
    args = parser.parse_args()

    rows = run_tshark(args.pcap, FIELDS)
    errors = []
    if not rows and not args.allow_empty:
        errors.append("no frames in the capture")

    rx_path = args.rx or (args.pcap + ".rx" if os.path.exists(args.pcap + ".rx") else None)
    steps = receive_pointer_steps(rx_path, errors) if rx_path else None
    if rx_path and not steps:
        errors.append(f"{rx_path}: no venue segments")
    recv_start = None

    expected_seq = None
    session = None
    poisoned = 0
    acks = 0
    outside = 0
    for row in rows:
        # an unpatched host frame may be an IPv4 datagram outside the session: FCS and IPv4 checksum only
        if len(row) == len(FIELDS) and row[1] and row[2] and not any(row[3:7]) and row[7]:
            if row[1] not in GOOD | BAD:
                errors.append(f"frame {row[0]}: FCS status {row[1]}")
            if row[2] not in GOOD:
                errors.append(f"frame {row[0]}: IPv4 checksum status {row[2]}")
            outside += 1
            continue
        if len(row) != len(FIELDS) or any(value == "" for value in row):
            errors.append(f"frame {row[0]}: unparsed line {','.join(row)}")
            continue
        number, fcs, ip_status, tcp_status, seq, length, ack, epoch = row[:8]
        four_tuple = tuple(row[8:12])
        if session is None:
            session = four_tuple
        elif four_tuple != session:
            errors.append(f"frame {number}: four-tuple {four_tuple}, the capture's session is {session}")
        if ip_status not in GOOD:
            errors.append(f"frame {number}: IPv4 checksum status {ip_status}")
        if tcp_status not in GOOD:
            errors.append(f"frame {number}: TCP checksum status {tcp_status}")
        if fcs not in GOOD | BAD:
            errors.append(f"frame {number}: FCS status {fcs}")
        seq = int(seq)
        if expected_seq is not None and seq != expected_seq:
            errors.append(f"frame {number}: sequence {seq}, expected {expected_seq}")
        # a poisoned order takes the next sequence number without advancing it
        if fcs in GOOD:
            expected_seq = (seq + int(length)) % (1 << 32)
        else:
            poisoned += 1
            expected_seq = seq

        if steps:
            start_ns = nanoseconds(epoch)
            if any(start_ns - SETTLED_NS < end_ns <= start_ns for _, end_ns, *_ in steps):
                errors.append(f"frame {number}: a venue segment ended within {SETTLED_NS} ns before the order")
                continue
            if recv_start is None:
                # the first order precedes every segment and shows the host-loaded pointer
                if steps[0][1] <= start_ns:
                    errors.append(f"frame {number}: the first order follows a venue segment")
                recv_start = int(ack)
            want = expected_ack(recv_start, steps, start_ns - SETTLED_NS, errors)
            acks += 1
            if int(ack) != want:
                errors.append(f"frame {number}: acknowledgment {int(ack):#010x}, expected {want:#010x}")

    ack_text = f", {acks} acknowledgments checked" if steps else ""
    outside_text = f", {outside} outside the session" if outside else ""
    print(f"{args.pcap}: {len(rows)} frames, {poisoned} poisoned{outside_text}{ack_text}, {len(errors)} errors")
    for error in errors:
        print(f"  {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
