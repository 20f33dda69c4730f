#!/usr/bin/env python3
# ============================================================================
# prove.py : equivalence proofs of surviving mutants with SymbiYosys
# ============================================================================
"""Usage: prove.py [ID ...]

For each mutant ID with a proof file dv/mutants/proofs/<id>.sby, the row is
read from dv/mutants/mutants.tsv and applied to a copy of its RTL file, found
by the mutant runner's own search (scripts/run_mutants.py). The copy's module
takes the suffix _mut and its file the name <module>_mut.v, and the proof's
miter instantiates both. The proof file names the located RTL file as
{rtl_file} and the include folder as {include}. That folder holds copies of
rtl/include, with the localparam values of dv/mutants/proofs/<id>.params set
in them where that file exists (lines of: file name value). Every task of the
proof file must pass, and a proof that cannot run fails.
"""
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
from run_mutants import locate, read_table  # noqa: E402

PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs")
TABLE = os.environ.get("MUTANT_TABLE", os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))


def load_rows():
    rows, _ = read_table(TABLE)
    return {row["id"]: row for row in rows}


def mutant_copy(row, work):
    ident = row["id"]
    place, problem = locate(row, ROOT)
    if problem:
        raise RuntimeError(f"{ident}: {problem}")
    path = place.path
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.readlines()
    lines[place.index] = place.new
    text = "".join(lines)
    text, count = re.subn(r"^module\s+(\w+)", r"module \1_mut", text, count=1, flags=re.M)
    if count != 1:
        raise RuntimeError(f"{ident}: no module header in {path}")
    name = os.path.splitext(os.path.basename(path))[0] + "_mut.v"
    with open(os.path.join(work, name), "w") as handle:
        handle.write(text)
    return path, place.line


def include_copy(ident, work):
    folder = os.path.join(work, "include")
    os.makedirs(folder)
    values = {}
    params = os.path.join(PROOFS, ident.lower() + ".params")
    if os.path.isfile(params):
        with open(params) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if words:
                    values.setdefault(words[0], []).append((words[1], words[2]))
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "include", "*.vh"))):
        name = os.path.basename(path)
        with open(path) as handle:
            text = handle.read()
        for param, value in values.pop(name, []):
            text, count = re.subn(rf"^(localparam\s+{param}\s*=\s*)[^;]+;", rf"\g<1>{value};", text, flags=re.M)
            if count != 1:
                raise RuntimeError(f"{ident}: localparam {param} not found once in {name}")
        with open(os.path.join(folder, name), "w") as handle:
            handle.write(text)
    if values:
        raise RuntimeError(f"{ident}: no include file {', '.join(values)}")
    return folder


def prove(ident, rows, build):
    sby = os.path.join(PROOFS, ident.lower() + ".sby")
    if not os.path.isfile(sby):
        return False, "no proof file"
    if ident not in rows:
        return False, "no such row"
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    path, line = mutant_copy(rows[ident], work)
    include = include_copy(ident, work)
    with open(sby) as handle:
        text = handle.read().replace("{root}", ROOT).replace("{work}", work).replace("{rtl_file}", path)
        text = text.replace("{include}", include)
    job = os.path.join(work, ident.lower() + ".sby")
    with open(job, "w") as handle:
        handle.write(text)
    proc = subprocess.run(["sby", "-f", job], cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(proc.stdout)
    tasks = re.findall(r"^(\S+)\s*$", text.split("[tasks]", 1)[1].split("[", 1)[0], re.M) if "[tasks]" in text else [""]
    verdicts = []
    for task in tasks:
        status = os.path.join(work, ident.lower() + ("_" + task if task else ""), "status")
        verdicts.append(open(status).read().split()[0] if os.path.isfile(status) else "ERROR")
    passed = proc.returncode == 0 and all(v == "PASS" for v in verdicts)
    summary = ", ".join(f"{t or 'proof'} {v}" for t, v in zip(tasks, verdicts))
    return passed, f"mutated {path}:{line}: {summary}"


def main():
    rows = load_rows()
    build = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build", "mutant_proofs")))
    idents = sys.argv[1:] or sorted(os.path.basename(p)[:-4].upper() for p in glob.glob(os.path.join(PROOFS, "*.sby")))
    if shutil.which("sby") is None:
        print("sby not found")
        return 1
    failed = 0
    for ident in idents:
        try:
            passed, detail = prove(ident, rows, build)
        except (RuntimeError, OSError) as error:
            passed, detail = False, str(error)
        print(f"{ident:4s} {'proved' if passed else 'NOT PROVED':11s} {detail}", flush=True)
        failed += not passed
    print(f"mutant proofs: {len(idents) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
