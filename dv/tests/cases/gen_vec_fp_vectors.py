#!/usr/bin/env python3
# ============================================================================
# gen_vec_fp_vectors.py : lane vectors of the vector FP adder
# ============================================================================
"""Write vec_fp_add_vectors.hex beside this script.

Usage: gen_vec_fp_vectors.py [--seed N] [--scale N] [--out PATH]

--scale multiplies the random lanes of both formats, and with another seed
and an output outside the repository gives a larger set for a longer run
(+vectors=PATH on the testbench). The committed file uses the defaults.

Each vector line holds, separated by spaces:
bf16 line operand expected

bf16 is 1 for 32 bfloat16 lanes and 0 for 16 binary32 lanes. The other
three are 512-bit hex words, most significant digit first, so lane 0 is at
the right-hand end. expected is every lane of line + operand.

Binary32 lanes are taken from softfloatpy (Berkeley SoftFloat) with round to
nearest-even, and bfloat16 lanes from exact integer arithmetic rounded here
to 1/8/7 bits. Every NaN result is replaced by the canonical quiet NaN and
the number of results that this changed is written into the file. Three
checks fail the script: exact arithmetic must agree with SoftFloat on every
binary32 lane, and on every bfloat16 lane and RANDOM_CHECKS random bfloat16
pairs it must agree with f32_add of the widened operands followed by
f32_to_bf16. Binary32 has more than twice the precision of bfloat16 plus
two bits and eight more bits of subnormal range, so that second route
rounds once in effect.
"""
import argparse
import collections
import os
import random
import sys

import softfloatpy as sf

SEED = 20261221
RANDOM_CHECKS = 200000
LINE_BITS = 512


# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

class Format:
    def __init__(self, name, frac_w, qnan):
        self.name = name
        self.frac_w = frac_w
        self.exp_w = 8
        self.width = 1 + self.exp_w + frac_w
        self.exp_max = (1 << self.exp_w) - 1
        self.bias = 127
        self.frac_mask = (1 << frac_w) - 1
        self.quiet_bit = 1 << (frac_w - 1)
        self.qnan = qnan
        self.lanes = LINE_BITS // self.width
        self.precision = frac_w + 1

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def fields(self, value):
        return (value >> (self.width - 1), (value >> self.frac_w) & self.exp_max, value & self.frac_mask)

    def is_nan(self, value):
        _, exp, frac = self.fields(value)
        return exp == self.exp_max and frac != 0

    def is_inf(self, value):
        _, exp, frac = self.fields(value)
        return exp == self.exp_max and frac == 0

    def units(self, value):
        """Signed value of a finite operand in units of the least subnormal."""
        sign, exp, frac = self.fields(value)
        magnitude = (frac | (1 << self.frac_w)) << (exp - 1) if exp else frac
        return -magnitude if sign else magnitude


F32 = Format("binary32", 23, 0x7FC00000)
BF16 = Format("bfloat16", 7, 0x7FC0)


# ----------------------------------------------------------------------------
# Exact sum and rounding to nearest-even
# ----------------------------------------------------------------------------

