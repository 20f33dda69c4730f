#!/usr/bin/env python3
# ============================================================================
# sweep_x8_faults.py : x8 fault classes against the stated miscorrections
# ============================================================================
"""Usage: sweep_x8_faults.py [--quick]

Decodes every fault class of one x8 device under the x8 rules of the
reference decoder in gen_ecc_vectors.py and counts the outcomes per class,
x8 device, line kind and mark. Exits 1 when a miscorrection or a lost poison
matches no stated case, when a stated case is seen without its outcome, when
a clean line decodes as POISON, or when the array decoder disagrees with the
line decoder. --quick shrinks the sampled classes for a fast look.
"""
import random
import sys

import numpy

import gen_ecc_vectors as ecc

SEED = 20240611

# Every check here is an assert, which python -O would drop
if not __debug__:
    raise SystemExit(f"{__file__}: run without -O, the checks are assertions")
SAMPLES = 30000
AGREEMENT_ROWS = 24

OUTCOMES = ("clean", "right", "wrong", "UE", "POISON", "lost")

# ----------------------------------------------------------------------------
# Fault classes as (N, 8, 2) nibble-pair errors of one x8 device
# ----------------------------------------------------------------------------


def pairs_from_beats(values):
    """(N, 16, 2) nibble errors per beat to (N, 8, 2) symbol errors."""
    values = values.astype(numpy.uint8) & 0xF
    return values[:, 0::2, :] | (values[:, 1::2, :] << 4)


