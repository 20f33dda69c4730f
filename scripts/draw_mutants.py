#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw RTL lines with shuf and pick one-line faults
# ============================================================================
"""Draws lines once and appends rows to the mutant table.

Usage: draw_mutants.py TABLE COUNT SEED

Each row names the test that should catch it: the unit's own test from
TESTS_BY_FILE, or the default for the file's folder.

Candidate lines are statements in the unit RTL (not include files or common
modules). A line is control logic when it drives or tests a valid, ready,
state, enable, count, pointer or condition; the rest are data. Half of the
draw comes from each class. Each line takes the first operator from the fixed
list below that applies to it. Rows already in the table are kept and lines
already drawn are never drawn again.
"""
import os
import re
import subprocess
import sys

UNIT_DIRS = ["rtl/axi", "rtl/amo", "rtl/ecc", "rtl/pipe", "rtl/mgmt", "rtl/top"]

TESTS_BY_FILE = {
    "rtl/amo/snd_amo_alu.v": "amo_alu_vectors",
    "rtl/amo/snd_fp_add.v": "fp_add_gaps",
    "rtl/amo/snd_amo_port.v": "amo_port_random",
    "rtl/amo/snd_resp_return.v": "resp_return_random",
    "rtl/pipe/snd_sched_if.v": "sched_if_credits",
    "rtl/mgmt/snd_regs.v": "regs_apb",
    "rtl/mgmt/snd_scrubber.v": "scrubber_random",
    "rtl/mgmt/snd_error_log.v": "error_log_random",
}
TESTS_BY_DIR = {
    "rtl/axi": "axi_random_1",
    "rtl/ecc": "ecc_vectors_b2b",
    "rtl/pipe": "pipe_random_1",
    "rtl/top": "rand_mixed",
    "rtl/mgmt": "regs_apb",
    "rtl/amo": "amo_port_random",
}

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-or", r"\^", "|"),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|_en\b|enable|count|ptr|pointer|full|empty|grant|stall|\bif\b|case|==|!=|&&|\|\|")
STATEMENT = re.compile(r"^\s*(assign\b|[A-Za-z_][\w\[\]:+\-. ]*(<=|=)[^=])")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")


def candidates():
    rows = []
    for unit_dir in UNIT_DIRS:
        for name in sorted(os.listdir(unit_dir)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(unit_dir, name)
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//", 1)[0]
                    condition = bool(CONDITION.match(code))
                    if not (STATEMENT.match(code) or condition) or "localparam" in code or "parameter" in code:
                        continue
                    if "rst_n" in code or code.strip().startswith(("input", "output", "//")):
                        continue
                    if operator_for(code) is None:
                        continue
                    kind = "control" if condition or CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, text.rstrip("\n"), kind))
    return rows


def masked(text):
    """Blank out bit selects, widths and replication counts, which take no fault."""
    out = list(text)
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth:
            out[index] = " "
        if char == "]" and depth:
            depth -= 1
    for match in re.finditer(r"\{\s*\(?[^{}()]*\)?\s*\{", text):
        for index in range(match.start() + 1, match.end() - 1):
            out[index] = " "
    return "".join(out)


def operator_for(code):
    rhs = code if CONDITION.match(code) else (code.split("=", 1)[1] if "=" in code else code)
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, masked(rhs)):
            return name, pattern, replacement
    return None


def substitute(text, pattern, replacement):
    match = re.search(pattern, masked(text))
    return text[: match.start()] + replacement + text[match.end():]


def mutate(text, pattern, replacement):
    if CONDITION.match(text):
        return substitute(text, pattern, replacement)
    head, sep, tail = text.partition("<=") if "<=" in text.split("//")[0] else text.partition("=")
    return head + sep + substitute(tail, pattern, replacement)


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-128-ctr", "-pass", "pass:" + seed, "-nosalt", "-pbkdf2"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    with open("/tmp/mutant_seed.bin", "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/mutant_seed.bin"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    table, count, seed = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#") and line.strip()]
    taken = {(row[1], row[2]) for row in existing}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken]
    picked = []
    for kind in ("control", "data"):
        keys = [f"{c[0]}:{c[1]}" for c in pool if c[3] == kind]
        want = count // 2 if kind == "control" else count - count // 2
        for key in shuf(keys, want, seed + kind):
            path, number = key.rsplit(":", 1)
            picked.append(next(c for c in pool if c[0] == path and c[1] == int(number)))
    next_id = len(existing) + 1
    with open(table, "a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL, never to the product.\n")
            handle.write("# id\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for path, number, text, kind in picked:
            name, pattern, replacement = operator_for(text.split("//", 1)[0])
            new = mutate(text, pattern, replacement)
            test = TESTS_BY_FILE.get(path, TESTS_BY_DIR[os.path.dirname(path)])
            handle.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{name}\t{text.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