def exact_add(fmt, a, b):
    """Returns the rounded sum and the set of rounding classes it fell in."""
    tags = set()
    sign_a, _, _ = fmt.fields(a)
    sign_b, _, _ = fmt.fields(b)
    if fmt.is_nan(a) or fmt.is_nan(b):
        return fmt.qnan, tags
    if fmt.is_inf(a) and fmt.is_inf(b) and sign_a != sign_b:
        tags.add("inf_cancel")
        return fmt.qnan, tags
    if fmt.is_inf(a):
        return a, tags
    if fmt.is_inf(b):
        return b, tags

    total = fmt.units(a) + fmt.units(b)
    if total == 0:
        if a & ~(1 << (fmt.width - 1)) or b & ~(1 << (fmt.width - 1)):
            tags.add("cancel_zero")
        return fmt.pack(sign_a & sign_b, 0, 0), tags

    sign = int(total < 0)
    magnitude = abs(total)
    shift = max(0, magnitude.bit_length() - fmt.precision)
    kept = magnitude >> shift
    rest = magnitude & ((1 << shift) - 1)
    half = (1 << (shift - 1)) if shift else 0
    if shift and rest == half:
        tags.add("tie_odd" if kept & 1 else "tie_even")
    elif shift and rest and abs(rest - half) <= max(1, half >> 8):
        tags.add("near_tie")
    if shift and (rest > half or (rest == half and kept & 1)):
        kept += 1
        if kept >> fmt.precision:
            kept >>= 1
            shift += 1

    if kept >> fmt.frac_w == 0:
        tags.add("subnormal_out")
        return fmt.pack(sign, 0, kept), tags
    exp = shift + 1
    if exp >= fmt.exp_max:
        tags.add("overflow")
        return fmt.pack(sign, fmt.exp_max, 0), tags
    return fmt.pack(sign, exp, kept & fmt.frac_mask), tags


# ----------------------------------------------------------------------------
# SoftFloat routes
# ----------------------------------------------------------------------------

def f32_object(value):
    return sf.Float32.from_bytes(value.to_bytes(4, "big"))


def softfloat_f32_add(a, b):
    return int.from_bytes(sf.f32_add(f32_object(a), f32_object(b)).to_bytes(), "big")


def softfloat_bf16_add(a, b):
    wide = sf.f32_add(f32_object(a << 16), f32_object(b << 16))
    return int.from_bytes(sf.f32_to_bf16(wide).to_bytes(), "big")


def canonical(fmt, value):
    """Every NaN result is the canonical quiet NaN."""
    if fmt.is_nan(value) and value != fmt.qnan:
        return fmt.qnan, 1
    return value, 0


# ----------------------------------------------------------------------------
# Operand classes
# ----------------------------------------------------------------------------

def operand_tags(fmt, value):
    sign, exp, frac = fmt.fields(value)
    tags = set()
    if exp == fmt.exp_max and frac:
        tags.add("nan_quiet" if frac & fmt.quiet_bit else "nan_signal")
        if sign:
            tags.add("nan_negative")
    elif exp == 0 and frac:
        tags.add("subnormal_in")
    return tags


def value_of_class(rng, fmt, cls, sign):
    if cls == "zero":
        return fmt.pack(sign, 0, 0)
    if cls == "subnormal":
        frac = rng.choice([1, fmt.frac_mask, fmt.quiet_bit, rng.randrange(1, fmt.frac_mask + 1)])
        return fmt.pack(sign, 0, frac)
    if cls == "normal":
        exp = rng.choice([1, fmt.exp_max - 1, fmt.bias, rng.randrange(1, fmt.exp_max)])
        return fmt.pack(sign, exp, rng.getrandbits(fmt.frac_w))
    if cls == "inf":
        return fmt.pack(sign, fmt.exp_max, 0)
    if cls == "qnan":
        payload = rng.choice([0, 1, fmt.quiet_bit - 1, rng.getrandbits(fmt.frac_w - 1)])
        return fmt.pack(sign, fmt.exp_max, fmt.quiet_bit | payload)
    payload = rng.choice([1, fmt.quiet_bit - 1, rng.randrange(1, fmt.quiet_bit)])
    return fmt.pack(sign, fmt.exp_max, payload)


def random_finite(rng, fmt, exp_low=0, exp_high=None):
    exp_high = fmt.exp_max - 1 if exp_high is None else exp_high
    return fmt.pack(rng.getrandbits(1), rng.randint(exp_low, exp_high), rng.getrandbits(fmt.frac_w))


def either_order(rng, a, b):
    return (a, b) if rng.random() < 0.5 else (b, a)


# ----------------------------------------------------------------------------
# Operand groups, each a list of (old, operand) lane pairs
# ----------------------------------------------------------------------------

