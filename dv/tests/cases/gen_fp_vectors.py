#!/usr/bin/env python3
# ============================================================================
# gen_fp_vectors.py : FP32 and FP64 adder test vectors from softfloatpy
# ============================================================================
"""Write fp_add_vectors.hex beside this script.

Each vector line holds, in hex and separated by spaces:
chain double a b result

chain is 0 for an independent add. Lines with chain 1, 2 or 3 form three
accumulations, in order, where a is the previous result of the same chain
(the start value on its first line). double is 1 for FP64 and 0 for FP32,
whose values sit in the low 32 bits.

Expected results come from softfloatpy (Berkeley SoftFloat) with round to
nearest-even. The engine follows the RISC-V rule that every NaN result is
the canonical quiet NaN. The build of softfloatpy checked here already
returns that NaN, but the rule is applied below to every NaN result in any
case, and the number of results it changed is written into the file.
"""
import os
import random
import sys

import softfloatpy as sf

SEED = 20240612
CHAIN_COUNT = 3
CHAIN_LENGTH = 64


# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

class Format:
    def __init__(self, double):
        self.double = double
        self.exp_w = 11 if double else 8
        self.frac_w = 52 if double else 23
        self.width = 1 + self.exp_w + self.frac_w
        self.exp_max = (1 << self.exp_w) - 1
        self.bias = self.exp_max >> 1
        self.qnan = 0x7FF8000000000000 if double else 0x7FC00000
        self.quiet_bit = 1 << (self.frac_w - 1)

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def fields(self, value):
        return (value >> (self.width - 1), (value >> self.frac_w) & self.exp_max,
                value & ((1 << self.frac_w) - 1))

    def is_nan(self, value):
        _, exp, frac = self.fields(value)
        return exp == self.exp_max and frac != 0

    def add(self, a, b):
        nbytes = self.width // 8
        kind = sf.Float64 if self.double else sf.Float32
        adder = sf.f64_add if self.double else sf.f32_add
        x = kind.from_bytes(a.to_bytes(nbytes, "big"))
        y = kind.from_bytes(b.to_bytes(nbytes, "big"))
        return int.from_bytes(adder(x, y).to_bytes(), "big")


SINGLE = Format(False)
DOUBLE = Format(True)
CLASSES = ["zero", "subnormal", "normal", "inf", "qnan", "snan"]


def value_of_class(rng, fmt, cls, sign):
    frac_mask = (1 << fmt.frac_w) - 1
    if cls == "zero":
        return fmt.pack(sign, 0, 0)
    if cls == "subnormal":
        frac = rng.choice([1, frac_mask, fmt.quiet_bit, rng.randrange(1, frac_mask + 1)])
        return fmt.pack(sign, 0, frac)
    if cls == "normal":
        exp = rng.choice([1, fmt.exp_max - 1, fmt.bias, rng.randrange(1, fmt.exp_max)])
        return fmt.pack(sign, exp, rng.getrandbits(fmt.frac_w))
    if cls == "inf":
        return fmt.pack(sign, fmt.exp_max, 0)
    if cls == "qnan":
        return fmt.pack(sign, fmt.exp_max, fmt.quiet_bit | rng.getrandbits(fmt.frac_w - 1))
    payload = rng.randrange(1, fmt.quiet_bit)
    return fmt.pack(sign, fmt.exp_max, payload)


def random_finite(rng, fmt, exp_low=0, exp_high=None):
    exp_high = fmt.exp_max - 1 if exp_high is None else exp_high
    return fmt.pack(rng.getrandbits(1), rng.randint(exp_low, exp_high), rng.getrandbits(fmt.frac_w))


# ----------------------------------------------------------------------------
# Operand groups
# ----------------------------------------------------------------------------

def class_pairs(rng, fmt):
    out = []
    for cls_a in CLASSES:
        for cls_b in CLASSES:
            for sign_a in (0, 1):
                for sign_b in (0, 1):
                    for _ in range(2):
                        out.append((value_of_class(rng, fmt, cls_a, sign_a), value_of_class(rng, fmt, cls_b, sign_b)))
    return out


