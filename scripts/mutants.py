#!/usr/bin/env python3
# RTL mutant draw and run

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

import mutant_guard

ROOT = Path(__file__).resolve().parents[1]
FILE_LISTS = ["rtl/mcb_2s.f", "rtl/mcb_4s.f"]
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
HEADER = """\
# Each row is a deliberate bug, kept here to test the tests. `make mutants` writes the rows only into
# copies of the tree under the build folder, never into the RTL itself: the rows of one testbench
# into one shared copy, each behind its own run-time selector, and any other row into its own copy.
# Rows keep their ids, and later draws only add rows. Status is ci once the unit's own tests pass
# and pending before. An extra column may hold "waived: <reason>" for at most two survivors.
# The test column names a test file, or one case of it as file::case (a test name or parameter id).
"""
TESTS = {"common": "dv/tests/common/test_common.py", "link": "dv/tests/test_link_pair.py",
         "filter": "dv/tests/test_filter.py"}
DEFAULT_TEST = "dv/tests/test_bridge_2s.py"
MAX_WAIVERS = 2

CONTROL_WORDS = ("valid", "ready", "state", "credit", "seq", "ack", "epoch", "busy", "hold", "stall",
                 "take", "grant", "fire", "full", "empty", "count", "cnt", "pointer", "ptr", "enable", "en")
SKIP_START = re.compile(r"^(`|\.|\)|#|input\b|output\b|inout\b|parameter\b|localparam\b|module\b|endmodule\b|"
                        r"generate\b|endgenerate\b|genvar\b|for\b|function\b|endfunction\b|always\b|integer\b)")
RESET_TEST = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
UNUSED_SINK = re.compile(r"^(wire|assign)\b[^=]*\bunused\w*\s*=")
ASSIGN_LHS = re.compile(r"^\s*(end\s+)?(else\s+)?([\w']+\s*:\s*)?(\{[^}]*\}|[A-Za-z_][\w.]*\s*(\[[^\]]*\]\s*)*)$")
ONE = r"(1'b1|1)(?![\w'])"

# Fault operators in order of preference: pattern, replacement
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    ("compare_le", "<"),
    (r"(?<![<])<(?![<=])", "<="),
    (r"(?<![>])>=", ">"),
    (r"(?<![>=-])>(?![>=])", ">="),
    (r"\+(\s*)" + ONE, r"-\1\2"),
    (r"(?<!-)-(\s*)" + ONE, r"+\1\2"),
    (r"(?<![\w'])1'b1(?![\w])", "1'b0"),
    (r"(?<![\w'])1'b0(?![\w])", "1'b1"),
    ("negate_if", None),
    (r"[~!](?!=)", ""),
    (r"(?<![&~])&(?!&)", "|"),
    (r"(?<![|~])\|(?!\|)", "&"),
    (r"(?<![~])\^(?!~)", "~^"),
]


RUNNING = set()


def stop_running(signum, frame):
    # Tests run in their own sessions, so stop them before exiting
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


LOG_LOCK = threading.Lock()


def log(text):
    # Write each line whole, as several threads report at once
    with LOG_LOCK:
        sys.stdout.write(text + "\n")
        sys.stdout.flush()


def mask(text):
    # Blank comments, strings, part-selects and replication counts so no fault lands in them
    text = re.sub(r'//.*|/\*.*?\*/|"[^"]*"', lambda m: " " * len(m.group()), text)
    before = None
    while before != text:
        before = text
        text = re.sub(r"\[[^\[\]]*:[^\[\]]*\]", lambda m: "[" + " " * (len(m.group()) - 2) + "]", text)
    return re.sub(r"(?<=\{)(\s*(\([^{}()]*\)|[\w']+)\s*)(?=\{)", lambda m: " " * len(m.group(1)), text)


