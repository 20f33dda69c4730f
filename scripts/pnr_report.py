#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : judge a layout run from the flow's reports
# ============================================================================
"""Usage: pnr_report.py REPORTS_DIR

Reads 6_layout.rpt (written by syn/pnr_final.tcl), 5_route_drc.rpt and
6_finish.rpt, prints the figures of the run and exits 1 on a miss, a missing
report or section, or a line that does not parse.
"""
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PORT_SIDES = ("input", "output")
LIMITS = ("max_slew", "max_capacitance")
LIMIT_UNITS = {"max_slew": "ps", "max_capacitance": "fF"}
DESIGN_KEYS = ("cells", "macros", "core_area_um2", "utilization_percent")
ROUTING_KEYS = ("nets", "unrouted")
FINISH_COUNTS = ("setup violation count", "hold violation count", "max slew violation count",
                 "max cap violation count")


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ReportError(f"{name}: missing")
    with open(path) as handle:
        return path, handle.read().splitlines()


def corner_of(path, number, match):
    """Corner of a matched line, refused where the run has no such corner."""
    corner = match.group(1)
    if corner not in CORNERS:
        raise ReportError(f"{path}:{number}: unknown corner '{corner}'")
    return corner


def layout_report(folder):
    """Sections of 6_layout.rpt as {section: [lines]}."""
    path, lines = read_lines(folder, "6_layout.rpt")
    sections = {}
    current = None
    for number, line in enumerate(lines, 1):
        match = re.fullmatch(r"== (\w+)", line)
        if match:
            current = match.group(1)
            sections[current] = []
        elif current is None:
            raise ReportError(f"{path}:{number}: line before any section: '{line}'")
        else:
            sections[current].append((number, line))
    for name in ("timing", "port_hold", "limits", "design", "routing"):
        if name not in sections:
            raise ReportError(f"{path}: no section '{name}'")
    return path, sections


def timing(path, lines):
    slack = {}
    for number, line in lines:
        match = re.fullmatch(r"(\w+) (setup|hold) (-?\d+\.\d+) (\S+) (\S+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        corner, check = corner_of(path, number, match), match.group(2)
        if (corner, check) in slack:
            raise ReportError(f"{path}:{number}: second {check} line for corner {corner}")
        slack[(corner, check)] = (float(match.group(3)), match.group(4), match.group(5))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} path at corner {corner}")
    return slack


