#!/usr/bin/env python3
# ============================================================================
# reduce_sizes.py : include files of a reduced-size engine
# ============================================================================
"""Usage: reduce_sizes.py OUT_DIR NAME=VALUE...

Copies every include file of rtl/include into OUT_DIR, with each named
localparam set to its new value, and exits 1 where a name is not defined
exactly once or where the sizes break a width rule of the RTL below.
"""
import glob
import math
import os
import re
import sys

INCLUDE_DIR = "rtl/include"

# Index widths that must hold their count
INDEX_WIDTHS = [
    ("ENTRIES", "ENTRY_W"),
    ("BUFFERS", "BUF_W"),
    ("SLOTS", "SLOT_W"),
    ("STORE_ENTRIES", "STORE_W"),
    ("ROB_SLOTS", "ROB_W"),
    ("WP_SLOTS", "WP_W"),
    ("RETAIN_LINES", "RETAIN_W"),
]

# Counter widths that must hold 0 to the count
COUNT_WIDTHS = [
    ("ENTRIES", "ENT_CNT_W"),
    ("BUFFERS", "FREE_CNT_W"),
    ("SLOTS", "QLEN_W"),
    ("VEC_STORE_MAX", "VEC_CNT_W"),
]


def index_width(count):
    return max(1, math.ceil(math.log2(count)))


def width_errors(value):
    errors = []
    for count, width in INDEX_WIDTHS:
        if value[width] != index_width(value[count]):
            errors.append(f"{width} = {value[width]} does not index {count} = {value[count]}")
    for count, width in COUNT_WIDTHS:
        if value[width] != math.ceil(math.log2(value[count] + 1)):
            errors.append(f"{width} = {value[width]} does not count to {count} = {value[count]}")

    # Read IDs are tracker entries and write IDs write-pending slots. The
    # pipeline stops elaboration on the same rule.
    for count in ("ENTRIES", "WP_SLOTS"):
        if value[count] > 2 ** value["SCH_ID_W"]:
            errors.append(f"SCH_ID_W = {value['SCH_ID_W']} does not hold {count} = {value[count]}")

    if value["BUFFERS"] % value["BANKS"]:
        errors.append("BUFFERS must divide into BANKS")
    if value["FREE_CNT_W"] < value["REL_CNT_W"]:
        errors.append("FREE_CNT_W must hold REL_CNT_W")
    if value["ROB_W"] > value["TAG_W"]:
        errors.append("ROB_W must fit into TAG_W")
    if value["BUF_LOW_MARK"] + value["BANKS"] > value["BUFFERS"]:
        errors.append("BUF_LOW_MARK + BANKS must not exceed BUFFERS")
    if value["BUF_LOW_MARK"] > value["ENTRIES"]:
        errors.append("BUF_LOW_MARK must not exceed ENTRIES")
    # Vector ops leave store entries free for queued partial writes
    if value["VEC_STORE_MAX"] >= value["STORE_ENTRIES"]:
        errors.append("VEC_STORE_MAX must be below STORE_ENTRIES")
    if value["CTX_OP_LIMIT"] >= 2 ** value["TAKEN_W"]:
        errors.append("CTX_OP_LIMIT must fit into TAKEN_W")
    return errors


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip())
        return 1
    out_dir = sys.argv[1]
    sizes = {}
    for word in sys.argv[2:]:
        match = re.fullmatch(r"(\w+)=(\d+)", word)
        if not match:
            print(f"reduce_sizes: cannot read '{word}', expected NAME=VALUE")
            return 1
        sizes[match.group(1)] = match.group(2)

    # Substitution
    found = {name: 0 for name in sizes}
    texts = {}
    for path in sorted(glob.glob(os.path.join(INCLUDE_DIR, "*.vh"))):
        with open(path) as handle:
            text = handle.read()
        for name, new in sizes.items():
            pattern = re.compile(r"^(\s*localparam\s+" + name + r"\s*=\s*)[^;]+;", re.M)
            text, count = pattern.subn(lambda match, new=new: match.group(1) + new + ";", text)
            found[name] += count
        texts[os.path.basename(path)] = (path, text)

    status = 0
    for name, count in sorted(found.items()):
        if count != 1:
            print(f"reduce_sizes: {name} is defined {count} times in {INCLUDE_DIR}")
            status = 1
    if status:
        return status

    # Width rules on the plain integer localparams of the copies
    value = {}
    for _, text in texts.values():
        for name, number in re.findall(r"^\s*localparam\s+(\w+)\s*=\s*(\d+)\s*;", text, re.M):
            value[name] = int(number)
    for error in width_errors(value):
        print(f"reduce_sizes: {error}")
        status = 1
    if status:
        return status

    # Copies
    os.makedirs(out_dir, exist_ok=True)
    note = " ".join(f"{name}={new}" for name, new in sizes.items())
    for base, (path, text) in sorted(texts.items()):
        header = f"// Written by scripts/reduce_sizes.py from {path}, with {note}\n"
        with open(os.path.join(out_dir, base), "w") as handle:
            handle.write(header + text)
    print(f"reduce_sizes: {len(texts)} include files in {out_dir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