def fault(line):
    """The first operator that applies to a line, as its new text, or None."""
    masked = mask(line)
    for pattern, replacement in OPERATORS:
        if pattern == "compare_le":
            found = list(re.finditer(r"(?<![<>=!])<=", masked))
            if found and ASSIGN_LHS.match(masked[:found[0].start()]):
                found = found[1:]
            if found:
                return line[:found[0].start()] + "<" + line[found[0].end():]
        elif pattern == "negate_if":
            match = re.match(r"^(\s*(end\s+)?(else\s+)?if\s*)\(", masked)
            if match:
                depth = 0
                for index in range(match.end() - 1, len(masked)):
                    depth += {"(": 1, ")": -1}.get(masked[index], 0)
                    if depth == 0:
                        start = match.end()
                        return line[:start] + "!(" + line[start:index] + ")" + line[index:]
        else:
            match = re.search(pattern, masked)
            if match:
                return line[:match.start()] + match.expand(replacement) + line[match.end():]
    return None


def control(text):
    if re.match(r"^(end\s+)?(else\s+)?(if|case[zx]?)\b", text.strip()):
        return True
    parts = [part for word in re.findall(r"[A-Za-z_]\w*", mask(text)) for part in word.lower().split("_")]
    return any(part in (key, key + "s") or (len(key) >= 4 and part.startswith(key))
               for part in parts for key in CONTROL_WORDS)


def unit_of(path):
    return Path(path).parts[1] if len(Path(path).parts) > 2 else "top"


def read_file_lists(root, lists):
    files = []
    for name in lists:
        for raw in (root / name).read_text().splitlines():
            text = raw.split("//")[0].split("#")[0].strip()
            if text and not text.startswith(("+", "-")) and "/sim/" not in text and text not in files:
                files.append(text)
    return files


def candidates(root, files):
    found = []
    for name in files:
        in_comment = False
        reset_depth = 0
        for number, line in enumerate((root / name).read_text().splitlines(), 1):
            stripped = line.strip()
            if in_comment or stripped.startswith("/*"):
                in_comment = "*/" not in stripped
                continue
            if not stripped or stripped.startswith("//") or "\t" in line:
                continue

            # Track the reset branch of a clocked block
            in_reset = reset_depth > 0
            for word in re.findall(r"\b(begin|end)\b", mask(line)):
                if reset_depth:
                    reset_depth += 1 if word == "begin" else -1
                    if not reset_depth:
                        break
            if RESET_TEST.match(stripped):
                reset_depth = 1 if re.search(r"\bbegin\b", stripped) else 0
                continue
            if SKIP_START.match(stripped) or UNUSED_SINK.match(stripped):
                continue
            new = fault(line)
            if new is None:
                continue

            # Data registers take any reset value, so a fault there cannot be seen
            kind = "control" if control(line) else "data"
            if not (in_reset and kind == "data"):
                found.append((unit_of(name), name, number, kind, stripped, new.strip()))
    return found


def read_table(path):
    rows = []
    for raw in path.read_text().splitlines() if path.exists() else []:
        if raw.strip() and not raw.startswith(("#", "id\t")):
            fields = raw.split("\t")
            rows.append({**dict(zip(COLUMNS, fields)), "waiver": "\t".join(fields[len(COLUMNS):])})
    return rows