def bit_faults(rng, samples):
    rows = []
    for beat in range(ecc.BEATS):
        for dq in range(8):
            values = numpy.zeros((1, ecc.BEATS, 2), dtype=numpy.uint8)
            values[0, beat, dq // 4] = 1 << (dq % 4)
            rows.append(values)
    return pairs_from_beats(numpy.concatenate(rows))


def dq_faults(rng, samples):
    patterns = numpy.arange(1, 1 << ecc.BEATS, dtype=numpy.uint32)
    beats = ((patterns[:, None] >> numpy.arange(ecc.BEATS, dtype=numpy.uint32)) & 1).astype(numpy.uint8)
    rows = []
    for dq in range(8):
        values = numpy.zeros((patterns.size, ecc.BEATS, 2), dtype=numpy.uint8)
        values[:, :, dq // 4] = beats << (dq % 4)
        rows.append(values)
    return pairs_from_beats(numpy.concatenate(rows))


def random_beats(rng, rows, least):
    """Boolean (rows, 16): a random number of beats, at least least, in random places."""
    counts = rng.integers(least, ecc.BEATS + 1, size=rows)
    order = rng.random((rows, ecc.BEATS)).argsort(axis=1)
    return order < counts[:, None]


def nonzero_within(rng, masks):
    """A random nonzero value inside each mask of an array of 4-bit masks."""
    values = rng.integers(1, 16, size=masks.shape) & masks
    return numpy.where(values == 0, masks, values)


def nibble_dq_faults(rng, samples):
    rows = []
    per_subset = max(1, samples // 30)
    for nibble in range(2):
        for dqs in range(1, 16):
            values = numpy.zeros((per_subset, ecc.BEATS, 2), dtype=numpy.int64)
            chosen = random_beats(rng, per_subset, 1)
            values[:, :, nibble] = numpy.where(chosen, nonzero_within(rng, numpy.full(chosen.shape, dqs)), 0)
            rows.append(values)
    return pairs_from_beats(numpy.concatenate(rows))


def beat_two_nibble_faults(rng, samples):
    low, high = numpy.meshgrid(numpy.arange(1, 16), numpy.arange(1, 16), indexing="ij")
    low = low.ravel()
    high = high.ravel()
    rows = []
    for beat in range(ecc.BEATS):
        values = numpy.zeros((low.size, ecc.BEATS, 2), dtype=numpy.uint8)
        values[:, beat, 0] = low
        values[:, beat, 1] = high
        rows.append(values)
    return pairs_from_beats(numpy.concatenate(rows))


def codeword_two_nibble_faults(rng, samples):
    low, high = numpy.meshgrid(numpy.arange(1, 256), numpy.arange(1, 256), indexing="ij")
    rows = []
    for j in range(ecc.CODEWORDS):
        pairs = numpy.zeros((low.size, ecc.CODEWORDS, 2), dtype=numpy.uint8)
        pairs[:, j, 0] = low.ravel()
        pairs[:, j, 1] = high.ravel()
        rows.append(pairs)
    return numpy.concatenate(rows)


def beats_two_nibble_faults(rng, samples):
    """DQ subsets that span both nibbles, in beats of at least two codewords."""
    masks = numpy.stack([rng.integers(1, 16, size=samples), rng.integers(1, 16, size=samples)], axis=1)
    chosen = random_beats(rng, samples, 2)
    first = rng.integers(0, ecc.CODEWORDS, size=samples)
    second = (first + rng.integers(1, ecc.CODEWORDS, size=samples)) % ecc.CODEWORDS
    index = numpy.arange(samples)
    chosen[index, 2 * first + rng.integers(0, 2, size=samples)] = True
    chosen[index, 2 * second + rng.integers(0, 2, size=samples)] = True
    bits = rng.integers(1, 256, size=(samples, ecc.BEATS))
    both = (masks[:, 1] << 4 | masks[:, 0])[:, None]
    bits = numpy.where((bits & both) == 0, both, bits & both)
    values = numpy.stack([bits & 0xF, bits >> 4], axis=2)
    values = numpy.where(chosen[:, :, None], values, 0)
    return pairs_from_beats(values)


def random_symbol_faults(rng, samples):
    chosen = rng.random((samples, ecc.CODEWORDS)).argsort(axis=1) < rng.integers(1, ecc.CODEWORDS + 1,
                                                                               size=samples)[:, None]
    pairs = rng.integers(1, 256, size=(samples, ecc.CODEWORDS, 2)).astype(numpy.uint8)
    return numpy.where(chosen[:, :, None], pairs, 0).astype(numpy.uint8)


def stuck_repeated_stored(rng, samples):
    """Every pair of clean symbols of a device on a line that repeats one codeword's data."""
    low, high = numpy.meshgrid(numpy.arange(256), numpy.arange(256), indexing="ij")
    clean = numpy.stack([low.ravel(), high.ravel()], axis=1).astype(numpy.uint8)
    return numpy.repeat(clean[:, None, :], ecc.CODEWORDS, axis=1)


def stuck_random_stored(rng, samples):
    """Clean symbols of a device on random lines, uniform for data and check devices alike."""
    return rng.integers(0, 256, size=(samples, ecc.CODEWORDS, 2)).astype(numpy.uint8)


# Flip classes give their errors directly; stuck classes give the clean
# symbols, and the error follows from the level and the poison shares
FLIP_CLASSES = {
    "bit": bit_faults,
    "dq": dq_faults,
    "nibble_dqs": nibble_dq_faults,
    "beat_two_nibbles": beat_two_nibble_faults,
    "codeword_two_nibbles": codeword_two_nibble_faults,
    "beats_two_nibbles": beats_two_nibble_faults,
    "random_symbols": random_symbol_faults,
}
STUCK_CLASSES = {
    "stuck_repeated": stuck_repeated_stored,
    "stuck_random": stuck_random_stored,
}
EXHAUSTIVE = {"bit", "dq", "beat_two_nibbles", "codeword_two_nibbles", "stuck_repeated"}


def class_errors(name, rng, samples, x8_device, poisoned):
    if name in FLIP_CLASSES:
        return FLIP_CLASSES[name](rng, samples)
    clean = STUCK_CLASSES[name](rng, samples)
    low, high = ecc.nibbles_of(x8_device)
    errors = []
    for level in (0, 1):
        stored = clean.copy()
        if poisoned:
            stored[:, :, 0] ^= ecc.share_array(low)
            stored[:, :, 1] ^= ecc.share_array(high)
        errors.append(stored ^ 0xFF if level else stored)
    return numpy.concatenate(errors)


# ----------------------------------------------------------------------------
# Outcomes
# ----------------------------------------------------------------------------


def outcomes(x8_device, pairs, mark, poisoned):
    """Outcome index per row, and the x4 device of each CORRECTED row."""
    s0, s1 = ecc.pair_syndromes(x8_device, pairs, poisoned)
    status, device = ecc.classify(s0, s1, mark, True)
    result = numpy.full(status.size, OUTCOMES.index("UE"), dtype=numpy.int8)
    if poisoned:
        result[status == ecc.DEC_POISON] = OUTCOMES.index("POISON")
        result[(status == ecc.DEC_CORRECTED) | (status == ecc.DEC_CLEAN)] = OUTCOMES.index("lost")
        return result, status, device
    low, high = ecc.nibbles_of(x8_device)
    only_low = (pairs[..., 1] == 0).all(axis=1)
    only_high = (pairs[..., 0] == 0).all(axis=1)
    right = ((device == low) & only_low) | ((device == high) & only_high)
    corrected = status == ecc.DEC_CORRECTED
    result[status == ecc.DEC_CLEAN] = OUTCOMES.index("clean")
    result[corrected & right] = OUTCOMES.index("right")
    result[corrected & ~right] = OUTCOMES.index("wrong")
    result[status == ecc.DEC_POISON] = OUTCOMES.index("POISON")
    return result, status, device


def agreement(rng, x8_device, pairs, mark, poisoned, status, device, rows):
    """Decodes sampled rows as whole lines with the line decoder; returns the disagreements."""
    failures = []
    for row in rng.choice(pairs.shape[0], size=min(rows, pairs.shape[0]), replace=False):
        line = [int(value) for value in rng.integers(0, 256, size=64)]
        sent = ecc.encode_line(line, poisoned)
        received = ecc.with_errors(sent, ecc.spread_errors(x8_device, pairs[row].tolist()))
        seen = ecc.decode_line(received, mark, True)
        expected_device = ecc.x8_of(int(device[row])) if status[row] == ecc.DEC_CORRECTED else 0
        if (seen[0], seen[1]) != (int(status[row]), expected_device):
            failures.append((x8_device, mark, poisoned, pairs[row].tolist(), seen[:2], int(status[row])))
    return failures


def mark_kind(x8_device, mark):
    if mark is None:
        return "none"
    return "own" if ecc.x8_of(mark) == x8_device else "other"


def main(argv):
    samples = 3000 if "--quick" in argv else SAMPLES
    ecc.prepare()
    rng = numpy.random.default_rng(SEED)
    marks = [None] + list(range(ecc.DEVICES))
    totals = {}
    cases = {}
    problems = []

    for name in list(FLIP_CLASSES) + list(STUCK_CLASSES):
        for x8_device in range(ecc.X8_DEVICES):
            for poisoned in (False, True):
                pairs = class_errors(name, rng, samples, x8_device, poisoned)
                for mark in marks:
                    result, status, device = outcomes(x8_device, pairs, mark, poisoned)
                    key = (name, x8_device, "poisoned" if poisoned else "clean", mark_kind(x8_device, mark))
                    counts = totals.setdefault(key, numpy.zeros(len(OUTCOMES), dtype=numpy.int64))
                    counts += numpy.bincount(result, minlength=len(OUTCOMES))

                    # Every miscorrection and every lost poison in a stated
                    # case, and every row of a stated case miscorrected
                    stated = ecc.stated_case(x8_device, pairs, mark, poisoned)
                    bad = (result == OUTCOMES.index("wrong")) | (result == OUTCOMES.index("lost"))
                    for case in set(stated[bad].tolist()) - {""}:
                        case_key = (case, name, x8_device, key[2], key[3])
                        cases[case_key] = cases.get(case_key, 0) + int((stated[bad] == case).sum())
                    unmatched = numpy.flatnonzero(bad & (stated == ""))
                    extra = numpy.flatnonzero(~bad & (stated != ""))
                    false_poison = numpy.flatnonzero(result == OUTCOMES.index("POISON")) if not poisoned else []
                    for label, rows in (("miscorrection in no stated case", unmatched),
                                        ("stated case not miscorrected", extra), ("POISON on a clean line",
                                                                                  false_poison)):
                        for row in rows[:3]:
                            problems.append(f"{label}: {name}, x8 device {x8_device}, {key[2]} line, mark {mark}, "
                                            f"errors {pairs[row].tolist()}, status {ecc.STATUS_NAMES[status[row]]}")
                    problems += [f"line decoder disagrees: {failure}" for failure in
                                 agreement(rng, x8_device, pairs, mark, poisoned, status, device, AGREEMENT_ROWS)]

    # Per class, device, line kind and mark kind
    print(f"{'class':22s} {'dev':>3s} {'line':8s} {'mark':5s} " + " ".join(f"{o:>9s}" for o in OUTCOMES) +
          f" {'wrong/lost':>11s}")
    for key, counts in totals.items():
        name, x8_device, line, kind = key
        total = int(counts.sum())
        bad = int(counts[OUTCOMES.index("wrong")] + counts[OUTCOMES.index("lost")])
        print(f"{name:22s} {x8_device:3d} {line:8s} {kind:5s} " + " ".join(f"{int(c):9d}" for c in counts) +
              f" {100.0 * bad / total:10.4f}%")

    print("\nstated cases seen (case, class, x8 device, line, mark kind: rows)")
    for key in sorted(cases):
        print(f"  {key[0]:14s} {key[1]:22s} {key[2]} {key[3]:8s} {key[4]:5s} {cases[key]}")

    print("\nclasses: " + ", ".join(f"{name} ({'every fault' if name in EXHAUSTIVE else 'sampled'})"
                                    for name in list(FLIP_CLASSES) + list(STUCK_CLASSES)))
    rows = sum(int(counts.sum()) for counts in totals.values())
    if problems:
        for text in problems[:40]:
            print("FAIL " + text)
        print(f"sweep: {rows} decodes, {len(problems)} problems")
        return 1
    print(f"sweep: {rows} decodes, every miscorrection and lost poison in a stated case")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