CLASSES = ["zero", "subnormal", "normal", "inf", "qnan", "snan"]


def class_pairs(rng, fmt):
    out = []
    for cls_a in CLASSES:
        for cls_b in CLASSES:
            for sign_a in (0, 1):
                for sign_b in (0, 1):
                    for _ in range(2):
                        out.append((value_of_class(rng, fmt, cls_a, sign_a), value_of_class(rng, fmt, cls_b, sign_b)))
    return out


def negative_zero_pairs(rng, fmt):
    """-0.0 added to NaNs, integer bit patterns and ordinary values."""
    neg_zero = fmt.pack(1, 0, 0)
    ones = (1 << fmt.width) - 1
    patterns = [ones, ones >> 1, ones ^ 1, fmt.pack(1, fmt.exp_max, 1), fmt.pack(0, fmt.exp_max, 1),
                fmt.pack(0, fmt.exp_max, fmt.frac_mask), fmt.pack(1, fmt.exp_max, fmt.quiet_bit), fmt.qnan,
                fmt.pack(0, fmt.exp_max, 0), fmt.pack(1, fmt.exp_max, 0), fmt.pack(0, 0, 0), neg_zero,
                fmt.pack(1, 0, 1), fmt.pack(0, 0, fmt.frac_mask), ones >> 2, 1 << (fmt.width - 2),
                0x12345678 & ones, 0x89ABCDEF & ones, 0x5A5A5A5A & ones]
    patterns += [rng.getrandbits(fmt.width) for _ in range(24)]
    patterns += [value_of_class(rng, fmt, "qnan", rng.getrandbits(1)) for _ in range(8)]
    patterns += [value_of_class(rng, fmt, "snan", rng.getrandbits(1)) for _ in range(8)]
    out = []
    for value in patterns:
        out.append((value, neg_zero))
        out.append((neg_zero, value))
    return out


def infinity_pairs(rng, fmt):
    out = []
    for sign_a in (0, 1):
        for sign_b in (0, 1):
            for _ in range(3):
                out.append((fmt.pack(sign_a, fmt.exp_max, 0), fmt.pack(sign_b, fmt.exp_max, 0)))
        for _ in range(6):
            out.append(either_order(rng, fmt.pack(sign_a, fmt.exp_max, 0),
                                    value_of_class(rng, fmt, rng.choice(["normal", "subnormal", "zero"]), sign_b)))
    return out


def zero_sign_pairs(rng, fmt, count):
    out = []
    for sign_a in (0, 1):
        for sign_b in (0, 1):
            for _ in range(4):
                out.append((fmt.pack(sign_a, 0, 0), fmt.pack(sign_b, 0, 0)))
    for _ in range(count):
        a = rng.choice([random_finite(rng, fmt), value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))])
        out.append((a, a ^ (1 << (fmt.width - 1))))
        out.append(either_order(rng, a, fmt.pack(rng.getrandbits(1), 0, 0)))
    return out


def subnormal_pairs(rng, fmt, count):
    out = []
    for i in range(count):
        roll = i % 5
        if roll == 0:
            a = value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))
            b = value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))
        elif roll == 1:
            # Subnormal plus subnormal carrying into the normal range
            sign = rng.getrandbits(1)
            a = fmt.pack(sign, 0, rng.randrange(fmt.quiet_bit, fmt.frac_mask + 1))
            low = (1 << fmt.frac_w) - (a & fmt.frac_mask)
            b = fmt.pack(sign, 0, rng.randrange(max(1, low), fmt.frac_mask + 1))
        elif roll == 2:
            # Normal minus normal or subnormal, result subnormal
            sign = rng.getrandbits(1)
            a = fmt.pack(sign, rng.randint(1, 2), rng.getrandbits(fmt.frac_w))
            b = fmt.pack(sign ^ 1, rng.randint(0, 2), rng.getrandbits(fmt.frac_w))
        elif roll == 3:
            a = fmt.pack(rng.getrandbits(1), rng.randint(1, fmt.precision + 2), rng.getrandbits(fmt.frac_w))
            b = value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))
        else:
            sign = rng.getrandbits(1)
            a = fmt.pack(sign, 1, rng.getrandbits(fmt.frac_w))
            b = fmt.pack(sign, rng.randint(0, 1), rng.getrandbits(fmt.frac_w))
        out.append(either_order(rng, a, b))
    return out