def shuffled(items, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="".join(f"{item}\n" for item in items),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    # Leave out lines already drawn, also where edits above them have moved them
    taken = {(row["file"], row["line"]) for row in rows} | {(row["file"], row["old"]) for row in rows}
    files = read_file_lists(ROOT, args.file_list)
    pool = {f"{c[1]}:{c[2]}": c for c in candidates(ROOT, files) if not {(c[1], str(c[2])), (c[1], c[4])} & taken}
    log(f"draw: {len(files)} files, {len(pool)} candidate lines not yet in {table}")

    # Build the random source from the seed
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        with source.open("wb") as handle:
            for block in range(1 << 15):
                handle.write(hashlib.sha256(f"{args.seed}:{block}".encode()).digest())

        # Shuffle the units and each unit's lines of each class
        units = shuffled(sorted({c[0] for c in pool.values()}), source)
        pools = {(unit, kind): shuffled(sorted(key for key, c in pool.items() if c[0] == unit and c[3] == kind), source)
                 for unit in units for kind in ("control", "data")}

    # Take lines round robin over the units, control first
    picks = []
    turn = 0
    for kind, quota in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        wanted = len(picks) + quota
        while len(picks) < wanted and any(pools[(unit, kind)] for unit in units):
            lines = pools[(units[turn % len(units)], kind)]
            turn += 1
            if lines:
                picks.append(pool[lines.pop(0)])
        if len(picks) < wanted:
            log(f"draw: {kind} lines ran out, {wanted - len(picks)} short")

    # Append the rows
    number = max([int(re.sub(r"\D", "", row["id"]) or 0) for row in rows] + [0])
    table.parent.mkdir(parents=True, exist_ok=True)
    fresh = not table.exists()
    with table.open("a") as handle:
        if fresh:
            handle.write(HEADER + "\t".join(COLUMNS) + "\n")
        for unit, name, line, kind, old, new in picks:
            number += 1
            row = [f"M{number:02d}", unit, name, str(line), kind, old, new, TESTS.get(unit, DEFAULT_TEST), "pending"]
            handle.write("\t".join(row) + "\n")
            log(f"draw: M{number:02d} {unit} {name}:{line} {kind}: {old}  ->  {new}")
    log(f"draw: added {len(picks)} rows to {table}")


def test_parts(test):
    """A test column entry as its file and its case, which is None for the whole file."""
    name, _, case = test.partition("::")
    return name, case or None


def node_case(node):
    """The case a pytest node id names: its parameter id, or its function name."""
    function, _, parameter = node.rpartition("::")[2].partition("[")
    return parameter[:-1] or function


def collected(name, cache={}):
    if name not in cache:
        result = subprocess.run([sys.executable, "-m", "pytest", "-p", "no:cacheprovider", f"--rootdir={ROOT}", "--collect-only", "-q", name],
                                cwd=ROOT, capture_output=True, text=True)
        cache[name] = [line for line in result.stdout.splitlines() if line.startswith(name + "::")]
    return cache[name]


def test_nodes(test):
    """Pytest node ids for a test column entry. A case matches a function name, a parameter id, or the
    start of a parameter id before a dash (test_random_mixed matches test_random_mixed-seed11)."""
    name, case = test_parts(test)
    if case is None:
        return [name]
    return [node for node in collected(name) if node.rpartition("::")[2].partition("[")[0] == case
            or node_case(node) == case or node_case(node).startswith(case + "-")]


def row_problem(root, row):
    """Why a row cannot be applied at its named line, or None."""
    target = root / row["file"]
    lines = target.read_text().splitlines() if target.exists() else []
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        return f"{row['file']}:{number} does not read as the table says" + (f" (the text is at line {found})" if found else "")
    return None


def clean_lint(top, cache={}, lock=threading.Lock()):
    """Lint messages of the unmutated tree for one top, found once and shared by every row."""
    with lock:
        if top not in cache:
            cache[top] = lint_messages(ROOT, read_file_lists(ROOT, FILE_LISTS), top)[1]
        return cache[top]


def lint_messages(tree, files, top):
    command = ["verilator", "--lint-only", "-Wall", "-Irtl/include", "-Irtl/common", "--top-module", top, *files]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    lines = (result.stdout + result.stderr).splitlines()
    return result.returncode, {re.sub(r":(\d+):\d+:", r":\1:", text) for text in lines if text.startswith("%")}


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, tree / part, ignore=shutil.ignore_patterns("__pycache__", "sim_build"))
    shutil.copy2(ROOT / "Makefile", tree / "Makefile")


