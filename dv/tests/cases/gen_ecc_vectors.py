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
#   ecc_decode_vectors.hex  class mode mark codeword status device marked line
# mode is 1 for the x8 geometry. mark is {valid, 4-bit device}; line and
# codeword are the 512-bit and 640-bit buses as hex, most significant digit
# first.
#
# The poison shares are read from rtl/include/snd_poison.vh and checked
# against the conditions below before any vector is written.

import os
import random
import re
import sys

import galois
import numpy
import reedsolo

SEED = 20240607

# Every check here is an assert, which python -O would drop
if not __debug__:
    raise SystemExit(f"{__file__}: run without -O, the checks are assertions")

# ----------------------------------------------------------------------------
# Code and layout constants
# ----------------------------------------------------------------------------

PRIM = 0x11D
DEVICES = 10
DATA_DEVICES = 8
CODEWORDS = 8
BEATS = 16
BEAT_W = 40
X8_DEVICES = 5

DEC_CLEAN = 0
DEC_CORRECTED = 1
DEC_UE = 2
DEC_POISON = 3
STATUS_NAMES = ("CLEAN", "CORRECTED", "UE", "POISON")

# Error values that lie on one DQ of a nibble: bit q, bit q+4 or both
SINGLE_DQ = tuple(value << q for q in range(4) for value in (0x01, 0x10, 0x11))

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
    "x8_clean": 0x20,
    "x8_bit": 0x21,
    "x8_dq": 0x22,
    "x8_nibble_dqs": 0x23,
    "x8_beat_two_nibbles": 0x24,
    "x8_beats_two_nibbles": 0x25,
    "x8_stuck_device": 0x26,
    "x8_random_symbols": 0x27,
    "x8_nibble_subsets": 0x28,
    "x8_miscorrect_codeword": 0x29,
    "x8_miscorrect_repeated": 0x2A,
    "x8_miscorrect_marked": 0x2B,
    "x8_poison_stuck": 0x2C,
    "x4_fault_in_x8": 0x2D,
    "x8_fault_in_x4": 0x2E,
    "x8_marked_nibble": 0x2F,
    "x8_mark_out_of_range": 0x30,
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


def x8_of(device):
    return device // 2


def nibbles_of(x8_device):
    return (2 * x8_device, 2 * x8_device + 1)


POISON_K = [alpha_pow(j) ^ alpha_pow(j + 1) for j in range(CODEWORDS)]

# Filled from the include file by load_poison()
POISON_SHARES = {}

# The three-share pattern of the x4-only release, kept to show that the x8
# condition catches it
X4_POISON_SHARES = {
    0: [0x06, 0x14, 0x19, 0x01, 0x5B, 0xEA, 0x08, 0x61],
    8: [0x77, 0x2B, 0x23, 0xEA, 0xCC, 0xCD, 0x03, 0x51],
    9: [0x72, 0x39, 0x36, 0xF3, 0xA7, 0x47, 0xCB, 0xAD],
}

# The two-device pattern of the first release, kept to show that the stuck
# classes catch it
OLD_POISON_SHARES = {
    8: [alpha_pow(j) for j in range(CODEWORDS)],
    9: [alpha_pow(j + 1) for j in range(CODEWORDS)],
}

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------


def line_to_symbols(line):
    """64 line bytes to symbols[j][k] of the data devices."""
    nibbles = [[0] * DEVICES for _ in range(BEATS)]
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
            # x8 device j drives DQs 8j to 8j+7 of the beat
            assert (4 * device + bit % 4) // 8 == x8_of(device)


# ----------------------------------------------------------------------------
# Poison table of the RTL
# ----------------------------------------------------------------------------


def load_poison(path):
    """Shares by device from the generated include file, checked against its patterns."""
    with open(path) as header:
        text = header.read()
    values = {}
    for match in re.finditer(r"localparam\s+\[[^\]]+\]\s+(POISON_\w+)\s*=\s*(\{[^}]*\}|[^;]+);", text):
        body = match.group(2)
        if body.startswith("{"):
            parts = re.findall(r"(\d+)'h([0-9a-fA-F_]+)", body)
            value = 0
            for width, digits in parts:
                value = (value << int(width)) | int(digits.replace("_", ""), 16)
        else:
            number = re.fullmatch(r"\s*(\d+)'([hd])([0-9a-fA-F_]+)\s*", body)
            if number is None:
                raise SystemExit(f"{path}: cannot read {match.group(1)} = {body.strip()}")
            value = int(number.group(3).replace("_", ""), 16 if number.group(2) == "h" else 10)
        values[match.group(1)] = value
    shares = {}
    for letter in "ABC":
        device = values.get(f"POISON_DEVICE_{letter}")
        share = values.get(f"POISON_SHARE_{letter}")
        if device is None or share is None:
            raise SystemExit(f"{path}: POISON_DEVICE_{letter} or POISON_SHARE_{letter} missing")
        shares[device] = [(share >> (8 * j)) & 0xFF for j in range(CODEWORDS)]
    for name in ("POISON_S0", "POISON_CODEWORD", "POISON_LINE"):
        if name not in values:
            raise SystemExit(f"{path}: {name} missing")
    return shares, values


