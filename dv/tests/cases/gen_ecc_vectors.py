#!/usr/bin/env python3
# ============================================================================
# gen_ecc_vectors.py : chipkill encoder and decoder test vectors
# ============================================================================
#
# The code is reproduced by two libraries, which must agree on every
# codeword written here:
#
#   reedsolo 1.7.0
#     reedsolo.RSCodec(nsym=2, nsize=10, fcr=0, prim=0x11d, generator=2, c_exp=8)
#     message = symbols of devices 0..7 of one codeword, and the encoded
#     codeword is the ten device symbols in device order 0..9.
#
#   galois 0.4.12
#     GF = galois.GF(2**8, irreducible_poly=0x11d, primitive_element=2)
#     galois.ReedSolomon(255, 253, field=GF, alpha=GF(2), c=0)
#     used as the shortened (10, 8) code by encoding 8-symbol messages.
#     ReedSolomon(10, 8, ...) itself is refused by galois, because the
#     generator x^2 + 3x + 2 does not divide x^10 - 1.
#
# Device k is the coefficient of x^(9-k) in every codeword.
#
# Output files, one vector per line after a first line naming this script:
#   ecc_encode_vectors.hex  poison line codeword
#   ecc_decode_vectors.hex  class mark codeword status device marked line
# mark is {valid, 4-bit device}; line and codeword are the 512-bit and
# 640-bit buses as hex, most significant digit first.
#
# The poison shares are checked against the constraints below and against
# rtl/include/snd_ecc.vh before any vector is written.

import os
import random
import re
import sys

import galois
import numpy
import reedsolo

SEED = 20240607

# ----------------------------------------------------------------------------
# Code and layout constants
# ----------------------------------------------------------------------------

PRIM = 0x11D
DEVICES = 10
DATA_DEVICES = 8
CODEWORDS = 8
BEAT_W = 40

DEC_CLEAN = 0
DEC_CORRECTED = 1
DEC_UE = 2
DEC_POISON = 3

CLASSES = {
    "clean": 0x00,
    "single_bit": 0x01,
    "single_device": 0x02,
    "two_devices": 0x03,
    "marked_clean": 0x04,
    "marked_error": 0x05,
    "marked_plus_symbol": 0x06,
    "marked_other_device": 0x07,
    "poison": 0x08,
    "poison_marked": 0x09,
    "poison_uniform": 0x0A,
    "poison_uniform_marked": 0x0B,
    "poison_review": 0x0C,
    "poison_alias": 0x0D,
    "mark_out_of_range": 0x0E,
    "two_devices_equal": 0x0F,
    "poison_two_devices": 0x10,
    "poison_stuck": 0x11,
    "poison_stuck_marked": 0x12,
    "poison_share_lost": 0x13,
}

GF = galois.GF(2**8, irreducible_poly=PRIM, primitive_element=2)
GALOIS_RS = galois.ReedSolomon(255, 253, field=GF, alpha=GF(2), c=0)
REEDSOLO_RS = reedsolo.RSCodec(nsym=2, nsize=10, fcr=0, prim=PRIM, generator=2, c_exp=8)
ALPHA = GF(2)


# Integer tables taken from galois once, because field objects are slow
EXP = [int(ALPHA**n) for n in range(255)]
LOG = {value: n for n, value in enumerate(EXP)}
assert len(LOG) == 255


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
    return 9 - device


# ----------------------------------------------------------------------------
# Poison pattern
# ----------------------------------------------------------------------------

# Shares added to devices 0, 8 and 9 of codeword j. Together they give
# S0 = K_j = alpha^j + alpha^(j+1) and S1 = 0. A pattern on two devices loses
# poison when one of them returns its unpoisoned symbol, as a check device
# stuck at 0 does on zeroed memory, so the pattern is spread over three.
POISON_SHARES = {
    0: [0x06, 0x14, 0x19, 0x01, 0x5B, 0xEA, 0x08, 0x61],
    8: [0x77, 0x2B, 0x23, 0xEA, 0xCC, 0xCD, 0x03, 0x51],
    9: [0x72, 0x39, 0x36, 0xF3, 0xA7, 0x47, 0xCB, 0xAD],
}
POISON_K = [alpha_pow(j) ^ alpha_pow(j + 1) for j in range(CODEWORDS)]

