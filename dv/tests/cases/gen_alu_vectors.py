#!/usr/bin/env python3
# ============================================================================
# gen_alu_vectors.py : integer atomic ALU test vectors
# ============================================================================
"""Write alu_vectors.hex beside this script.

Each vector line holds, in hex and separated by spaces:
op size old_value operand0 operand1 result write

The expected values come from the reference model below, written from the
atomic op list of the specification. Operands carry random bits above the
size, which the unit must ignore.
"""
import os
import random
import sys

# ----------------------------------------------------------------------------
# Op codes and sizes
# ----------------------------------------------------------------------------

OP_SWAP, OP_ADD, OP_AND, OP_OR, OP_XOR = 0, 1, 2, 3, 4
OP_MIN, OP_MAX, OP_MINU, OP_MAXU, OP_CAS, OP_FADD = 5, 6, 7, 8, 9, 10
INT_OPS = [OP_SWAP, OP_ADD, OP_AND, OP_OR, OP_XOR, OP_MIN, OP_MAX, OP_MINU, OP_MAXU, OP_CAS]
LEGAL_SIZES = [2, 3, 4]
ILLEGAL_SIZES = [0, 1, 5, 6, 7]
FULL_BITS = 128
SEED = 20240611
VECTOR_COUNT = 1600


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def alu_model(op, size, old, operand0, operand1):
    """Return (result, write) for one op on right-aligned values."""
    if size not in LEGAL_SIZES:
        return old, 0
    bits = 8 << size
    mask = (1 << bits) - 1
    a = old & mask
    b = operand0 & mask
    if op == OP_SWAP:
        return b, 1
    if op == OP_ADD:
        return (a + b) & mask, 1
    if op == OP_AND:
        return a & b, 1
    if op == OP_OR:
        return a | b, 1
    if op == OP_XOR:
        return a ^ b, 1
    if op in (OP_MIN, OP_MAX):
        pick_min = min(to_signed(a, bits), to_signed(b, bits)) & mask
        pick_max = max(to_signed(a, bits), to_signed(b, bits)) & mask
        return (pick_min if op == OP_MIN else pick_max), 1
    if op == OP_MINU:
        return min(a, b), 1
    if op == OP_MAXU:
        return max(a, b), 1
    if op == OP_CAS:
        if a == b:
            return operand1 & mask, 1
        return a, 0
    # FADD belongs to the FP adder; 11 to 15 are illegal
    return a, 0


# ----------------------------------------------------------------------------
# Operand choice
# ----------------------------------------------------------------------------

def edge_values(bits):
    top = 1 << (bits - 1)
    mask = (1 << bits) - 1
    return [0, 1, 2, mask, mask - 1, top, top - 1, top + 1, 0x7F, 0x80, 0xFFFFFFFF, 0x80000000,
            0x7FFFFFFF, 0x100000000, 0xFFFFFFFFFFFFFFFF, 1 << 63, (1 << 63) - 1, 1 << 64]


def pick(rng, bits):
    """A value at the size with random upper garbage."""
    mask = (1 << bits) - 1
    roll = rng.random()
    if roll < 0.35:
        value = rng.choice(edge_values(bits)) & mask
    elif roll < 0.5:
        value = (mask >> rng.randrange(bits)) ^ (mask if rng.random() < 0.5 else 0)
    else:
        value = rng.getrandbits(bits)
    return value | (rng.getrandbits(FULL_BITS) & ~mask & ((1 << FULL_BITS) - 1))


def vectors(rng):
    out = []

    # Every op on every size, edge operands against each other
    for op in range(16):
        for size in LEGAL_SIZES:
            bits = 8 << size
            mask = (1 << bits) - 1
            for old in edge_values(bits)[:8]:
                operand0 = rng.choice(edge_values(bits)) & mask
                out.append((op, size, old | (rng.getrandbits(FULL_BITS) & ~mask), operand0, pick(rng, bits)))
        for size in ILLEGAL_SIZES:
            out.append((op, size, rng.getrandbits(FULL_BITS), rng.getrandbits(FULL_BITS),
                        rng.getrandbits(FULL_BITS)))

    # CAS that matches at the size but differs above it, and equal compares
    for size in LEGAL_SIZES:
        bits = 8 << size
        mask = (1 << bits) - 1
        for _ in range(24):
            low = pick(rng, bits) & mask
            old = low | (rng.getrandbits(FULL_BITS) & ~mask)
            operand0 = low | (rng.getrandbits(FULL_BITS) & ~mask)
            op = rng.choice([OP_CAS, OP_MIN, OP_MAX, OP_MINU, OP_MAXU])
            out.append((op, size, old, operand0, pick(rng, bits)))

    # Carries across bits 31, 63 and 127 that must not leak into the result
    for size in LEGAL_SIZES:
        bits = 8 << size
        mask = (1 << bits) - 1
        for _ in range(24):
            old = mask - rng.getrandbits(8)
            operand0 = rng.getrandbits(9)
            op = rng.choice([OP_ADD, OP_MIN, OP_MAX, OP_MINU, OP_MAXU])
            out.append((op, size, old | (rng.getrandbits(FULL_BITS) & ~mask),
                        operand0 | (rng.getrandbits(FULL_BITS) & ~mask), pick(rng, bits)))

    # Random fill, legal ops mostly
    while len(out) < VECTOR_COUNT:
        op = rng.choice(INT_OPS) if rng.random() < 0.9 else rng.randrange(16)
        size = rng.choice(LEGAL_SIZES)
        bits = 8 << size
        old = pick(rng, bits)
        operand0 = old if (op == OP_CAS and rng.random() < 0.4) else pick(rng, bits)
        out.append((op, size, old, operand0, pick(rng, bits)))
    return out


def main():
    rng = random.Random(SEED)
    here = os.path.dirname(os.path.abspath(__file__))
    path = os.path.join(here, "alu_vectors.hex")
    with open(path, "w") as handle:
        handle.write("// generated by dv/tests/cases/gen_alu_vectors.py\n")
        for op, size, old, operand0, operand1 in vectors(rng):
            result, write = alu_model(op, size, old, operand0, operand1)
            handle.write(f"{op:x} {size:x} {old:032x} {operand0:032x} {operand1:032x} {result:032x} {write:x}\n")
    print(f"wrote {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