def port_hold(path, lines):
    """Worst hold slack from the inputs into the registers and from the
    registers to the outputs, at each corner."""
    slack = {}
    for number, line in lines:
        match = re.fullmatch(r"(\w+) (input|output) (-?\d+\.\d+) (\S+) (\S+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        corner, side = corner_of(path, number, match), match.group(2)
        if (corner, side) in slack:
            raise ReportError(f"{path}:{number}: second {side} hold line for corner {corner}")
        slack[(corner, side)] = (float(match.group(3)), match.group(4), match.group(5))
    for corner in CORNERS:
        for side in PORT_SIDES:
            if (corner, side) not in slack:
                raise ReportError(f"{path}: no {side} hold path at corner {corner}")
    return slack


def limits(path, lines):
    """Failing pins, worst slack, limit and worst pin of each limit at each
    corner. A count of zero beside a negative worst slack is refused."""
    found = {}
    for number, line in lines:
        match = re.fullmatch(r"(\w+) (max_slew|max_capacitance) (\d+) (-?\d+\.\d+) (\d+\.\d+) (\S+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        corner, check = corner_of(path, number, match), match.group(2)
        count, slack = int(match.group(3)), float(match.group(4))
        if (corner, check) in found:
            raise ReportError(f"{path}:{number}: second {check} line for corner {corner}")
        if (count == 0) != (slack >= 0):
            raise ReportError(f"{path}:{number}: {count} failing pins with a worst slack of {slack}")
        found[(corner, check)] = (count, slack, float(match.group(5)), match.group(6))
    for corner in CORNERS:
        for check in LIMITS:
            if (corner, check) not in found:
                raise ReportError(f"{path}: no {check} check at corner {corner}")
    return found


def figures(path, lines, keys):
    value = {}
    for number, line in lines:
        match = re.fullmatch(r"(\w+) (\d+(?:\.\d+)?)", line)
        if not match or match.group(1) not in keys:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        value[match.group(1)] = float(match.group(2))
    for key in keys:
        if key not in value:
            raise ReportError(f"{path}: no figure '{key}'")
    return value


def route_violations(folder):
    """Violations in the router's DRC report, one 'violation type' line each,
    followed by indented detail lines. An empty report is a clean route."""
    path, lines = read_lines(folder, "5_route_drc.rpt")
    count = 0
    for number, line in enumerate(lines, 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def finish_counts(folder):
    path, lines = read_lines(folder, "6_finish.rpt")
    counts = {}
    for line in lines:
        for key in FINISH_COUNTS:
            match = re.fullmatch(re.escape(key) + r" (\d+)", line.strip())
            if match:
                counts[key] = int(match.group(1))
    for key in FINISH_COUNTS:
        if key not in counts:
            raise ReportError(f"{path}: no line '{key} N'")
    return counts


def main():
    if len(sys.argv) != 2:
        print(__doc__.strip())
        return 1
    folder = sys.argv[1]
    try:
        path, sections = layout_report(folder)
        slack = timing(path, sections["timing"])
        ports = port_hold(path, sections["port_hold"])
        limit = limits(path, sections["limits"])
        design = figures(path, sections["design"], DESIGN_KEYS)
        routing = figures(path, sections["routing"], ROUTING_KEYS)
        violations = route_violations(folder)
        counts = finish_counts(folder)
    except ReportError as error:
        print(f"pnr-report: {error}")
        print("pnr-report: FAIL")
        return 1

    misses = []

    # Timing by corner
    print(f"{'corner':<7}{'check':<7}{'slack (ps)':>11}  path")
    for corner in CORNERS:
        for check in CHECKS:
            value, start, end = slack[(corner, check)]
            print(f"{corner:<7}{check:<7}{value:>11.1f}  {start} -> {end}")
            if value < 0:
                misses.append(f"{check} at {corner} by {-value:.1f} ps")

    # Hold at the ports by corner
    print(f"{'corner':<7}{'ports':<7}{'hold (ps)':>11}  path")
    for corner in CORNERS:
        for side in PORT_SIDES:
            value, start, end = ports[(corner, side)]
            print(f"{corner:<7}{side:<7}{value:>11.1f}  {start} -> {end}")
            if value < 0:
                misses.append(f"hold at the {side}s at {corner} by {-value:.1f} ps")

    # Slew and capacitance limits by corner
    print(f"{'corner':<7}{'check':<17}{'failing':>8}{'worst slack':>13}{'limit':>9}  worst pin")
    for corner in CORNERS:
        for check in LIMITS:
            count, worst, bound, pin = limit[(corner, check)]
            unit = LIMIT_UNITS[check]
            print(f"{corner:<7}{check:<17}{count:>8}{worst:>10.2f} {unit}{bound:>9.2f}  {pin}")
            if count:
                pins = "pin" if count == 1 else "pins"
                misses.append(f"{count} {pins} above the {check} limit at {corner}, "
                              f"worst by {-worst:.2f} {unit}, listed in 6_limits_{corner}.rpt")
    for key, count in counts.items():
        if count:
            misses.append(f"{key} {count} at the end of the flow")

    # Run figures
    print(f"cells                {design['cells']:,.0f}, of them {design['macros']:.0f} macros")
    print(f"core area            {design['core_area_um2']:,.1f} um2")
    print(f"utilization          {design['utilization_percent']:.1f} %")
    print(f"signal nets          {routing['nets']:,.0f}, unrouted {routing['unrouted']:.0f}")
    print(f"router DRC           {violations}")
    if routing["nets"] == 0:
        misses.append("no signal net")
    if routing["unrouted"]:
        misses.append(f"{routing['unrouted']:.0f} unrouted nets")
    if violations:
        misses.append(f"{violations} router DRC violations")

    for miss in misses:
        print(f"pnr-report: miss: {miss}")
    print("pnr-report: " + ("FAIL" if misses else "PASS"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
