#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw RTL lines with shuf and pick one-line faults
# ============================================================================
"""Draws lines once and appends rows to the mutant table.

Usage: draw_mutants.py [--files FILE,FILE...] [--lines LIST] TABLE COUNT SEED [CONTROL]

CONTROL is the number of control lines in the draw, half of COUNT by
default, so that a later draw can restore the balance of the table.
--files keeps only the candidate lines of the unit files it lists, so that a
draw can be taken on new RTL. The draw itself is unchanged.
--lines keeps only the candidate lines named in LIST, either a unified diff
(git diff OLD NEW -- rtl/) or FILE:LINE pairs, one a line. Of a diff, the
lines it adds are taken, except those whose text, whitespace aside, it also
removes from the same file, which were realigned or moved. Each line is found
in the current tree at its number, or else as the one line of its file with
that text. A line found neither way stops the draw.

Each row names the test that should catch it: the unit's own test from
TESTS_BY_FILE, or the default for the file's folder.

Candidate lines are statements in the unit RTL (not include files or common
modules). A line is control logic when it drives or tests a valid, ready,
state, enable, count, pointer or condition; the rest are data. Half of the
draw comes from each class. Each line takes the first operator from the fixed
list below that applies to it. Rows already in the table are kept, and the
line of every row, found where it now stands by the mutant runner's search,
is never drawn again. New rows take the ids after the highest id in the table,
rows left as comments included. A row whose old text occurs more than once in
rtl/ gets the lines above it as its context.
"""
import os
import re
import subprocess
import sys
import tempfile

UNIT_DIRS = ["rtl/axi", "rtl/amo", "rtl/ecc", "rtl/pipe", "rtl/mgmt", "rtl/top"]

