#!/usr/bin/env python3
# ============================================================================
# check_regs_header.py : C register header against the RTL include file
# ============================================================================
"""Usage: check_regs_header.py REGS_VH PARAMS_VH HEADER DUMP

DUMP holds "NAME VALUE" lines printed by a program compiled against HEADER.
Every constant of REGS_VH must appear in the dump as SND_<name> with the same
value, every macro of HEADER must appear in the dump, and every dumped value
that REGS_VH does not hold must follow from a rule below.
"""
import math
import re
import sys

LOCALPARAM = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
NUMBER = re.compile(r"^(?:(\d+)?'([hdb]))?([0-9a-fA-F_]+)$")


def verilog_value(text):
    match = NUMBER.match(text.strip())
    if not match:
        raise ValueError(f"cannot read the value {text!r}")
    base = {"h": 16, "d": 10, "b": 2, None: 10}[match.group(2)]
    return int(match.group(3).replace("_", ""), base)


TERM = re.compile(r"\s*(?:(\d+)?'([hdb])([0-9a-fA-F_]+)|(\d+)|([A-Za-z_]\w*)|([-+*()]))")


def expression_value(text, values):
    """Value of a sum or product of numbers and constants defined above."""
    tokens = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = TERM.match(text, position)
        if not match:
            raise ValueError(f"cannot read the value {text!r}")
        sized_digits, decimal, name, operator = match.group(3, 4, 5, 6)
        if sized_digits is not None:
            tokens.append(str(verilog_value(match.group(0))))
        elif decimal is not None:
            tokens.append(decimal)
        elif name is not None:
            if name not in values:
                raise ValueError(f"cannot read the value {text!r}: {name} is not defined above")
            tokens.append(str(values[name]))
        else:
            tokens.append(operator)
        position = match.end()
    return int(eval(" ".join(tokens), {"__builtins__": {}}, {}))


def read_vh(path):
    values = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0]
            if not code.strip():
                continue
            match = LOCALPARAM.match(code)
            if not match:
                raise ValueError(f"{path}:{number}: line not understood: {line.rstrip()}")
            values[match.group(1)] = expression_value(match.group(2), values)
    return values


