#!/usr/bin/env python3
"""Layout unit parameters and sign-off checks"""

import argparse
import json
import os
import subprocess
import sys
import tempfile


def fail(message):
    print(f"pnr_check: FAILED, {message}")
    sys.exit(1)


# Unit parameters

def bodies(node, found):
    """Index every instance body by its address, as a repeated body is dumped once"""
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody":
            found[str(node.get("addr"))] = node
        for value in node.values():
            bodies(value, found)
    elif isinstance(node, list):
        for value in node:
            bodies(value, found)


def instances(node, path, index, found):
    """Collect every instance below node as (path, module, parameters)"""
    for member in node.get("members", []):
        kind = member.get("kind")
        if kind == "Instance":
            body = member["body"]
            if isinstance(body, str):
                body = index.get(body.split()[0])
                if body is None:
                    fail(f"no body for instance {'.'.join(path + [member['name']])}")
            name = path + [member["name"]]
            parameters = [(item["name"], item.get("value")) for item in body.get("members", [])
                          if item.get("kind") == "Parameter" and not item.get("isLocal")]
            found.append((".".join(name), body["name"], parameters))
            instances(body, name, index, found)
        elif kind == "GenerateBlockArray":
            for number, block in enumerate(member.get("members", [])):
                instances(block, path + [f"{member['name']}[{number}]"], index, found)
        elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
            instances(member, path + ([member["name"]] if member.get("name") else []), index, found)


def unit_parameters(args):
    # Elaborate the bridge at the layout sizes
    words = args.sizes.split()
    if len(words) % 2:
        fail(f"size set '{args.sizes}' is not name and value pairs")
    overrides = [f"-G{name}={value}" for name, value in zip(words[::2], words[1::2])]
    with tempfile.TemporaryDirectory() as scratch:
        tree = os.path.join(scratch, "ast.json")
        command = ["slang", "-q", *[f"-I{folder}" for folder in args.include],
                   "-f", args.filelist, "--top", args.top, *overrides, "--ast-json", tree]
        result = subprocess.run(command, capture_output=True, text=True, check=False)
        if result.returncode:
            fail(f"slang could not elaborate {args.top}\n{result.stdout}{result.stderr}")
        with open(tree, encoding="utf-8") as handle:
            design = json.load(handle)["design"]

    # Index the elaborated design
    index = {}
    bodies(design, index)
    found = []
    instances(design, [], index, found)
    top = [item for item in found if item[0] == args.top]
    known = {name for name, _ in top[0][2]} if top else set()
    unknown = [name for name in words[::2] if name not in known]
    if unknown:
        fail(f"{args.top} has no parameter {', '.join(unknown)}")

    # Find the unit, whose instances must all have the same parameters
    matches = [item for item in found if item[1] == args.unit]
    if not matches:
        fail(f"{args.top} holds no instance of {args.unit}")
    if any(item[2] != matches[0][2] for item in matches):
        fail(f"the {len(matches)} instances of {args.unit} in {args.top} differ in their parameters")
    path, _, parameters = matches[0]
    if len(matches) > 1:
        path = f"{path} (standing for {len(matches)} instances)"
    pairs = []
    for name, value in parameters:
        try:
            pairs.append(f"{name} {int(value)}")
        except (TypeError, ValueError):
            fail(f"{path} parameter {name} has no integer value ({value})")
    print(f"pnr_check: {args.unit} is {path} with {' '.join(pairs) or 'no parameters'}",
          file=sys.stderr)
    print(" ".join(pairs))


# Layout checks

CHECKS = ("setup", "hold", "recovery", "removal")


def read_json(path, misses):
    try:
        with open(path, encoding="utf-8") as handle:
            values = json.load(handle)
        if isinstance(values, dict):
            return values
        misses.append(f"{path} holds no metrics table")
    except OSError as error:
        misses.append(f"cannot read {path} ({error.strerror})")
    except ValueError as error:
        misses.append(f"cannot parse {path} ({error})")
    return None


def metric(values, key, path, misses, kind=float):
    if values is None:
        return None
    if key not in values:
        misses.append(f"{path} lacks {key}")
        return None
    try:
        return kind(values[key])
    except (TypeError, ValueError):
        misses.append(f"{path} has no number for {key} ({values[key]})")
        return None


