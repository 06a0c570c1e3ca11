#!/usr/bin/env python3
"""Formal proofs of the link layer and the outbound tracker, their planted faults and cover runs."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "formal"

# Every common module, so a new helper of a proved unit needs no list change
COMMON_FILES = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / "common").glob("*.v"))

# The link proof replaces the CRC modules with a constant
LINK_FILES = [file for file in COMMON_FILES if not Path(file).name.startswith("mcb_crc32")] + [
    "rtl/link/mcb_link_rx.v",
    "rtl/link/mcb_link_rx_buffer.v",
    "rtl/link/mcb_link_rx_state.v",
    "rtl/link/mcb_link_rx_unpack.v",
    "rtl/link/mcb_link_tx.v",
    "rtl/link/mcb_link_tx_credit.v",
    "rtl/link/mcb_link_tx_pack.v",
    "rtl/link/mcb_link_tx_order.v",
    "rtl/link/mcb_link_tx_queue.v",
    "rtl/link/mcb_link_tx_replay.v",
    "dv/formal/mcb_crc32_null.v",
    "dv/formal/mcb_link_formal.sv",
]

TRACKER_FILES = COMMON_FILES + [
    "rtl/tracker/mcb_out_tracker_rsnp_state.v",
    "rtl/tracker/mcb_out_tracker_rsnp.v",
    "rtl/tracker/mcb_out_tracker_wb.v",
    "rtl/tracker/mcb_out_tracker_comp.v",
    "rtl/tracker/mcb_out_tracker_issue.v",
    "rtl/tracker/mcb_out_tracker_wait.v",
    "rtl/tracker/mcb_out_tracker.v",
    "dv/formal/mcb_out_tracker_formal.sv",
]

# Proof settings, each overridable from the environment (for example LINK_DEPTH=40)
PROOFS = {
    "tracker": {
        "template": "mcb_out_tracker.sby",
        "files": TRACKER_FILES,
        "mode": "prove",
        "depth": 10,
        "engine": "smtbmc bitwuzla",
        "cover_depth": 20,
        "limit": 600,
    },
    "link": {
        "template": "mcb_link.sby",
        "files": LINK_FILES,
        "mode": "bmc",
        "depth": 23,
        "engine": "smtbmc yices",
        "cover_depth": 60,
        "limit": 1800,
    },
}


def setting(name, key):
    value = os.environ.get(f"{name.upper()}_{key.upper()}")
    return value if value is not None else PROOFS[name][key]


def render(name, work, mode, depth, engine, replace=None):
    """Write the sby file for one run, with one source swapped for a planted copy if asked."""
    sources = []
    for file in PROOFS[name]["files"]:
        if replace and file == replace[0]:
            sources.append(str(replace[1]))
        else:
            sources.append(str(ROOT / file))
    text = (HERE / PROOFS[name]["template"]).read_text()
    text = (text.replace("@ROOT@", str(ROOT)).replace("@MODE@", mode).replace("@DEPTH@", str(depth))
            .replace("@ENGINE@", engine).replace("@FILES@", " ".join(sources)))
    script = work / f"{name}.sby"
    script.write_text(text)
    return script


def run_sby(script, work, limit):
    """Run sby and sort its end into pass, fail or undecided; a time-out or crash is undecided."""
    start = time.time()
    try:
        # Start sby in a process group of its own, so a time-out also ends its solvers
        run = subprocess.Popen(["sby", "-f", str(script), "-d", str(work / "sby")], stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
        try:
            log, _ = run.communicate(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(run.pid, signal.SIGTERM)
            log, _ = run.communicate()
            log += "\ntime-out\n"
    except FileNotFoundError:
        log = "sby is not on PATH\n"
    (work / "sby.log").write_text(log)
    if "DONE (PASS" in log:
        result = "pass"
    elif "DONE (FAIL" in log:
        result = "fail"
    else:
        result = "undecided"
    return result, log, time.time() - start


def fresh(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    return work


def failed_assertions(log):
    names = set()
    for line in log.splitlines():
        if "Assert failed" in line or "failed assertion" in line:
            names.update(re.findall(r"\b(a_\w+)", line))
    return sorted(names)


def prove(name, build):
    work = fresh(Path(build).resolve() / name)
    mode, depth, engine = setting(name, "mode"), setting(name, "depth"), setting(name, "engine")
    limit = int(setting(name, "limit"))
    print(f"formal: {name} starts, {mode} ({engine}) depth {depth}, limit {limit} s", flush=True)
    result, log, seconds = run_sby(render(name, work, mode, depth, engine), work, limit)
    failed = failed_assertions(log)
    detail = f", failing {', '.join(failed)}" if failed else ""
    print(f"formal: {name} {result} in {seconds:.0f} s{detail}, log {work / 'sby.log'}", flush=True)
    if result != "pass":
        for line in log.splitlines()[-8:]:
            print(f"formal: {name}: {line}", flush=True)
    return result == "pass"


def cover(name, build):
    work = fresh(Path(build).resolve() / f"{name}-cover")
    depth = setting(name, "cover_depth")
    limit = int(setting(name, "limit"))
    print(f"formal-cover: {name} starts, cover to depth {depth}", flush=True)
    result, log, seconds = run_sby(render(name, work, "cover", depth, "smtbmc yices"), work, limit)
    for line in log.splitlines():
        if "Reached cover" in line or "Unreached cover" in line:
            print(f"formal-cover: {name}: {line.split(': ', 1)[-1].strip()}", flush=True)
    print(f"formal-cover: {name} {result} in {seconds:.0f} s, log {work / 'sby.log'}", flush=True)
    return result == "pass"


def fault(number, row, build):
    """Plant one fault in a copy of its file and check that its proof fails on the named assertion."""
    name, path, old, new, expected = row
    work = fresh(Path(build).resolve() / f"fault-{number}")
    (work / "rtl").mkdir()
    source = (ROOT / path).read_text()
    if source.count(old) != 1:
        return False, f"fault {number}: '{old}' is not found exactly once in {path}"
    copy = work / "rtl" / Path(path).name
    copy.write_text(source.replace(old, new))
    mode, depth, engine = setting(name, "mode"), setting(name, "depth"), setting(name, "engine")
    script = render(name, work, mode, depth, engine, replace=(path, copy))
    print(f"formal-faults: fault {number} ({name}) in {path}: '{old}' -> '{new}', "
          f"expecting {expected} to fail", flush=True)
    result, log, seconds = run_sby(script, work, int(setting(name, "limit")))
    failed = failed_assertions(log)
    caught = result == "fail" and any(expected in text for text in failed)
    steps = re.findall(r"failed assertion .* step (\d+)", log)
    where = f" at step {min(int(step) for step in steps)}" if steps else ""
    return caught, (f"fault {number} {'caught' if caught else 'NOT caught'} ({result}) by "
                    f"{', '.join(failed) or 'nothing'}{where} in {seconds:.0f} s, log {work / 'sby.log'}")


def faults(build, jobs):
    rows = []
    for line in (HERE / "faults.tsv").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            rows.append(line.split("\t"))
    chosen = os.environ.get("FAULT_ROWS")
    numbers = [int(text) for text in chosen.split(",")] if chosen else range(1, len(rows) + 1)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(fault, number, rows[number - 1], build) for number in numbers]
        results = []
        for future in futures:
            caught, text = future.result()
            print(f"formal-faults: {text}", flush=True)
            results.append(caught)
    print(f"formal-faults: {sum(results)} of {len(results)} faults caught", flush=True)
    return all(results)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["prove", "cover", "faults"])
    parser.add_argument("names", nargs="*", default=list(PROOFS))
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("FORMAL_JOBS", "2")))
    args = parser.parse_args()
    start = time.time()
    if args.action == "faults":
        ok = faults(Path(args.build) / "faults", args.jobs)
    else:
        task = prove if args.action == "prove" else cover
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            ok = all(pool.map(lambda name: task(name, args.build), args.names))
    print(f"formal: {args.action} {'passed' if ok else 'FAILED'} in {time.time() - start:.0f} s", flush=True)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
