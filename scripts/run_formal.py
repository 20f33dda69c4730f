#!/usr/bin/env python3
# ============================================================================
# run_formal.py : run the SymbiYosys proofs and list each property
# ============================================================================
"""Usage: run_formal.py SBY...

Runs every task of every .sby file from the repository root, each in its own
folder under FORMAL_BUILD, and prints one line per property: group, task,
engine, depth, result and time. The properties are the labelled assertions
(f_name : assert property) of the formal wrappers that the .sby file reads. A
task passes only when SymbiYosys ends it with PASS. FAIL, UNKNOWN, ERROR, a
time-out (FORMAL_TIMEOUT seconds) or a wrapper without a labelled assertion
fails the run, so an undecided proof is never a pass.

A [sizes] section, which SymbiYosys does not know and which is removed before
it runs, lists NAME VALUE lines (or 'task: NAME VALUE'). Each replaces the
value of that localparam in the include files of rtl/include, in copies that
the task reads instead of the originals, so a block whose sizes come from
the include files is proved at a small size. A name that no include file
defines fails the run.
"""
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import time


def sections(path):
    """The [section] bodies of a .sby file, as lists of lines."""
    body = {}
    name = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#") and name is None:
                continue
            match = re.match(r"^\[(\w+)\]\s*$", line)
            if match:
                name = match.group(1)
                body[name] = []
            elif name is not None and line.strip():
                body[name].append(line.strip())
    return body


def for_task(lines, task):
    """Lines of a section that apply to a task. A line 'name: text' is for
    task name alone."""
    picked = []
    for line in lines:
        match = re.match(r"^(\w+):\s+(.*)$", line)
        if match:
            if match.group(1) == task:
                picked.append(match.group(2))
        else:
            picked.append(line)
    return picked


INCLUDE_DIR = "rtl/include"


def sized_includes(sizes, folder):
    """Copies of the include files with the localparams of sizes replaced.
    Returns {original path: copy path} and the names that were not found."""
    wanted = dict(sizes)
    copies = {}
    for path in sorted(glob.glob(os.path.join(INCLUDE_DIR, "*.vh"))):
        with open(path) as handle:
            text = handle.read()
        changed = text
        for name, value in sizes:
            pattern = re.compile(r"^(\s*localparam\s+(?:\[[^]]*\]\s*)?" + name + r"\s*=\s*)[^;]+;", re.M)
            changed, count = pattern.subn(lambda match: match.group(1) + value + ";", changed)
            if count:
                wanted.pop(name, None)
        if changed != text:
            os.makedirs(folder, exist_ok=True)
            copy = os.path.join(folder, os.path.basename(path))
            with open(copy, "w") as handle:
                handle.write(changed)
            copies[path] = os.path.abspath(copy)
    return copies, sorted(wanted)


def rewrite(sby, task, sizes, folder):
    """A copy of the .sby file for one task, with [sizes] removed and every
    source of [files] an absolute path, sized include files swapped in."""
    copies, unknown = sized_includes(sizes, folder + ".include")
    lines = []
    section = None
    with open(sby) as handle:
        for line in handle:
            match = re.match(r"^\[(\w+)\]\s*$", line)
            if match:
                section = match.group(1)
                if section == "sizes":
                    continue
            elif section == "sizes":
                continue
            elif section == "files" and line.strip() and not line.startswith("#"):
                words = line.split()
                source = words[-1]
                source = copies.get(os.path.relpath(os.path.abspath(source)), os.path.abspath(source))
                line = (f"{words[0]} {source}\n" if len(words) == 2 else f"{os.path.basename(words[0])} {source}\n")
            lines.append(line)
    os.makedirs(os.path.dirname(folder) or ".", exist_ok=True)
    path = folder + ".sby"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return path, unknown


def properties(files):
    names = []
    for path in files:
        if not path.endswith(".sv") or not os.path.isfile(path):
            continue
        with open(path) as handle:
            names += re.findall(r"^\s*(f_\w+)\s*:\s*assert\s+property", handle.read(), re.M)
    return names