def random_pairs(rng, fmt, count):
    out = []
    for i in range(count):
        if i % 2:
            out.append((rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)))
        else:
            a = random_finite(rng, fmt)
            exp = (a >> fmt.frac_w) & fmt.exp_max
            low = max(0, exp - fmt.frac_w - 4)
            high = min(fmt.exp_max - 1, exp + fmt.frac_w + 4)
            out.append((a, random_finite(rng, fmt, low, high)))
    return out


def cancellation_pairs(rng, fmt, count):
    out = []
    for _ in range(count):
        a = random_finite(rng, fmt, 1)
        sign, exp, frac = fmt.fields(a)
        roll = rng.random()
        if roll < 0.4:
            other = frac ^ rng.getrandbits(rng.randint(1, 6))
            b = fmt.pack(sign ^ 1, exp, other)
        elif roll < 0.8 and exp > 1:
            b = fmt.pack(sign ^ 1, exp - 1, rng.getrandbits(fmt.frac_w) | ((1 << fmt.frac_w) - (1 << 3)))
        else:
            b = fmt.pack(sign ^ 1, exp, rng.getrandbits(fmt.frac_w))
        out.append((a, b) if rng.random() < 0.5 else (b, a))
    return out


def carry_pairs(rng, fmt, count):
    out = []
    frac_mask = (1 << fmt.frac_w) - 1
    for _ in range(count):
        sign = rng.getrandbits(1)
        exp = rng.randint(1, fmt.exp_max - 2)
        a = fmt.pack(sign, exp, frac_mask ^ rng.getrandbits(rng.randint(0, 4)))
        shift = rng.randint(0, fmt.frac_w + 3)
        b = fmt.pack(sign, max(0, exp - shift), rng.getrandbits(fmt.frac_w))
        out.append((a, b) if rng.random() < 0.5 else (b, a))
    return out


def overflow_pairs(rng, fmt, count):
    out = []
    frac_mask = (1 << fmt.frac_w) - 1
    for _ in range(count):
        sign = rng.getrandbits(1)
        a = fmt.pack(sign, fmt.exp_max - 1, frac_mask ^ rng.getrandbits(rng.randint(0, 8)))
        b = fmt.pack(sign, fmt.exp_max - 1 - rng.randint(0, fmt.frac_w + 2), rng.getrandbits(fmt.frac_w))
        if rng.random() < 0.15:
            b ^= 1 << (fmt.width - 1)
        out.append((a, b))
    return out


def subnormal_pairs(rng, fmt, count):
    out = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.35:
            a = value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))
            b = value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))
        elif roll < 0.7:
            sign = rng.getrandbits(1)
            a = fmt.pack(sign, rng.randint(1, 3), rng.getrandbits(fmt.frac_w))
            b = fmt.pack(sign ^ 1, rng.randint(0, 3), rng.getrandbits(fmt.frac_w))
        else:
            a = fmt.pack(rng.getrandbits(1), rng.randint(1, fmt.frac_w), rng.getrandbits(fmt.frac_w))
            b = value_of_class(rng, fmt, "subnormal", rng.getrandbits(1))
        out.append((a, b))
    return out


def zero_sign_pairs(rng, fmt):
    out = []
    for sign_a in (0, 1):
        for sign_b in (0, 1):
            out.append((fmt.pack(sign_a, 0, 0), fmt.pack(sign_b, 0, 0)))
    for _ in range(40):
        a = rng.choice([random_finite(rng, fmt), value_of_class(rng, fmt, "subnormal", 0)])
        out.append((a, a ^ (1 << (fmt.width - 1))))
        out.append((a, fmt.pack(rng.getrandbits(1), 0, 0)))
    return out


