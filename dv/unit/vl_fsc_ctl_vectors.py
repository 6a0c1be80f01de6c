#!/usr/bin/env python3
# ============================================================================
# vl_fsc_ctl_vectors.py : share and budget evaluation vectors
# ============================================================================
"""Write input and expected-output vectors for the fair-share control unit.

The expected values follow the interface specification, section 5.5, in
NumPy binary32. Each line holds one frame evaluation:

    group carriers enable log2 floor raise lower
    (class acc_x acc_r budget win_x win_r) per carrier
    live silent over_share over_budget margin
    share per carrier

All numbers are hexadecimal.
"""

import argparse
import math
import random
from fractions import Fraction

import numpy as np

F32 = np.float32
KC_BITS = (0x3F1ECFC8, 0x3F11B2FD, 0x3F36154C, 0x3F584BDA)
KC = [np.array(bits, dtype=np.uint32).view(np.float32).item() for bits in KC_BITS]
ACC_MAX = (1 << 47) - 1
FIELD_MAX = 0xFFFF
SEED = 20261220
RAISE_RESET = 0xCB59
LOWER_RESET = 0x8FF6


def normal(value):
    """Every binary32 value in the evaluation is zero or normal and finite."""
    value = F32(value)
    assert value == 0 or (np.isfinite(value) and abs(value) >= np.finfo(np.float32).tiny), value
    return value


def scale(power):
    return F32(2.0 ** power)


def evaluate(enable, classes, log2, floor, raise_guard, lower_guard, acc_x, acc_r, budget,
             win_x, win_r):
    """Section 5.5 of the interface specification for one measured frame."""
    count = len(enable)
    sig, noise, allow, upper, lower, window = [], [], [], [], [], []
    frame_upper, frame_lower = [], []
    r = normal(F32(float(raise_guard)) * scale(-16))
    l = normal(F32(float(lower_guard)) * scale(-16))
    for c in range(count):
        k = classes[c]
        s = normal(F32(float(acc_x[c])) * scale(7 - k))
        n = normal(normal(F32(float(acc_r[c])) * scale(7 - k)) * F32(KC[k]))
        b = normal(F32(float(budget[c])) * scale(-16))
        q = normal(normal(s * b) * b)
        sig.append(s)
        noise.append(n)
        allow.append(q)
        ws = normal(F32(float(win_x[c])) * scale(7 - k))
        wn = normal(normal(F32(float(win_r[c])) * scale(7 - k)) * F32(KC[k]))
        wq = normal(normal(ws * b) * b)
        window.append(wn)
        upper.append(normal(wq * r))
        lower.append(normal(wq * l))
        frame_upper.append(normal(q * r))
        frame_lower.append(normal(q * l))
    limit = normal(F32(float(floor)) * scale(log2 + 8))

    silent = [bool(enable[c]) and sig[c] < limit for c in range(count)]
    live = [bool(enable[c]) and not silent[c] for c in range(count)]

    result = {
        "live": live,
        "silent": silent,
        "over_share": [False] * count,
        "over_budget": False,
        "margin": False,
        "share": [0] * count,
        "ties": 0,
    }
    if not any(live):
        return result

    total_allow = None
    total_noise = None
    for c in range(count):
        if live[c]:
            total_allow = allow[c] if total_allow is None else normal(total_allow + allow[c])
            total_noise = noise[c] if total_noise is None else normal(total_noise + noise[c])

    result["over_budget"] = any(live[c] and window[c] > upper[c] and noise[c] > frame_upper[c]
                                for c in range(count))
    result["margin"] = all(window[c] <= lower[c] and noise[c] <= frame_lower[c]
                           for c in range(count) if live[c])
    for c in range(count):
        if not live[c]:
            continue
        left = normal(noise[c] * total_allow)
        right = normal(total_noise * allow[c])
        result["over_share"][c] = bool(left > right)
        result["ties"] += int(left == right)
        result["share"][c] = share_fields(noise[c], sig[c], total_noise)
    return result


def share_fields(noise, sig, total_noise):
    """Exact truncated share and EVM of the binary32 operands, in Q0.16."""
    n = Fraction(float(noise))
    if n == 0:
        return 0
    share = min(FIELD_MAX, math.floor(n / Fraction(float(total_noise)) * 65536))
    if sig == 0:
        evm = FIELD_MAX
    else:
        evm = min(FIELD_MAX, math.isqrt(math.floor(n / Fraction(float(sig)) * (1 << 32))))
    return evm << 16 | share


# ----------------------------------------------------------------------------
# Case builders
# ----------------------------------------------------------------------------
def decade_value(rng, low, high):
    """Integer spread evenly over decades from 10^low to 10^high."""
    return min(ACC_MAX, int(10 ** rng.uniform(low, high)))