def mutated_lines(root, row):
    lines = (root / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"])
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    return "".join(lines)


def lint_problem(row, folder):
    """New lint messages of the row's one-line mutant, against the unmutated tree, or None."""
    target = folder / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(mutated_lines(ROOT, row))
    files = [str(target) if name == row["file"] else name for name in read_file_lists(ROOT, FILE_LISTS)]
    top = Path(row["file"]).stem
    before = clean_lint(top)
    code, after = lint_messages(ROOT, files, top)
    after = {text.replace(str(target), row["file"]) for text in after}
    if code != 0 and after - before:
        return "lint: " + "; ".join(sorted(after - before))[:300]
    return None


class Slots:
    """Job slots shared by every simulation and build; a build may take several at once.

    Nothing takes a slot before the first shared build has its slots, so the longest build starts
    first."""

    def __init__(self, count):
        self.count = count
        self.semaphore = threading.Semaphore(count)
        self.lock = threading.Lock()
        self.first = threading.Event()

    def take(self, count=1, first=False):
        count = min(count, self.count)
        if not first:
            self.first.wait()
        with self.lock:
            for _ in range(count):
                self.semaphore.acquire()
        self.first.set()
        return count

    def give(self, count=1):
        for _ in range(count):
            self.semaphore.release()


def run_pytest(tree, tests, transcript, args, environment):
    """Run pytest on tests in tree with a wall-clock limit. Returns (status, detail), with status passed,
    failed (a test failed, which includes the testbench's own cycle watchdog), or error (a build
    failure, a time-out, or no test result)."""
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-x", "-s", f"--rootdir={tree}",
               f"--junitxml={transcript.with_suffix('.xml')}", *tests]
    environment = {**os.environ, "TMPDIR": "/tmp", **environment}
    with transcript.open("w") as handle:
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        RUNNING.add(process.pid)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            # Stop the simulator too, which runs in pytest's process group
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "error", f"time-out after {args.timeout} s, see {transcript}"
        finally:
            RUNNING.discard(process.pid)

    # Sort a build failure from a test failure; a cocotb time-out is a test failure
    text = transcript.read_text(errors="replace")
    build_failed = (re.search(r"%Error: Exiting due to|^make(\[\d+\])?: \*\*\*|ERROR at setup|build failed in an earlier",
                              text, re.M)
                    or any((tree / "build").glob("sim/*/build.failed")))
    failed = re.findall(r"^FAILED (\S+)", text, re.M)
    if code == 0:
        return "passed", f"see {transcript}"
    if code == 1 and failed and not build_failed:
        return "failed", failed[0]
    return "error", f"pytest exit {code}, {'build failed' if build_failed else 'no test result'}, see {transcript}"


def build_environment(args, jobs, shared=False):
    if shared:
        return {"MCB_BUILD_JOBS": str(jobs), "MCB_VERILATOR_OPT": args.schema_verilator_opt,
                "MCB_CXX_OPT": args.schema_cxx_opt}
    return {"MCB_BUILD_JOBS": str(jobs), "MCB_VERILATOR_OPT": args.verilator_opt, "MCB_CXX_OPT": args.cxx_opt}


def row_tests(row, args):
    return [test_parts(row["test"])[0]] if args.whole_file else row["nodes"]


def run_one(row, args, slots):
    """One row in its own copy of the tree, with its own build."""
    start = time.monotonic()
    tree = Path(args.build).resolve() / row["id"]

    def done(status, detail=""):
        return row, status, time.monotonic() - start, detail

    # Copy the tree and check the old text is still in place
    taken = slots.take()
    try:
        copy_tree(tree)
        problem = row_problem(tree, row)
        if problem:
            return done("gone", problem)

        # Apply the fault after comparing its lint with the original
        problem = lint_problem(row, tree / "lint")
        if problem:
            return done("error", problem)
        (tree / row["file"]).write_text(mutated_lines(tree, row))

        # Run the row's case, or its whole file
        status, detail = run_pytest(tree, row_tests(row, args), tree / "pytest.log", args,
                                    build_environment(args, args.build_jobs))
    finally:
        slots.give(taken)
    return done({"passed": "survived", "failed": "killed"}.get(status, status), detail)


def testbench_of(test):
    """The shared testbench build of a test file, or None for a file whose tests build their own."""
    name = Path(test_parts(test)[0]).name
    for prefix, bench in (("test_bridge_2s", "bridge_2s"), ("test_bridge_4s", "bridge_4s"),
                          ("test_filter.py", "filter"), ("test_link_pair.py", "link_pair")):
        if name.startswith(prefix):
            return bench
    return None