def check_poison_table(shares, values):
    """Three devices in three x8 devices, two of them data, and the patterns in layout."""
    assert len(shares) == 3, shares
    assert len({x8_of(device) for device in shares}) == 3, sorted(shares)
    assert sum(device < DATA_DEVICES for device in shares) == 2, sorted(shares)
    assert values["POISON_S0"] == sum(k << (8 * j) for j, k in enumerate(POISON_K))
    symbols = [[shares.get(k, [0] * CODEWORDS)[j] for k in range(DEVICES)] for j in range(CODEWORDS)]
    assert values["POISON_CODEWORD"] == symbols_to_codeword(symbols), "POISON_CODEWORD"
    assert values["POISON_LINE"] == line_to_int(symbols_to_line(symbols)), "POISON_LINE"


# ----------------------------------------------------------------------------
# Encoder, by both libraries
# ----------------------------------------------------------------------------


def encode_codeword(message):
    by_reedsolo = list(REEDSOLO_RS.encode(bytes(message)))
    by_galois = [int(x) for x in GALOIS_RS.encode(GF(message))]
    assert by_reedsolo == by_galois, (message, by_reedsolo, by_galois)
    assert by_reedsolo[:DATA_DEVICES] == list(message)
    return by_reedsolo


def encode_line(line, poison, shares=None):
    if shares is None:
        shares = POISON_SHARES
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


def points_at(s0, s1):
    """Device that a codeword points at, or None."""
    if s0 == 0 or s1 == 0:
        return None
    for device in range(DEVICES):
        if s1 == gf_mul(s0, alpha_pow(position(device))):
            return device
    return None


def line_status(pairs, mark, x8=False):
    """Status and x4 device of a line from its syndrome pairs; mark is a device or None."""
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
    dirty = [(s0, s1) for s0, s1 in pairs if s0 != 0 or s1 != 0]
    locations = {points_at(s0, s1) for s0, s1 in dirty}
    if len(locations) != 1 or None in locations:
        return DEC_UE, 0
    # x8 mode: a lone codeword is corrected only when its error lies on one DQ
    if x8 and len(dirty) == 1 and dirty[0][0] not in SINGLE_DQ:
        return DEC_UE, 0
    return DEC_CORRECTED, locations.pop()


def decode_line(symbols, mark, x8=False):
    """Returns status, reported device, marked, line; mark is a device or None."""
    pairs = [syndromes(codeword) for codeword in symbols]
    status, device = line_status(pairs, mark, x8)
    data = [row[:DATA_DEVICES] for row in symbols]

    # Corrected data, or a recognized poisoned line as stored, without the
    # shares on the data devices
    if status == DEC_CORRECTED and device < DATA_DEVICES:
        for j, (s0, _) in enumerate(pairs):
            data[j][device] ^= s0
    elif status == DEC_POISON:
        for share_device, share in POISON_SHARES.items():
            if share_device < DATA_DEVICES:
                for j in range(CODEWORDS):
                    data[j][share_device] ^= share[j]
    marked = int(status == DEC_CORRECTED and mark is not None)
    if x8 and status == DEC_CORRECTED:
        device = x8_of(device)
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
# Decoder rules on arrays of syndromes
# ----------------------------------------------------------------------------

# MUL[a, b] = a * b, and the log of every nonzero value (255 marks zero)
MUL = numpy.zeros((256, 256), dtype=numpy.uint8)
for _a in range(256):
    for _b in range(256):
        MUL[_a, _b] = gf_mul(_a, _b)
LOG_ARRAY = numpy.full(256, 255, dtype=numpy.int32)
for _value, _power in LOG.items():
    LOG_ARRAY[_value] = _power
IS_SINGLE_DQ = numpy.zeros(256, dtype=bool)
IS_SINGLE_DQ[list(SINGLE_DQ)] = True
K_ARRAY = numpy.array(POISON_K, dtype=numpy.uint8)
del _a, _b, _value, _power


def error_syndromes(errors, poisoned):
    """errors: uint8 array (..., 8, 10) of error values; returns S0, S1 of shape (..., 8)."""
    s0 = numpy.bitwise_xor.reduce(errors, axis=-1)
    s1 = numpy.zeros(errors.shape[:-1], dtype=numpy.uint8)
    for k in range(DEVICES):
        s1 ^= MUL[alpha_pow(position(k)), errors[..., k]]
    if poisoned:
        s0 = s0 ^ K_ARRAY
    return s0, s1