# The pattern it replaces, kept to show that the stuck classes catch it
OLD_POISON_SHARES = {
    8: [alpha_pow(j) for j in range(CODEWORDS)],
    9: [alpha_pow(j + 1) for j in range(CODEWORDS)],
}

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------


def line_to_symbols(line):
    """64 line bytes to symbols[j][k] of the data devices."""
    nibbles = [[0] * DEVICES for _ in range(16)]
    for n, byte in enumerate(line):
        beat = n // 4
        device = 2 * (n % 4)
        nibbles[beat][device] = byte & 0xF
        nibbles[beat][device + 1] = byte >> 4
    return [[(nibbles[2 * j + 1][k] << 4) | nibbles[2 * j][k] for k in range(DATA_DEVICES)]
            for j in range(CODEWORDS)]


def symbols_to_line(symbols):
    line = [0] * 64
    for j in range(CODEWORDS):
        for k in range(DATA_DEVICES):
            for half, beat in ((0, 2 * j), (1, 2 * j + 1)):
                nibble = (symbols[j][k] >> (4 * half)) & 0xF
                n = 4 * beat + k // 2
                line[n] |= nibble << (4 * (k % 2))
    return line


def symbols_to_codeword(symbols):
    """symbols[j][k] for all ten devices to the 640-bit integer."""
    word = 0
    for j in range(CODEWORDS):
        for k in range(DEVICES):
            low = symbols[j][k] & 0xF
            high = symbols[j][k] >> 4
            word |= low << (BEAT_W * (2 * j) + 4 * k)
            word |= high << (BEAT_W * (2 * j + 1) + 4 * k)
    return word


def codeword_to_symbols(word):
    symbols = [[0] * DEVICES for _ in range(CODEWORDS)]
    for j in range(CODEWORDS):
        for k in range(DEVICES):
            low = (word >> (BEAT_W * (2 * j) + 4 * k)) & 0xF
            high = (word >> (BEAT_W * (2 * j + 1) + 4 * k)) & 0xF
            symbols[j][k] = (high << 4) | low
    return symbols


def line_to_int(line):
    return int.from_bytes(bytes(line), "little")