def guarded_tree(tree, rows):
    """Copy the tree and write every row behind its selector. Returns the rows that could not be
    guarded, each with the reason."""
    copy_tree(tree)
    rows = list(rows)
    refused = []
    while True:
        try:
            by_file = {}
            for row in rows:
                by_file.setdefault(row["file"], []).append(
                    (int(re.sub(r"\D", "", row["id"])), int(row["line"]), row["old"], row["new"]))
            for name, guards in by_file.items():
                (tree / name).write_text(mutant_guard.guard_file((ROOT / name).read_text(), guards))
            return refused
        except mutant_guard.Unguardable as problem:
            ident = str(problem).split(":")[0]
            found = [row for row in rows if re.sub(r"\D", "", row["id"]).lstrip("0") == ident.lstrip("0")]
            if not found:
                raise
            rows.remove(found[0])
            refused.append((found[0], str(problem)))
            copy_tree(tree)


def run_group(bench, rows, args, slots, report, first=False):
    """The rows of one testbench in one guarded copy, built once.

    Each distinct case first runs with selector 0, which must pass, and then once per row with that
    row's selector. A row counts as killed only when its case fails with its selector and passes
    with selector 0."""
    start = time.monotonic()
    tree = Path(args.build).resolve() / bench
    refused = []
    try:
        refused = guarded_tree(tree, rows)
        rows = [row for row in rows if row not in [item[0] for item in refused]]
        if rows:
            run_guarded(bench, tree, rows, args, slots, report, first, start)
    finally:
        slots.first.set()

    # Give each row that cannot be guarded its own build
    for row, problem in refused:
        log(f"{row['id']} cannot be guarded ({problem}), so it gets its own build")
        report(run_one(row, args, slots))


def run_guarded(bench, tree, rows, args, slots, report, first, start):
    identifiers = [int(re.sub(r"\D", "", row["id"])) for row in rows]
    log(f"run: {bench}: {len(rows)} rows behind selectors in {tree}")

    good = rows
    transcripts = tree / "logs"
    transcripts.mkdir(exist_ok=True)
    cases = list(dict.fromkeys(tuple(row_tests(row, args)) for row in good))
    controls = {}

    # Build once with the first case and selector 0. Every later run asks for the same number of build
    # jobs, as the build is keyed on options that depend on it, and so finds the build in place.
    taken = slots.take(args.schema_build_jobs, first=first)
    build_jobs = taken
    try:
        log(f"run: {bench}: building the guarded copy with {taken} jobs and selector 0 on {' '.join(cases[0])}")
        controls[cases[0]] = run_pytest(tree, list(cases[0]), transcripts / "control-0.log", args,
                                        {**build_environment(args, taken, True), "MCB_MUTANT": "0"})
    finally:
        slots.give(taken)
    log(f"run: {bench}: selector 0 {controls[cases[0]][0]} {' '.join(cases[0])} after "
        f"{time.monotonic() - start:.0f} s")
    if controls[cases[0]][0] == "error":
        for row in good:
            report((row, "error", time.monotonic() - start, f"the guarded copy did not build or run: "
                    f"{controls[cases[0]][1]}"))
        return

    # Run the other cases with selector 0 and every row with its own selector
    def one(job):
        kind, item = job
        taken = slots.take()
        try:
            if kind == "control":
                index = cases.index(item)
                return job, run_pytest(tree, list(item), transcripts / f"control-{index}.log", args,
                                       {**build_environment(args, build_jobs, True), "MCB_MUTANT": "0"})

            # Lint the row's one-line mutant before its run
            problem = lint_problem(item, tree / "lint" / item["id"])
            if problem:
                return job, ("lint", problem)
            return job, run_pytest(tree, row_tests(item, args), transcripts / f"{item['id']}.log", args,
                                   {**build_environment(args, build_jobs, True), "MCB_MUTANT": str(identifiers[rows.index(item)])})
        finally:
            slots.give(taken)

    jobs = [("control", case) for case in cases[1:]] + [("row", row) for row in good]
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for future in concurrent.futures.as_completed([pool.submit(one, job) for job in jobs]):
            (kind, item), outcome = future.result()
            if kind == "control":
                controls[item] = outcome
                log(f"run: {bench}: selector 0 {outcome[0]} {' '.join(item)}")
            else:
                results[item["id"]] = outcome
                log(f"run: {bench}: {item['id']} with its selector {outcome[0]}")

    # Credit each row against its case's selector-0 run
    for row in good:
        status, detail = results[row["id"]]
        control_status, control_detail = controls[tuple(row_tests(row, args))]
        if status == "lint":
            status = "error"
        elif control_status != "passed":
            status, detail = "error", f"the guarded copy with selector 0 did not pass: {control_detail}"
        else:
            status = {"passed": "survived", "failed": "killed"}.get(status, status)
        report((row, status, time.monotonic() - start, detail))