def random_budget(rng):
    if rng.random() < 0.8:
        return rng.randint(1966, 5243)  # 3 % to 8 %
    return rng.randint(0, FIELD_MAX)


def random_guard(rng):
    choice = rng.random()
    if choice < 0.6:
        return RAISE_RESET, LOWER_RESET
    if choice < 0.9:
        return rng.randint(0, FIELD_MAX), rng.randint(0, FIELD_MAX)
    return rng.choice(((0, 0), (FIELD_MAX, FIELD_MAX), (FIELD_MAX, 0x8000), (1, 1)))


def random_case(rng, count, group, enable_rate=0.85, floor=None):
    enable = [int(rng.random() < enable_rate) for _ in range(count)]
    classes = [rng.randint(0, 3) for _ in range(count)]
    log2 = rng.randint(10, 20)
    acc_x = [decade_value(rng, 0, 14.1) for _ in range(count)]
    acc_r = [min(ACC_MAX, int(x * 10 ** rng.uniform(-6, 0.5))) for x in acc_x]
    budget = [random_budget(rng) for _ in range(count)]
    if floor is None:
        floor = rng.choice((0, rng.randint(0, 300), rng.randint(0, FIELD_MAX)))
    raise_guard, lower_guard = random_guard(rng)
    # Half the frames see a window of their own sums, the rest an unrelated one.
    if rng.random() < 0.5:
        win_x, win_r = list(acc_x), list(acc_r)
    else:
        win_x = [decade_value(rng, 0, 14.1) for _ in range(count)]
        win_r = [min(ACC_MAX, int(x * 10 ** rng.uniform(-6, 0.5))) for x in win_x]
    return dict(group=group, enable=enable, classes=classes, log2=log2, floor=floor,
                raise_guard=raise_guard, lower_guard=lower_guard, acc_x=acc_x, acc_r=acc_r,
                budget=budget, win_x=win_x, win_r=win_r)


def floor_for(sig_sum, log2, k):
    """Smallest floor at which a carrier of this sum and class is silent."""
    return min(FIELD_MAX, math.ceil(sig_sum * 2 ** (7 - k) / 2 ** (log2 + 8)) + 1)


def silent_case(rng, count):
    case = random_case(rng, count, "silent", enable_rate=1.0, floor=0)
    target = rng.randrange(count)
    case["acc_x"][target] = rng.randint(0, 1 << 20)
    case["floor"] = floor_for(case["acc_x"][target], case["log2"], case["classes"][target])
    return case


def floor_edge_case(rng, count, below):
    """Carrier 0 exactly at the floor, or at the nearest sum below it."""
    case = random_case(rng, count, "floor_edges", enable_rate=1.0)
    k = case["classes"][0]
    case["floor"] = rng.randint(1, FIELD_MAX)
    limit = normal(F32(float(case["floor"])) * scale(case["log2"] + 8))
    acc_x = case["floor"] << (case["log2"] + 1 + k)
    step = 1
    while below and normal(F32(float(acc_x)) * scale(7 - k)) >= limit:
        acc_x -= step
        step *= 2
    case["acc_x"][0] = acc_x
    return case


def all_silent_case(rng, count):
    case = random_case(rng, count, "all_silent", enable_rate=1.0, floor=FIELD_MAX)
    case["log2"] = 20
    case["acc_x"] = [rng.randint(0, 1 << 30) for _ in range(count)]
    return case


def one_carrier_case(rng, count):
    case = random_case(rng, count, "one_carrier")
    target = rng.randrange(count)
    case["enable"] = [int(c == target) for c in range(count)]
    return case


def zero_case(rng, count, variant):
    case = random_case(rng, count, "zero_sums", enable_rate=1.0, floor=0)
    for c in range(count):
        if variant == 0 or (variant == 1 and rng.random() < 0.5):
            case["acc_r"][c] = 0
        if variant == 0 or (variant == 2 and rng.random() < 0.5):
            case["acc_x"][c] = 0
    return case


def class_case(rng, count, k):
    case = random_case(rng, count, "classes", enable_rate=1.0, floor=0)
    case["classes"] = [k if count == 1 else (k + c) % 4 for c in range(count)]
    return case


def tie_case(rng, count, copies):
    """Carriers with equal sums, class and budget give N*SQ == SN*Q."""
    case = random_case(rng, count, "ties", enable_rate=1.0, floor=0)
    for c in range(1, min(copies, count)):
        for key in ("acc_x", "acc_r", "budget", "classes"):
            case[key][c] = case[key][0]
    return case