def overflow_pairs(rng, fmt, count):
    out = []
    top = fmt.exp_max - 1
    for i in range(count):
        sign = rng.getrandbits(1)
        if i % 4 == 0:
            # Largest finite plus exactly half an ulp, a tie that rounds up
            a = fmt.pack(sign, top, fmt.frac_mask)
            b = fmt.pack(sign, top - fmt.precision, rng.choice([0, 0, 1, fmt.frac_mask]))
        else:
            a = fmt.pack(sign, top, fmt.frac_mask ^ rng.getrandbits(rng.randint(0, fmt.frac_w)))
            b = fmt.pack(sign, top - rng.randint(0, fmt.precision + 2), rng.getrandbits(fmt.frac_w))
            if i % 7 == 3:
                b ^= 1 << (fmt.width - 1)
        out.append(either_order(rng, a, b))
    return out


def tie_candidates(rng, fmt):
    """Operands whose sum tends to land on or beside a rounding midpoint."""
    exp = rng.randint(fmt.precision + 2, fmt.exp_max - 2)
    a = fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))
    roll = rng.random()
    if roll < 0.4:
        # Half an ulp of a, or just either side of it
        nudge = rng.choice([0, 0, 0, 1, -1])
        b_frac = 0 if nudge >= 0 else fmt.frac_mask
        b_exp = exp - fmt.precision + min(nudge, 0)
        b = fmt.pack(rng.getrandbits(1), b_exp, b_frac | int(nudge > 0))
    elif roll < 0.7:
        # Same exponent and sign, the carry out drops one bit
        b = fmt.pack(a >> (fmt.width - 1), exp, rng.getrandbits(fmt.frac_w))
    else:
        b = fmt.pack(rng.getrandbits(1), exp - rng.randint(1, fmt.precision + 1), rng.getrandbits(fmt.frac_w))
    return either_order(rng, a, b)


def tagged_pairs(rng, fmt, wanted, count, make):
    """Pairs drawn from make until count of them have the wanted tag."""
    out = []
    while len(out) < count:
        a, b = make(rng, fmt)
        if wanted in exact_add(fmt, a, b)[1]:
            out.append((a, b))
    return out


def cancellation_pairs(rng, fmt, count):
    out = []
    for i in range(count):
        a = random_finite(rng, fmt, 1)
        sign, exp, frac = fmt.fields(a)
        roll = i % 4
        if roll == 0:
            b = a ^ (1 << (fmt.width - 1))
        elif roll == 1:
            b = fmt.pack(sign ^ 1, exp, frac ^ rng.getrandbits(rng.randint(1, 4)))
        elif roll == 2 and exp > 1:
            # Massive cancellation across one exponent step
            b = fmt.pack(sign ^ 1, exp - 1, fmt.frac_mask ^ rng.getrandbits(rng.randint(0, 3)))
            a = fmt.pack(sign, exp, rng.getrandbits(rng.randint(0, 3)))
        else:
            b = fmt.pack(sign ^ 1, exp, rng.getrandbits(fmt.frac_w))
        out.append(either_order(rng, a, b))
    return out


def far_pairs(rng, fmt, count):
    out = []
    for _ in range(count):
        a = random_finite(rng, fmt, fmt.precision + 8)
        exp = (a >> fmt.frac_w) & fmt.exp_max
        distance = rng.choice([fmt.precision, fmt.precision + 1, fmt.precision + 2, fmt.precision + 3,
                               2 * fmt.precision, 40, 64, 127, 200, rng.randint(fmt.precision, exp)])
        b = fmt.pack(rng.getrandbits(1), max(0, exp - distance), rng.getrandbits(fmt.frac_w))
        out.append(either_order(rng, a, b))
    return out