def main():
    if len(sys.argv) != 5:
        print(__doc__)
        return 1
    regs = read_vh(sys.argv[1])
    params = read_vh(sys.argv[2])
    with open(sys.argv[3]) as handle:
        header = handle.read()
    dump = {}
    with open(sys.argv[4]) as handle:
        for line in handle:
            name, value = line.rsplit(None, 1)
            dump[name.replace(" ", "")] = int(value, 16)

    # Values that the register include file does not hold itself
    devices = params["DEVICES"]
    rules = {
        "SND_DEVICES": devices,
        "SND_WB_DELAY_MASK": (1 << params["WB_DELAY_W"]) - 1,
        "SND_MARK_DEVICE_MASK": ((1 << math.ceil(math.log2(devices))) - 1) << regs["MARK_DEVICE_LSB"],
    }
    for field in ("MODE_STRICT", "MODE_UE_ERROR", "MODE_DEMAND_SCRUB", "MODE_ECC_X8", "MARK_VALID", "IRQ_CE_THRESHOLD",
                  "IRQ_UE", "PATROL_CTRL_ENABLE", "RETAIN_CTRL_ENABLE", "LOG_DATA1_UE", "LOG_DATA1_PATROL", "LOG_DATA1_X8",
                  "LOG_DATA1_VALID", "ADMIT_CTRL_ENABLE"):
        rules[f"SND_{field}_MASK"] = 1 << regs[field]
    count_mask = (1 << params["CE_COUNT_W"]) - 1
    hi_mask = (1 << regs["PATROL_HI_W"]) - 1
    rules.update({
        "SND_PATROL_IVL_MASK": (1 << params["PATROL_IVL_W"]) - 1,
        "SND_CH_LINE_SHIFT": params["SUB_SEL_BIT"],
        "SND_PATROL_HI_MASK": hi_mask,
        "SND_COUNT_MASK": count_mask,
        "SND_LOG_DEPTH": params["LOG_DEPTH"],
        "SND_LOG_STATUS_COUNT_MASK": ((1 << regs["LOG_STATUS_COUNT_W"]) - 1) << regs["LOG_STATUS_COUNT_LSB"],
        "SND_LOG_STATUS_OVERFLOW_MASK": count_mask << regs["LOG_STATUS_OVERFLOW_LSB"],
        "SND_LOG_DATA1_LINE_HI_MASK": hi_mask << regs["LOG_DATA1_LINE_HI_LSB"],
        "SND_LOG_DATA1_DEVICE_MASK": ((1 << math.ceil(math.log2(devices))) - 1) << regs["LOG_DATA1_DEVICE_LSB"],
        "SND_RETAIN_CTRL_MIN_OPS_MASK": ((1 << params["RETAIN_OPS_W"]) - 1) << regs["RETAIN_CTRL_MIN_OPS_LSB"],
    })

    # Requester admission
    count_w = params["ADMIT_CNT_W"]
    lines_w = params["LINES_LIM_W"]
    class_w = params["CLASS_W"]
    per_word = regs["APB_DATA_W"] // class_w
    limit_fields = [("REQ", count_w), ("CLASS", count_w), ("LINES", lines_w)]
    query_fields = [("REQUESTER", params["SRC_W"]), ("CLASS", class_w), ("COUNT", count_w)]
    rules.update({
        "SND_ADMIT_CLASSES": params["CLASSES"],
        "SND_ADMIT_REQUESTERS": params["REQUESTERS"],
        "SND_ADMIT_CTRL_YIELD_OPS_MASK": ((1 << params["YIELD_W"]) - 1) << regs["ADMIT_CTRL_YIELD_OPS_LSB"],
        "SND_ADMIT_COUNT_MASK": (1 << count_w) - 1,
        "SND_ADMIT_CLASS_W": class_w,
        "SND_ADMIT_CLASS_MASK": (1 << class_w) - 1,
    })
    for prefix, fields in (("ADMIT_LIMIT", limit_fields), ("ADMIT_QUERY", query_fields)):
        end = 0
        for field, width in fields:
            lsb = regs[f"{prefix}_{field}_LSB"]
            if lsb < end or lsb + width > regs["APB_DATA_W"]:
                raise SystemExit(f"header-check: {prefix}.{field} overlaps a field or leaves the register")
            rules[f"SND_{prefix}_{field}_MASK"] = ((1 << width) - 1) << lsb
            end = lsb + width
    limit_all = sum(rules[f"SND_ADMIT_LIMIT_{field}_MASK"] for field, _ in limit_fields)
    if regs["ADMIT_LIMIT_RESET"] != limit_all:
        raise SystemExit("header-check: ADMIT_LIMIT_RESET is not the largest value of every limit")
    if 1 << class_w != params["CLASSES"]:
        raise SystemExit("header-check: CLASS_W does not number the classes")
    if regs["REG_ADMIT_CLASS"] + 4 * (params["REQUESTERS"] // per_word) > 1 << regs["APB_ADDR_W"]:
        raise SystemExit("header-check: the class table does not fit the register space")
    for block in ("LIMIT", "COUNT", "HELD"):
        for number in (0, params["CLASSES"] - 1):
            rules[f"SND_REG_ADMIT_{block}_OF({number})"] = regs[f"REG_ADMIT_{block}"] + 4 * number
    for requester in (0, per_word - 1, per_word, params["REQUESTERS"] - 1):
        rules[f"SND_REG_ADMIT_CLASS_OF({requester})"] = regs["REG_ADMIT_CLASS"] + 4 * (requester // per_word)
        rules[f"SND_ADMIT_CLASS_LSB_OF({requester})"] = class_w * (requester % per_word)

    if params["CH_LINE_W"] != 32 + regs["PATROL_HI_W"]:
        raise SystemExit("header-check: PATROL_HI_W does not cover the channel line index")
    if (1 << regs["LOG_STATUS_COUNT_W"]) <= params["LOG_DEPTH"]:
        raise SystemExit("header-check: LOG_STATUS_COUNT_W cannot hold the record FIFO depth")
    for sub in (0, 1):
        for device in (0, devices - 1):
            rules[f"SND_REG_CE_COUNT_OF({sub},{device})"] = regs["REG_CE_COUNT"] + 4 * (devices * sub + device)

    errors = []
    expected = {f"SND_{name}": value for name, value in regs.items()}
    expected.update(rules)
    for name, value in expected.items():
        if name not in dump:
            errors.append(f"{name} is missing from the header")
        elif dump[name] != value:
            errors.append(f"{name} is 0x{dump[name]:x} in the header, 0x{value:x} in the RTL")
    for name in dump:
        if name not in expected:
            errors.append(f"{name} has no counterpart in the RTL")

    guard = re.search(r"#ifndef\s+(\w+)", header).group(1)
    for name in re.findall(r"^#define\s+(\w+)", header, re.M):
        if name != guard and not any(key == name or key.startswith(name + "(") for key in dump):
            errors.append(f"{name} is defined in the header but not printed")

    for error in errors:
        print("header-check:", error)
    print(f"header-check: {len(expected)} constants compared, {len(errors)} differences")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
