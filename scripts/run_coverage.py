#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : line, branch and cover-point coverage of the test lists
# ============================================================================
"""Usage: run_coverage.py LIST...
       run_coverage.py --report


Builds every testbench named in the lists once with coverage, runs each test
with the name, seed and plusargs of its list line, merges the coverage data
and reports line and branch coverage per RTL file and in total, and the hit
counts of the test plan's cover points.

The commands and options come from the environment, as make sets them:
COV_VERILATOR, COV_VFLAGS, COV_OPT, COV_MERGE, COV_BUILD, COV_JOBS,
COV_TARGET, COV_EXCLUDE, COV_PLAN and COV_TIMEOUT.

random_init=MODULE on a list line becomes the random start state of the whole
model (+verilator+rand+reset+2), as the coverage build has no per-module
choice. A test passes as in run_tests.py. A test marked xfail runs, and
neither its result nor its coverage counts. The run exits 1 when a test
fails, when a testbench does not build, when a figure is below its target,
when a cover point of the plan is missing or never hit, when an exclusion
has no reason or matches nothing, or when a report section is missing.
With --report it merges and reports the data of the last run again, without
building or running, and fails because those sections are missing.
"""
import collections
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

SEP_FIELD = "\x01"
SEP_VALUE = "\x02"
BRANCH_ARMS = {"if", "elsif", "else", "case"}
STATEMENT_BLOCKS = BRANCH_ARMS | {"block"}


def env(name, default=None):
    value = os.environ.get(name, default)
    if value is None:
        raise SystemExit(f"{name} not set; run through make")
    return value


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

def bench_name(bench):
    flist, top = bench
    return os.path.splitext(os.path.basename(flist))[0] + "__" + top


def bench_dir(build, bench):
    return os.path.join(build, "obj", bench_name(bench))


def verilate(bench, build, verilator, vflags):
    flist, top = bench
    out = bench_dir(build, bench)
    os.makedirs(out, exist_ok=True)
    log = os.path.join(build, "logs", f"build_{bench_name(bench)}.log")
    cmd = shlex.split(verilator) + shlex.split(vflags) + ["-f", flist, "--top-module", top, "-Mdir", out]
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        code = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT).returncode
    return bench, code, time.time() - start, log


GLOBAL_CLASSES = "VM_GLOBAL_FAST"


def global_objects(bench, build):
    """Run-time library objects that the testbench's makefile links."""
    names = []
    with open(os.path.join(bench_dir(build, bench), f"V{bench[1]}_classes.mk")) as handle:
        taking = False
        for line in handle:
            if line.startswith(GLOBAL_CLASSES):
                taking = True
                continue
            if taking:
                name = line.strip().rstrip("\\").strip()
                if not name:
                    break
                names.append(name + ".o")
    return names


def bench_cost(bench, build):
    folder = bench_dir(build, bench)
    return sum(os.path.getsize(os.path.join(folder, name)) for name in os.listdir(folder) if name.endswith(".cpp"))


# A generated file above this size is one process of the testbench with its
# tasks inlined. It is compiled without optimization, which takes about a
# minute where -O1 takes a quarter of an hour, and runs fast enough.
LARGE_SOURCE = 8 << 20


def large_sources(bench, build):
    """Writes large.mk, which compiles the largest generated files at -O0."""
    folder = bench_dir(build, bench)
    names = [name for name in os.listdir(folder)
             if name.endswith(".cpp") and os.path.getsize(os.path.join(folder, name)) > LARGE_SOURCE]
    with open(os.path.join(folder, "large.mk"), "w") as handle:
        for name in sorted(names):
            # The precompiled header holds the flags of the other files, so
            # this file is compiled without it
            handle.write(f"{name[:-4]}.o: override OPT_FAST := -O0\n")
            handle.write(f"{name[:-4]}.o: override VK_PCH_I_FAST :=\n")
    return names


