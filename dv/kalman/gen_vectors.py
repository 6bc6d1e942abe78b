#!/usr/bin/env python3
"""Writes the basis filter unit test vectors, with expected states from the
reference update in kalman_ref.py."""

import random
import sys

import kalman_ref as ref

NUM_CONTRACTS = 8
ACCURACY = []
STAMP_SEC = 1_700_000_000


def words(state):
    level, drift, p00, p01, p11 = state
    out = []
    for value in (level, drift, p00, p01, p11):
        raw = value & ((1 << 96) - 1)
        out += [(raw >> (32 * w)) & 0xFFFFFFFF for w in range(3)]
    return out


def narrow(value):
    return ref.sat(value, 64)


def from_words(level, drift, p00, p01, p11):
    return (level, narrow(drift), narrow(p00), narrow(p01), narrow(p11))


class Contract:
    def __init__(self):
        self.state = (0, 0, 0, 0, 0)
        self.params = (0, 0, 0)
        self.stamp = (0, 0)
        self.valid = False
        self.basis = 0
        self.double = None
        self.truth = 0.0
        self.truth_drift = 0.0


def random_state(rng, kind):
    level = rng.randrange(-2**40, 2**40) << rng.choice([0, 16, 40])
    if kind == "zero":
        return (level, 0, 0, 0, 0)
    if kind == "track":
        return (rng.randrange(-2**20, 2**20) << 40, 0, 1 << 50, 0, 1 << 52)
    drift = rng.randrange(-2**44, 2**44)
    p00 = rng.randrange(0, 2**54)
    p11 = rng.randrange(0, 2**62)
    p01 = rng.randrange(-2**40, 2**40)
    if kind == "wide":
        # staged values beyond 64 bits, which the initialization saturates
        drift = rng.choice([1, -1]) * rng.randrange(2**64, 2**90)
        p00 = rng.randrange(2**64, 2**94)
    return (level, drift, p00, p01, p11)


def random_params(rng, kind):
    if kind == "zero":
        return (0, 0, 0)
    if kind == "track":
        # a level walk of about 0.1 tick per root second, a drift walk of
        # about 0.01 tick per second per root second, observation noise
        # of 0.1 to 1 tick
        return (rng.randrange(2**18, 2**21), rng.randrange(2**23, 2**27),
                rng.randrange(2**17, 2**24))
    r = 0 if kind == "exact" else rng.randrange(2**12, 2**32)
    return (rng.randrange(0, 2**32), rng.randrange(0, 2**32), r)


def next_stamp(rng, stamp):
    sec, ns = stamp
    choice = rng.randrange(10)
    if choice == 0:
        return stamp
    if choice == 1:
        # earlier than the last one
        total = max(0, sec * 10**9 + ns - rng.randrange(1, 10**9))
    elif choice == 2:
        total = sec * 10**9 + ns + rng.randrange(4 * 10**9, 7 * 10**9)
    else:
        total = sec * 10**9 + ns + rng.randrange(1, 2**rng.randrange(4, 31))
    return divmod(total, 10**9)


def observe(rng, contract, lines, c, fixed=None):
    stamp = next_stamp(rng, contract.stamp if contract.valid else
                       (STAMP_SEC + rng.randrange(100), rng.randrange(10**9)))
    dt = ref.interval(contract.stamp, stamp, contract.valid)
    if fixed is not None:
        z = fixed
        contract.double = ref.update_double(contract.double, ref.params_double(contract.params),
                                            z * 2.0**-16, dt)
    elif contract.double is None:
        level = contract.state[0] >> 32
        z = ref.sat(level + rng.randrange(-2**28, 2**28), 64)
    else:
        contract.truth_drift += rng.gauss(0, 1e-11 * (dt / 1e9) ** 0.5)
        contract.truth += contract.truth_drift * dt + rng.gauss(0, 0.1 * (dt / 1e9) ** 0.5)
        noise = rng.gauss(0, (contract.params[2] * 2.0**-24) ** 0.5)
        z = round((contract.truth + noise) * 2**16)
        contract.double = ref.update_double(contract.double, ref.params_double(contract.params),
                                            z * 2.0**-16, dt)
    state, innovation, _, _ = ref.update(contract.state, contract.params, z, dt)
    contract.state = state
    contract.stamp = stamp
    contract.valid = True
    contract.basis = ref.snapshot(state[0])
    if contract.double is not None:
        difference = abs(contract.basis - ref.snapshot_double(contract.double[0]))
        ACCURACY.append(difference)
    lines.append(f"obs {c} {z & ref.M64:016x} {stamp[0]:012x} {stamp[1]:08x}")
    expect = [contract.basis & ref.M64, dt, innovation & ref.M64] + words(state)
    lines.append("expect " + " ".join(f"{v:x}" for v in expect))