def tie_pairs(rng, fmt, count):
    """Smaller operand worth exactly half an ulp, or just either side of it."""
    out = []
    for _ in range(count):
        sign = rng.getrandbits(1)
        exp = rng.randint(fmt.frac_w + 3, fmt.exp_max - 2)
        a = fmt.pack(sign, exp, rng.getrandbits(fmt.frac_w))
        nudge = rng.choice([0, 0, 1, -1])
        b_frac = 0 if nudge >= 0 else (1 << fmt.frac_w) - 1
        b_exp = exp - fmt.frac_w - 1 + min(nudge, 0)
        b = fmt.pack(sign ^ rng.getrandbits(1), b_exp, b_frac | (nudge > 0))
        out.append((a, b) if rng.random() < 0.5 else (b, a))
    return out


def far_pairs(rng, fmt, count):
    out = []
    for _ in range(count):
        a = random_finite(rng, fmt, fmt.frac_w + 8)
        exp = (a >> fmt.frac_w) & fmt.exp_max
        distance = rng.choice([fmt.frac_w, fmt.frac_w + 1, fmt.frac_w + 2, fmt.frac_w + 3, 55, 56, 57, 63, 64,
                               rng.randint(0, exp)])
        b = fmt.pack(rng.getrandbits(1), max(0, exp - distance), rng.getrandbits(fmt.frac_w))
        out.append((a, b) if rng.random() < 0.5 else (b, a))
    return out


def chains(rng):
    """Three accumulations interleaved by the testbench, FP32, FP64, FP32."""
    out = []
    for chain, fmt in enumerate([SINGLE, DOUBLE, SINGLE], start=1):
        total = random_finite(rng, fmt, fmt.bias - 4, fmt.bias + 4)
        for step in range(CHAIN_LENGTH):
            sign, exp, frac = fmt.fields(total)
            if step == CHAIN_LENGTH - 6 and chain == 1:
                addend = value_of_class(rng, fmt, "snan", 0)
            elif step % 9 == 4 and exp not in (0, fmt.exp_max):
                addend = fmt.pack(sign ^ 1, exp, frac ^ rng.getrandbits(4))
            else:
                addend = random_finite(rng, fmt, max(0, exp - 30), min(fmt.exp_max - 1, exp + 2))
            out.append((chain, fmt, total, addend))
            total = canonical(fmt, fmt.add(total, addend))[0]
    return out


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def canonical(fmt, value):
    """RISC-V rule: every NaN result is the canonical quiet NaN."""
    if fmt.is_nan(value) and value != fmt.qnan:
        return fmt.qnan, 1
    return value, 0


def main():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(SEED)
    lines = []
    rewritten = 0
    for fmt in (SINGLE, DOUBLE):
        pairs = (class_pairs(rng, fmt) + random_pairs(rng, fmt, 600) + cancellation_pairs(rng, fmt, 250) +
                 carry_pairs(rng, fmt, 150) + overflow_pairs(rng, fmt, 150) + subnormal_pairs(rng, fmt, 150) +
                 zero_sign_pairs(rng, fmt) + tie_pairs(rng, fmt, 150) + far_pairs(rng, fmt, 150))
        for a, b in pairs:
            result, changed = canonical(fmt, fmt.add(a, b))
            rewritten += changed
            lines.append(f"0 {int(fmt.double)} {a:016x} {b:016x} {result:016x}")
    for chain, fmt, a, b in chains(rng):
        result, changed = canonical(fmt, fmt.add(a, b))
        rewritten += changed
        lines.append(f"{chain} {int(fmt.double)} {a:016x} {b:016x} {result:016x}")

    here = os.path.dirname(os.path.abspath(__file__))
    path = os.path.join(here, "fp_add_vectors.hex")
    with open(path, "w") as handle:
        handle.write("// generated by dv/tests/cases/gen_fp_vectors.py\n")
        handle.write(f"// softfloatpy NaN results rewritten to the canonical NaN: {rewritten}\n")
        handle.write("\n".join(lines) + "\n")
    print(f"wrote {path}: {len(lines)} vectors, {rewritten} NaN results rewritten")
    return 0


if __name__ == "__main__":
    sys.exit(main())
