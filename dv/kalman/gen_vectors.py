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


def observe(rng, contract, lines, c, fixed=None, dt_ns=None):
    stamp = next_stamp(rng, contract.stamp if contract.valid else
                       (STAMP_SEC + rng.randrange(100), rng.randrange(10**9)))
    if dt_ns is not None and contract.valid:
        stamp = divmod(contract.stamp[0] * 10**9 + contract.stamp[1] + dt_ns, 10**9)
    dt = ref.interval(contract.stamp, stamp, contract.valid)
    if fixed is not None:
        z = fixed
        if contract.double is not None:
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


def set_params(contract, lines, c, params):
    contract.params = params
    lines.append(f"param {c} " + " ".join(f"{v:08x}" for v in params))


def initialize(rng, contract, lines, c, kind, verb="init", staged=None):
    if staged is None:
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


# limits that cannot act: a product of an interval and a value below 2^63 stays below 2^63 after the shift
# by 32, P11 and P00 are never negative and P00 never above 2^56 after an update, an interval follows an
# update, z x 2^32 is at least 2^32 below the largest level, and K1 and P01 have one sign
UNREACHABLE = {"dt*P11+", "dt*P11-", "P01 predicted-", "P00 + q0 dt+", "P00 + q0 dt-", "dt*u+", "dt*u-",
               "P00 + dt u-", "L updated+", "P11 + q1 dt-", "K1*P01-", "P11 updated+", "P11 updated-"}
LIMIT_NAMES = {"dt*P11", "P01 predicted", "L predicted", "u", "P00 + q0 dt", "dt*u", "P00 + dt u",
               "P11 + q1 dt", "y", "K1", "L updated", "K1*y", "D updated", "K1*P01", "P11 updated",
               "P01 updated"}
REQUIRED = ({n + side for n in LIMIT_NAMES for side in "+-"} - UNREACHABLE) | {
    "P00 predicted zero", "P11 predicted zero", "P11 updated zero", "S", "S zero", "K0"}


def extreme64(rng):
    top = 2**63 - 1
    return rng.choice([top - rng.randrange(2**20), -top - 1 + rng.randrange(2**20), 0, rng.randrange(2**40),
                       rng.randrange(2**62, 2**63), -rng.randrange(2**62, 2**63),
                       rng.randrange(-2**63, 2**63)])


def extreme_case(rng):
    level = rng.choice([2**95 - 1 - rng.randrange(2**40), -2**95 + rng.randrange(2**40),
                        rng.randrange(-2**62, 2**62) << 32, rng.randrange(-2**95, 2**95)])
    staged = (level,) + tuple(extreme64(rng) for _ in range(4))
    params = tuple(rng.choice([2**32 - 1, 0, rng.randrange(2**16), rng.randrange(2**32)]) for _ in range(3))
    values = [rng.choice([2**63 - 1, -2**63, level >> 32, rng.randrange(-2**63, 2**63)]) for _ in range(2)]
    dt = rng.choice([2**32 - 1, rng.randrange(2**32), rng.randrange(1000)])
    return staged, params, values, dt


def try_limits(case):
    """The limits that act in the two updates of an extreme case."""
    staged, params, values, dt = case
    saved = set(ref.LIMITS)
    ref.LIMITS.clear()
    state, _, _, _ = ref.update(from_words(*staged), params, values[0], 0)
    ref.update(state, params, values[1], dt)
    acted = set(ref.LIMITS)
    ref.LIMITS.clear()
    ref.LIMITS.update(saved)
    return acted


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

    # both ends of every seed interval, each at a random exponent, with S split between P00 and R
    for index in range(256):
        for end in range(2):
            c = (2 * index + end) % NUM_CONTRACTS
            x = 2**32 + (index << 24) + (2**24 - 1 if end else 0)
            total = x << rng.randrange(0, 31)
            r = rng.randrange(0, min(2**32, (total >> 24) + 1))
            p00 = total - (r << 24)
            set_params(contracts[c], lines, c, (0, 0, r))
            level = rng.randrange(-2**60, 2**60) << 16
            p01 = rng.randrange(-2**40, 2**40)
            initialize(rng, contracts[c], lines, c, None, staged=(level, 0, p00, p01, 0))
            observe(rng, contracts[c], lines, c, fixed=ref.sat((level >> 32) + rng.randrange(-2**24, 2**24), 64))

    # extreme states, parameters, observations and intervals, kept where they make a limit act
    for _ in range(20000):
        if REQUIRED <= ref.LIMITS:
            break
        case = extreme_case(rng)
        if try_limits(case) <= ref.LIMITS:
            continue
        staged, params, values, dt = case
        c = rng.randrange(NUM_CONTRACTS)
        set_params(contracts[c], lines, c, params)
        initialize(rng, contracts[c], lines, c, None, staged=staged)
        observe(rng, contracts[c], lines, c, fixed=values[0])
        observe(rng, contracts[c], lines, c, fixed=values[1], dt_ns=dt)
    missing = REQUIRED - ref.LIMITS
    print(f"limits: {len(REQUIRED & ref.LIMITS)} of {len(REQUIRED)} acted, {len(UNREACHABLE)} cannot act")
    if missing:
        sys.exit("limits: never acted: " + ", ".join(sorted(missing)))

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