def read_signoff(path, corners, misses):
    """Read the corner figures and net counts written by pnr_report.tcl"""
    figures = {}
    paths = {}
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        misses.append(f"cannot read {path} ({error.strerror})")
        return None, paths
    for line in lines:
        words = line.split()
        if len(words) == 2:
            try:
                figures[words[0]] = int(words[1])
            except ValueError:
                misses.append(f"{path} has no number in: {line}")
        elif len(words) == 4 and words[0] == "path" and words[3] == "none":
            paths[(words[1], words[2])] = None
        elif len(words) == 6 and words[0] == "path":
            try:
                paths[(words[1], words[2])] = (float(words[3]), words[4], words[5])
            except ValueError:
                misses.append(f"{path} has no slack in: {line}")
        else:
            misses.append(f"unexpected line in {path}: {line}")
    if not lines:
        misses.append(f"{path} is empty")
    for key in ("setup_problems", "async_pins", "signal_nets", "unrouted_nets", "cells", "macros"):
        if key not in figures:
            misses.append(f"{path} lacks {key}")
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in paths:
                misses.append(f"{path} lacks the {check} path at {corner}")
    return figures, paths


def grt_overflow(path, misses):
    """Read the total overflow of the last congestion report in the global route log"""
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        misses.append(f"cannot read {path} ({error.strerror})")
        return None
    overflow = None
    in_report = False
    for line in lines:
        words = line.split()
        if "GRT-0096" in line:
            in_report = True
        elif in_report and words[:1] == ["Total"]:
            in_report = False
            try:
                overflow = int(words[-1])
            except ValueError:
                misses.append(f"{path} has no overflow total in: {line}")
                return None
    if overflow is None:
        misses.append(f"{path} has no congestion report")
    return overflow


def check_unit(args):
    unit = args.unit
    work = os.path.abspath(args.work)
    logs = os.path.join(work, "logs", "asap7", unit, "base")
    reports = os.path.join(work, "reports", "asap7", unit, "base")
    corners = args.corners.split()
    misses = []
    result = {"unit": unit, "work": work, "reports": reports}

    print(f"pnr_check: reading {logs} and {reports}")
    if args.flow_status:
        misses.append(f"the flow stopped with status {args.flow_status}, see {work}/flow.log")

    # Routing
    route_path = os.path.join(logs, "5_2_route.json")
    route = read_json(route_path, misses)
    drc = metric(route, "detailedroute__route__drc_errors", route_path, misses, int)
    overflow = grt_overflow(os.path.join(logs, "5_1_grt.log"), misses)
    if drc:
        misses.append(f"{drc} detailed-route DRC violations")
    if overflow:
        misses.append(f"global-route overflow {overflow}")

    # Timing and size at every corner on the routed design
    final_path = os.path.join(logs, "6_report.json")
    final = read_json(final_path, misses)
    area = metric(final, "finish__design__instance__area", final_path, misses)
    flow_setup = metric(final, "finish__timing__setup__ws", final_path, misses)
    flow_hold = metric(final, "finish__timing__hold__ws", final_path, misses)
    for name, value in (("setup", flow_setup), ("hold", flow_hold)):
        if value is not None and value < 0:
            misses.append(f"the flow's worst {name} slack is {value:.1f} ps")
    figures, paths = read_signoff(os.path.join(reports, "6_signoff.txt"), corners, misses)
    figures = figures or {}
    if figures.get("setup_problems"):
        misses.append(f"check_setup found {figures['setup_problems']} problems, see {logs}/6_report.log")
    if figures.get("unrouted_nets"):
        misses.append(f"{figures['unrouted_nets']} signal nets not routed")
    if figures.get("signal_nets") == 0:
        misses.append("no routed signal nets")
    for (corner, check), worst in sorted(paths.items()):
        if worst is None:
            # A design without reset pins has no recovery or removal check
            if check in ("setup", "hold") or figures.get("async_pins", 1):
                misses.append(f"no {check} path timed at {corner}")
        elif worst[0] < 0:
            misses.append(f"{check} slack {worst[0]:.1f} ps at {corner}, {worst[1]} to {worst[2]}")

    # Runtime
    try:
        with open(os.path.join(work, "runtime.txt"), encoding="ascii") as handle:
            runtime = int(handle.read().split()[0])
    except (OSError, ValueError, IndexError):
        runtime = None

    result.update({
        "pass": not misses, "misses": misses, "cells": figures.get("cells"),
        "macros": figures.get("macros"), "area": area, "drc": drc, "overflow": overflow,
        "unrouted": figures.get("unrouted_nets"), "runtime": runtime,
        "paths": {f"{corner} {check}": worst for (corner, check), worst in paths.items()},
    })
    os.makedirs(work, exist_ok=True)
    with open(os.path.join(work, "check.json"), "w", encoding="utf-8") as handle:
        json.dump(result, handle, indent=1)

    # Print the figures
    print(f"unit          {unit}")
    print(f"cells         {result['cells']}, {result['macros']} macros, area {area} um2")
    print(f"routing       {drc} DRC violations, {result['unrouted']} unrouted nets, overflow {overflow}")
    print("worst paths (corner, check, slack ps, start, end)")
    for (corner, check), worst in sorted(paths.items()):
        if worst is None:
            print(f"  {corner:3s} {check:9s} none")
        else:
            print(f"  {corner:3s} {check:9s} {worst[0]:9.1f}  {worst[1]} -> {worst[2]}")
    for miss in misses:
        print(f"pnr_check: {unit} misses: {miss}")
    if misses:
        print(f"pnr_check: {unit} FAILED")
        sys.exit(1)
    print(f"pnr_check: {unit} passed")