def classify(s0, s1, mark, x8):
    """Status and x4 device of every row of (N, 8) syndromes; device -1 unless CORRECTED."""
    rows = s0.shape[0]
    status = numpy.full(rows, DEC_UE, dtype=numpy.int8)
    device = numpy.full(rows, -1, dtype=numpy.int8)
    clean_cw = (s0 == 0) & (s1 == 0)
    clean = clean_cw.all(axis=1)

    if mark is not None:
        pm = position(mark)
        passing = (s1 == MUL[alpha_pow(pm), s0]).all(axis=1)
        poison = ((s0 ^ MUL[alpha_pow(-pm), s1]) == K_ARRAY).all(axis=1)
        corrected = passing & ~clean
        status[poison & ~corrected & ~clean] = DEC_POISON
        status[corrected] = DEC_CORRECTED
        device[corrected] = mark
        status[clean] = DEC_CLEAN
        return status, device

    poison = ((s0 == K_ARRAY) & (s1 == 0)).all(axis=1)
    # Position of every codeword that points at one, 10 for a clean one and
    # 11 for one that points at nothing
    power = (LOG_ARRAY[s1] - LOG_ARRAY[s0]) % 255
    located = (s0 != 0) & (s1 != 0) & (power <= 9)
    where = numpy.where(clean_cw, 10, numpy.where(located, power, 11))
    low = where.min(axis=1)
    high = numpy.where(clean_cw, -1, where).max(axis=1)
    agree = (low == high) & (low <= 9)
    dirty = (~clean_cw).sum(axis=1)
    if x8:
        lone_ok = IS_SINGLE_DQ[numpy.where(clean_cw, 0, s0)].any(axis=1)
        agree &= (dirty >= 2) | lone_ok
    corrected = agree & ~clean & ~poison
    status[corrected] = DEC_CORRECTED
    device[corrected] = 9 - low[corrected]
    status[poison] = DEC_POISON
    status[clean] = DEC_CLEAN
    return status, device


def check_classify(rng, count=4000):
    """The array rules against line_status on random and structured syndromes."""
    s0 = numpy.zeros((count, CODEWORDS), dtype=numpy.uint8)
    s1 = numpy.zeros((count, CODEWORDS), dtype=numpy.uint8)
    for row in range(count):
        kind = row % 4
        for j in range(CODEWORDS):
            if kind == 0 and rng.random() < 0.6:
                continue
            e = rng.randrange(1, 256)
            p = rng.randrange(DEVICES) if kind != 3 else row % DEVICES
            if kind == 1:
                a, b = e, gf_mul(e, alpha_pow(p))
            elif kind == 2:
                a, b = POISON_K[j], 0
                if rng.random() < 0.1:
                    a ^= e
            else:
                a, b = e if rng.random() < 0.5 else rng.choice(SINGLE_DQ), 0
                b = gf_mul(a, alpha_pow(p))
                if rng.random() < 0.7 and j > 0:
                    a, b = 0, 0
            s0[row, j] = a
            s1[row, j] = b
    for x8 in (False, True):
        for mark in [None] + list(range(DEVICES)):
            status, device = classify(s0, s1, mark, x8)
            for row in range(count):
                pairs = [(int(s0[row, j]), int(s1[row, j])) for j in range(CODEWORDS)]
                expected = line_status(pairs, mark, x8)
                seen = (int(status[row]), int(device[row]) if status[row] == DEC_CORRECTED else 0)
                assert seen == expected, (x8, mark, pairs, seen, expected)


# ----------------------------------------------------------------------------
# Poison pattern checks
# ----------------------------------------------------------------------------

NOT_CORRECTED = (DEC_POISON, DEC_UE)
MARKS = [None] + list(range(DEVICES))


def nibble_mask(dqs):
    """Symbol bits of a set of DQs of one nibble: bit q and bit q+4 for DQ q."""
    return (dqs | (dqs << 4)) & 0xFF


def stuck_dqs(symbols, device, dqs, level):
    """DQs of one device held at a level in every beat of the line."""
    mask = nibble_mask(dqs)
    out = [list(row) for row in symbols]
    for j in range(CODEWORDS):
        out[j][device] = (out[j][device] & ~mask & 0xFF) | (mask if level else 0)
    return out


def stuck_x8_dqs(symbols, x8_device, dqs, level):
    """dqs: 8 bits, DQs 0-3 on the low nibble and 4-7 on the high nibble."""
    low, high = nibbles_of(x8_device)
    out = stuck_dqs(symbols, low, dqs & 0xF, level) if dqs & 0xF else symbols
    return stuck_dqs(out, high, dqs >> 4, level) if dqs >> 4 else out


def stuck_data(rng):
    """Lines of repeated data for the stuck-DQ checks; the vector classes take the first three."""
    message = [rng.randrange(256) for _ in range(DATA_DEVICES)]
    repeated = symbols_to_line([message] * CODEWORDS)
    return [[0] * 64, [0xFF] * 64, repeated, [0x55] * 64, [0xA5] * 64]


def locates(s0, s1):
    return points_at(s0, s1) is not None


def masked_values(mask):
    """Every symbol value whose bits lie inside mask."""
    return numpy.array([value for value in range(256) if value & ~mask == 0], dtype=numpy.uint8)


def share_array(device, shares=None):
    if shares is None:
        shares = POISON_SHARES
    return numpy.array(shares.get(device, [0] * CODEWORDS), dtype=numpy.uint8)


def stuck_errors(clean, share, mask, level):
    """Error of a stuck DQ set on symbols clean ^ share; clean is (N, 1), share (8,)."""
    stored = clean ^ share
    if level:
        stored = stored ^ 0xFF
    return stored & mask


