#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# ============================================================================
"""Usage: run_mutants.py TABLE ENABLED_UNITS_FILE [OPEN_FILE]

OPEN_FILE lists survivors that still wait for a test or a proof, one id and
its reason a line. They are reported as open and listed with the known
issues; any other survivor fails the run.

Only rows whose file is listed in the enabled file run; the others are
reported as not yet run. A mutant is killed when its test reports a failure
(a failed check, assertion or the cycle watchdog). A build error or a
wall-clock time-out is not a kill.
"""
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys

KILL_MARKS = ("TEST FAILED", "Assertion", "assertion", "$error", "Error:", "ERROR")


def load_tests():
    tests = {}
    for name in sorted(os.listdir("dv/lists")):
        if name.endswith(".list"):
            with open(os.path.join("dv/lists", name)) as handle:
                for line in handle:
                    words = line.split("#", 1)[0].split()
                    if len(words) >= 4:
                        if words[-1] == "xfail":
                            continue
                        tests[words[0]] = words[1:]
    return tests


def run_one(row, tests, sim, build, timeout):
    ident, path, number, kind, operator, old, new, test = row[:8]
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    shutil.copytree("dv", os.path.join(work, "dv"))
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.readlines()
    places = [i for i, line in enumerate(lines) if line.strip() == old]
    if not places:
        return ident, "line gone", test
    index = min(places, key=lambda i: abs(i - (int(number) - 1)))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    if test not in tests:
        return ident, "no such test", test
    flist, top, seed, *plusargs = tests[test]
    args = os.environ.get("SIM_ARGS", "-f {filelist} --top {top} --seed {seed}")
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
        return ident, "time-out (no kill)", test
    with open(log, errors="replace") as handle:
        text = handle.read()
    if "TEST PASSED" in text and proc.returncode == 0:
        return ident, "survived", test
    if any(mark in text for mark in KILL_MARKS) and "TEST" in text:
        return ident, "killed", test
    return ident, "no build (no kill)", test


def main():
    table, enabled_file = sys.argv[1], sys.argv[2]
    sim = os.environ.get("SIM_CMD")
    if not sim:
        print("SIM_CMD is not set; run through make")
        return 1
    build = os.path.abspath(os.environ.get("BUILD", "build/mutants"))
    timeout = int(os.environ.get("TEST_TIMEOUT", "600"))
    with open(enabled_file) as handle:
        enabled = {line.split("#", 1)[0].strip() for line in handle} - {""}
    with open(table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    tests = load_tests()
    active = [row for row in rows if row[1] in enabled]
    for row in rows:
        if row[1] not in enabled:
            print(f"{row[0]:4s} not yet run   {row[1]}:{row[2]}")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        for ident, verdict, test in pool.map(lambda r: run_one(r, tests, sim, build, timeout), active):
            print(f"{ident:4s} {verdict:20s} {test}", flush=True)
            results.append(verdict)
    open_ids = set()
    if len(sys.argv) > 3 and os.path.exists(sys.argv[3]):
        with open(sys.argv[3]) as handle:
            open_ids = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    killed = sum(1 for verdict in results if verdict == "killed")
    survived = [row[0] for row, verdict in zip(active, results) if verdict != "killed"]
    unexpected = [ident for ident in survived if ident not in open_ids]
    print(f"mutants: {killed} killed, {len(survived)} not killed ({len(survived) - len(unexpected)} listed as open), "
          f"{len(rows) - len(active)} not yet run")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