def record(table, found):
    """Write each row's killing case into its test column."""
    lines = table.read_text().splitlines(keepends=True)
    for index, raw in enumerate(lines):
        fields = raw.rstrip("\n").split("\t")
        if fields[0] in found and len(fields) >= len(COLUMNS):
            fields[COLUMNS.index("test")] = found[fields[0]]
            lines[index] = "\t".join(fields) + "\n"
    table.write_text("".join(lines))


def run(args):
    if not Path(args.table).exists():
        log(f"run: no table at {args.table}")
        return 2
    rows = read_table(Path(args.table))
    waived = [row["id"] for row in rows if row["waiver"].startswith("waived:") and row["waiver"][7:].strip()]
    if len(waived) > MAX_WAIVERS:
        log(f"run: {len(waived)} rows are waived ({' '.join(waived)}), at most {MAX_WAIVERS} are allowed")
        return 2
    chosen = [row for row in rows if (row["id"] in args.ids if args.ids else row["status"] == "ci")]
    missing = set(args.ids) - {row["id"] for row in rows}
    if missing:
        log(f"run: no such rows: {' '.join(sorted(missing))}")
        return 2
    if not chosen:
        log("run: no row has status ci, so nothing was checked")
        return 1

    # Check every row's text and test before building anything
    problems = []
    for row in chosen:
        row["nodes"] = test_nodes(row["test"])
        problem = row_problem(ROOT, row)
        if problem:
            problems.append(f"{row['id']}: {problem}")
        if not row["nodes"]:
            problems.append(f"{row['id']}: no pytest case matches {row['test']}")
    if problems:
        log("run: the table does not match the tree, so no row was run:\n  " + "\n  ".join(problems))
        return 2

    # Start the longest runs first
    chosen.sort(key=lambda row: test_parts(row["test"])[0] != DEFAULT_TEST)
    scope = "whole files" if args.whole_file else "named cases"
    log(f"run: {len(chosen)} mutants against {scope}, {args.jobs} jobs at a time, copies in {args.build}; "
        f"an own copy builds with {args.build_jobs} jobs, Verilator {args.verilator_opt or 'default'} and "
        f"C++ {args.cxx_opt or 'default'}, a shared copy with {args.schema_build_jobs} jobs, "
        f"Verilator {args.schema_verilator_opt or 'default'} and C++ {args.schema_cxx_opt or 'default'}")
    counts = {"killed": 0, "survived": 0, "error": 0, "gone": 0}
    tally = {"failures": 0}
    found = {}
    lock = threading.Lock()
    reported = set()

    def report(outcome):
        row, status, seconds, detail = outcome
        with lock:
            reported.add(row["id"])
            counts[status] += 1
            excused = status == "survived" and row["id"] in waived
            tally["failures"] += status != "killed" and not excused
            note = " (waived)" if excused else ""
            if status == "killed":
                found[row["id"]] = f"{test_parts(row['test'])[0]}::{node_case(detail)}"
            log(f"{row['id']} {status}{note} {seconds:.0f} s {row['file']}:{row['line']} {row['test']}: {detail}")

    # Group the rows that share a testbench, unless a group has one row only
    groups = {}
    single = []
    for row in chosen:
        bench = None if args.per_row else testbench_of(row["test"])
        if bench:
            groups.setdefault(bench, []).append(row)
        else:
            single.append(row)
    for bench in [bench for bench, rows in groups.items() if len(rows) < 2]:
        single += groups.pop(bench)
    slots = Slots(args.jobs)

    def guarded(bench, first):
        try:
            run_group(bench, groups[bench], args, slots, report, first)
        except Exception as problem:  # noqa: BLE001
            for row in groups[bench]:
                if row["id"] not in reported:
                    report((row, "error", 0, f"runner failed: {problem!r}"))

    def alone(row):
        try:
            report(run_one(row, args, slots))
        except Exception as problem:  # noqa: BLE001
            report((row, "error", 0, f"runner failed: {problem!r}"))

    # Start the largest group first; every simulation and build waits for a job slot
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(groups) + len(single)) as pool:
        order = sorted(groups, key=lambda bench: -len(groups[bench]))
        if not order:
            slots.first.set()
        waits = [pool.submit(guarded, bench, bench == order[0]) for bench in order]
        waits += [pool.submit(alone, row) for row in single]
        concurrent.futures.wait(waits)
    failures = tally["failures"]

    log(f"run: {counts['killed']} killed, {counts['survived']} survived, {counts['error']} error"
        + (f", {counts['gone']} gone" if counts["gone"] else ""))
    if args.record and found:
        record(Path(args.table), found)
        log(f"run: wrote the killing case of {len(found)} rows into {args.table}")
    return 1 if failures else 0


