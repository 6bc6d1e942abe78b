#!/usr/bin/env python3
"""Fixed-point and double-precision basis filter update, written from the
update arithmetic of the basis filter specification."""

M64 = (1 << 64) - 1


def rnd(value, shift):
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


# limits that acted, by name and side, for the vector generator's coverage
LIMITS = set()


def sat(value, bits, name=None):
    high = (1 << (bits - 1)) - 1
    if name and value > high:
        LIMITS.add(name + "+")
    if name and value < -high - 1:
        LIMITS.add(name + "-")
    return max(-high - 1, min(high, value))


def pos(value, name=None):
    if name and value < 0:
        LIMITS.add(name)
    return max(value, 0)


def seed(index):
    return (2**20 + 513 + 2 * index) // (2 * (513 + 2 * index))


def reciprocal(x):
    """Steps 6 to 9 for a mantissa x: r0, a, e1, r1, e2 and r2."""
    r0 = seed((x >> 24) & 255)
    a = x >> 8
    e1 = 2**34 - a * r0
    r1 = r0 * 2**14 + rnd(r0 * e1, 20)
    e2 = (2**56 - x * r1) >> 20
    r2 = r1 * 2**8 + rnd(r1 * e2, 28)
    return r0, a, e1, r1, e2, r2


def interval(last, stamp, valid):
    if not valid:
        return 0
    delta = (stamp[0] - last[0]) * 10**9 + (stamp[1] - last[1])
    if delta < 0:
        return 0
    return min(delta, 2**32 - 1)


def update(state, params, z, dt):
    """state: level, drift, p00, p01, p11 as integers; returns the new state,
    the innovation and the gains."""
    level, drift, p00, p01, p11 = state
    q0, q1, r = params
    p01_old = p01
    p01 = sat(p01 + sat(rnd(dt * p11, 32), 64, "dt*P11"), 64, "P01 predicted")
    level = sat(level + rnd(drift * dt, 32), 96, "L predicted")
    u = sat(p01_old + p01, 64, "u")
    p00 = sat(p00 + rnd(q0 * dt, 8), 64, "P00 + q0 dt")
    p00 = pos(sat(p00 + sat(rnd(dt * u, 32), 64, "dt*u"), 64, "P00 + dt u"), "P00 predicted zero")
    p11 = pos(sat(p11 + rnd(q1 * dt, 16), 64, "P11 + q1 dt"), "P11 predicted zero")
    s = p00 + (r << 24)
    if s > 2**63 - 1:
        LIMITS.add("S")
        s = 2**63 - 1
    y = sat(rnd((z << 32) - level, 16), 64, "y")
    if s == 0:
        LIMITS.add("S zero")
        return (level, drift, p00, p01, p11), y, 0, 0
    shift = 62 - (s.bit_length() - 1)
    x = (s << shift) >> 30
    recip = reciprocal(x)[-1]
    k0 = rnd(p00 * recip, 32 - shift)
    if k0 > 2**62:
        LIMITS.add("K0")
        k0 = 2**62
    k1 = sat(rnd(p01 * recip, 54 - shift), 64, "K1")
    level = sat(level + rnd(k0 * y, 46), 96, "L updated")
    drift = sat(drift + sat(rnd(k1 * y, 24), 64, "K1*y"), 64, "D updated")
    p11 = pos(sat(p11 - sat(rnd(k1 * p01, 40), 64, "K1*P01"), 64, "P11 updated"), "P11 updated zero")
    p00 = rnd(k0 * r, 38)
    p01 = sat(rnd(k1 * r, 16), 64, "P01 updated")
    return (level, drift, p00, p01, p11), y, k0, k1


def update_double(state, params, z, dt):
    level, drift, p00, p01, p11 = state
    q0, q1, r = params
    level += drift * dt
    p01_old = p01
    p01 += dt * p11
    p00 = max(0.0, p00 + dt * (p01_old + p01) + q0 * dt)
    p11 = max(0.0, p11 + q1 * dt)
    s = p00 + r
    if s <= 0:
        return (level, drift, p00, p01, p11)
    k0 = p00 / s
    k1 = p01 / s
    y = z - level
    level += k0 * y
    drift += k1 * y
    p11 = max(0.0, p11 - k1 * p01)
    return (level, drift, k0 * r, k1 * r, p11)


SCALES = (2.0**-48, 2.0**-80, 2.0**-48, 2.0**-80, 2.0**-112)
PARAM_SCALES = (2.0**-56, 2.0**-128, 2.0**-24)


def to_double(state):
    return tuple(v * sc for v, sc in zip(state, SCALES))


def params_double(params):
    return tuple(v * sc for v, sc in zip(params, PARAM_SCALES))


def snapshot(level):
    return sat(rnd(level, 32), 64)


def snapshot_double(level):
    import math
    return math.floor(level * 2**16 + 0.5)
