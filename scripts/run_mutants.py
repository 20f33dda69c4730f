#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# ============================================================================
"""Usage: run_mutants.py [--relocate] TABLE ENABLED_FILE [OPEN_FILE [WAIVED_FILE]]

Every row is found in the RTL by its old text before it is applied. The named
file is searched first and then every other file under rtl/, so a line that
a file split moved is still the same line. Whitespace never counts. When the
text is found nowhere, the search is repeated with bit ranges, replication
counts and the form of sized constants set aside, which finds a line whose
literal widths were replaced by named ones. A text that occurs more than once
is resolved by the row's context (the lines just above it), or else by the
row's line number in its named file, and is otherwise reported as ambiguous.
A row whose text is found nowhere is reported as line gone. Both fail the run.

--relocate writes the located file, line and text back into the table and
runs nothing. A reworded row takes the renamed text, with the row's operator
applied to it again, and says so in its note.

OPEN_FILE lists survivors that still wait for a test or a proof, one id and
its reason a line. A survivor with a proof file dv/mutants/proofs/<id>.sby has
its equivalence proof run (dv/mutants/proofs/prove.py) and counts as proved
only when the proof passes. WAIVED_FILE lists survivors that are waived, one id
and its reason a line, at most MAX_WAIVERS of them. Any other survivor fails
the run, and so does a waiver without a reason or past the limit.

Only rows whose file is listed in the enabled file run. A mutant is killed
when its test prints TEST FAILED (a failed check or the cycle watchdog) or the
simulator reports a failed assertion or $error while the test runs. A build
error, a crash or a wall-clock time-out is not a kill.
"""
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw_mutants import OPERATORS, mutate  # noqa: E402

COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "context", "note"]
CONTEXT_SEP = r" \n "
MAX_WAIVERS = 2
RUNTIME_ERROR = re.compile(r"^ERROR: .*\n\s+Time: \d+", re.M)

# ============================================================================
# Table
# ============================================================================


def read_table(path):
    """Rows as dicts, and every line of the file with the row index it holds."""
    rows, layout = [], []
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                layout.append(text)
                continue
            fields = text.split("\t")
            if len(fields) < 8:
                raise SystemExit(f"{path}: row with {len(fields)} fields: {text}")
            fields += [""] * (len(COLUMNS) - len(fields))
            layout.append(len(rows))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows, layout


def write_table(path, rows, layout):
    with open(path, "w") as handle:
        for item in layout:
            if isinstance(item, int):
                row = rows[item]
                fields = [row[name] for name in COLUMNS]
                while fields and fields[-1] == "" and len(fields) > 8:
                    fields.pop()
                handle.write("\t".join(fields) + "\n")
            elif item.startswith("# id\t"):
                handle.write("# " + "\t".join(COLUMNS) + "\n")
            else:
                handle.write(item + "\n")


# ============================================================================
# Locating a row's line
# ============================================================================


def code_of(text):
    return text.split("//", 1)[0]


def strict_key(text):
    return re.sub(r"\s+", "", code_of(text))


def _literal(match):
    base, digits = match.group(1).lower(), match.group(2).replace("_", "").lower()
    if set(digits) <= {"0"}:
        return "#fill0"
    if base == "b" and set(digits) <= {"1"}:
        return "#fill1"
    try:
        return "#" + str(int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[base]))
    except ValueError:
        return "#" + digits


def loose_key(text):
    """Key of a line with its literal widths set aside."""
    code = strict_key(text)
    code = re.sub(r"\{[^{}]*\{1'b([01])\}\}", r"#fill\1", code)
    code = re.sub(r"\d*'[sS]?([bBoOdDhH])([0-9a-fA-FxXzZ_?]+)", _literal, code)
    while True:
        stripped = re.sub(r"\[[^\[\]]*\]", "<>", code)
        if stripped == code:
            return code
        code = stripped


def rtl_files(root):
    return sorted(os.path.relpath(p, root) for p in glob.glob(os.path.join(root, "rtl", "**", "*.v"), recursive=True))


def read_lines(root, path, cache):
    if path not in cache:
        with open(os.path.join(root, path)) as handle:
            cache[path] = handle.readlines()
    return cache[path]


def above(lines, index, count):
    """The count nearest code lines above index, top first."""
    found = []
    i = index - 1
    while i >= 0 and len(found) < count:
        if strict_key(lines[i]):
            found.append(lines[i])
        i -= 1
    return list(reversed(found))