def random_pairs(rng, fmt, count):
    out = []
    for i in range(count):
        if i % 3 == 0:
            out.append((rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)))
        else:
            a = random_finite(rng, fmt)
            exp = (a >> fmt.frac_w) & fmt.exp_max
            low = max(0, exp - fmt.precision - 3)
            high = min(fmt.exp_max - 1, exp + fmt.precision + 3)
            out.append((a, random_finite(rng, fmt, low, high)))
    return out


def lane_pairs(rng, fmt, scale):
    groups = [
        ("specials", class_pairs(rng, fmt)),
        ("negative_zero", negative_zero_pairs(rng, fmt)),
        ("infinities", infinity_pairs(rng, fmt)),
        ("signed_zeros", zero_sign_pairs(rng, fmt, 40)),
        ("subnormals", subnormal_pairs(rng, fmt, 400)),
        ("overflow", overflow_pairs(rng, fmt, 160)),
        ("ties_even", tagged_pairs(rng, fmt, "tie_even", 160, tie_candidates)),
        ("ties_odd", tagged_pairs(rng, fmt, "tie_odd", 160, tie_candidates)),
        ("near_ties", tagged_pairs(rng, fmt, "near_tie", 160, tie_candidates)),
        ("cancellation", cancellation_pairs(rng, fmt, 240)),
        ("far_exponents", far_pairs(rng, fmt, 200)),
        ("random", random_pairs(rng, fmt, 1600 * scale)),
    ]
    pairs = []
    for name, group in groups:
        pairs += [(name, a, b) for a, b in group]
    return pairs


# ----------------------------------------------------------------------------
# Vectors
# ----------------------------------------------------------------------------

def pack_line(fmt, values):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * fmt.width)
    return word


class Stats:
    def __init__(self):
        self.groups = collections.Counter()
        self.tags = collections.Counter()
        self.rewritten = 0
        self.checked = 0


def expected_lane(fmt, a, b, stats):
    exact, tags = exact_add(fmt, a, b)
    if fmt is F32:
        other = softfloat_f32_add(a, b)
        route = "f32_add"
    else:
        other = softfloat_bf16_add(a, b)
        route = "f32_add and f32_to_bf16"
    other, changed = canonical(fmt, other)
    stats.rewritten += changed
    stats.checked += 1
    if other != exact:
        raise SystemExit(f"{fmt.name} {a:x} + {b:x}: exact {exact:x}, SoftFloat {route} {other:x}")
    tags_a = operand_tags(fmt, a)
    tags_b = operand_tags(fmt, b)
    if "subnormal_in" in tags_a & tags_b:
        tags.add("subnormal_pair")
        if (exact >> fmt.frac_w) & fmt.exp_max:
            tags.add("subnormal_carry")
    return (other if fmt is F32 else exact), tags | tags_a | tags_b


def vectors(rng, fmt, stats, scale):
    pairs = lane_pairs(rng, fmt, scale)
    rng.shuffle(pairs)
    while len(pairs) % fmt.lanes:
        pairs.append(("random", rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)))
    out = []
    for start in range(0, len(pairs), fmt.lanes):
        chunk = pairs[start:start + fmt.lanes]
        results = []
        for name, a, b in chunk:
            result, tags = expected_lane(fmt, a, b, stats)
            results.append(result)
            stats.groups[(fmt.name, name)] += 1
            for tag in tags:
                stats.tags[(fmt.name, tag)] += 1
        line = pack_line(fmt, [a for _, a, _ in chunk])
        operand = pack_line(fmt, [b for _, _, b in chunk])
        out.append((fmt, line, operand, pack_line(fmt, results)))
    return out