TESTS_BY_FILE = {
    "rtl/amo/snd_amo_alu.v": "amo_alu_vectors",
    "rtl/amo/snd_fp_add.v": "fp_add_gaps",
    "rtl/amo/snd_amo_port.v": "amo_port_random",
    "rtl/amo/snd_resp_return.v": "resp_return_random",
    "rtl/amo/snd_admit.v": "admit_random_1",
    "rtl/pipe/snd_sched_if.v": "pipe_random_retain",
    "rtl/pipe/snd_class_intake.v": "pipe_class_random",
    "rtl/pipe/snd_source_arb.v": "pipe_random_1",
    "rtl/pipe/snd_retain_cache.v": "retain_cache_random",
    "rtl/mgmt/snd_regs.v": "regs_apb",
    "rtl/mgmt/snd_regs_admit.v": "regs_apb",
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


def candidates(only=None):
    rows = []
    for unit_dir in UNIT_DIRS:
        for name in sorted(os.listdir(unit_dir)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(unit_dir, name)
            if only is not None and path not in only:
                continue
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
    # Lookahead, so that a count right after an opening brace ({{(A - B) {...}}) is found too
    for match in re.finditer(r"(?=(\{\s*\(?[^{}()]*\)?\s*\{))", text):
        for index in range(match.start(1) + 1, match.end(1) - 1):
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
    # The first "=" is the assignment, so a "<=" compare on its right is no nonblocking assignment
    code = text.split("//")[0]
    first = code.find("=")
    nonblocking = first > 0 and code[first - 1] == "<"
    head, sep, tail = text.partition("<=") if nonblocking else text.partition("=")
    return head + sep + substitute(tail, pattern, replacement)


def listed_lines(path):
    """(file, line) pairs of a diff's added lines or of a FILE:LINE list, as found in the current tree."""
    from run_mutants import strict_key

    with open(path) as handle:
        text = handle.read()
    wanted = []
    if re.search(r"^\+\+\+ ", text, re.M):
        added, removed, name, number = [], {}, None, 0
        for line in text.splitlines():
            if line.startswith("--- "):
                continue
            if line.startswith("+++ "):
                name = line[6:].strip() if line.startswith("+++ b/") else None
                continue
            hunk = re.match(r"@@ -\S+ \+(\d+)", line)
            if hunk:
                number = int(hunk.group(1))
                continue
            if name is None or line.startswith("\\"):
                continue
            if line.startswith("+"):
                added.append((name, number, line[1:]))
                number += 1
            elif line.startswith("-"):
                removed.setdefault(name, set()).add(strict_key(line[1:]))
            else:
                number += 1
        wanted = [(name, number, body) for name, number, body in added
                  if strict_key(body) and strict_key(body) not in removed.get(name, set())]
    else:
        for line in text.splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, number = line.rpartition(":")
                if not name or not number.isdigit():
                    raise SystemExit(f"--lines: not a FILE:LINE pair: {line}")
                wanted.append((os.path.normpath(name), int(number), None))

    found, files = set(), {}
    for name, number, body in wanted:
        if not os.path.isfile(name):
            raise SystemExit(f"--lines: {name} is not in the current tree")
        if name not in files:
            with open(name) as handle:
                files[name] = handle.readlines()
        lines = files[name]
        if body is None:
            if not 1 <= number <= len(lines):
                raise SystemExit(f"--lines: {name}:{number} is past the end of the file")
            found.add((name, number))
            continue
        if number <= len(lines) and strict_key(lines[number - 1]) == strict_key(body):
            found.add((name, number))
            continue
        hits = [i + 1 for i, other in enumerate(lines) if strict_key(other) == strict_key(body)]
        if len(hits) != 1:
            raise SystemExit(f"--lines: {name}:{number} is found {len(hits)} times in the current tree: {body.strip()}")
        found.add((name, hits[0]))
    return found


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-128-ctr", "-pass", "pass:" + seed, "-nosalt", "-pbkdf2"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile(suffix=".bin") as handle:
        handle.write(source)
        handle.flush()
        result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + handle.name],
                                input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    from run_mutants import Place, locate, read_table, rtl_files, strict_key, unique_context

    argv = sys.argv[1:]
    only = None
    if "--files" in argv:
        at = argv.index("--files")
        if at + 1 >= len(argv):
            raise SystemExit("--files needs a comma-separated list of unit RTL files")
        only = [os.path.normpath(path) for path in argv[at + 1].split(",") if path]
        del argv[at:at + 2]
        units = {os.path.join(unit_dir, name) for unit_dir in UNIT_DIRS for name in os.listdir(unit_dir)}
        unknown = [path for path in only if path not in units]
        if unknown or not only:
            raise SystemExit(f"--files: not unit RTL files: {' '.join(unknown) or 'none given'}")
    allowed = None
    if "--lines" in argv:
        at = argv.index("--lines")
        if at + 1 >= len(argv):
            raise SystemExit("--lines needs a diff or a file of FILE:LINE pairs")
        allowed = listed_lines(argv[at + 1])
        del argv[at:at + 2]
    table, count, seed = argv[0], int(argv[1]), argv[2]
    control = int(argv[3]) if len(argv) > 3 else count // 2
    rows, _ = read_table(table) if os.path.exists(table) else ([], [])
    ids = [int(row["id"][1:]) for row in rows]
    if os.path.exists(table):
        with open(table) as handle:
            ids += [int(match.group(1)) for match in re.finditer(r"^# M(\d+) ", handle.read(), re.M)]

    # Lines of the table where they stand now
    taken, cache = set(), {}
    for row in rows:
        place, problem = locate(row, ".", cache)
        if problem:
            raise SystemExit(f"{row['id']}: {problem}; relocate the table before a draw")
        taken.add((place.path, place.line))
    pool = [c for c in candidates(only) if (c[0], c[1]) not in taken]
    if allowed is not None:
        pool = [c for c in pool if (c[0], c[1]) in allowed]

    picked = []
    for kind in ("control", "data"):
        keys = [f"{c[0]}:{c[1]}" for c in pool if c[3] == kind]
        want = control if kind == "control" else count - control
        for key in shuf(keys, want, seed + kind):
            path, number = key.rsplit(":", 1)
            picked.append(next(c for c in pool if c[0] == path and c[1] == int(number)))

    if len(picked) < count:
        raise SystemExit(f"draw: {len(picked)} lines drawn of {count} asked, too few candidates; nothing appended")

    files = rtl_files(".")
    next_id = max(ids, default=0) + 1
    with open(table, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL, never to the product.\n")
            handle.write("# id\tfile\tline\tclass\toperator\told\tnew\ttest\tcontext\tnote\n")
        for path, number, text, kind in picked:
            name, pattern, replacement = operator_for(text.split("//", 1)[0])
            new = mutate(text, pattern, replacement)
            test = TESTS_BY_FILE.get(path, TESTS_BY_DIR[os.path.dirname(path)])
            hits = sum(1 for other in files for line in open(other) if strict_key(line) == strict_key(text))
            context = ""
            if hits > 1:
                place = Place(path, number - 1, text + "\n", [], None)
                context = unique_context(".", place, cache, files)
                if context is None:
                    raise SystemExit(f"{path}:{number}: no context singles the line out")
            fields = [f"M{next_id:02d}", path, str(number), kind, name, text.strip(), new.strip(), test]
            if context:
                fields.append(context)
            handle.write("\t".join(fields) + "\n")
            next_id += 1
    scope = ",".join(only) if only else "every unit file"
    if allowed is not None:
        scope += f", {len(pool)} candidate lines of the list"
    print(f"draw: {len(picked)} rows appended, seed {seed}, {control} control and {count - control} data asked, "
          f"on {scope}")


if __name__ == "__main__":
    main()