def x8_stuck_failure(shares):
    """First stuck x8 DQ subset on a repeated poisoned line that is not POISON or UE.

    The error depends only on the bits of the two clean symbols under the
    stuck DQs, so those bits are enumerated and nothing else.
    """
    decodes = 0
    for x8_device in range(X8_DEVICES):
        low, high = nibbles_of(x8_device)
        for level in (0, 1):
            low_errors = []
            high_errors = []
            for dqs in range(1, 256):
                low_values = masked_values(nibble_mask(dqs & 0xF))
                high_values = masked_values(nibble_mask(dqs >> 4))
                low_clean = numpy.repeat(low_values, high_values.size)[:, None]
                high_clean = numpy.tile(high_values, low_values.size)[:, None]
                low_errors.append(stuck_errors(low_clean, share_array(low, shares), nibble_mask(dqs & 0xF), level))
                high_errors.append(stuck_errors(high_clean, share_array(high, shares), nibble_mask(dqs >> 4),
                                                level))
            errors = numpy.zeros((sum(e.shape[0] for e in low_errors), CODEWORDS, DEVICES), dtype=numpy.uint8)
            errors[:, :, low] = numpy.concatenate(low_errors)
            errors[:, :, high] = numpy.concatenate(high_errors)
            s0, s1 = error_syndromes(errors, True)
            for mark in MARKS:
                status, _ = classify(s0, s1, mark, True)
                bad = numpy.flatnonzero(~numpy.isin(status, NOT_CORRECTED))
                if bad.size:
                    return ("x8", x8_device, level, mark, errors[int(bad[0])].tolist()), decodes
                decodes += status.size
    return None, decodes


def check_poison_pattern(data_lines):
    # Signature: S0 = K_j and S1 = 0 in every codeword, K_j distinct
    assert len(set(POISON_K)) == CODEWORDS
    for j in range(CODEWORDS):
        s0 = 0
        s1 = 0
        for device, share in POISON_SHARES.items():
            s0 ^= share[j]
            s1 ^= gf_mul(share[j], alpha_pow(position(device)))
        assert (s0, s1) == (POISON_K[j], 0), j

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

    # x4: every stuck DQ subset at 0 and at 1 on every device, under every
    # mark or none, leaves a poisoned line POISON or UE. On a line that
    # repeats one codeword's data the error depends only on the symbol c
    # that the device holds before poisoning, so all 256 values of c cover
    # every repeated line.
    decodes = 0
    clean = numpy.arange(256, dtype=numpy.uint8)[:, None]
    for device in range(DEVICES):
        for dqs in range(1, 16):
            for level in (0, 1):
                errors = numpy.zeros((256, CODEWORDS, DEVICES), dtype=numpy.uint8)
                errors[:, :, device] = stuck_errors(clean, share_array(device), nibble_mask(dqs), level)
                s0, s1 = error_syndromes(errors, True)
                for mark in MARKS:
                    status, _ = classify(s0, s1, mark, False)
                    bad = numpy.flatnonzero(~numpy.isin(status, NOT_CORRECTED))
                    assert bad.size == 0, ("x4", device, dqs, level, mark, int(bad[0]))
                    decodes += status.size

    # x8: every subset of the eight DQs of every x8 device, same lines
    failure, count = x8_stuck_failure(POISON_SHARES)
    assert failure is None, failure
    decodes += count

    # The same through whole codewords and the line decoder's syndromes on
    # the lines of the stuck classes, in both modes
    for line in data_lines:
        symbols = encode_line(line, True)
        received = []
        for device in range(DEVICES):
            for dqs in range(1, 16):
                for level in (0, 1):
                    received.append(stuck_dqs(symbols, device, dqs, level))
        for x8_device in range(X8_DEVICES):
            for dqs in range(1, 256):
                for level in (0, 1):
                    received.append(stuck_x8_dqs(symbols, x8_device, dqs, level))
        s0, s1 = error_syndromes(numpy.array(received, dtype=numpy.uint8), False)
        for row in range(0, len(received), 97):
            pairs = [syndromes(codeword) for codeword in received[row]]
            assert pairs == list(zip(s0[row].tolist(), s1[row].tolist()))
        x4_rows = DEVICES * 15 * 2
        for mark in MARKS:
            for x8, rows in ((False, slice(0, x4_rows)), (True, slice(x4_rows, None))):
                status, _ = classify(s0[rows], s1[rows], mark, x8)
                bad = numpy.flatnonzero(~numpy.isin(status, NOT_CORRECTED))
                assert bad.size == 0, (line[:4], x8, mark, int(bad[0]))
                decodes += status.size

    # The two-device pattern fails this: zero data with device 8 stuck at 0
    # is taken for a correctable error on device 9
    old = stuck_dqs(encode_line([0] * 64, True, OLD_POISON_SHARES), 8, 0xF, 0)
    status, device, _, _ = decode_line(old, None)
    assert (status, device) == (DEC_CORRECTED, 9)

    # The x4 pattern of the previous release, with two shares in x8 device 4,
    # fails the x8 condition: that device stuck leaves the device 0 share
    # alone, and every codeword points at it
    failure, _ = x8_stuck_failure(X4_POISON_SHARES)
    assert failure is not None and failure[1] == 4, failure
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

    def repeated_line(self):
        return symbols_to_line([[self.rng.randrange(256) for _ in range(DATA_DEVICES)]] * CODEWORDS)

    def nonzero(self):
        return self.rng.randrange(1, 256)

    def add_encode(self, line, poison):
        symbols = encode_line(line, poison)
        self.encode.append((int(poison), line_to_int(line), symbols_to_codeword(symbols)))

    def add_decode(self, name, symbols, mark, expected_status, expected_device=None, mark_field=None, x8=False):
        status, device, marked, line = decode_line(symbols, mark, x8)
        allowed = expected_status if isinstance(expected_status, tuple) else (expected_status,)
        assert status in allowed, (name, x8, mark, status, expected_status)
        if expected_device is not None:
            assert device == expected_device, (name, x8, mark, device, expected_device)
        if mark_field is None:
            mark_field = 0 if mark is None else 0x10 | mark
        self.decode.append((CLASSES[name], int(x8), mark_field, symbols_to_codeword(symbols), status, device, marked,
                            line_to_int(line)))
        self.counts[name] = self.counts.get(name, 0) + 1
        return status, device, line

    def clean_line(self, poison=False):
        return encode_line(self.random_line(), poison)