def start_compile(benches, build, jobs, opt):
    """Starts one make for every testbench, with a shared job server so that
    all cores are busy, the largest testbench first. The run-time library is
    compiled once and copied. Each testbench leaves built.stamp when done."""
    benches = sorted(benches, key=lambda bench: -bench_cost(bench, build))
    objects = {bench: global_objects(bench, build) for bench in benches}
    donor = max(benches, key=lambda bench: len(objects[bench]))
    donor_dir = os.path.abspath(bench_dir(build, donor))
    lines = [".PHONY: all globals " + " ".join(bench_name(bench) for bench in benches),
             "all: " + " ".join(bench_name(bench) for bench in benches),
             "globals:",
             f"\t+$(MAKE) -C {donor_dir} -f V{donor[1]}.mk {opt} {' '.join(objects[donor])} "
             f"> {os.path.abspath(os.path.join(build, 'logs', 'compile_runtime.log'))} 2>&1"]
    # One large file at -O0 takes about 10 GB, so testbenches with one are
    # compiled one after another and never two of those files at once. The
    # others start as soon as the run-time library is built.
    previous_large = ""
    for bench in benches:
        name = bench_name(bench)
        folder = os.path.abspath(bench_dir(build, bench))
        log = os.path.abspath(os.path.join(build, "logs", f"compile_{name}.log"))
        copies = " ".join(os.path.join(donor_dir, obj) for obj in objects[bench])
        large = large_sources(bench, build)
        if large:
            lines.append(f"{name}: globals {previous_large}".rstrip())
            previous_large = name
        else:
            lines.append(f"{name}: globals")
        lines.append(f"\trm -f {folder}/built.stamp")
        if bench != donor:
            lines.append(f"\tcp -p {copies} {folder}/")
        # A failed build leaves no stamp and holds back no later testbench
        lines.append(f"\t+$(MAKE) -C {folder} -f V{bench[1]}.mk -f large.mk {opt} > {log} 2>&1 "
                     f"&& touch {folder}/built.stamp || true")
    makefile = os.path.join(build, "compile.mk")
    with open(makefile, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for bench in benches:
        stamp = os.path.join(bench_dir(build, bench), "built.stamp")
        if os.path.exists(stamp):
            os.remove(stamp)
    return subprocess.Popen(["make", "-k", f"-j{jobs}", "-f", makefile], stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL)


def is_built(bench, build):
    return os.path.isfile(os.path.join(bench_dir(build, bench), "built.stamp"))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

def run_one(test, build, timeout):
    name, flist, top, seed, extra, xfail = test
    binary = os.path.join(bench_dir(build, (flist, top)), f"V{top}")
    dat = os.path.join(build, "dat", name + ".dat")
    log = os.path.join(build, "logs", name + ".log")
    cmd = [binary]
    for word in extra:
        if word.startswith("random_init="):
            cmd.append("+verilator+rand+reset+2")
        else:
            cmd.append(word)
    cmd += [f"+verilator+seed+{seed}", f"+verilator+coverage+file+{dat}"]
    if os.path.exists(dat):
        os.remove(dat)
    start = time.time()
    try:
        with open(log, "w") as out:
            out.write(" ".join(cmd) + "\n")
            out.flush()
            code = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = "time-out"
    except OSError as error:
        with open(log, "a") as out:
            out.write(f"testbench did not start: {error}\n")
        code = "not started"
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = (code == 0 and any(l.startswith("TEST PASSED") for l in lines)
              and not any(l.startswith("TEST FAILED") for l in lines) and os.path.isfile(dat))
    return name, passed, code, time.time() - start, log, dat


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def read_points(path):
    """Points of a coverage file as (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.startswith("C "):
                continue
            match = pattern.match(line)
            if not match:
                raise SystemExit(f"{path}: line not understood: {line[:80]!r}")
            fields = {}
            for item in match.group(1).split(SEP_FIELD):
                if SEP_VALUE in item:
                    key, value = item.split(SEP_VALUE, 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Source lines of a statement block: its S list (1,3-5), or none."""
    lines = set()
    for part in fields.get("S", "").split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Lines of WHERE | TYPE | TEXT | REASON. WHERE is a file of rtl/ or a
    module name, TYPE is line, branch or all."""
    rules = []
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split("|")]
            if len(parts) != 4 or not all(parts[:3]):
                problems.append(f"{path}:{number}: expected WHERE | TYPE | TEXT | REASON")
                continue
            if parts[1] not in ("line", "branch", "all"):
                problems.append(f"{path}:{number}: type {parts[1]} is not line, branch or all")
                continue
            if len(parts[3].split()) < 4:
                problems.append(f"{path}:{number}: no written reason")
                continue
            rules.append({"file": parts[0], "type": parts[1], "text": parts[2], "reason": parts[3],
                          "where": f"{path}:{number}", "points": 0})
    return rules, problems


def plan_cover_points(path):
    """Cover point names of the test plan's tables, written as ``c_name``."""
    names = []
    with open(path) as handle:
        for name in re.findall(r"``(c_[A-Za-z0-9_]+)``", handle.read()):
            if name not in names:
                names.append(name)
    return names


def source_line(cache, path, number):
    if path not in cache:
        try:
            with open(path, errors="replace") as handle:
                cache[path] = handle.read().splitlines()
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


# Tests that fail in the coverage build alone, each with its reason. They run
# and count like xfail rows. A line without a reason, or naming no test of
# the lists, stops the run.
KNOWN_FAILURES = "dv/coverage/known_failures.txt"


def coverage_known_failures(tests):
    names = {test[0] for test in tests}
    known = set()
    if not os.path.exists(KNOWN_FAILURES):
        return known
    with open(KNOWN_FAILURES) as listing:
        for number, line in enumerate(listing, 1):
            words = line.split("#")[0].split(None, 1)
            if not words:
                continue
            if len(words) < 2 or words[0] not in names:
                sys.exit(f"coverage: {KNOWN_FAILURES}:{number}: needs a test of the lists and a reason")
            known.add(words[0])
    return known

def main():
    verilator = env("COV_VERILATOR")
    vflags = env("COV_VFLAGS")
    opt = env("COV_OPT", "")
    merge_tool = env("COV_MERGE")
    build = env("COV_BUILD")
    jobs = int(env("COV_JOBS", str(os.cpu_count() or 2)))
    target = float(env("COV_TARGET"))
    exclude_path = env("COV_EXCLUDE")
    plan_path = env("COV_PLAN")
    timeout = int(env("COV_TIMEOUT", "900"))
    only = os.environ.get("TESTS", "").split()
    status = 0
    report = []
    sections = []

    def say(text=""):
        print(text, flush=True)
        report.append(text)

    def section(title):
        sections.append(title)
        say("")
        say(title)
        say("-" * len(title))

    for folder in ("logs", "dat", "obj"):
        os.makedirs(os.path.join(build, folder), exist_ok=True)

    report_only = sys.argv[1:2] == ["--report"]
    if report_only:
        # Analysis of the data of the last run alone, for work on the
        # exclusions and the plan. Builds and tests are not run, so the run
        # still fails.
        with open(os.path.join(build, "merged.inputs")) as handle:
            counted = [line.strip() for line in handle if line.strip()]
        status = 1
        say("report only: builds and tests of the last run, not run again")
        return analyse(counted, build, merge_tool, target, exclude_path, plan_path, say, section, sections,
                       status, report, time.time(), "report only")

    tests = [test for path in sys.argv[1:] for test in run_tests.parse(path)]
    names = [test[0] for test in tests]
    doubles = sorted({name for name in names if names.count(name) > 1})
    if doubles:
        print(f"coverage: listed twice: {' '.join(doubles)}")
        return 1
    if only:
        unknown = [name for name in only if name not in names]
        if unknown:
            print(f"coverage: not listed: {' '.join(unknown)}")
            return 1
        tests = [test for test in tests if test[0] in only]
    if not tests:
        print("coverage: no test to run")
        return 1

    # Build every testbench once
    section("1 Builds")
    start_all = time.time()
    benches = sorted({(test[1], test[2]) for test in tests}, key=lambda bench: bench[1])
    if len({bench_name(bench) for bench in benches}) != len(benches):
        say("coverage: two testbenches with one build folder name")
        return 1
    missing = [flist for flist, _ in benches if not os.path.isfile(flist)]
    verilated = {}
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for bench, code, secs, log in pool.map(lambda b: verilate(b, build, verilator, vflags),
                                               [b for b in benches if b[0] not in missing]):
            verilated[bench] = code == 0
    verilate_secs = time.time() - start
    good = [bench for bench in benches if verilated.get(bench)]

    # Tests of a testbench start as soon as it is built, while the others
    # still compile
    xfails = {test[0] for test in tests if test[5]} | coverage_known_failures(tests)
    results = {}
    start = time.time()
    futures = []
    maker = start_compile(good, build, jobs, opt) if good else None
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while True:
            done = maker is None or maker.poll() is not None
            for bench in good:
                if bench not in built and is_built(bench, build):
                    built[bench] = time.time() - start
                    for test in tests:
                        if (test[1], test[2]) == bench:
                            futures.append(pool.submit(run_one, test, build, timeout))
            if done:
                break
            time.sleep(2)
        compile_secs = time.time() - start
        for future in futures:
            name, passed, code, secs, log, dat = future.result()
            results[name] = (passed, code, secs, log, dat)
    for bench in benches:
        flist, top = bench
        name = bench_name(bench)
        if flist in missing:
            result = "no file list"
        elif not verilated.get(bench):
            result = f"verilation failed, see {build}/logs/build_{name}.log"
        elif bench not in built:
            result = f"compile failed, see {build}/logs/compile_{name}.log"
        else:
            result = f"built after {built[bench]:.0f} s"
        if bench not in built:
            status = 1
        say(f"{top:22s} {flist:38s} {result}")
    say(f"verilation {verilate_secs:.0f} s, C++ compile {compile_secs:.0f} s, "
        f"{len(benches)} testbenches, {jobs} jobs")

    # Results of every test
    section("2 Tests")
    for test in tests:
        if test[0] not in results:
            results[test[0]] = (False, "not built", 0.0, "", "")
    run_secs = time.time() - start
    failed = known = 0
    counted = []
    for test in tests:
        name = test[0]
        passed, code, secs, log, dat = results[name]
        if name in xfails:
            verdict = "XPASS" if passed else "XFAIL"
            known += 1
        elif passed:
            verdict = "PASS"
            counted.append(dat)
        else:
            verdict = "FAIL"
            failed += 1
        say(f"{verdict:6s} {name:36s} {secs:7.1f} s  exit {code}  {log}")
    say(f"tests: {len(tests) - failed - known} passed, {failed} failed, "
        f"{known} known issues run and not counted, {run_secs:.0f} s")
    if failed:
        status = 1

    return analyse(counted, build, merge_tool, target, exclude_path, plan_path, say, section, sections, status,
                   report, start_all, f"{len(tests)} tests of {len(benches)} testbenches")


def analyse(counted, build, merge_tool, target, exclude_path, plan_path, say, section, sections, status, report,
            start_all, what):
    # Merge the data of the tests that passed
    section("3 Merge")
    merged = os.path.join(build, "merged.dat")
    if not counted:
        say("no coverage data to merge")
        return 1
    listing = os.path.join(build, "merged.inputs")
    with open(listing, "w") as handle:
        handle.write("\n".join(counted) + "\n")
    code = subprocess.run(shlex.split(merge_tool) + ["--write", merged] + counted,
                          stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    if code != 0 or not os.path.isfile(merged):
        say(f"merge failed with exit {code}")
        return 1
    annotate = os.path.join(build, "annotated")
    code = subprocess.run(shlex.split(merge_tool) + ["--annotate", annotate, "--annotate-all", merged],
                          stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    if code != 0:
        say(f"annotation failed with exit {code}")
        status = 1
    say(f"{len(counted)} data files merged into {merged}, annotated sources in {annotate}")

    # Points of the RTL, summed over instances and testbenches
    points = read_points(merged)
    line_hits = collections.defaultdict(lambda: collections.defaultdict(list))
    branch = collections.defaultdict(dict)
    user = collections.defaultdict(int)
    rtl_files = set()
    modules = collections.defaultdict(set)
    for fields, count in points:
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if kind in ("user", "covergroup"):
            name = fields.get("o") if kind == "user" else fields.get("h", "")
            user[name] += count
            continue
        if not path.startswith("rtl/"):
            continue
        rtl_files.add(path)
        module = fields.get("page", "").split("/", 1)[-1]
        key = (int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        for number in span_lines(fields) | {key[0]}:
            modules[(path, number)].add(module)
        comment = fields.get("o", "")
        # Statement blocks count for lines: plain blocks and the arms of if
        # and case. Conditional operators are branches within one line.
        if comment in STATEMENT_BLOCKS:
            for number in span_lines(fields):
                line_hits[path][number].append((key, count))
        if kind == "branch" or comment in BRANCH_ARMS:
            branch[path][key] = branch[path].get(key, 0) + count

    rules, problems = read_exclusions(exclude_path)
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        status = 1
    cache = {}

    # A rule names a file or a module, so that it follows code that moves
    # between files, and matches code by its text, not its line number
    def excluded(path, number, kind):
        text = source_line(cache, path, number)
        owners = {path} | modules.get((path, number), set())
        for rule in rules:
            if rule["file"] in owners and rule["type"] in (kind, "all") and (rule["text"] == "*" or rule["text"] in text):
                rule["points"] += 1
                return True
        return False

    # Per file figures
    section("4 Line and branch coverage")
    say(f"Target {target:.0f}% of the RTL's lines and of its branches, over the whole RTL. "
        "Files below the target are marked *.")
    say("")
    say(f"{'File':34s} {'Lines':>13s} {'%':>6s}  {'Branches':>13s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    expected = set()
    with open("rtl/snd_top.f") as handle:
        for word in handle.read().split():
            if word.endswith(".v") and not word.startswith(("+", "-")):
                expected.add(word)
    for path in sorted(expected - rtl_files):
        with open(path) as handle:
            text = handle.read()
        if re.search(r"\balways\b", text) or "?" in text:
            say(f"{path:34s} no coverage data")
            status = 1
        else:
            say(f"{path:34s} structural, no statement or branch to count")
    uncovered = []
    for path in sorted(rtl_files):
        line_total = line_hit = branch_total = branch_hit = 0
        for number, entries in sorted(line_hits[path].items()):
            if excluded(path, number, "line"):
                continue
            summed = collections.defaultdict(int)
            for key, count in entries:
                summed[key] += count
            line_total += 1
            if all(count > 0 for count in summed.values()):
                line_hit += 1
            else:
                uncovered.append((path, number, "line"))
        for key, count in sorted(branch[path].items()):
            if excluded(path, key[0], "branch"):
                continue
            branch_total += 1
            if count > 0:
                branch_hit += 1
            else:
                uncovered.append((path, key[0], f"branch {key[3]}"))
        totals = [totals[0] + line_hit, totals[1] + line_total, totals[2] + branch_hit, totals[3] + branch_total]
        line_pc = percent(line_hit, line_total)
        branch_pc = percent(branch_hit, branch_total)
        mark = "*" if line_pc < target or branch_pc < target else ""
        say(f"{path:34s} {line_hit:6d}/{line_total:<6d} {line_pc:6.1f}  {branch_hit:6d}/{branch_total:<6d} "
            f"{branch_pc:6.1f} {mark}")
    line_pc = percent(totals[0], totals[1])
    branch_pc = percent(totals[2], totals[3])
    say(f"{'Total':34s} {totals[0]:6d}/{totals[1]:<6d} {line_pc:6.1f}  {totals[2]:6d}/{totals[3]:<6d} "
        f"{branch_pc:6.1f}")
    if totals[1] == 0 or totals[3] == 0:
        say("no line or branch points of the RTL in the data")
        status = 1
    verdict_line = "met" if line_pc >= target else "MISSED"
    verdict_branch = "met" if branch_pc >= target else "MISSED"
    say(f"line coverage {line_pc:.1f}% against {target:.0f}%: {verdict_line}")
    say(f"branch coverage {branch_pc:.1f}% against {target:.0f}%: {verdict_branch}")
    if line_pc < target or branch_pc < target:
        status = 1
    with open(os.path.join(build, "uncovered.txt"), "w") as handle:
        for path, number, kind in uncovered:
            handle.write(f"{path}:{number}: {kind}: {source_line(cache, path, number).strip()}\n")
    say(f"uncovered lines and branches listed in {build}/uncovered.txt")

    # Exclusions
    section("5 Exclusions")
    for rule in rules:
        state = f"{rule['points']} points" if rule["points"] else "matches nothing"
        say(f"{rule['file']} [{rule['type']}] \"{rule['text']}\": {state}. {rule['reason']}")
        if not rule["points"]:
            status = 1
    if not rules:
        say("none")

    # Cover points of the test plan
    section("6 Cover points")
    wanted = plan_cover_points(plan_path)
    if not wanted:
        say(f"no cover point found in {plan_path}")
        status = 1
    for name in wanted:
        if name not in user:
            say(f"{name:40s} missing from the coverage data")
            status = 1
        elif user[name] == 0:
            say(f"{name:40s} never hit")
            status = 1
        else:
            say(f"{name:40s} {user[name]:10d}")
    others = sorted(name for name in user if name not in wanted)
    say(f"{len(wanted)} cover points of the plan, {len(others)} further points in the data")
    for name in others:
        say(f"  {name:38s} {user[name]:10d}")

    section("7 Summary")
    for title in ("1 Builds", "2 Tests", "3 Merge", "4 Line and branch coverage", "5 Exclusions",
                  "6 Cover points"):
        if title not in sections:
            say(f"section {title} missing")
            status = 1
    say(f"{what} in {time.time() - start_all:.0f} s, "
        f"line {line_pc:.1f}%, branch {branch_pc:.1f}%, exit {status}")
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