def depth_of(mode, options, engine):
    if engine.startswith("abc pdr"):
        return "unbounded"
    depth = "20"
    for line in options:
        match = re.match(r"^depth\s+(\d+)", line)
        if match:
            depth = match.group(1)
    if mode == "prove":
        return f"k-induction, k = {depth}"
    return f"bounded, {depth} cycles"


def run_task(sby, task, build, timeout, sizes):
    stem = os.path.splitext(os.path.basename(sby))[0]
    folder = os.path.join(build, stem + (f"_{task}" if task else ""))
    log = folder + ".log"
    copy, unknown = rewrite(sby, task, sizes, folder)
    if unknown:
        with open(log, "w") as out:
            out.write(f"no localparam {' '.join(unknown)} in {INCLUDE_DIR}\n")
        return sby, task, "ERROR", [], 0.0, log
    cmd = ["sby", "-f", "-d", folder, copy] + ([task] if task else [])
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    try:
        # SymbiYosys runs in a process group of its own, so that a time-out
        # also stops the solvers it started
        with open(log, "w") as out:
            process = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, env=env, start_new_session=True)
            try:
                process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                raise
        with open(log, errors="replace") as handle:
            text = handle.read()
        match = re.search(r"DONE \((\w+), rc=\d+\)", text)
        result = match.group(1) if match else "ERROR"
        failed = re.findall(r"failed assertion \S+?\.(f_\w+)", text)
    except subprocess.TimeoutExpired:
        result, failed = "TIMEOUT", []
    except OSError as error:
        result, failed = f"NOT STARTED ({error})", []
    return sby, task, result, failed, time.time() - start, log


def main():
    build = os.environ.get("FORMAL_BUILD", "build/formal")
    timeout = int(os.environ.get("FORMAL_TIMEOUT", "900"))
    jobs = int(os.environ.get("FORMAL_JOBS", os.cpu_count() or 2))
    os.makedirs(build, exist_ok=True)
    if not sys.argv[1:]:
        print("formal: no .sby file")
        return 1

    jobs_list = []
    info = {}
    for sby in sys.argv[1:]:
        body = sections(sby)
        tasks = body.get("tasks", []) or [""]
        for task in tasks:
            task = task.split()[0] if task else ""
            options = for_task(body.get("options", []), task)
            mode = next((line.split()[1] for line in options if line.startswith("mode ")), "bmc")
            engine = " ".join(for_task(body.get("engines", []), task)) or "none"
            files = [line.split()[-1] for line in body.get("files", [])]
            sizes = [tuple(line.split()[:2]) for line in for_task(body.get("sizes", []), task)]
            info[(sby, task)] = (mode, engine, depth_of(mode, options, engine), properties(files), sizes)
            jobs_list.append((sby, task))

    status = 0
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = pool.map(lambda job: run_task(job[0], job[1], build, timeout, info[job][4]), jobs_list)
        for sby, task, result, failed, secs, log in runs:
            mode, engine, depth, names, sizes = info[(sby, task)]
            group = os.path.splitext(os.path.basename(sby))[0] + (f" {task}" if task else "")
            if not names:
                rows.append((group, "(no labelled assertion)", engine, depth, "ERROR", secs))
                status = 1
                continue
            for name in names:
                if result == "PASS":
                    verdict = "proved"
                elif name in failed:
                    verdict = "FAILED"
                elif result == "FAIL":
                    verdict = "undecided"
                else:
                    verdict = result
                if verdict != "proved":
                    status = 1
                rows.append((group, name, engine, depth, verdict, secs))
            if result != "PASS":
                print(f"formal: {group} ended {result}, see {log}")
            if sizes:
                print(f"formal: {group} at {', '.join(f'{name} {value}' for name, value in sizes)}")

    print(f"{'Group':28s} {'Property':28s} {'Engine':14s} {'Depth':22s} {'Result':10s} {'Time':>7s}")
    for group, name, engine, depth, verdict, secs in rows:
        print(f"{group:28s} {name:28s} {engine:14s} {depth:22s} {verdict:10s} {secs:6.0f}s")
    proved = sum(1 for row in rows if row[4] == "proved")
    print(f"formal: {proved} of {len(rows)} properties proved in {len(jobs_list)} tasks, exit {status}")
    return status


if __name__ == "__main__":
    sys.exit(main())