def with_errors(symbols, errors):
    """errors: list of (codeword, device, value)."""
    out = [list(row) for row in symbols]
    for j, device, value in errors:
        out[j][device] ^= value
    return out


# ----------------------------------------------------------------------------
# Faults of one x8 device and the stated miscorrection cases
# ----------------------------------------------------------------------------

# Errors of one x8 device are held as (N, 8, 2) arrays: codeword j, then the
# low and the high nibble's symbol error.

X8_FAULT_CLASSES = (
    "bit",
    "dq",
    "nibble_dqs",
    "beat_two_nibbles",
    "codeword_two_nibbles",
    "beats_two_nibbles",
    "stuck_repeated",
    "stuck_random",
    "random_symbols",
)


def beat_value(beat, nibble):
    """Symbol error of a 4-bit nibble error in one beat, and its codeword."""
    return beat // 2, (nibble & 0xF) << (4 * (beat % 2))


def spread_errors(x8_device, pairs):
    """(8, 2) pair errors to the list of (codeword, device, value)."""
    low, high = nibbles_of(x8_device)
    out = []
    for j in range(CODEWORDS):
        if pairs[j][0]:
            out.append((j, low, pairs[j][0]))
        if pairs[j][1]:
            out.append((j, high, pairs[j][1]))
    return out


def pair_syndromes(x8_device, pairs, poisoned):
    """S0 and S1 of (N, 8, 2) pair errors on one x8 device."""
    low, high = nibbles_of(x8_device)
    s0 = pairs[..., 0] ^ pairs[..., 1]
    s1 = MUL[alpha_pow(position(low)), pairs[..., 0]] ^ MUL[alpha_pow(position(high)), pairs[..., 1]]
    if poisoned:
        s0 = s0 ^ K_ARRAY
    return s0, s1


def points_outside(s0, s1, x8_device):
    """Position each codeword points at when it lies outside the x8 device, else -1."""
    low, high = nibbles_of(x8_device)
    power = (LOG_ARRAY[s1] - LOG_ARRAY[s0]) % 255
    located = (s0 != 0) & (s1 != 0) & (power <= 9) & (power != position(low)) & (power != position(high))
    return numpy.where(located, power, -1)


def stated_case(x8_device, pairs, mark, poisoned):
    """Name of the stated case that each row of (N, 8, 2) errors falls in, '' for none.

    The cases are written from the error values alone, without the decoder:
      codeword       one codeword with errors on both nibbles, S0 of one DQ,
                     pointing at a position outside the device
      same_position  two or more codewords, each with errors on both nibbles,
                     all pointing at one position outside the device
      marked         under a mark on a nibble of another device, every
                     codeword with an error has both nibbles wrong in the
                     ratio that the mark check accepts
      poison_points  poisoned line without a mark, K_j plus the error
                     points at one position in all eight codewords, or
                     cancels K_j
      poison_marked  poisoned line under a mark, every codeword passes the
                     mark check
    """
    rows = pairs.shape[0]
    names = numpy.full(rows, "", dtype=object)
    low, high = nibbles_of(x8_device)
    both = (pairs[..., 0] != 0) & (pairs[..., 1] != 0)
    hit = (pairs[..., 0] != 0) | (pairs[..., 1] != 0)
    count = hit.sum(axis=1)
    s0, s1 = pair_syndromes(x8_device, pairs, poisoned)

    if mark is not None and poisoned:
        passing = (s1 == MUL[alpha_pow(position(mark)), s0]).all(axis=1)
        names[passing] = "poison_marked"
        return names
    if mark is not None and x8_of(mark) != x8_device:
        pm = position(mark)
        ratio_low = alpha_pow(position(low)) ^ alpha_pow(pm)
        ratio_high = alpha_pow(position(high)) ^ alpha_pow(pm)
        accepted = MUL[ratio_low, pairs[..., 0]] == MUL[ratio_high, pairs[..., 1]]
        names[((~hit) | (both & accepted)).all(axis=1) & (count > 0)] = "marked"
        return names
    if mark is not None:
        return names

    if poisoned:
        power = (LOG_ARRAY[s1] - LOG_ARRAY[s0]) % 255
        located = (s0 != 0) & (s1 != 0) & (power <= 9)
        aligned = located.all(axis=1) & (power == power[:, :1]).all(axis=1)
        cancel = ((s0 == 0) & (s1 == 0)).all(axis=1)
        names[aligned | cancel] = "poison_points"
        return names
    target = points_outside(s0, s1, x8_device)
    first = numpy.where(hit, target, 99).min(axis=1)
    aligned = ((~hit) | (both & (target == first[:, None]))).all(axis=1) & (first >= 0) & (first <= 9)
    one_dq = IS_SINGLE_DQ[numpy.where(hit, s0, 0)].any(axis=1)
    names[aligned & (count == 1) & one_dq] = "codeword"
    names[aligned & (count >= 2)] = "same_position"
    return names