def rotated_vectors(rng, fmt, stats):
    """Each special lane pair walked through every lane position."""
    neg_zero = fmt.pack(1, 0, 0)
    ones = (1 << fmt.width) - 1
    specials = [(value_of_class(rng, fmt, "snan", 1), value_of_class(rng, fmt, "normal", 0)),
                (ones, neg_zero), (fmt.pack(0, fmt.exp_max, 0), fmt.pack(1, fmt.exp_max, 0)),
                (neg_zero, neg_zero), (fmt.pack(0, 0, fmt.frac_mask), fmt.pack(0, 0, 1))]
    out = []
    for start in range(fmt.lanes):
        chunk = [("rotated", *specials[(lane + start) % len(specials)]) for lane in range(fmt.lanes)]
        results = []
        for name, a, b in chunk:
            result, tags = expected_lane(fmt, a, b, stats)
            results.append(result)
            stats.groups[(fmt.name, name)] += 1
            for tag in tags:
                stats.tags[(fmt.name, tag)] += 1
        out.append((fmt, pack_line(fmt, [a for _, a, _ in chunk]), pack_line(fmt, [b for _, _, b in chunk]),
                    pack_line(fmt, results)))
    return out


def random_check(rng, count):
    """Exact bfloat16 rounding against the SoftFloat route on random pairs."""
    for i in range(count):
        if i % 2:
            a = rng.getrandbits(16)
            b = rng.getrandbits(16)
        else:
            a = random_finite(rng, BF16)
            exp = (a >> BF16.frac_w) & BF16.exp_max
            b = random_finite(rng, BF16, max(0, exp - 12), min(BF16.exp_max - 1, exp + 12))
        exact = exact_add(BF16, a, b)[0]
        other = canonical(BF16, softfloat_bf16_add(a, b))[0]
        if exact != other:
            raise SystemExit(f"bfloat16 {a:04x} + {b:04x}: exact {exact:04x}, SoftFloat route {other:04x}")


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--scale", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(here, "vec_fp_add_vectors.hex"))
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(args.seed)
    stats = Stats()
    out = (rotated_vectors(rng, F32, stats) + rotated_vectors(rng, BF16, stats) +
           vectors(rng, F32, stats, args.scale) + vectors(rng, BF16, stats, 2 * args.scale))
    random_check(rng, RANDOM_CHECKS)

    digits = LINE_BITS // 4
    path = args.out
    counts = collections.Counter(fmt.name for fmt, _, _, _ in out)
    with open(path, "w") as handle:
        handle.write("// generated by dv/tests/cases/gen_vec_fp_vectors.py"
                     f"{'' if args.seed == SEED and args.scale == 1 else f' --seed {args.seed} --scale {args.scale}'}\n")
        handle.write(f"// vectors: {counts['binary32']} binary32, {counts['bfloat16']} bfloat16\n")
        handle.write(f"// softfloatpy NaN results rewritten to the canonical NaN: {stats.rewritten}\n")
        handle.write(f"// lanes checked against SoftFloat: {stats.checked}, random bfloat16 pairs: "
                     f"{RANDOM_CHECKS}\n")
        for (fmt_name, name), count in sorted(stats.groups.items()):
            handle.write(f"// lanes {fmt_name:8s} group {name:15s} {count}\n")
        for (fmt_name, tag), count in sorted(stats.tags.items()):
            handle.write(f"// lanes {fmt_name:8s} class {tag:15s} {count}\n")
        for fmt, line, operand, expected in out:
            handle.write(f"{int(fmt is BF16)} {line:0{digits}x} {operand:0{digits}x} {expected:0{digits}x}\n")
    print(f"wrote {path}: {counts['binary32']} binary32 and {counts['bfloat16']} bfloat16 vectors, "
          f"{stats.checked} lanes and {RANDOM_CHECKS} random bfloat16 pairs agree with SoftFloat, "
          f"{stats.rewritten} NaN results rewritten")
    return 0


if __name__ == "__main__":
    sys.exit(main())
