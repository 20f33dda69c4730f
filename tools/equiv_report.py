#!/usr/bin/env python3
# ============================================================================
# equiv_report.py : verdict of one eqcheck report
# ============================================================================
"""Usage: equiv_report.py REPORT_JSON EXIT_STATUS DROPPED_GOLDEN DROPPED_NETLIST

Prints one line on the proof and exits 0 only where eqcheck exited 0, its
report says EQUIVALENT and it dropped exactly as many instances of each
design as that design holds of cells outside the libraries.
"""
import json
import sys


def judge(path, status, dropped):
    if status == 124:
        return False, "stopped by the outer time limit"
    try:
        with open(path) as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        return False, f"exit {status}, no report ({error.__class__.__name__})"

    try:
        verdict = report["verdict"]
        code = report["exit_code"]
        counted = report["counted"]
        instances = counted["instances_dropped"]
        points = report["comparison"]["compare_points_compared"]
        pins = counted["box_pins_compared"]
    except (KeyError, TypeError):
        return False, f"exit {status}, report without verdict or counts"

    why = report.get("why") or report.get("claim") or ""
    if status != 0 or code != 0 or verdict != "EQUIVALENT" or report.get("end") != "pass":
        return False, f"{verdict} (exit {status}) {why}".strip()
    if instances != dropped:
        return False, f"dropped {instances[0]} golden and {instances[1]} netlist instances, expected {dropped[0]} and {dropped[1]}"
    return True, f"{points} points and {pins} macro pins compared"


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip().splitlines()[0])
        return 1
    passed, text = judge(sys.argv[1], int(sys.argv[2]), [int(sys.argv[3]), int(sys.argv[4])])
    print(text)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