def edge_case(rng, count, margin, above):
    """Carrier 0 at N == R (or N == L), or just above, the others noiseless."""
    for _ in range(1000):
        case = random_case(rng, count, "margin_edges" if margin else "budget_edges",
                           enable_rate=1.0, floor=0)
        k = case["classes"][0]
        case["acc_x"][0] = rng.randint(1 << 40, 1 << 46)
        case["budget"][0] = rng.randint(1966, 5243)
        case["acc_r"] = [0] * count
        s = normal(F32(float(case["acc_x"][0])) * scale(7 - k))
        b = normal(F32(float(case["budget"][0])) * scale(-16))
        q = normal(normal(s * b) * b)
        guard = case["lower_guard"] if margin else case["raise_guard"]
        level = normal(q * normal(F32(float(guard)) * scale(-16)))
        if level == 0:
            continue
        guess = int(float(level) / (2 ** (7 - k) * KC[k]))
        for acc_r in range(max(0, guess - 64), guess + 64):
            n = normal(normal(F32(float(acc_r)) * scale(7 - k)) * F32(KC[k]))
            if (n > level) if above else (n == level):
                case["acc_r"][0] = acc_r
                case["win_x"] = list(case["acc_x"])
                case["win_r"] = list(case["acc_r"])
                return case
    raise RuntimeError("no edge found")


def build_cases():
    rng = random.Random(SEED)
    cases = []
    for count in (8, 3, 1):
        runs = {8: 120, 3: 30, 1: 30}[count]
        cases += [random_case(rng, count, "random") for _ in range(runs)]
        cases += [silent_case(rng, count) for _ in range(10)]
        cases += [floor_edge_case(rng, count, below) for below in (False, True) for _ in range(4)]
        cases += [all_silent_case(rng, count) for _ in range(3)]
        cases += [zero_case(rng, count, variant) for variant in range(3) for _ in range(3)]
        cases += [class_case(rng, count, k) for k in range(4)]
        cases += [edge_case(rng, count, margin, above)
                  for margin in (False, True) for above in (False, True) for _ in range(3)]
        cases += [random_case(rng, count, "restart") for _ in range(5)]
        if count > 1:
            cases += [one_carrier_case(rng, count) for _ in range(10)]
            cases += [tie_case(rng, count, copies) for copies in (2, 2, 4, count) for _ in range(3)]
    extremes = random_case(rng, 8, "extremes", enable_rate=1.0, floor=0)
    extremes["acc_x"] = [ACC_MAX] * 8
    extremes["acc_r"] = [ACC_MAX, 1, 0, ACC_MAX, 1 << 46, 3, ACC_MAX, 0]
    extremes["win_x"] = list(extremes["acc_x"])
    extremes["win_r"] = list(extremes["acc_r"])
    extremes["budget"] = [FIELD_MAX, 1, 0, 0x8000, FIELD_MAX, 0, 1, 2]
    extremes["classes"] = [0, 1, 2, 3, 3, 2, 1, 0]
    cases.append(extremes)
    return cases


def write(path, cases):
    stats = {}
    with open(path, "w", encoding="ascii") as out:
        for case in cases:
            count = len(case["enable"])
            result = evaluate(case["enable"], case["classes"], case["log2"], case["floor"],
                              case["raise_guard"], case["lower_guard"], case["acc_x"],
                              case["acc_r"], case["budget"], case["win_x"], case["win_r"])
            group = stats.setdefault(case["group"], [0, 0, 0])
            group[0] += 1
            group[1] += result["ties"]
            group[2] += sum(result["over_share"])

            def mask(bits):
                return sum(int(bit) << c for c, bit in enumerate(bits))

            fields = [case["group"], "%x" % count, "%x" % mask(case["enable"]),
                      "%x" % case["log2"], "%x" % case["floor"],
                      "%x" % case["raise_guard"], "%x" % case["lower_guard"]]
            for c in range(count):
                fields += ["%x" % case["classes"][c], "%x" % case["acc_x"][c],
                           "%x" % case["acc_r"][c], "%x" % case["budget"][c],
                           "%x" % case["win_x"][c], "%x" % case["win_r"][c]]
            fields += ["%x" % mask(result["live"]), "%x" % mask(result["silent"]),
                       "%x" % mask(result["over_share"]), "%x" % int(result["over_budget"]),
                       "%x" % int(result["margin"])]
            fields += ["%x" % value for value in result["share"]]
            out.write(" ".join(fields) + "\n")
    return stats


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    stats = write(args.out, build_cases())
    for group, (cases, ties, over) in stats.items():
        print("%-14s %4d cases, %3d ties, %4d over share" % (group, cases, ties, over))
    assert stats["ties"][1] > 0, "no tie reached"


if __name__ == "__main__":
    main()
