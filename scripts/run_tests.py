#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the test list in parallel and summarize
# ============================================================================
"""Each line of a list is: name filelist top seed [plusargs...] [xfail].

A test passes when the simulator exits 0 and its log holds a line starting
with "TEST PASSED" and no line starting with "TEST FAILED".
"""
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time


def parse(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            xfail = words[-1] == "xfail"
            if xfail:
                words = words[:-1]
            name, flist, top, seed = words[:4]
            tests.append((name, flist, top, seed, words[4:], xfail))
    return tests


def run(test, sim, build, timeout):
    name, flist, top, seed, plusargs, xfail = test
    os.makedirs(build, exist_ok=True)
    log = os.path.join(build, name + ".log")
    cmd = shlex.split(sim) + ["-f", flist, "--top", top, "--seed", seed] + plusargs
    start = time.time()
    try:
        with open(log, "w") as out:
            proc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = (code == 0 and "\nTEST PASSED" in "\n" + text and "\nTEST FAILED" not in "\n" + text)
    return name, passed, xfail, code, time.time() - start, log


def main():
    sim = os.environ.get("SIM_CMD")
    if not sim:
        print("SIM_CMD is not set; run through make")
        return 1
    build = os.environ.get("BUILD", "build/test")
    jobs = int(os.environ.get("JOBS", os.cpu_count() or 2))
    timeout = int(os.environ.get("TEST_TIMEOUT", "900"))
    only = os.environ.get("TESTS", "").split()
    tests = [t for path in sys.argv[1:] for t in parse(path) if not only or t[0] in only]
    failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, passed, xfail, code, secs, log in pool.map(lambda t: run(t, sim, build, timeout), tests):
            if passed and not xfail:
                verdict = "PASS"
            elif xfail:
                verdict = "XPASS (known issue now passes)" if passed else "XFAIL (known issue)"
                expected += 1
            else:
                verdict = "FAIL"
                failed += 1
            print(f"{verdict:8s} {name:40s} {secs:7.1f}s  exit {code}  {log}", flush=True)
    passed = len(tests) - failed - expected
    if expected:
        print(f"{expected} known-issue tests ran and were not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