def fault_sample(rng, fault, x8_device, symbols):
    """One fault of a class on the x8 device of a line; returns the received symbols."""
    low, high = nibbles_of(x8_device)
    pairs = [[0, 0] for _ in range(CODEWORDS)]
    if fault == "bit":
        beat = rng.randrange(BEATS)
        dq = rng.randrange(8)
        j, value = beat_value(beat, 1 << (dq % 4))
        pairs[j][dq // 4] = value
    elif fault == "dq":
        dq = rng.randrange(8)
        pattern = rng.randrange(1, 1 << BEATS)
        for beat in range(BEATS):
            if pattern >> beat & 1:
                j, value = beat_value(beat, 1 << (dq % 4))
                pairs[j][dq // 4] ^= value
    elif fault == "nibble_dqs":
        nibble = rng.randrange(2)
        dqs = rng.randrange(1, 16)
        for beat in rng.sample(range(BEATS), rng.randrange(1, BEATS + 1)):
            j, value = beat_value(beat, rng.randrange(1, 16) & dqs or dqs)
            pairs[j][nibble] ^= value
    elif fault == "beat_two_nibbles":
        beat = rng.randrange(BEATS)
        for nibble in range(2):
            j, value = beat_value(beat, rng.randrange(1, 16))
            pairs[j][nibble] = value
    elif fault == "codeword_two_nibbles":
        j = rng.randrange(CODEWORDS)
        pairs[j] = [rng.randrange(1, 256), rng.randrange(1, 256)]
    elif fault == "beats_two_nibbles":
        dqs = rng.randrange(1, 16) | (rng.randrange(1, 16) << 4)
        first, second = rng.sample(range(CODEWORDS), 2)
        beats = {2 * first + rng.randrange(2), 2 * second + rng.randrange(2)}
        beats |= set(rng.sample(range(BEATS), rng.randrange(0, 4)))
        for beat in beats:
            bits = rng.randrange(1, 256) & dqs or dqs
            for nibble in range(2):
                j, value = beat_value(beat, bits >> (4 * nibble))
                pairs[j][nibble] ^= value
    elif fault in ("stuck_repeated", "stuck_random"):
        level = rng.randrange(2)
        return stuck_x8_dqs(symbols, x8_device, 0xFF, level)
    elif fault == "random_symbols":
        for j in rng.sample(range(CODEWORDS), rng.randrange(1, CODEWORDS + 1)):
            pairs[j] = [rng.randrange(1, 256), rng.randrange(1, 256)]
    else:
        raise ValueError(fault)
    return with_errors(symbols, spread_errors(x8_device, pairs))


def device_pairs(received, symbols, x8_device):
    """(1, 8, 2) error array of one x8 device between a received and a sent line."""
    low, high = nibbles_of(x8_device)
    return numpy.array([[[received[j][low] ^ symbols[j][low], received[j][high] ^ symbols[j][high]]
                         for j in range(CODEWORDS)]], dtype=numpy.uint8)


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


FAULT_VECTOR_CLASS = {
    "bit": "x8_bit",
    "dq": "x8_dq",
    "nibble_dqs": "x8_nibble_dqs",
    "beat_two_nibbles": "x8_beat_two_nibbles",
    "codeword_two_nibbles": "x8_beats_two_nibbles",
    "beats_two_nibbles": "x8_beats_two_nibbles",
    "stuck_repeated": "x8_stuck_device",
    "stuck_random": "x8_stuck_device",
    "random_symbols": "x8_random_symbols",
}


def outcome_allowed(x8_device, sent, received, line, mark, poisoned, status, device, data):
    """Every x8 decode of one device's fault must be right, detected or a stated case."""
    if poisoned:
        if status in NOT_CORRECTED:
            return True
    elif status == DEC_UE or (status == DEC_CLEAN and received == sent):
        return True
    elif status == DEC_CORRECTED and device == x8_device and data == line:
        return True
    pairs = device_pairs(received, sent, x8_device)
    return stated_case(x8_device, pairs, mark, poisoned)[0] != ""


def find_fault(b, fault, x8_device, line_of, case, mark=None, tries=20000):
    """A fault of a class whose errors fall in a stated case."""
    for _ in range(tries):
        line = line_of()
        sent = encode_line(line, False)
        received = fault_sample(b.rng, fault, x8_device, sent)
        if stated_case(x8_device, device_pairs(received, sent, x8_device), mark, False)[0] == case:
            return line, sent, received
    raise SystemExit(f"no {fault} fault of x8 device {x8_device} in case {case} after {tries} tries")


def build_x8(b, stuck_lines):
    marks = [None] + list(range(DEVICES))

    # Clean and poisoned lines under every mark or none
    for mark in marks:
        b.add_decode("x8_clean", b.clean_line(), mark, DEC_CLEAN, 0, x8=True)
        b.add_decode("x8_clean", b.clean_line(True), mark, DEC_POISON, 0, x8=True)

    # Every fault class on every x8 device, without a mark and under a mark
    # on each nibble, on clean and poisoned lines
    for fault in X8_FAULT_CLASSES:
        for x8_device in range(X8_DEVICES):
            for poisoned in (False, True):
                for mark in marks:
                    line = b.repeated_line() if fault == "stuck_repeated" else b.random_line()
                    sent = encode_line(line, poisoned)
                    received = fault_sample(b.rng, fault, x8_device, sent)
                    status, device, data = b.add_decode(FAULT_VECTOR_CLASS[fault], received, mark,
                                                        (DEC_CLEAN, DEC_CORRECTED, DEC_UE, DEC_POISON), x8=True)
                    assert outcome_allowed(x8_device, sent, received, line, mark, poisoned, status, device, data), \
                        (fault, x8_device, poisoned, mark, status, device)
                    if fault in ("bit", "dq") and mark is None and not poisoned:
                        assert (status, device, data) == (DEC_CORRECTED, x8_device, line)

    # Each DQ subset of each nibble: spread over several codewords it is
    # corrected, and confined to one codeword only a single DQ is
    for x8_device in range(X8_DEVICES):
        for nibble, device in enumerate(nibbles_of(x8_device)):
            for dqs in range(1, 16):
                sent = b.clean_line()
                codewords = b.rng.sample(range(CODEWORDS), b.rng.randrange(2, CODEWORDS + 1))
                errors = [(j, device, nibble_mask(dqs) if b.rng.randrange(2) else dqs) for j in codewords]
                b.add_decode("x8_nibble_subsets", with_errors(sent, errors), None, DEC_CORRECTED, x8_device, x8=True)
                j = b.rng.randrange(CODEWORDS)
                expected = DEC_CORRECTED if nibble_mask(dqs) in SINGLE_DQ else DEC_UE
                b.add_decode("x8_nibble_subsets", with_errors(sent, [(j, device, nibble_mask(dqs))]), None, expected,
                             x8=True)

    # Stated miscorrection cases: a sample of each, decoded as the
    # specification states, CORRECTED on a device that has no error
    for x8_device in range(X8_DEVICES):
        for fault, count in (("beat_two_nibbles", 3), ("codeword_two_nibbles", 1)):
            for _ in range(count):
                line, sent, received = find_fault(b, fault, x8_device, b.random_line, "codeword")
                status, device, data = b.add_decode("x8_miscorrect_codeword", received, None, DEC_CORRECTED, x8=True)
                assert device != x8_device and data != line
        for _ in range(2):
            line, sent, received = find_fault(b, "stuck_repeated", x8_device, b.repeated_line, "same_position")
            status, device, data = b.add_decode("x8_miscorrect_repeated", received, None, DEC_CORRECTED, x8=True)
            assert device != x8_device and data != line
        others = [m for m in range(DEVICES) if x8_of(m) != x8_device]
        for mark in b.rng.sample(others, 3):
            line, sent, received = find_fault(b, "codeword_two_nibbles", x8_device, b.random_line, "marked", mark)
            status, device, data = b.add_decode("x8_miscorrect_marked", received, mark, DEC_CORRECTED, x8_of(mark),
                                                x8=True)
            assert data != line

    # The example of the design review: x8 device 1 flips 01 on x4 device 2
    # and 03 on x4 device 3 in one beat. S0 = 02 lies on one DQ, so x8 mode
    # corrects it on x4 device 4 as x4 mode does.
    sent = b.clean_line()
    beat = b.rng.randrange(BEATS)
    j, low_value = beat_value(beat, 0x1)
    _, high_value = beat_value(beat, 0x3)
    received = with_errors(sent, [(j, 2, low_value), (j, 3, high_value)])
    b.add_decode("x8_miscorrect_codeword", received, None, DEC_CORRECTED, 2, x8=True)
    b.add_decode("x8_fault_in_x4", received, None, DEC_CORRECTED, 4)

    # Single-beat errors on both nibbles that x4 mode miscorrects and x8
    # mode refuses, as S0 lies on more than one DQ
    for x8_device in range(X8_DEVICES):
        found = 0
        while found < 2:
            sent = b.clean_line()
            received = fault_sample(b.rng, "beat_two_nibbles", x8_device, sent)
            pairs = [syndromes(codeword, cross_check=False) for codeword in received]
            if line_status(pairs, None)[0] == DEC_CORRECTED and line_status(pairs, None, True)[0] == DEC_UE:
                b.add_decode("x8_fault_in_x4", received, None, DEC_CORRECTED)
                b.add_decode("x8_fault_in_x4", received, None, DEC_UE, x8=True)
                found += 1

    # x4 faults in x8 mode: one codeword with an error on more than one DQ
    # is refused, and the device reported is the x8 device
    for device in range(DEVICES):
        sent = b.clean_line()
        value = b.rng.choice([v for v in range(1, 256) if v not in SINGLE_DQ])
        received = with_errors(sent, [(b.rng.randrange(CODEWORDS), device, value)])
        b.add_decode("x4_fault_in_x8", received, None, DEC_CORRECTED, device)
        b.add_decode("x4_fault_in_x8", received, None, DEC_UE, x8=True)
        received = with_errors(sent, [(j, device, b.nonzero()) for j in range(CODEWORDS)])
        b.add_decode("x4_fault_in_x8", received, None, DEC_CORRECTED, device)
        b.add_decode("x4_fault_in_x8", received, None, DEC_CORRECTED, x8_of(device), x8=True)

    # Marks in x8 mode name a nibble: the marked nibble is corrected, the
    # other nibble of the same x8 device is an error
    for mark in range(DEVICES):
        partner = mark ^ 1
        sent = b.clean_line()
        errors = [(j, mark, b.nonzero()) for j in range(CODEWORDS)]
        b.add_decode("x8_marked_nibble", with_errors(sent, errors), mark, DEC_CORRECTED, x8_of(mark), x8=True)
        b.add_decode("x8_marked_nibble", with_errors(sent, errors), mark, DEC_CORRECTED, mark)
        single = [(b.rng.randrange(CODEWORDS), partner, 0x01 << b.rng.randrange(8))]
        b.add_decode("x8_marked_nibble", with_errors(sent, single), mark, DEC_UE, x8=True)
        b.add_decode("x8_marked_nibble", with_errors(sent, errors + single), mark, DEC_UE, x8=True)
        sent = b.clean_line(True)
        b.add_decode("x8_marked_nibble", with_errors(sent, errors), mark, DEC_POISON, x8=True)

    # A mark register above 9 is no mark in x8 mode too
    for field in (0x1A, 0x1F):
        device = b.rng.randrange(DEVICES)
        sent = b.clean_line()
        received = with_errors(sent, [(j, device, b.nonzero()) for j in range(CODEWORDS)])
        b.add_decode("x8_mark_out_of_range", received, None, DEC_CORRECTED, x8_of(device), field, x8=True)
        received = with_errors(sent, [(b.rng.randrange(CODEWORDS), device, 0x33)])
        b.add_decode("x8_mark_out_of_range", received, None, DEC_UE, None, field, x8=True)

    # Stuck DQ subsets of an x8 device on the poisoned lines of the poison
    # condition, under a mark that moves through the nibbles
    for line in stuck_lines[:3]:
        sent = encode_line(line, True)
        for x8_device in range(X8_DEVICES):
            for _ in range(16):
                dqs = b.rng.randrange(1, 256)
                received = stuck_x8_dqs(sent, x8_device, dqs, b.rng.randrange(2))
                b.add_decode("x8_poison_stuck", received, b.rng.choice(marks), NOT_CORRECTED, x8=True)

    return b


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------


def write(path, header, rows, widths):
    with open(path, "w") as out:
        out.write(header + "\n")
        for row in rows:
            out.write(" ".join(f"{value:0{width}x}" for value, width in zip(row, widths)) + "\n")


def prepare():
    """Loads and checks the poison table; returns the lines of the stuck classes."""
    here = os.path.dirname(os.path.abspath(__file__))
    shares, values = load_poison(os.path.join(here, "..", "..", "..", "rtl", "include", "snd_poison.vh"))
    POISON_SHARES.clear()
    POISON_SHARES.update(shares)
    check_layout()
    check_poison_table(shares, values)
    check_classify(random.Random(SEED + 2))
    return stuck_data(random.Random(SEED + 1))


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    header = "// generated by dv/tests/cases/gen_ecc_vectors.py, do not edit"
    stuck_lines = prepare()
    shares = ", ".join(str(device) for device in sorted(POISON_SHARES))
    decodes = check_poison_pattern(stuck_lines)
    print(f"poison pattern on devices {shares}: {decodes} stuck-DQ decodes in both modes, none CLEAN or CORRECTED")
    builder = build(random.Random(SEED), stuck_lines)
    build_x8(builder, stuck_lines)
    write(os.path.join(here, "ecc_encode_vectors.hex"), header, builder.encode, (1, 128, 160))
    write(os.path.join(here, "ecc_decode_vectors.hex"), header, builder.decode, (2, 1, 2, 160, 1, 1, 1, 128))
    print(f"{len(builder.encode)} encode vectors, {len(builder.decode)} decode vectors")
    for name, count in sorted(builder.counts.items(), key=lambda item: CLASSES[item[0]]):
        print(f"  {CLASSES[name]:02x} {name:24s} {count}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
