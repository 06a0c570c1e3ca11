#!/usr/bin/env python3
"""Synthesis timing and size summary"""

import collections
import math
import re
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
    "reset_pins",
    "recovery_wns",
    "removal_wns",
)

PATH_COUNT = 3
TOP_ROWS = 12

# Output pins of the ASAP7 cells and the fakeram macros
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L", "GCLK", "rd_out"}
MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_$][\w$]*)\s*\($")
KEYWORDS = ("module", "input", "output", "wire", "assign")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;$")


def fail(message):
    print(f"report: FAILED, {message}")
    sys.exit(1)


def parse_summary(path):
    values = {}
    paths = []
    macro_types = {}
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
        elif words[0] == "macro" and len(words) == 3:
            macro_types[words[1]] = int(words[2])
        elif words[0] in FIELDS and len(words) == 2:
            values[words[0]] = words[1]
        else:
            fail(f"unexpected line in {path}: {line}")
    return values, paths, macro_types


def parse_stat(path):
    # Read the cell types of the flow's statistics, over the whole hierarchy
    types = {}
    total = None
    try:
        with open(path, encoding="utf-8", errors="replace") as stat:
            lines = stat.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")
    for index, line in enumerate(lines):
        if line.strip() == "=== design hierarchy ===":
            lines = lines[index:]
            break
    for line in lines:
        words = line.split()
        if len(words) == 3 and words[2] == "cells" and words[0].isdigit():
            total = int(words[0])
        elif total is not None and len(words) == 3 and words[2] == "submodules":
            break
        elif total is not None and len(words) == 3 and words[0].isdigit():
            types[words[2]] = (int(words[0]), float(words[1]))
        elif total is not None and types and not words:
            break
    if total is None or not types:
        fail(f"{path} has no cell table")
    if sum(count for count, _ in types.values()) != total:
        fail(f"{path} cell types do not add up to {total}")
    return total, types


def reset_slack(slack):
    # The reset is unbuffered before placement, so its slack is only indicative
    if not math.isfinite(slack):
        return "none, no asynchronous register pin"
    return f"{slack:.1f} ps, before placement with the reset unbuffered, indicative only"


def instance_scope(name):
    # Keep the instance path, dropping the register or generated cell name
    parts = name.lstrip("\\").split(".")
    scope = []
    for part in parts:
        if "$" in part:
            return scope
        scope.append(part)
    return scope[:-1]


def parse_netlist(path):
    """Read every module as its cells (type, input nets, output nets) and aliases"""
    modules = {}
    try:
        netlist = open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")
    with netlist:
        cells = None
        aliases = None
        current = None
        for line in netlist:
            if cells is None:
                match = MODULE.match(line)
                if match:
                    cells = {}
                    aliases = {}
                    modules[match.group(1).lstrip("\\")] = (cells, aliases)
                continue
            if current is None:
                if line.strip() == "endmodule":
                    cells = None
                    continue
                match = INSTANCE.match(line)
                if match and match.group(1) not in KEYWORDS:
                    current = [match.group(1).lstrip("\\"), [], []]
                    cells[match.group(2)] = current
                    continue
                match = ASSIGN.match(line)
                if match:
                    aliases[match.group(1)] = match.group(2)
                continue
            if line.strip() == ");":
                current = None
                continue
            match = PIN.match(line)
            if match:
                nets = [net.strip() for net in match.group(2).strip("{} ").split(",")]
                side = 2 if match.group(1) in OUTPUT_PINS else 1
                current[side].extend(net for net in nets if net)
    return modules


def local_owners(cells, aliases, modules):
    """Charge every cell of one module to the nearest register, macro or instance it feeds"""

    def root(net):
        seen = 0
        while net in aliases and seen < 64:
            net = aliases[net]
            seen += 1
        return net

    driver = {}
    for name, (_, _, outputs) in cells.items():
        for net in outputs:
            driver[root(net)] = name

    # Walk back from the registers, macros and kept instances, breadth first
    owner = {}
    queue = collections.deque()
    for name in sorted(cells):
        kind = cells[name][0]
        if kind in modules:
            owner[name] = name.lstrip("\\")
            queue.append(name)
        elif "DFF" in kind or "DHL" in kind or "DLL" in kind or kind.startswith("fakeram"):
            owner[name] = ".".join(instance_scope(name))
            queue.append(name)
    while queue:
        name = queue.popleft()
        for net in cells[name][1]:
            source = driver.get(root(net))
            if source is not None and source not in owner:
                owner[source] = owner[name]
                queue.append(source)
    for name in cells:
        owner.setdefault(name, "")
    return owner


def scope_counts(netlist_path, top):
    """Count leaf cells by instance path, expanding every kept module"""
    modules = parse_netlist(netlist_path)
    if top not in modules:
        fail(f"{netlist_path} has no module {top}")
    memo = {}

    def expand(module, depth):
        if module in memo:
            return memo[module]
        if depth > 64:
            fail(f"{netlist_path} nests modules too deeply at {module}")
        cells, aliases = modules[module]
        owner = local_owners(cells, aliases, modules)
        counts = collections.Counter()
        sequential = 0
        for name, (kind, _, _) in cells.items():
            if kind in modules:
                prefix = tuple(name.lstrip("\\").split("."))
                sub_counts, sub_sequential = expand(kind, depth + 1)
                for scope, count in sub_counts.items():
                    counts[prefix + scope] += count
                sequential += sub_sequential
                continue
            scope = owner[name]
            counts[tuple(scope.split(".")) if scope else ()] += 1
            if "DFF" in kind or "DHL" in kind or "DLL" in kind or kind.startswith("fakeram"):
                sequential += 1
        memo[module] = (counts, sequential)
        return memo[module]

    counts, sequential = expand(top, 0)
    kept = len(modules) - 1
    return sum(counts.values()), sequential, counts, kept


def print_scopes(scopes, depth):
    counts = collections.Counter()
    for scope, count in scopes.items():
        counts[".".join(scope[:depth]) or "(top)"] += count
    print(f"cells by submodule, depth {depth} (top {min(TOP_ROWS, len(counts))} of {len(counts)})")
    for scope, count in counts.most_common(TOP_ROWS):
        print(f"  {count:9d}  {scope}")


def main():
    if len(sys.argv) != 4:
        fail("usage: report.py <sta summary> <synth stat> <netlist>")
    summary_path, stat_path, netlist_path = sys.argv[1:]
    print(f"report: reading {summary_path}")

    # Check the summary is complete
    try:
        values, paths, macro_types = parse_summary(summary_path)
        missing = [field for field in FIELDS if field not in values]
        if missing:
            fail(f"{summary_path} lacks {', '.join(missing)}")
        cells = int(values["cells"])
        area = float(values["area"])
        problems = int(values["setup_problems"])
        macros = int(values["macros"])
        setup_wns = float(values["setup_wns"])
        setup_tns = float(values["setup_tns"])
        violations = int(values["setup_violations"])
        internal_wns = float(values["internal_wns"])
        hold_wns = float(values["hold_wns"])
        reset_pins = int(values["reset_pins"])
        recovery_wns = float(values["recovery_wns"])
        removal_wns = float(values["removal_wns"])
    except ValueError as error:
        fail(f"cannot parse {summary_path} ({error})")
    if problems:
        fail(f"check_setup found {problems} constraint problems, see sta.log")
    if len(paths) != PATH_COUNT or not math.isfinite(setup_wns) or abs(setup_wns) > 1e6:
        fail(f"{len(paths)} constrained setup paths instead of {PATH_COUNT}, check the SDC and the clock port")
    if reset_pins and not (math.isfinite(recovery_wns) and math.isfinite(removal_wns)):
        fail(f"{reset_pins} asynchronous register pins but no recovery or removal path timed, check the reset in the SDC")
    if sum(macro_types.values()) != macros:
        fail(f"macro types add up to {sum(macro_types.values())}, not {macros}")

    # Cross-check the flow's statistics with the timed netlist
    print(f"report: reading {stat_path}")
    stat_cells, types = parse_stat(stat_path)
    if stat_cells != cells:
        fail(f"{stat_path} counts {stat_cells} cells, the timed netlist {cells}")
    for macro, count in macro_types.items():
        if types.get(macro, (0, 0.0))[0] != count:
            fail(f"{stat_path} and the timed netlist disagree on {macro}")
    print(f"report: reading {netlist_path}")
    netlist_cells, sequential, scopes, kept = scope_counts(netlist_path, values["design"])
    if netlist_cells != cells:
        fail(f"{netlist_path} holds {netlist_cells} cells, the timed netlist {cells}")

    # Print the figures
    print(f"design            {values['design']}")
    print(f"cells             {cells} ({sequential} registers and macros)")
    print(f"area              {area:.1f} um2")
    print(f"kept modules      {kept}")
    print(f"RAM macros        {macros}")
    for macro, count in sorted(macro_types.items()):
        print(f"  {count:9d}  {macro}")
    print(f"setup WNS (WC)    {setup_wns:.1f} ps")
    print(f"setup TNS (WC)    {setup_tns:.1f} ps over {violations} endpoints")
    print(f"reg to reg WNS    {internal_wns:.1f} ps")
    print(f"hold WNS (WC)     {hold_wns:.1f} ps, ideal clock")
    print(f"recovery WNS (WC) {reset_slack(recovery_wns)}")
    print(f"removal WNS (WC)  {reset_slack(removal_wns)}")
    print("worst setup paths (slack ps, cell stages, start, end)")
    for slack, depth, start, end in paths:
        print(f"  {slack:8.1f} {depth:4d}  {start} -> {end}")
    print(f"cells by type (top {min(TOP_ROWS, len(types))} of {len(types)}, count and area um2)")
    for name, (count, cell_area) in sorted(types.items(), key=lambda item: -item[1][0])[:TOP_ROWS]:
        print(f"  {count:9d} {cell_area:11.1f}  {name}")
    # Kept modules are counted exactly. Logic flattened into a module is charged to
    # the register, macro or kept instance it feeds, as only their names keep the
    # instance path.
    depth = 1
    while (len({scope[:depth] for scope in scopes if len(scope) >= depth}) < 2
           and any(len(scope) > depth for scope in scopes)):
        depth += 1
    print_scopes(scopes, depth)
    print_scopes(scopes, depth + 1)

    if setup_wns < 0:
        print(f"report: setup NOT MET in {values['design']}")
        sys.exit(2)
    print(f"report: setup met in {values['design']}")


if __name__ == "__main__":
    main()