def check_layout():
    """The symbol mapping against the bit formula of the layout, bit by bit."""
    for n in range(64):
        for bit in range(8):
            line = [0] * 64
            line[n] = 1 << bit
            symbols = line_to_symbols(line)
            word = symbols_to_codeword([row + [0, 0] for row in symbols])
            device = 2 * (n % 4) + bit // 4
            expected = 1 << (BEAT_W * (n // 4) + 4 * device + bit % 4)
            assert word == expected, (n, bit)
            assert symbols_to_line(symbols) == line
            # Data bits sit in the low 32 bits of each beat in line order
            line_bit = 8 * n + bit
            assert expected == 1 << (BEAT_W * (line_bit // 32) + line_bit % 32)


# ----------------------------------------------------------------------------
# Encoder, by both libraries
# ----------------------------------------------------------------------------


def encode_codeword(message):
    by_reedsolo = list(REEDSOLO_RS.encode(bytes(message)))
    by_galois = [int(x) for x in GALOIS_RS.encode(GF(message))]
    assert by_reedsolo == by_galois, (message, by_reedsolo, by_galois)
    assert by_reedsolo[:DATA_DEVICES] == list(message)
    return by_reedsolo


def encode_line(line, poison, shares=POISON_SHARES):
    symbols = []
    for j, message in enumerate(line_to_symbols(line)):
        codeword = encode_codeword(message)
        if poison:
            for device, share in shares.items():
                codeword[device] ^= share[j]
        symbols.append(codeword)
    return symbols


# ----------------------------------------------------------------------------
# Reference decoder, following the decoder rules of the specification
# ----------------------------------------------------------------------------


def syndromes(codeword, cross_check=True):
    s0 = 0
    s1 = 0
    for k in range(DEVICES):
        s0 ^= codeword[k]
        s1 ^= gf_mul(codeword[k], alpha_pow(position(k)))
    # Cross-check against reedsolo's syndrome routine
    if cross_check:
        by_reedsolo = reedsolo.rs_calc_syndromes(bytearray(codeword), 2, fcr=0, generator=2)
        assert by_reedsolo[1:] == [s0, s1], (codeword, by_reedsolo, s0, s1)
    return s0, s1


def line_status(pairs, mark):
    """Status and device of a line from its syndrome pairs; mark is a device or None."""
    if all(s0 == 0 and s1 == 0 for s0, s1 in pairs):
        return DEC_CLEAN, 0

    if mark is not None:
        factor = alpha_pow(position(mark))
        if all(s1 == gf_mul(s0, factor) for s0, s1 in pairs):
            return DEC_CORRECTED, mark
        if all(s0 ^ gf_div(s1, factor) == POISON_K[j] for j, (s0, s1) in enumerate(pairs)):
            return DEC_POISON, 0
        return DEC_UE, 0

    if all(s0 == POISON_K[j] and s1 == 0 for j, (s0, s1) in enumerate(pairs)):
        return DEC_POISON, 0
    locations = set()
    for s0, s1 in pairs:
        if s0 == 0 and s1 == 0:
            continue
        found = None
        if s0 != 0 and s1 != 0:
            for device in range(DEVICES):
                if s1 == gf_mul(s0, alpha_pow(position(device))):
                    found = device
        locations.add(found)
    if len(locations) == 1 and None not in locations:
        return DEC_CORRECTED, locations.pop()
    return DEC_UE, 0


def decode_line(symbols, mark):
    """Returns status, device, marked, line; mark is a device or None."""
    pairs = [syndromes(codeword) for codeword in symbols]
    status, device = line_status(pairs, mark)
    data = [row[:DATA_DEVICES] for row in symbols]

    # Corrected data, or a recognized poisoned line as stored, without the
    # share on device 0
    if status == DEC_CORRECTED and device < DATA_DEVICES:
        for j, (s0, _) in enumerate(pairs):
            data[j][device] ^= s0
    elif status == DEC_POISON:
        for j in range(CODEWORDS):
            data[j][0] ^= POISON_SHARES[0][j]
    marked = int(status == DEC_CORRECTED and mark is not None)
    return status, device, marked, symbols_to_line(data)


def check_single_symbol(received, original, device):
    """Both libraries must correct one wrong symbol, as error and as erasure."""
    assert GALOIS_RS.detect(GF(received))
    fixed, count = GALOIS_RS.decode(GF(received), output="codeword", errors=True)
    assert [int(x) for x in fixed] == original and count == 1
    erasures = numpy.zeros(DEVICES, dtype=bool)
    erasures[device] = True
    fixed = GALOIS_RS.decode(GF(received), erasures=erasures, output="codeword")
    assert [int(x) for x in fixed] == original
    _, full, _ = REEDSOLO_RS.decode(bytearray(received))
    assert list(full) == original
    _, full, _ = REEDSOLO_RS.decode(bytearray(received), erase_pos=[device], only_erasures=True)
    assert list(full) == original


# ----------------------------------------------------------------------------
# Poison pattern checks
# ----------------------------------------------------------------------------

NOT_CORRECTED = (DEC_POISON, DEC_UE)
MARKS = [None] + list(range(DEVICES))


def stuck_dqs(symbols, device, dqs, level):
    """DQs of one device held at a level in every beat of the line."""
    mask = dqs | (dqs << 4)
    out = [list(row) for row in symbols]
    for j in range(CODEWORDS):
        out[j][device] = (out[j][device] & ~mask & 0xFF) | (mask if level else 0)
    return out


def stuck_data(rng):
    """Lines of repeated data for the stuck-DQ checks; the vector classes take the first three."""
    message = [rng.randrange(256) for _ in range(DATA_DEVICES)]
    repeated = symbols_to_line([message] * CODEWORDS)
    return [[0] * 64, [0xFF] * 64, repeated, [0x55] * 64, [0xA5] * 64]


def locates(s0, s1):
    return s0 != 0 and s1 != 0 and any(s1 == gf_mul(s0, alpha_pow(p)) for p in range(DEVICES))


def read_header_constants(path):
    values = {}
    with open(path) as header:
        for text in header:
            match = re.match(r"\s*localparam\s+\[63:0\]\s+(POISON_\w+)\s*=\s*64'h([0-9a-fA-F_]+)", text)
            if match:
                values[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    return values


def pack(symbols):
    return sum(value << (8 * j) for j, value in enumerate(symbols))


def check_poison_pattern(header_path, data_lines):
    # Signature: S0 = K_j and S1 = 0 in every codeword, K_j distinct
    assert len(set(POISON_K)) == CODEWORDS
    for j in range(CODEWORDS):
        s0 = 0
        s1 = 0
        for device, share in POISON_SHARES.items():
            s0 ^= share[j]
            s1 ^= gf_mul(share[j], alpha_pow(position(device)))
        assert (s0, s1) == (POISON_K[j], 0), j

    # The include file of the RTL holds the same constants
    header = read_header_constants(header_path)
    expected = {f"POISON_DEV{device}": pack(share) for device, share in POISON_SHARES.items()}
    expected["POISON_S0"] = pack(POISON_K)
    for name, value in expected.items():
        assert header.get(name) == value, (name, header.get(name), value)

    # Losing one share leaves no codeword that points at a position, and no
    # share is the error that a mark on another position would accept
    for device, share in POISON_SHARES.items():
        p = position(device)
        for j in range(CODEWORDS):
            assert not locates(POISON_K[j] ^ share[j], gf_mul(share[j], alpha_pow(p))), (device, j)
            for marked in range(DEVICES):
                pm = position(marked)
                if pm != p:
                    accepted = gf_div(gf_mul(POISON_K[j], alpha_pow(pm)), alpha_pow(p) ^ alpha_pow(pm))
                    assert share[j] != accepted, (device, marked, j)

    # Every stuck DQ subset at 0 and at 1 on every device, under every mark
    # or none, leaves a poisoned line POISON or UE. The status follows from
    # the error alone, and on a line that repeats one codeword's data the
    # error depends only on the symbol c that the device holds before
    # poisoning, so all 256 values of c cover every repeated line.
    decodes = 0
    for device in range(DEVICES):
        p = position(device)
        share = POISON_SHARES.get(device, [0] * CODEWORDS)
        errors = set()
        for clean in range(256):
            stored = [clean ^ share[j] for j in range(CODEWORDS)]
            for dqs in range(1, 16):
                mask = dqs | (dqs << 4)
                for level in (0, 1):
                    errors.add(tuple(value & mask if level == 0 else ~value & mask for value in stored))
        for error in errors:
            pairs = [(POISON_K[j] ^ error[j], gf_mul(error[j], alpha_pow(p))) for j in range(CODEWORDS)]
            for mark in MARKS:
                status = line_status(pairs, mark)[0]
                assert status in NOT_CORRECTED, (device, error, mark, status)
                decodes += 1

    # The same through whole codewords on the lines of the stuck classes
    for line in data_lines:
        symbols = encode_line(line, True)
        for device in range(DEVICES):
            for dqs in range(1, 16):
                for level in (0, 1):
                    received = stuck_dqs(symbols, device, dqs, level)
                    pairs = [syndromes(codeword, cross_check=False) for codeword in received]
                    for mark in MARKS:
                        status = line_status(pairs, mark)[0]
                        assert status in NOT_CORRECTED, (line[:4], device, dqs, level, mark, status)
                        decodes += 1

    # The two-device pattern fails this: zero data with device 8 stuck at 0
    # is taken for a correctable error on device 9
    old = stuck_dqs(encode_line([0] * 64, True, OLD_POISON_SHARES), 8, 0xF, 0)
    status, device, _, _ = decode_line(old, None)
    assert (status, device) == (DEC_CORRECTED, 9)
    return decodes


# ----------------------------------------------------------------------------
# Vector construction
# ----------------------------------------------------------------------------


class Builder:

    def __init__(self, rng):
        self.rng = rng
        self.encode = []
        self.decode = []
        self.counts = {}

    def random_line(self):
        return [self.rng.randrange(256) for _ in range(64)]

    def nonzero(self):
        return self.rng.randrange(1, 256)

    def add_encode(self, line, poison):
        symbols = encode_line(line, poison)
        self.encode.append((int(poison), line_to_int(line), symbols_to_codeword(symbols)))

    def add_decode(self, name, symbols, mark, expected_status, expected_device=None, mark_field=None):
        status, device, marked, line = decode_line(symbols, mark)
        allowed = expected_status if isinstance(expected_status, tuple) else (expected_status,)
        assert status in allowed, (name, status, expected_status)
        if expected_device is not None:
            assert device == expected_device, (name, device, expected_device)
        if mark_field is None:
            mark_field = 0 if mark is None else 0x10 | mark
        self.decode.append((CLASSES[name], mark_field, symbols_to_codeword(symbols), status, device, marked,
                            line_to_int(line)))
        self.counts[name] = self.counts.get(name, 0) + 1
        return status

    def clean_line(self, poison=False):
        return encode_line(self.random_line(), poison)


def with_errors(symbols, errors):
    """errors: list of (codeword, device, value)."""
    out = [list(row) for row in symbols]
    for j, device, value in errors:
        out[j][device] ^= value
    return out


def build(rng, stuck_lines):
    b = Builder(rng)

    # Encoder: special and random lines, clean and poisoned
    specials = [[0] * 64, [0xFF] * 64, list(range(64)), [0xA5, 0x5A] * 32]
    for line in specials:
        b.add_encode(line, False)
        b.add_encode(line, True)
    for _ in range(32):
        b.add_encode(b.random_line(), False)
    for _ in range(16):
        b.add_encode(b.random_line(), True)

    # Clean lines
    for line in specials:
        b.add_decode("clean", encode_line(line, False), None, DEC_CLEAN)
    for _ in range(8):
        b.add_decode("clean", b.clean_line(), None, DEC_CLEAN)

    # Every single bit of the codeword
    bases = [b.clean_line() for _ in range(8)]
    for bit in range(640):
        symbols = bases[bit % len(bases)]
        word = symbols_to_codeword(symbols) ^ (1 << bit)
        received = codeword_to_symbols(word)
        device = (bit % BEAT_W) // 4
        j = bit // (2 * BEAT_W)
        check_single_symbol(received[j], symbols[j], device)
        b.add_decode("single_bit", received, None, DEC_CORRECTED, device)

    # Single-device errors on every device: random in every codeword, one
    # value in every codeword, one codeword only, stuck at all ones
    for device in range(DEVICES):
        symbols = b.clean_line()
        errors = [(j, device, b.nonzero()) for j in range(CODEWORDS)]
        received = with_errors(symbols, errors)
        for j in range(CODEWORDS):
            check_single_symbol(received[j], symbols[j], device)
        b.add_decode("single_device", received, None, DEC_CORRECTED, device)

        symbols = b.clean_line()
        value = b.nonzero()
        b.add_decode("single_device", with_errors(symbols, [(j, device, value) for j in range(CODEWORDS)]), None,
                     DEC_CORRECTED, device)

        symbols = b.clean_line()
        b.add_decode("single_device", with_errors(symbols, [(b.rng.randrange(8), device, b.nonzero())]), None,
                     DEC_CORRECTED, device)

        symbols = b.clean_line()
        stuck = [(j, device, symbols[j][device] ^ 0xFF) for j in range(CODEWORDS) if symbols[j][device] != 0xFF]
        if stuck:
            b.add_decode("single_device", with_errors(symbols, stuck), None, DEC_CORRECTED, device)

    # Two-device errors on every pair: both devices in every codeword, or
    # the second device in one codeword only
    for first in range(DEVICES):
        for second in range(first + 1, DEVICES):
            symbols = b.clean_line()
            if (first + second) % 2:
                errors = [(j, first, b.nonzero()) for j in range(CODEWORDS)]
                errors.append((b.rng.randrange(8), second, b.nonzero()))
            else:
                errors = [(j, d, b.nonzero()) for j in range(CODEWORDS) for d in (first, second)]
            b.add_decode("two_devices", with_errors(symbols, errors), None, DEC_UE)

    # Equal values on two devices: S0 stays as it was and only S1 moves, so
    # a clean line shows S0 = 0 with S1 != 0 and a poisoned line keeps S0 = K
    for first in range(DEVICES):
        second = (first + 1 + b.rng.randrange(9)) % DEVICES
        symbols = b.clean_line()
        errors = []
        for j in range(CODEWORDS):
            value = b.nonzero()
            errors += [(j, first, value), (j, second, value)]
        b.add_decode("two_devices_equal", with_errors(symbols, errors), None, DEC_UE)

        symbols = b.clean_line(True)
        value = b.nonzero()
        j = b.rng.randrange(8)
        errors = [(j, d, value) for d in (first, second)]
        b.add_decode("poison_two_devices", with_errors(symbols, errors), None, DEC_UE)

        symbols = b.clean_line(True)
        errors = []
        for j in range(CODEWORDS):
            value = b.nonzero()
            errors += [(j, first, value), (j, second, value)]
        b.add_decode("poison_two_devices", with_errors(symbols, errors), first, DEC_UE)

    # Marked device on every position
    for mark in range(DEVICES):
        symbols = b.clean_line()
        b.add_decode("marked_clean", symbols, mark, DEC_CLEAN)

        symbols = b.clean_line()
        errors = [(j, mark, b.nonzero()) for j in range(CODEWORDS)]
        received = with_errors(symbols, errors)
        for j in range(CODEWORDS):
            check_single_symbol(received[j], symbols[j], mark)
        b.add_decode("marked_error", received, mark, DEC_CORRECTED, mark)

        symbols = b.clean_line()
        j = b.rng.randrange(8)
        b.add_decode("marked_error", with_errors(symbols, [(j, mark, b.nonzero())]), mark, DEC_CORRECTED, mark)

        other = (mark + 1 + b.rng.randrange(9)) % DEVICES
        symbols = b.clean_line()
        errors = [(j, mark, b.nonzero()) for j in range(CODEWORDS)]
        errors.append((b.rng.randrange(8), other, b.nonzero()))
        b.add_decode("marked_plus_symbol", with_errors(symbols, errors), mark, DEC_UE)

        symbols = b.clean_line()
        b.add_decode("marked_plus_symbol", with_errors(symbols, [(b.rng.randrange(8), other, b.nonzero())]), mark,
                     DEC_UE)

        symbols = b.clean_line()
        errors = [(j, other, b.nonzero()) for j in range(CODEWORDS)]
        b.add_decode("marked_other_device", with_errors(symbols, errors), mark, DEC_UE)

    # A mark register holding a device above 9 is no mark
    for field in (0x1A, 0x1F):
        device = b.rng.randrange(DEVICES)
        symbols = b.clean_line()
        errors = [(j, device, b.nonzero()) for j in range(CODEWORDS)]
        b.add_decode("mark_out_of_range", with_errors(symbols, errors), None, DEC_CORRECTED, device, field)

    # Poisoned lines with and without a mark
    for line in specials[:2]:
        b.add_decode("poison", encode_line(line, True), None, DEC_POISON)
    for _ in range(6):
        b.add_decode("poison", b.clean_line(True), None, DEC_POISON)
    for mark in range(DEVICES):
        symbols = b.clean_line(True)
        b.add_decode("poison_marked", symbols, mark, DEC_POISON)
        symbols = b.clean_line(True)
        errors = [(j, mark, b.nonzero()) for j in range(CODEWORDS)]
        b.add_decode("poison_marked", with_errors(symbols, errors), mark, DEC_POISON)

    # Poisoned line plus one value repeated in every codeword of one device.
    # The values include the K-proportional ones that would make codeword j
    # point at each other position q, so one codeword at a time aliases and
    # the cross-check must still refuse the line.
    for device in range(DEVICES):
        p = position(device)
        values = [b.nonzero() for _ in range(3)]
        for q in range(DEVICES):
            if q == p:
                continue
            ratio = gf_div(alpha_pow(q), alpha_pow(p) ^ alpha_pow(q))
            values.append(gf_mul(ratio, POISON_K[b.rng.randrange(8)]))
        for value in values:
            symbols = b.clean_line(True)
            received = with_errors(symbols, [(j, device, value) for j in range(CODEWORDS)])
            status = b.add_decode("poison_uniform", received, None, DEC_UE)
            assert status != DEC_CORRECTED
        value = values[b.rng.randrange(len(values))]
        symbols = b.clean_line(True)
        received = with_errors(symbols, [(j, device, value) for j in range(CODEWORDS)])
        b.add_decode("poison_uniform_marked", received, device, DEC_POISON)
        symbols = b.clean_line(True)
        received = with_errors(symbols, [(j, device, value) for j in range(CODEWORDS)])
        b.add_decode("poison_uniform_marked", received, (device + 1) % DEVICES, DEC_UE)

    # Review case: poison, then e = K_j0 / (1 + alpha) on position 1 (device 8)
    # in every codeword. Codeword j0 points at position 0, the others at
    # nothing, so the line is uncorrectable.
    for j0 in range(CODEWORDS):
        value = gf_div(POISON_K[j0], 1 ^ alpha_pow(1))
        symbols = b.clean_line(True)
        received = with_errors(symbols, [(j, 8, value) for j in range(CODEWORDS)])
        b.add_decode("poison_review", received, None, DEC_UE)
        b.add_decode("poison_review", received, 8, DEC_POISON)

    # A share device that returns its unpoisoned symbol in every codeword
    # leaves the other two shares, which no single position explains
    for device, share in POISON_SHARES.items():
        other = (device + 1 + b.rng.randrange(9)) % DEVICES
        for mark, expected in ((None, DEC_UE), (device, DEC_POISON), (other, DEC_UE)):
            symbols = b.clean_line(True)
            received = with_errors(symbols, [(j, device, share[j]) for j in range(CODEWORDS)])
            b.add_decode("poison_share_lost", received, mark, expected)

    # Limit of the code: an error c * K_j on device 3 with
    # c = alpha^4 / (alpha^6 + alpha^4) makes every codeword point at device 5,
    # and the line comes out miscorrected with its poison lost. No poison
    # pattern avoids this, because the error follows K_j itself.
    ratio = gf_div(alpha_pow(position(5)), alpha_pow(position(3)) ^ alpha_pow(position(5)))
    line = b.random_line()
    received = with_errors(encode_line(line, True), [(j, 3, gf_mul(ratio, POISON_K[j])) for j in range(CODEWORDS)])
    b.add_decode("poison_alias", received, None, DEC_CORRECTED, 5)
    assert decode_line(received, None)[3] != line

    # Stuck DQs on poisoned zero, all-ones and repeated lines: every subset
    # of every device at 0 and at 1, once without a mark and once under a
    # mark that moves through all ten devices
    for line in stuck_lines[:3]:
        symbols = encode_line(line, True)
        for device in range(DEVICES):
            for dqs in range(1, 16):
                for level in (0, 1):
                    received = stuck_dqs(symbols, device, dqs, level)
                    b.add_decode("poison_stuck", received, None, NOT_CORRECTED)
                    b.add_decode("poison_stuck_marked", received, (device + dqs) % DEVICES, NOT_CORRECTED)

    return b


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------


def write(path, header, rows, widths):
    with open(path, "w") as out:
        out.write(header + "\n")
        for row in rows:
            out.write(" ".join(f"{value:0{width}x}" for value, width in zip(row, widths)) + "\n")


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    header = "// generated by dv/tests/cases/gen_ecc_vectors.py, do not edit"
    check_layout()
    stuck_lines = stuck_data(random.Random(SEED + 1))
    header_path = os.path.join(here, "..", "..", "..", "rtl", "include", "snd_ecc.vh")
    decodes = check_poison_pattern(header_path, stuck_lines)
    print(f"poison pattern: {decodes} stuck-DQ decodes, none CLEAN or CORRECTED")
    builder = build(random.Random(SEED), stuck_lines)
    write(os.path.join(here, "ecc_encode_vectors.hex"), header, builder.encode, (1, 128, 160))
    write(os.path.join(here, "ecc_decode_vectors.hex"), header, builder.decode, (2, 2, 160, 1, 1, 1, 128))
    print(f"{len(builder.encode)} encode vectors, {len(builder.decode)} decode vectors")
    for name, count in sorted(builder.counts.items(), key=lambda item: CLASSES[item[0]]):
        print(f"  {CLASSES[name]:02x} {name:24s} {count}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