def initialize(rng, contract, lines, c, kind, verb="init"):
    staged = random_state(rng, kind)
    contract.state = from_words(*staged)
    contract.double = None
    if kind == "track":
        contract.double = ref.to_double(contract.state)
        contract.truth = contract.double[0] + rng.uniform(-4, 4)
        contract.truth_drift = 0.0
    contract.valid = False
    contract.basis = ref.snapshot(contract.state[0])
    lines.append(f"{verb} {c} " + " ".join(f"{w:08x}" for w in words(staged)))
    lines.append("expect " + " ".join(
        f"{v:x}" for v in [contract.basis & ref.M64, 0, 0] + words(contract.state)))


def main():
    seed = int(sys.argv[1])
    rng = random.Random(seed)
    contracts = [Contract() for _ in range(NUM_CONTRACTS)]
    lines = []
    kinds = ["normal", "normal", "zero", "exact", "wide", "track", "track", "normal"]
    for c in range(NUM_CONTRACTS):
        contracts[c].params = random_params(rng, kinds[c])
        lines.append(f"param {c} " + " ".join(f"{v:08x}" for v in contracts[c].params))
        initialize(rng, contracts[c], lines, c, kinds[c])

    # one observation at a time
    for _ in range(160):
        c = rng.randrange(NUM_CONTRACTS)
        observe(rng, contracts[c], lines, c)

    # every contract at once, in a random order
    for _ in range(3):
        order = rng.sample(range(NUM_CONTRACTS), rng.randrange(2, NUM_CONTRACTS + 1))
        lines.append(f"burst {len(order)}")
        for c in order:
            observe(rng, contracts[c], lines, c)

    # an initialization during the contract's own update
    for _ in range(2):
        c = rng.randrange(NUM_CONTRACTS)
        observe(rng, contracts[c], lines, c)
        lines[-2] = lines[-2].replace("obs", "obs_cancel", 1)
        lines.pop()
        initialize(rng, contracts[c], lines, c, kinds[c], "init_during")
        observe(rng, contracts[c], lines, c)

    # DR-7: a gain near 1/32 and observations 15 LSB above the level
    c = 2
    contracts[c].params = (0, 0, 31 << 20)
    lines.append(f"param {c} " + " ".join(f"{v:08x}" for v in contracts[c].params))
    level = rng.randrange(-2**30, 2**30) << 32
    staged = (level, 0, 1 << 44, 0, 0)
    contracts[c].state = from_words(*staged)
    contracts[c].double = ref.to_double(contracts[c].state)
    contracts[c].valid = False
    contracts[c].basis = ref.snapshot(level)
    lines.append(f"init {c} " + " ".join(f"{w:08x}" for w in words(staged)))
    lines.append("expect " + " ".join(
        f"{v:x}" for v in [contracts[c].basis & ref.M64, 0, 0] + words(contracts[c].state)))
    start_basis = contracts[c].basis
    for _ in range(40):
        observe(rng, contracts[c], lines, c, fixed=(level >> 32) + 15)
    if contracts[c].basis - start_basis < 8:
        sys.exit("DR-7: the level did not move toward the observations")

    # the fixed-point snapshots of the tracking contracts against the double filter
    worst = max(ACCURACY)
    print(f"accuracy: {len(ACCURACY)} tracked updates, largest difference {worst} LSB")
    if worst > 2:
        sys.exit("accuracy: the fixed-point filter is more than 2 LSB from the double filter")
    lines.append("end")
    with open(sys.argv[2], "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