def slack_text(result, corner, check):
    worst = (result.get("paths") or {}).get(f"{corner} {check}")
    return "-" if worst is None else f"{worst[0]:.1f}"


def reset_text(result):
    # Worst recovery or removal slack over both corners
    slacks = [worst[0] for key, worst in (result.get("paths") or {}).items()
              if worst is not None and key.split()[-1] in ("recovery", "removal")]
    return f"{min(slacks):.1f}" if slacks else "-"


def summary(args):
    # Print one row per unit, failing on a unit without a result
    header = ("unit", "pass", "cells", "macros", "area um2", "WC setup", "WC hold",
              "BC setup", "BC hold", "reset", "DRC", "unrouted", "runtime s")
    rows = []
    missed = []
    for unit in args.units:
        path = os.path.join(args.build, unit, "check.json")
        try:
            with open(path, encoding="utf-8") as handle:
                result = json.load(handle)
        except (OSError, ValueError):
            rows.append((unit, "no result", *["-"] * (len(header) - 2)))
            missed.append(unit)
            continue
        if not result.get("pass"):
            missed.append(unit)
        area = result.get("area")
        rows.append((unit, "yes" if result.get("pass") else "NO",
                     str(result.get("cells")), str(result.get("macros")),
                     "-" if area is None else f"{area:.1f}",
                     slack_text(result, "WC", "setup"), slack_text(result, "WC", "hold"),
                     slack_text(result, "BC", "setup"), slack_text(result, "BC", "hold"),
                     reset_text(result),
                     str(result.get("drc")), str(result.get("unrouted")),
                     str(result.get("runtime"))))
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)))
    if missed:
        print(f"pnr: {len(missed)} of {len(args.units)} units missed: {' '.join(missed)}")
        sys.exit(1)
    print(f"pnr: every one of {len(args.units)} units passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    params = commands.add_parser("params", help="print a unit's parameters in the layout build")
    params.add_argument("unit")
    params.add_argument("--top", required=True)
    params.add_argument("--filelist", required=True)
    params.add_argument("--sizes", required=True)
    params.add_argument("--include", nargs="*", default=[])

    check = commands.add_parser("check", help="check one routed unit")
    check.add_argument("unit")
    check.add_argument("--work", required=True)
    check.add_argument("--flow-status", type=int, default=0)
    check.add_argument("--corners", default="WC BC")

    table = commands.add_parser("summary", help="tabulate the checked units")
    table.add_argument("units", nargs="+")
    table.add_argument("--build", required=True)

    args = parser.parse_args()
    {"params": unit_parameters, "check": check_unit, "summary": summary}[args.command](args)


if __name__ == "__main__":
    main()
