#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the test lists in parallel and summarize
# ============================================================================
"""Usage: run_tests.py LIST...

Each line of a list is: name filelist top seed [plusarg ...] [random_init=MODULE] [xfail].
random_init=MODULE starts every instance of MODULE from a random state drawn
from the seed. A test passes when the simulator exits 0 and its log holds a
line starting with "TEST PASSED" and no line starting with "TEST FAILED". A
test marked xfail is a known issue: it runs, and its result does not count.

The simulator command comes from the environment, as make sets it: SIM_CMD,
SIM_ARGS (with {filelist}, {top} and {seed}) and SIM_RANDOM_INIT (with {seed}
and {module}).

SEEDS, a list of seeds and ranges such as "101-120 7174", runs each selected
test once on every seed given instead of on its list seed, under the name
NAME_sSEED.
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
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            xfail = words[-1] == "xfail"
            if xfail:
                words = words[:-1]
            if len(words) < 4 or not words[3].isdigit():
                raise SystemExit(f"{path}:{number}: expected name filelist top seed, got: {line.strip()}")
            tests.append((words[0], words[1], words[2], words[3], words[4:], xfail))
    return tests


def parse_seeds(text):
    seeds = []
    for word in text.split():
        low, _, high = word.partition("-")
        if not low.isdigit() or (high and (not high.isdigit() or int(high) < int(low))):
            raise SystemExit(f"SEEDS: expected a seed or a range such as 101-120, got: {word}")
        seeds += [str(seed) for seed in range(int(low), int(high or low) + 1)]
    return seeds


def command(test, env):
    name, flist, top, seed, extra, xfail = test
    cmd = shlex.split(env["SIM_CMD"])
    cmd += [word.format(filelist=flist, top=top, seed=seed) for word in shlex.split(env["SIM_ARGS"])]
    for word in extra:
        if word.startswith("random_init="):
            module = word.split("=", 1)[1]
            cmd += [part.format(seed=seed, module=module) for part in shlex.split(env["SIM_RANDOM_INIT"])]
        else:
            cmd.append(word)
    return cmd


def run(test, env, build, timeout):
    name, flist = test[0], test[1]
    log = os.path.join(build, name + ".log")
    start = time.time()
    if not os.path.isfile(flist):
        with open(log, "w") as out:
            out.write(f"file list {flist} not found\n")
        return name, False, "no file list", time.time() - start, log
    try:
        with open(log, "w") as out:
            out.write(" ".join(command(test, env)) + "\n")
            out.flush()
            proc = subprocess.run(command(test, env), stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = "time-out"
    except OSError as error:
        with open(log, "a") as out:
            out.write(f"simulator did not start: {error}\n")
        code = "not started"
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = (code == 0 and any(l.startswith("TEST PASSED") for l in lines)
              and not any(l.startswith("TEST FAILED") for l in lines))
    return name, passed, code, time.time() - start, log


def main():
    env = {key: os.environ.get(key, "") for key in ("SIM_CMD", "SIM_ARGS", "SIM_RANDOM_INIT")}
    missing = [key for key, value in env.items() if not value]
    if missing:
        print(f"{', '.join(missing)} not set; run through make")
        return 1
    build = os.environ.get("BUILD", "build/test")
    jobs = int(os.environ.get("JOBS", os.cpu_count() or 2))
    timeout = int(os.environ.get("TEST_TIMEOUT", "900"))
    only = os.environ.get("TESTS", "").split()
    os.makedirs(build, exist_ok=True)

    tests = [test for path in sys.argv[1:] for test in parse(path)]
    names = [test[0] for test in tests]
    doubles = sorted({name for name in names if names.count(name) > 1})
    unknown = [name for name in only if name not in names]
    if doubles or unknown:
        print(f"listed twice: {' '.join(doubles) or 'none'}; not listed: {' '.join(unknown) or 'none'}")
        return 1
    if only:
        tests = [test for test in tests if test[0] in only]
    seeds = parse_seeds(os.environ.get("SEEDS", ""))
    if seeds:
        tests = [(f"{name}_s{seed}", flist, top, seed, extra, xfail)
                 for name, flist, top, _, extra, xfail in tests for seed in seeds]
    xfails = {test[0] for test in tests if test[5]}

    failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, passed, code, secs, log in pool.map(lambda t: run(t, env, build, timeout), tests):
            if name in xfails:
                verdict = "XPASS" if passed else "XFAIL"
                known += 1
            elif passed:
                verdict = "PASS"
            else:
                verdict = "FAIL"
                failed += 1
            print(f"{verdict:6s} {name:36s} {secs:7.1f} s  exit {code}  {log}", flush=True)
    passed = len(tests) - failed - known
    print(f"tests: {passed} passed, {failed} failed, {known} known issues run and not counted")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
