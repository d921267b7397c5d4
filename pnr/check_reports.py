#!/usr/bin/env python3
"""Reads the layout figures of each run and fails on a miss, a missing section or a line it can't parse."""

import argparse
import pathlib
import re
import sys

SECTIONS = {
    "design": {"name": str},
    "timing": {"setup": float, "hold": float},
    "routing": {"nets": int, "unrouted": int},
    "area": {"cells": int, "macros": int, "cell_area": float, "core_area": float, "utilization": float},
}
CORNERS = ("WC", "BC")
EXIT_FILE = "pnr.exit"
DRC_LINE = re.compile(r"^(\s+(srcs|bbox|congestion|comment|layer|type)\b.*|\s*)$")

# Units whose misses are listed known issues, with the reason: printed, but not failing the check
KNOWN_ISSUES = {
    "ly_top-small": "setup misses by about 1 ns after clock-tree synthesis and global routing stays over capacity, on dies of 740 and 1,000 um",
    "ly_ctx": "misses hold at the fast corner by 11.9 ps on the unloader's read data, which the SDC times against the slow corner's late port latency of 525 ps at both corners",
    "ly_top-reduced": "global routing ends 196,100 tracks over capacity on a die of 800 um, and setup misses by 234 ps on the reset port",
}


class ReportError(Exception):
    pass


def read_figures(path):
    """Sections of ly_layout.rpt as {section: {key: value or {corner: value}}}."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    figures = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            section = heading.group(1)
            if section not in SECTIONS or section in figures:
                raise ReportError(f"{path}:{number}: unexpected section [{section}]")
            figures[section] = {}
            continue
        words = line.split()
        if section is None or not words or words[0] not in SECTIONS[section]:
            raise ReportError(f"{path}:{number}: can't parse '{line}'")
        convert = SECTIONS[section][words[0]]
        try:
            if section == "timing":
                if len(words) != 3 or words[1] not in CORNERS:
                    raise ValueError
                figures[section].setdefault(words[0], {})[words[1]] = convert(words[2])
            else:
                if len(words) != 2:
                    raise ValueError
                figures[section][words[0]] = convert(words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: can't parse '{line}'") from None
    for section, keys in SECTIONS.items():
        if section not in figures:
            raise ReportError(f"{path}: section [{section}] is missing")
        for key in keys:
            if key not in figures[section]:
                raise ReportError(f"{path}: [{section}] has no {key}")
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            if corner not in figures["timing"][kind]:
                raise ReportError(f"{path}: no {kind} slack at {corner}")
    return figures


def count_drc(path):
    """Violations in the router's last DRC report; an empty file means none."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: can't parse '{line.strip()}'")
    return count


def read_exit(run):
    """Exit status of the unit's synthesis, layout and equivalence run, written by make pnr."""
    path = run / EXIT_FILE
    if not path.exists():
        raise ReportError(f"{path} is missing")
    text = path.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: can't parse '{text}'")
    return int(text)


def check(run):
    """Figures and misses of one run folder of the flow, figures None where the run stopped short."""
    status = read_exit(run)
    misses = []
    if status:
        misses.append(f"synthesis, layout or equivalence exited with {status}")
    reports = list(run.glob("flow/reports/*/*/base"))
    try:
        if len(reports) != 1:
            raise ReportError(f"{run}: expected one report folder of the flow, found {len(reports)}")
        figures = read_figures(reports[0] / "ly_layout.rpt")
        drc = count_drc(reports[0] / "5_route_drc.rpt")
    except ReportError as error:
        # A run that ended well must leave every report, so only a failed run may lack them
        if not status:
            raise
        return None, None, misses + [f"no figures, {error}"]
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            if figures["timing"][kind][corner] < 0:
                misses.append(f"{kind} slack {figures['timing'][kind][corner]} ps at {corner}")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if figures["routing"]["unrouted"]:
        misses.append(f"{figures['routing']['unrouted']} unrouted nets")
    return figures, drc, misses


def report_miss(unit, miss):
    """Prints one miss and tells whether it fails the check."""
    if unit in KNOWN_ISSUES:
        print(f"KNOWN {unit}: {miss} ({KNOWN_ISSUES[unit]})")
        return False
    print(f"FAIL {unit}: {miss}")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", type=pathlib.Path, help="run folders, one per laid-out unit and named after it")
    args = parser.parse_args()

    header = ("unit", "cells", "macros", "area um2", "util %", "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "unrouted")
    print("  ".join(f"{word:>9}" for word in header))
    failed = False
    for run in args.runs:
        unit = run.name
        try:
            figures, drc, misses = check(run)
        except ReportError as error:
            print(f"FAIL {unit}: {error}")
            failed = True
            continue
        if figures:
            # A top's folder carries its build after the design name (ly_top-reduced)
            if figures["design"]["name"] != unit.split("-")[0]:
                print(f"FAIL {unit}: the report is of {figures['design']['name']}")
                failed = True
                continue
            timing = figures["timing"]
            row = (
                unit, figures["area"]["cells"], figures["area"]["macros"],
                figures["area"]["cell_area"], figures["area"]["utilization"],
                timing["setup"]["WC"], timing["hold"]["WC"], timing["setup"]["BC"], timing["hold"]["BC"],
                drc, figures["routing"]["unrouted"],
            )
            print("  ".join(f"{value:>9}" for value in row))
        for miss in misses:
            failed |= report_miss(unit, miss)
        if not misses and unit in KNOWN_ISSUES:
            print(f"NOTE {unit}: met, so it can leave the known issues")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
