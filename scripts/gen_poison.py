#!/usr/bin/env python3
# ============================================================================
# gen_poison.py : poison pattern search and constant table
# ============================================================================
"""Usage: gen_poison.py [--check] [OUT]

Searches the three poison shares and writes them, with the codeword and line
patterns built from them, to OUT (rtl/include/snd_poison.vh by default).
With --check the table is built again and compared with OUT, which is left
unchanged. The run exits 1 when no pattern is found, when the pattern fails
a check, or when --check finds OUT different.
"""
import os
import random
import sys

import numpy

SEED = 20240607

# Line checks tried per device choice before the next choice is taken
LEAF_LIMIT = 10000

# ----------------------------------------------------------------------------
# Code and layout
# ----------------------------------------------------------------------------

PRIM = 0x11D
DEVICES = 10
DATA_DEVICES = 8
CODEWORDS = 8
BEATS = 16
BEAT_W = 40
BEAT_DATA_W = 32
NIBBLE_W = 4
X8_DEVICES = 5

DEC_CLEAN = 0
DEC_CORRECTED = 1
DEC_UE = 2
DEC_POISON = 3

EXP = [0] * 255
LOG = [0] * 256
value = 1
for power in range(255):
    EXP[power] = value
    LOG[value] = power
    value <<= 1
    if value & 0x100:
        value ^= PRIM
del value, power