def apply(args):
    """Write one row's mutated file, for tools that compare it with the original."""
    rows = [row for row in read_table(Path(args.table)) if row["id"] == args.id]
    if not rows:
        log(f"apply: no row {args.id}")
        return 2
    row = rows[0]
    problem = row_problem(ROOT, row)
    if problem:
        log(f"apply: {args.id}: {problem}")
        return 2
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"])
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    Path(args.output).parent.mkdir(parents=True, exist_ok=True)
    Path(args.output).write_text("".join(lines))
    log(f"apply: {args.id} {row['file']}:{number} written to {args.output}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants and run them against their tests.")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/table.tsv"))
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="append newly drawn rows to the table")
    drawing.add_argument("--table", default=argparse.SUPPRESS)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", default="1")
    drawing.add_argument("--file-list", action="append", help="file list to read instead of the shipped ones")
    running = commands.add_parser("run", help="run rows with status ci, or the ids given")
    running.add_argument("ids", nargs="*")
    running.add_argument("--table", default=argparse.SUPPRESS)
    running.add_argument("--build", default=str(ROOT / "build/mutants"))
    running.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="mutants run at once")
    running.add_argument("--build-jobs", type=int, default=1, help="compile jobs per mutant build")
    running.add_argument("--verilator-opt", default="-O0", help="Verilator optimization for mutant builds")
    running.add_argument("--cxx-opt", default="-O0", help="C++ optimization for mutant builds")
    running.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per mutant")
    running.add_argument("--schema-build-jobs", type=int, default=4, help="compile jobs for a shared guarded copy")
    running.add_argument("--schema-verilator-opt", default="",
                         help="Verilator optimization for a shared copy, whose build runs many cases")
    running.add_argument("--schema-cxx-opt", default="-O1", help="C++ optimization for a shared copy")
    running.add_argument("--per-row", action="store_true", help="give every row its own copy and build")
    running.add_argument("--whole-file", action="store_true", help="run each row's whole test file, not its case")
    running.add_argument("--record", action="store_true", help="write each killing case into the test column")
    applying = commands.add_parser("apply", help="write one row's mutated file")
    applying.add_argument("id")
    applying.add_argument("output")
    applying.add_argument("--table", default=argparse.SUPPRESS)
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_running)
    signal.signal(signal.SIGINT, stop_running)
    if args.command == "draw":
        args.file_list = args.file_list or FILE_LISTS
    return {"draw": draw, "run": run, "apply": apply}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