def context_lines(row):
    return [part for part in row["context"].split(CONTEXT_SEP.strip()) if part.strip()] if row["context"] else []


def context_fits(lines, index, context):
    near = above(lines, index, len(context))
    return len(near) == len(context) and all(loose_key(a) == loose_key(b) for a, b in zip(near, context))


def operator_of(row):
    for name, pattern, replacement in OPERATORS:
        if name == row["operator"]:
            return pattern, replacement
    raise SystemExit(f"{row['id']}: unknown operator {row['operator']}")


class Place:
    def __init__(self, path, index, text, how, new):
        self.path, self.index, self.text, self.how, self.new = path, index, text, how, new

    @property
    def line(self):
        return self.index + 1


def locate(row, root=".", cache=None):
    """Returns (Place, None) or (None, problem)."""
    cache = {} if cache is None else cache
    named = row["file"]
    files = rtl_files(root)
    scopes = [[named] if named in files else [], [path for path in files if path != named]]
    context = context_lines(row)
    for keyfn, reworded in ((strict_key, False), (loose_key, True)):
        key = keyfn(row["old"])
        for scope in scopes:
            hits = [(path, i) for path in scope for i, text in enumerate(read_lines(root, path, cache))
                    if keyfn(text) == key]
            if not hits:
                continue
            if context:
                hits = [(path, i) for path, i in hits if context_fits(read_lines(root, path, cache), i, context)]
                if not hits:
                    continue
            elif len(hits) > 1:
                at_line = [(path, i) for path, i in hits if path == named and i == int(row["line"]) - 1]
                if len(at_line) != 1:
                    where = ", ".join(f"{path}:{i + 1}" for path, i in hits)
                    return None, f"ambiguous, the old text occurs at {where} and no context or line decides"
                hits = at_line
            if len(hits) > 1:
                where = ", ".join(f"{path}:{i + 1}" for path, i in hits)
                return None, f"ambiguous, the context fits {where}"
            path, index = hits[0]
            text = read_lines(root, path, cache)[index]
            how = []
            if path != named:
                how.append("moved")
            if reworded:
                how.append("reworded")
            new, problem = mutated(row, text, reworded)
            if problem:
                return None, problem
            return Place(path, index, text, how, new), None
    return None, "line gone, its statement is nowhere in rtl/"


def mutated(row, text, reworded):
    """The line with the row's fault, from the row itself or by its operator."""
    indent = text[: len(text) - len(text.lstrip())]
    if text.strip() == row["old"]:
        return indent + row["new"] + "\n", None
    pattern, replacement = operator_of(row)
    try:
        new = mutate(text.rstrip("\n"), pattern, replacement)
    except AttributeError:
        return None, f"operator {row['operator']} no longer applies to the line"
    keyfn = loose_key if reworded else strict_key
    if keyfn(new) != keyfn(row["new"]) or strict_key(new) == strict_key(text):
        return None, f"operator {row['operator']} lands elsewhere in the reworded line"
    return new.rstrip("\n") + "\n", None


def unique_context(root, place, cache, files):
    """Fewest lines above the place that single it out among its text's occurrences."""
    key = strict_key(place.text)
    hits = [(path, i) for path in files for i, text in enumerate(read_lines(root, path, cache)) if strict_key(text) == key]
    lines = read_lines(root, place.path, cache)
    for count in range(1, 6):
        context = above(lines, place.index, count)
        fits = [h for h in hits if context_fits(read_lines(root, h[0], cache), h[1], context)]
        if fits == [(place.path, place.index)]:
            return CONTEXT_SEP.join(line.strip() for line in context)
    return None


# ============================================================================
# Running one mutant
# ============================================================================


def load_tests():
    tests = {}
    for name in sorted(os.listdir("dv/lists")):
        if name.endswith(".list"):
            with open(os.path.join("dv/lists", name)) as handle:
                for line in handle:
                    words = line.split("#", 1)[0].split()
                    if len(words) >= 4 and words[-1] != "xfail":
                        tests[words[0]] = words[1:]
    return tests


