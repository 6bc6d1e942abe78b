#!/usr/bin/env python3
"""Write the order transmitter testbench's frames to pcap and check them with tshark."""

import argparse
import pathlib
import struct
import subprocess
import sys

CYCLE_NS = 2.56


def read_segments(path):
    segments = []
    current = None
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "S" and len(words) == 2:
            current = {"name": words[1], "frames": []}
            segments.append(current)
        elif words[0] == "F" and len(words) == 6 and current is not None:
            # frame kinds: 1 a session packet, 2 a host frame checked by its FCS alone, 0 fields no real packet has
            start, end, kind, inverted = (int(word) for word in words[1:5])
            if kind not in (0, 1, 2):
                sys.exit(f"{path}:{number}: unknown frame kind {kind}")
            current["frames"].append({"start": start, "end": end, "kind": kind,
                                      "inverted": inverted == 1, "data": bytes.fromhex(words[5])})
        else:
            sys.exit(f"{path}:{number}: unparsed line")
    return segments


def write_pcap(path, frames):
    with open(path, "wb") as output:
        output.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
        for frame in frames:
            nanoseconds = int(frame["start"] * CYCLE_NS)
            seconds, remainder = divmod(nanoseconds, 1_000_000_000)
            length = len(frame["data"])
            output.write(struct.pack("<IIII", seconds, remainder // 1000, length, length))
            output.write(frame["data"])


FIELDS = ["eth.fcs.status", "ip.checksum.status", "tcp.checksum.status", "tcp.seq_raw", "tcp.len"]
GOOD = {"1", "Good"}
BAD = {"0", "Bad"}


def decode(path):
    # eth.fcs is Always because TRUE reads the FCS of a VLAN-tagged frame as a VLAN trailer, and PRP is off so that
    # a pad is not taken for its trailer
    command = ["tshark", "-r", str(path), "-n", "--disable-protocol", "prp", "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
               "-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE",
               "-o", "tcp.relative_sequence_numbers:FALSE", "-T", "fields", "-E", "separator=,",
               "-E", "occurrence=f"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"{path}: tshark failed: {result.stderr.strip()}")
    return [line.split(",") for line in result.stdout.splitlines() if line.strip()]


def check(path, frames):
    problems = []
    rows = decode(path)
    if len(rows) != len(frames):
        return [f"tshark gave {len(rows)} rows for {len(frames)} frames"]
    expected_seq = None
    segment = None
    for number, (frame, row) in enumerate(zip(frames, rows), 1):
        if frame["segment"] != segment:
            segment = frame["segment"]
            expected_seq = None
        if len(row) != len(FIELDS) or row[0] == "":
            problems.append(f"frame {number} ({segment}): unparsed line {','.join(row)}")
            continue
        fcs, ip_status, tcp_status, seq, length = row
        if fcs not in (BAD if frame["inverted"] else GOOD):
            problems.append(f"frame {number} ({segment}): FCS status {fcs}, inverted {frame['inverted']}")
        if frame["kind"] == 2:
            continue
        if any(value == "" for value in row):
            problems.append(f"frame {number} ({segment}): unparsed line {','.join(row)}")
            continue
        if ip_status not in GOOD:
            problems.append(f"frame {number} ({segment}): IPv4 checksum status {ip_status}")
        if tcp_status not in GOOD:
            problems.append(f"frame {number} ({segment}): TCP checksum status {tcp_status}")
        seq = int(seq)
        if expected_seq is not None and seq != expected_seq:
            problems.append(f"frame {number} ({segment}): sequence {seq}, expected {expected_seq}")
        # the sequence number advances by the payload after a good frame and stays after a poisoned one
        expected_seq = seq if frame["inverted"] else (seq + int(length)) % (1 << 32)
    return problems




def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("frames")
    parser.add_argument("pcap")
    parser.add_argument("--allow-empty", action="store_true",
                        help="a single selected test may send no frame")
    args = parser.parse_args()

    frames = []
    segments = 0
    skipped = 0
    for segment in read_segments(args.frames):
        if not segment["frames"]:
            continue
        if any(frame["kind"] == 0 for frame in segment["frames"]):
            skipped += 1
            continue
        segments += 1
        for frame in segment["frames"]:
            frame["segment"] = segment["name"]
            frames.append(frame)
    if not frames:
        print(f"{args.pcap}: no frame to check")
        return 0 if args.allow_empty else 1

    write_pcap(args.pcap, frames)
    problems = check(args.pcap, frames)
    for problem in problems:
        print(f"{args.pcap}: {problem}")
    print(f"{args.pcap}: {len(frames)} frames in {segments} segments checked, {skipped} segments "
          f"with fields outside a real layout skipped, {len(problems)} errors")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