def alpha_pow(n):
    return EXP[n % 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[(LOG[a] + LOG[b]) % 255]


def gf_div(a, b):
    if a == 0:
        return 0
    return EXP[(LOG[a] - LOG[b]) % 255]


def position(device):
    return DEVICES - 1 - device


def x8_device(device):
    return device // 2


def dq_mask(dqs):
    """Symbol bits of a set of DQs: DQ q holds bits q and q+4."""
    return dqs | (dqs << NIBBLE_W)


POISON_K = [alpha_pow(j) ^ alpha_pow(j + 1) for j in range(CODEWORDS)]
SINGLE_DQ = sorted({dq_mask(1 << q) & pick for q in range(NIBBLE_W) for pick in (0x0F, 0xF0, 0xFF)})
assert SINGLE_DQ == [0x01, 0x02, 0x04, 0x08, 0x10, 0x11, 0x20, 0x22, 0x40, 0x44, 0x80, 0x88]

# ----------------------------------------------------------------------------
# Search
# ----------------------------------------------------------------------------


def device_choices():
    """Two data devices and one check device, each in its own x8 device."""
    for first in range(DATA_DEVICES):
        for second in range(first + 1, DATA_DEVICES):
            for check in (8, 9):
                if len({x8_device(first), x8_device(second), x8_device(check)}) == 3:
                    yield (first, second, check)


def codeword_shares(devices, j, first_share):
    """The other two shares of codeword j for S0 = K_j and S1 = 0."""
    weights = [alpha_pow(position(device)) for device in devices]
    rest_s0 = POISON_K[j] ^ first_share
    rest_s1 = gf_mul(first_share, weights[0])
    second = gf_div(rest_s1 ^ gf_mul(rest_s0, weights[2]), weights[1] ^ weights[2])
    return (first_share, second, rest_s0 ^ second)


def locates(s0, s1):
    return s0 != 0 and s1 != 0 and any(s1 == gf_mul(s0, alpha_pow(p)) for p in range(DEVICES))


def marked_accepts(j, p, pm):
    """The one error value on position p that a mark on pm accepts in a poisoned codeword j."""
    return gf_div(gf_mul(POISON_K[j], alpha_pow(pm)), alpha_pow(p) ^ alpha_pow(pm))


def codeword_ok(devices, j, shares):
    if 0 in shares:
        return False
    for device, share in zip(devices, shares):
        p = position(device)
        if locates(POISON_K[j] ^ share, gf_mul(share, alpha_pow(p))):
            return False
        if any(share == marked_accepts(j, p, pm) for pm in range(DEVICES) if pm != p):
            return False
    return True


def line_ok(devices, columns):
    """Stuck DQs of a share's device on repeated-data lines.

    The stuck error of a share's nibble in codeword j is d ^ (share_j & mask),
    with d the same in every codeword. The other nibble of its x8 device has
    no share, so its error u is also the same in every codeword. All codewords
    then pass for a position q other than the share's own exactly when
    (share_j & mask) ^ K_j * alpha^q / (alpha^p + alpha^q) is the same for
    every j. A pattern for which that tuple is never constant fails no stuck
    subset of the x4 device or of its x8 device, with or without a mark.
    """
    for index, device in enumerate(devices):
        p = position(device)
        share = [column[index] for column in columns]
        for dqs in range(1, 16):
            mask = dq_mask(dqs)
            for q in range(DEVICES):
                if q == p:
                    continue
                ratio = gf_div(alpha_pow(q), alpha_pow(p) ^ alpha_pow(q))
                tuple_q = {(share[j] & mask) ^ gf_mul(ratio, POISON_K[j]) for j in range(CODEWORDS)}
                if len(tuple_q) == 1:
                    return False
    return True


def search():
    rng = random.Random(SEED)
    for devices in device_choices():
        candidates = []
        for j in range(CODEWORDS):
            order = list(range(1, 256))
            rng.shuffle(order)
            shares = [codeword_shares(devices, j, first) for first in order]
            candidates.append([column for column in shares if codeword_ok(devices, j, column)])
        if not all(candidates):
            continue

        # Depth first over codewords, the line check at the leaves
        picks = [0] * CODEWORDS
        depth = 0
        leaves = 0
        while depth >= 0 and leaves < LEAF_LIMIT:
            if picks[depth] == len(candidates[depth]):
                picks[depth] = 0
                depth -= 1
                if depth >= 0:
                    picks[depth] += 1
                continue
            if depth < CODEWORDS - 1:
                depth += 1
                continue
            columns = [candidates[j][picks[j]] for j in range(CODEWORDS)]
            leaves += 1
            if line_ok(devices, columns):
                shares = {device: [column[index] for column in columns] for index, device in enumerate(devices)}
                return devices, shares
            picks[depth] += 1
    return None, None


# ----------------------------------------------------------------------------
# Patterns
# ----------------------------------------------------------------------------


def codeword_pattern(shares):
    """Shares placed at their devices: symbol j is beat 2j+1 over beat 2j."""
    word = 0
    for device, share in shares.items():
        for j in range(CODEWORDS):
            word |= (share[j] & 0xF) << (BEAT_W * (2 * j) + NIBBLE_W * device)
            word |= (share[j] >> NIBBLE_W) << (BEAT_W * (2 * j + 1) + NIBBLE_W * device)
    return word


def line_pattern(word):
    """Data devices of a codeword: line bits [32b+31:32b] are codeword bits [40b+31:40b]."""
    line = 0
    for beat in range(BEATS):
        line |= ((word >> (BEAT_W * beat)) & ((1 << BEAT_DATA_W) - 1)) << (BEAT_DATA_W * beat)
    return line


def encode(line_bytes):
    """Codeword of a 64-byte line without poison, by S0 = S1 = 0."""
    word = 0
    for n, byte in enumerate(line_bytes):
        word |= byte << (BEAT_W * (n // 4) + 8 * (n % 4))
    symbols = codeword_symbols(word)
    inverse = gf_div(1, 1 ^ alpha_pow(1))
    for j in range(CODEWORDS):
        total = 0
        weighted = 0
        for k in range(DATA_DEVICES):
            total ^= symbols[j][k]
            weighted ^= gf_mul(symbols[j][k], alpha_pow(position(k)))
        check8 = gf_mul(total ^ weighted, inverse)
        check9 = total ^ check8
        for device, symbol in ((8, check8), (9, check9)):
            word |= (symbol & 0xF) << (BEAT_W * (2 * j) + NIBBLE_W * device)
            word |= (symbol >> NIBBLE_W) << (BEAT_W * (2 * j + 1) + NIBBLE_W * device)
    return word


def codeword_symbols(word):
    symbols = []
    for j in range(CODEWORDS):
        row = []
        for k in range(DEVICES):
            low = (word >> (BEAT_W * (2 * j) + NIBBLE_W * k)) & 0xF
            high = (word >> (BEAT_W * (2 * j + 1) + NIBBLE_W * k)) & 0xF
            row.append((high << NIBBLE_W) | low)
        symbols.append(row)
    return symbols


# ----------------------------------------------------------------------------
# Decoder rules, on many lines at once
# ----------------------------------------------------------------------------

MUL = numpy.array([[gf_mul(a, b) for b in range(256)] for a in range(256)], dtype=numpy.uint8)
DIV = numpy.array([[gf_div(a, b) if b else 0 for b in range(256)] for a in range(256)], dtype=numpy.uint8)
K_ROW = numpy.array(POISON_K, dtype=numpy.uint8)
SINGLE_DQ_TABLE = numpy.zeros(256, dtype=bool)
SINGLE_DQ_TABLE[SINGLE_DQ] = True


def decode_status(s0, s1, mark, x8):
    """Line status from syndrome arrays of shape (lines, 8); mark is a device or None."""
    clean = (s0 == 0) & (s1 == 0)
    if mark is not None:
        weight = alpha_pow(position(mark))
        passing = (s1 == MUL[s0, weight]).all(axis=1)
        poison = ((s0 ^ DIV[s1, weight]) == K_ROW).all(axis=1)
        status = numpy.full(s0.shape[0], DEC_UE, dtype=numpy.uint8)
        status[poison] = DEC_POISON
        status[passing] = DEC_CORRECTED
        status[passing & (s0 == 0).all(axis=1)] = DEC_CLEAN
        return status

    corrected = numpy.zeros(s0.shape[0], dtype=bool)
    for p in range(DEVICES):
        points = (s0 != 0) & (s1 != 0) & (s1 == MUL[s0, alpha_pow(p)])
        corrected |= (clean | points).all(axis=1)
    if x8:
        lone = (~clean).sum(axis=1) == 1
        lone_s0 = numpy.where(clean, 0, s0).max(axis=1)
        corrected &= ~lone | SINGLE_DQ_TABLE[lone_s0]
    status = numpy.full(s0.shape[0], DEC_UE, dtype=numpy.uint8)
    status[corrected] = DEC_CORRECTED
    status[((s0 == K_ROW) & (s1 == 0)).all(axis=1)] = DEC_POISON
    status[clean.all(axis=1)] = DEC_CLEAN
    return status


def error_syndromes(errors):
    """Syndromes of a poisoned line plus errors {device: array (lines, 8)}."""
    count = next(iter(errors.values())).shape[0]
    s0 = numpy.tile(K_ROW, (count, 1))
    s1 = numpy.zeros((count, CODEWORDS), dtype=numpy.uint8)
    for device, error in errors.items():
        s0 ^= error
        s1 ^= MUL[error, alpha_pow(position(device))]
    return s0, s1


def all_failures(s0, s1):
    """Decodes under no mark and every mark, in both modes, that are CLEAN or CORRECTED."""
    failures = 0
    for x8 in (False, True):
        for mark in [None] + list(range(DEVICES)):
            status = decode_status(s0, s1, mark, x8)
            failures += int(((status == DEC_CLEAN) | (status == DEC_CORRECTED)).sum())
    return failures


# ----------------------------------------------------------------------------
# Checks of the chosen pattern
# ----------------------------------------------------------------------------


def nibble_errors(share):
    """Distinct error tuples of one nibble with DQ subsets stuck, at each level.

    On a repeated-data line the nibble holds one clean symbol c in every
    codeword and stores c ^ share_j. All 256 values of c are taken.
    """
    by_level = []
    for level in (0, 1):
        found = {(0,) * CODEWORDS}
        for dqs in range(1, 16):
            mask = dq_mask(dqs)
            for clean in range(256):
                stored = [clean ^ share[j] for j in range(CODEWORDS)]
                stuck = [mask | (value & ~mask) if level else value & ~mask for value in stored]
                found.add(tuple(a ^ b for a, b in zip(stored, stuck)))
        by_level.append(numpy.array(sorted(found), dtype=numpy.uint8))
    return by_level


def check_pattern(devices, shares):
    errors = []
    zero = [0] * CODEWORDS

    # Signature
    for j in range(CODEWORDS):
        s0 = 0
        s1 = 0
        for device, share in shares.items():
            s0 ^= share[j]
            s1 ^= gf_mul(share[j], alpha_pow(position(device)))
        if (s0, s1) != (POISON_K[j], 0):
            errors.append(f"codeword {j}: S0 {s0:02x} S1 {s1:02x}, not the signature")

    # Per codeword conditions
    for j in range(CODEWORDS):
        if not codeword_ok(devices, j, [shares[device][j] for device in devices]):
            errors.append(f"codeword {j}: a lost share points at a position, or a mark accepts a share")

    # x4 devices: every DQ subset of one device stuck, at each level
    x4_decodes = 0
    for device in range(DEVICES):
        for error in nibble_errors(shares.get(device, zero)):
            s0, s1 = error_syndromes({device: error})
            failed = all_failures(s0, s1)
            x4_decodes += 22 * error.shape[0]
            if failed:
                errors.append(f"x4 device {device}: {failed} stuck decodes CLEAN or CORRECTED")

    # x8 devices: every DQ subset of both nibbles stuck, at each level
    x8_decodes = 0
    for x8 in range(X8_DEVICES):
        low = 2 * x8
        high = low + 1
        low_errors = nibble_errors(shares.get(low, zero))
        high_errors = nibble_errors(shares.get(high, zero))
        for level in (0, 1):
            count_low = low_errors[level].shape[0]
            count_high = high_errors[level].shape[0]
            s0, s1 = error_syndromes({
                low: numpy.repeat(low_errors[level], count_high, axis=0),
                high: numpy.tile(high_errors[level], (count_low, 1)),
            })
            failed = all_failures(s0, s1)
            x8_decodes += 22 * s0.shape[0]
            if failed:
                errors.append(f"x8 device {x8} at {level}: {failed} stuck decodes CLEAN or CORRECTED")
    return errors, x4_decodes, x8_decodes


def word_syndromes(words):
    """Syndrome arrays of whole 640-bit codewords."""
    s0 = numpy.zeros((len(words), CODEWORDS), dtype=numpy.uint8)
    s1 = numpy.zeros((len(words), CODEWORDS), dtype=numpy.uint8)
    for row, word in enumerate(words):
        for j, symbols in enumerate(codeword_symbols(word)):
            for k in range(DEVICES):
                s0[row, j] ^= symbols[k]
                s1[row, j] ^= gf_mul(symbols[k], alpha_pow(position(k)))
    return s0, s1


def check_codewords(word_pattern, line):
    """Whole codewords of repeated-data lines with x8 DQ subsets stuck."""
    errors = []
    rng = random.Random(SEED + 1)
    message = [rng.randrange(256) for _ in range(4)]
    lines = [[0x00] * 64, [0xFF] * 64, message * 16]
    for line_bytes in lines:
        clean = encode(line_bytes)
        stored = clean ^ word_pattern
        if line_pattern(stored) ^ line != line_pattern(clean):
            errors.append("the line pattern does not remove the data shares")
        s0, s1 = word_syndromes([stored])
        for x8_mode in (False, True):
            if decode_status(s0, s1, None, x8_mode)[0] != DEC_POISON:
                errors.append(f"line {line_bytes[:4]}: the poisoned line does not decode as POISON")

        received = []
        for x8 in range(X8_DEVICES):
            for dqs in range(1, 256):
                mask = 0
                for beat in range(BEATS):
                    mask |= dqs << (BEAT_W * beat + 2 * NIBBLE_W * x8)
                received.append(stored & ~mask)
                received.append(stored | mask)
        failed = all_failures(*word_syndromes(received))
        if failed:
            errors.append(f"line {line_bytes[:4]}: {failed} stuck decodes CLEAN or CORRECTED")
    return errors


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------


def rule(text):
    bar = "// " + "=" * 76
    return [bar, f"// {text}", bar]


def table_text(devices, shares, word, line):
    names = ("A", "B", "C")
    out = rule("snd_poison.vh : poison pattern shares")
    out += ["", "// Generated by scripts/gen_poison.py. Do not edit by hand.", ""]

    out += ["// Share devices, x4 numbering"]
    for name, device in zip(names, devices):
        out.append(f"localparam [3:0]  POISON_DEVICE_{name} = 4'd{device};")
    out += ["", "// Byte j of a share is added to the device's symbol in codeword j"]
    for name, device in zip(names, devices):
        value = sum(byte << (8 * j) for j, byte in enumerate(shares[device]))
        out.append(f"localparam [63:0] POISON_SHARE_{name}  = 64'h{value:016x};")
    k_value = sum(byte << (8 * j) for j, byte in enumerate(POISON_K))
    out.append(f"localparam [63:0] POISON_S0       = 64'h{k_value:016x};")

    out += ["", "// All three shares in codeword layout, beat 15 first"]
    out.append("localparam [CW_W-1:0] POISON_CODEWORD = {")
    for beat in reversed(range(BEATS)):
        value = (word >> (BEAT_W * beat)) & ((1 << BEAT_W) - 1)
        out.append(f"  40'h{value:010x}{',' if beat else ''}")
    out.append("};")

    out += ["", "// Data device shares in line layout, beat 15 first"]
    out.append("localparam [LINE_W-1:0] POISON_LINE = {")
    for beat in reversed(range(BEATS)):
        value = (line >> (BEAT_DATA_W * beat)) & ((1 << BEAT_DATA_W) - 1)
        out.append(f"  32'h{value:08x}{',' if beat else ''}")
    out.append("};")
    return "\n".join(out) + "\n"


def main(argv):
    check_only = "--check" in argv
    paths = [word for word in argv if word != "--check"]
    if len(paths) > 1 or any(word.startswith("-") for word in paths):
        print(__doc__.strip())
        return 1
    here = os.path.dirname(os.path.abspath(__file__))
    out_path = paths[0] if paths else os.path.join(here, "..", "rtl", "include", "snd_poison.vh")

    devices, shares = search()
    if devices is None:
        print("gen_poison: no pattern meets the conditions")
        return 1
    word = codeword_pattern(shares)
    line = line_pattern(word)

    errors, x4_decodes, x8_decodes = check_pattern(devices, shares)
    errors += check_codewords(word, line)
    for error in errors:
        print(f"gen_poison: {error}")
    if errors:
        return 1

    print(f"gen_poison: shares on x4 devices {devices[0]}, {devices[1]} and {devices[2]}")
    for device in devices:
        print(f"  device {device}: " + " ".join(f"{byte:02X}" for byte in shares[device]))
    print(f"gen_poison: {x4_decodes} x4 and {x8_decodes} x8 stuck decodes, none CLEAN or CORRECTED")

    text = table_text(devices, shares, word, line)
    if check_only:
        try:
            with open(out_path) as handle:
                current = handle.read()
        except OSError as error:
            print(f"gen_poison: cannot read {out_path}: {error}")
            return 1
        if current != text:
            print(f"gen_poison: {out_path} differs from the generated table")
            return 1
        print(f"gen_poison: {out_path} is up to date")
        return 0
    with open(out_path, "w") as handle:
        handle.write(text)
    print(f"gen_poison: wrote {out_path}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
