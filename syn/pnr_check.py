#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass or fail a layout run from its reports
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACKS = ("setup_wns", "setup_tns", "hold_wns", "hold_tns")
RESET_PATHS = ("reset_recovery", "reset_removal", "reset_output")
COUNTS = ("signal_nets", "unrouted_nets", "design_is_routed", "cells")
AREAS = ("cell_area_um2", "core_area_um2", "utilization_pct")

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[+-]?[0-9]+)?"
VIOLATIONS = re.compile(r"Number of violations = ([0-9]+)\.")


def read_figures(path, resets):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        name = (key, words[1]) if key in SLACKS + RESET_PATHS and len(words) > 1 else key
        if name in figures:
            raise ValueError(f"{path}:{number}: repeated '{line}'")
        if key in SLACKS and len(words) == 3 and words[1] in CORNERS \
                and re.fullmatch(NUMBER, words[2]):
            figures[(key, words[1])] = float(words[2])
        elif key in RESET_PATHS and len(words) == 4 and words[1] in resets \
                and words[2].isdigit() and re.fullmatch(NUMBER, words[3]):
            figures[(key, words[1])] = (int(words[2]), float(words[3]))
        elif key in COUNTS and len(words) == 2 and words[1].isdigit():
            figures[key] = int(words[1])
        elif key in AREAS and len(words) == 2 and re.fullmatch(NUMBER, words[1]):
            figures[key] = float(words[1])
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
    expected = [(key, corner) for key in SLACKS for corner in CORNERS]
    expected += [(key, reset) for key in RESET_PATHS for reset in resets]
    expected += list(COUNTS + AREAS)
    missing = [key for key in expected if key not in figures]
    if missing:
        raise ValueError(f"{path}: missing {missing}")
    return figures


# The router's count after its last iteration, checked against its report
def read_drc(log, report):
    text = log.read_text()
    counts = VIOLATIONS.findall(text)
    if not counts or "Complete detail routing" not in text:
        raise ValueError(f"{log}: no finished detail route")
    listed = sum(1 for line in report.read_text().splitlines()
                 if line.startswith("violation type"))
    if listed != int(counts[-1]) and listed < 20000:
        raise ValueError(f"{report}: {listed} violations listed, log says {counts[-1]}")
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--step", default="pnr")
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--figures", required=True)
    parser.add_argument("--resets", nargs="+", required=True)
    args = parser.parse_args()
    step = args.step

    try:
        figures = read_figures(args.reports / args.figures, args.resets)
        drc = read_drc(args.logs / "5_2_route.log", args.reports / "5_route_drc.rpt")
    except (OSError, ValueError) as error:
        print(f"{step}: FAIL {error}")
        return 1

    for corner in CORNERS:
        print(f"{step}: {corner:2} setup WNS {figures[('setup_wns', corner)]:8.2f} ps,"
              f" TNS {figures[('setup_tns', corner)]:8.2f} ps,"
              f" hold WNS {figures[('hold_wns', corner)]:8.2f} ps,"
              f" TNS {figures[('hold_tns', corner)]:8.2f} ps")
    for reset in args.resets:
        for key in RESET_PATHS:
            count, slack = figures[(key, reset)]
            print(f"{step}: {key} {reset} {count} paths, worst slack {slack:.2f} ps")
    print(f"{step}: {figures['signal_nets']} nets, {figures['unrouted_nets']} unrouted,"
          f" {drc} router DRC violations")
    print(f"{step}: {figures['cells']} cells, {figures['cell_area_um2']:.1f} um2 in a core of"
          f" {figures['core_area_um2']:.1f} um2 ({figures['utilization_pct']:.1f} %)")

    failures = []
    for corner in CORNERS:
        for key in ("setup_wns", "hold_wns"):
            if figures[(key, corner)] < 0:
                failures.append(f"{key} {corner}")
    for reset in args.resets:
        for key in RESET_PATHS:
            count, slack = figures[(key, reset)]
            if count == 0:
                failures.append(f"{key} {reset} has no timed path")
            elif slack < 0:
                failures.append(f"{key} {reset} slack")
    if figures["signal_nets"] == 0 or figures["unrouted_nets"] != 0 \
            or figures["design_is_routed"] != 1:
        failures.append("routing incomplete")
    if drc != 0:
        failures.append("router DRC violations")

    print(f"{step}: " + ("PASS" if not failures else "FAIL " + ", ".join(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
