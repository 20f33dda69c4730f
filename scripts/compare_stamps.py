#!/usr/bin/env python3
# ============================================================================
# compare_stamps.py : cycle stamps of one test in both simulators
# ============================================================================
"""Usage: compare_stamps.py TEST LOG LIST...

Runs TEST of the lists in the simulator as run_tests.py does, and compares
its stamp lines with those of LOG, the log of the same test in the coverage
build. Stamp lines are the test's own (STAMP), those of the reference model
("[cycle] ...", printed under +VERBOSE) and the cycle count of the summary.
The check fails when either run did not pass, when a log is missing or holds
no stamp line, or when the lines differ.

The simulator command comes from the environment, as for run_tests.py, and
its log goes into BUILD.
"""
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

STAMP = re.compile(r"^(STAMP \d+ |\[\d+\] |summary: \d+ cycles$)")
SHOWN = 10


def read_log(path):
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = any(l.startswith("TEST PASSED") for l in lines) and not any(l.startswith("TEST FAILED") for l in lines)
    return passed, [line for line in lines if STAMP.match(line)]


def main():
    if len(sys.argv) < 4:
        print(__doc__)
        return 1
    name, other_log, lists = sys.argv[1], sys.argv[2], sys.argv[3:]
    env = {key: os.environ.get(key, "") for key in ("SIM_CMD", "SIM_ARGS", "SIM_RANDOM_INIT")}
    missing = [key for key, value in env.items() if not value]
    if missing:
        print(f"stamps: {', '.join(missing)} not set; run through make")
        return 1
    build = os.environ.get("BUILD", "build/stamps")
    os.makedirs(build, exist_ok=True)

    tests = [test for path in lists for test in run_tests.parse(path) if test[0] == name]
    if len(tests) != 1:
        print(f"stamps: {name} is listed {len(tests)} times, expected once")
        return 1
    if not os.path.isfile(other_log):
        print(f"stamps: no log {other_log}, the coverage build did not run {name}")
        return 1

    _, passed, code, secs, log = run_tests.run(tests[0], env, build, int(os.environ.get("TEST_TIMEOUT", "900")))
    sim_passed, sim_lines = read_log(log)
    other_passed, other_lines = read_log(other_log)
    status = 0
    for what, path, ok, lines in (("simulator", log, passed and sim_passed, sim_lines),
                                  ("coverage build", other_log, other_passed, other_lines)):
        if not ok:
            print(f"stamps: {name} failed in the {what}, see {path}")
            status = 1
        if not lines:
            print(f"stamps: no stamp line in {path}")
            status = 1
    if status:
        return status

    differ = [(i, a, b) for i, (a, b) in enumerate(zip(sim_lines, other_lines)) if a != b]
    if differ or len(sim_lines) != len(other_lines):
        print(f"stamps: {name} differs, {len(differ)} of {min(len(sim_lines), len(other_lines))} stamp lines, "
              f"{len(sim_lines)} in the simulator and {len(other_lines)} in the coverage build")
        for i, a, b in differ[:SHOWN]:
            print(f"  line {i + 1}: simulator      {a}")
            print(f"  line {i + 1}: coverage build {b}")
        return 1
    print(f"stamps: {name} gives the same {len(sim_lines)} stamp lines in the simulator and the coverage build")
    return 0


if __name__ == "__main__":
    sys.exit(main())