def judge(text, code):
    """Kill only on a failure that the running test reported."""
    failed = [line for line in text.splitlines() if line.startswith("TEST FAILED")]
    if failed:
        return "killed", failed[0]
    error = RUNTIME_ERROR.search(text)
    if error:
        return "killed", error.group(0).splitlines()[0]
    if code == 0 and any(line.startswith("TEST PASSED") for line in text.splitlines()):
        return "survived", ""
    tail = [line for line in text.splitlines() if line.strip()][-1:] or ["empty log"]
    return "no verdict (no kill)", f"exit {code}: {tail[0][:120]}"


# A checker that fails in every cycle can write gigabytes before the cycle
# watchdog ends the run, so only the two ends of a log are read. The first
# runtime error is near its start and the test's verdict at its end.
LOG_END_BYTES = 4 << 20


def read_ends(path):
    size = os.path.getsize(path)
    with open(path, "rb") as handle:
        if size <= 2 * LOG_END_BYTES:
            data = handle.read()
        else:
            head = handle.read(LOG_END_BYTES)
            handle.seek(size - LOG_END_BYTES)
            data = head[:head.rfind(b"\n") + 1] + handle.read().split(b"\n", 1)[-1]
    return data.decode(errors="replace")


def run_one(row, place, tests, sim, build, timeout):
    ident, test = row["id"], row["test"]
    start = time.time()
    if test not in tests:
        return "no such test", "", 0.0
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    shutil.copytree("dv", os.path.join(work, "dv"))
    target = os.path.join(work, place.path)
    with open(target) as handle:
        lines = handle.readlines()
    if lines[place.index] != place.text:
        return "no verdict (no kill)", f"{place.path} changed while the run started", 0.0
    lines[place.index] = place.new
    with open(target, "w") as handle:
        handle.writelines(lines)
    flist, top, seed, *plusargs = tests[test]
    args = os.environ.get("SIM_ARGS") or "-f {filelist} --top {top} --seed {seed}"
    cmd = shlex.split(sim) + shlex.split(args.format(filelist=flist, top=top, seed=seed))
    for word in plusargs:
        if word.startswith("random_init="):
            template = os.environ.get("SIM_RANDOM_INIT", "")
            cmd += shlex.split(template.format(seed=seed, module=word.split("=", 1)[1]))
        else:
            cmd.append(word)
    log = os.path.join(work, "run.log")
    try:
        with open(log, "w") as out:
            proc = subprocess.run(cmd, cwd=work, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out (no kill)", f"after {timeout} s", time.time() - start
    verdict, reason = judge(read_ends(log), proc.returncode)
    return verdict, reason, time.time() - start


# ============================================================================
# Main
# ============================================================================


def relocate(table, rows, layout):
    cache, files, changed = {}, rtl_files("."), 0
    problems = 0
    for row in rows:
        place, problem = locate(row, ".", cache)
        if problem:
            print(f"{row['id']:4s} {problem}")
            problems += 1
            continue
        old_place = f"{row['file']}:{row['line']}"
        moved = place.path != row["file"] or place.line != int(row["line"])
        text = place.text.strip()
        notes = []
        if place.path != row["file"]:
            notes.append(f"moved from {row['file']}")
        if "reworded" in place.how:
            notes.append(f"old and new text follow the named widths of {place.path}, operator {row['operator']} kept")
        for note in notes:
            if note not in row["note"]:
                row["note"] = "; ".join(part for part in (row["note"], note) if part)
        if row["old"] != text:
            row["old"], row["new"] = text, place.new.strip()
        row["file"], row["line"] = place.path, str(place.line)
        if not row["context"]:
            hits = sum(1 for path in files for t in read_lines(".", path, cache) if strict_key(t) == strict_key(text))
            if hits > 1:
                row["context"] = unique_context(".", place, cache, files) or ""
                print(f"{row['id']:4s} context recorded: {row['context'] or 'none singles the line out'}")
        if moved or place.how:
            changed += 1
            print(f"{row['id']:4s} {' and '.join(place.how) or 'shifted'} {old_place} -> {place.path}:{place.line}")
    write_table(table, rows, layout)
    print(f"relocate: {len(rows)} rows, {changed} moved or reworded, {problems} not located")
    return 1 if problems else 0


def main():
    argv = sys.argv[1:]
    relocating = "--relocate" in argv
    argv = [arg for arg in argv if arg != "--relocate"]
    table, enabled_file = argv[0], argv[1]
    rows, layout = read_table(table)
    if relocating:
        return relocate(table, rows, layout)

    sim = os.environ.get("SIM_CMD")
    if not sim:
        print("SIM_CMD is not set; run through make")
        return 1
    build = os.path.abspath(os.environ.get("BUILD", "build/mutants"))
    timeout = int(os.environ.get("TEST_TIMEOUT") or 1800)
    jobs = int(os.environ.get("JOBS") or os.cpu_count() or 2)
    only = set(os.environ.get("MUTANTS", "").split())
    with open(enabled_file) as handle:
        enabled = {line.split("#", 1)[0].strip() for line in handle} - {""}
    def reasons(path):
        listed = {}
        if path and os.path.exists(path):
            with open(path) as handle:
                for line in handle:
                    if line.strip() and not line.startswith("#"):
                        ident, _, reason = line.strip().partition(" ")
                        listed[ident] = reason.strip()
        return listed

    open_ids = reasons(argv[2] if len(argv) > 2 else None)
    waived_ids = reasons(argv[3] if len(argv) > 3 else None)
    bad_waivers = [ident for ident, reason in waived_ids.items() if not reason]
    if len(waived_ids) > MAX_WAIVERS or bad_waivers:
        print(f"waivers: {len(waived_ids)} listed, at most {MAX_WAIVERS}, each with its reason; "
              f"without a reason: {' '.join(bad_waivers) or 'none'}")
        return 1
    tests = load_tests()
    started = time.time()

    # Locate every row on this tree
    cache, active, failed, not_run = {}, [], [], 0
    for row in rows:
        if only and row["id"] not in only:
            continue
        place, problem = locate(row, ".", cache)
        path = place.path if place else row["file"]
        if path not in enabled and row["file"] not in enabled:
            print(f"{row['id']:4s} not yet run           {path}")
            not_run += 1
            continue
        if problem:
            print(f"{row['id']:4s} {problem}")
            failed.append(row["id"])
            continue
        if place.how:
            print(f"{row['id']:4s} {' and '.join(place.how)} {row['file']}:{row['line']} -> {place.path}:{place.line}")
        active.append((row, place))

    # Run
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_one, row, place, tests, sim, build, timeout): (row, place) for row, place in active}
        for future in concurrent.futures.as_completed(futures):
            row, place = futures[future]
            verdict, reason, secs = future.result()
            results[row["id"]] = verdict
            print(f"{row['id']:4s} {verdict:21s} {row['test']:22s} {place.path}:{place.line}  {secs:6.0f} s  {reason}",
                  flush=True)

    # Proofs of the survivors that have one, side by side
    def prove(ident):
        env = dict(os.environ, BUILD=os.path.join(build, "proofs"), MUTANT_TABLE=os.path.abspath(table))
        begin = time.time()
        proc = subprocess.run([sys.executable, "dv/mutants/proofs/prove.py", ident], env=env,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        first = proc.stdout.splitlines()[0] if proc.stdout.strip() else f"{ident}  proof did not run"
        return ident, proc.returncode == 0, f"{first}  {time.time() - begin:.0f} s"

    provable = [row["id"] for row, _ in active if results[row["id"]] == "survived" and row["id"] not in open_ids
                and row["id"] not in waived_ids
                and os.path.isfile(os.path.join("dv", "mutants", "proofs", row["id"].lower() + ".sby"))]
    proved = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(jobs, len(provable)))) as pool:
        for ident, passed, line in pool.map(prove, provable):
            print(line, flush=True)
            if passed:
                proved.append(ident)

    killed = [ident for ident, verdict in results.items() if verdict == "killed"]
    survivors = [ident for ident, verdict in results.items() if verdict == "survived"]
    listed = [ident for ident in survivors if ident in open_ids]
    waived = [ident for ident in survivors if ident in waived_ids and ident not in listed]
    unexpected = failed + [ident for ident, verdict in results.items()
                           if verdict != "killed" and ident not in proved and ident not in listed and ident not in waived]
    for ident in listed:
        print(f"{ident:4s} open: {open_ids[ident]}")
    for ident in waived:
        print(f"{ident:4s} waived: {waived_ids[ident]}")
    for ident in sorted(set(killed) & set(waived_ids)):
        print(f"{ident:4s} killed, its waiver is no longer needed")
    print(f"mutants: {len(killed)} killed, {len(proved)} proved equivalent, {len(waived)} waived, {len(listed)} open, "
          f"{len(unexpected)} failed ({' '.join(sorted(unexpected)) or 'none'}), {not_run} not yet run, "
          f"{time.time() - started:.0f} s")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
