#!/usr/bin/env python3
"""Synthesis timing summary"""

import math
import sys

FIELDS = (
    "design",
    "cells",
    "area",
    "setup_problems",
    "macros",
    "setup_wns",
    "setup_tns",
    "setup_violations",
    "internal_wns",
    "hold_wns",
)


def fail(message):
    print(f"report: FAILED, {message}")
    sys.exit(1)


def parse(path):
    values = {}
    paths = []
    try:
        with open(path, encoding="ascii") as summary:
            lines = summary.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")
    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] == "path" and len(words) == 5:
            paths.append((float(words[1]), int(words[2]), words[3], words[4]))
        elif words[0] in FIELDS and len(words) == 2:
            values[words[0]] = words[1]
        else:
            fail(f"unexpected line in {path}: {line}")
    return values, paths


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py <sta summary>")
    path = sys.argv[1]
    print(f"report: reading {path}")

    # Check the summary is complete
    try:
        values, paths = parse(path)
        missing = [field for field in FIELDS if field not in values]
        if missing:
            fail(f"{path} lacks {', '.join(missing)}")
        cells = int(values["cells"])
        area = float(values["area"])
        problems = int(values["setup_problems"])
        macros = int(values["macros"])
        setup_wns = float(values["setup_wns"])
        setup_tns = float(values["setup_tns"])
        violations = int(values["setup_violations"])
        internal_wns = float(values["internal_wns"])
        hold_wns = float(values["hold_wns"])
    except ValueError as error:
        fail(f"cannot parse {path} ({error})")
    if problems:
        fail(f"check_setup found {problems} constraint problems, see sta.log")
    if not paths or not math.isfinite(setup_wns) or abs(setup_wns) > 1e6:
        fail("no constrained setup path, check the SDC and the clock port")

    # Print the figures
    print(f"design            {values['design']}")
    print(f"cells             {cells} ({macros} RAM macros)")
    print(f"area              {area:.1f} um2")
    print(f"setup WNS (WC)    {setup_wns:.1f} ps")
    print(f"setup TNS (WC)    {setup_tns:.1f} ps over {violations} endpoints")
    print(f"reg to reg WNS    {internal_wns:.1f} ps")
    print(f"hold WNS (WC)     {hold_wns:.1f} ps, ideal clock")
    print("worst setup paths (slack ps, cell stages, start, end)")
    for slack, depth, start, end in paths:
        print(f"  {slack:8.1f} {depth:4d}  {start} -> {end}")

    if setup_wns < 0:
        print(f"report: setup NOT MET in {values['design']}")
        sys.exit(2)
    print(f"report: setup met in {values['design']}")


if __name__ == "__main__":
    main()
