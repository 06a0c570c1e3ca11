#!/usr/bin/env python3
"""Plant each fault of link_faults.tsv in a copy of the link RTL and check that the proof fails."""

import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def run_fault(number, row, build, depth, engine, limit, files):
    path, old, new, expected = row
    work = Path(build).resolve() / f"fault-{number}"
    shutil.rmtree(work, ignore_errors=True)
    (work / "rtl").mkdir(parents=True)
    source = (ROOT / path).read_text()
    if source.count(old) != 1:
        return False, f"fault {number}: '{old}' is not found exactly once in {path}"
    copy = work / "rtl" / Path(path).name
    copy.write_text(source.replace(old, new))
    sources = [str(copy) if file == path else str(ROOT / file) for file in files]
    template = (ROOT / "dv" / "formal" / "mcb_link.sby").read_text()
    script = (template.replace("@ROOT@", str(ROOT)).replace("@DEPTH@", depth).replace("@MODE@", "bmc")
              .replace("@ENGINE@", engine).replace("@FILES@", " ".join(sources)))
    (work / "link.sby").write_text(script)
    print(f"link-faults: fault {number} in {path}: '{old}' -> '{new}', expecting {expected} to fail", flush=True)
    start = time.time()
    try:
        run = subprocess.run(["sby", "-f", str(work / "link.sby"), "-d", str(work / "sby")],
                             capture_output=True, text=True, timeout=limit)
        log = run.stdout
    except subprocess.TimeoutExpired as timeout:
        log = timeout.stdout.decode() if isinstance(timeout.stdout, bytes) else (timeout.stdout or "")
    (work / "sby.log").write_text(log)
    failed = sorted(set(re.findall(r"Assert failed in \S+: (?:\S+ )?\(?(a_\w+)", log)))
    steps = re.findall(r"Checking assertions in step (\d+)", log)
    caught = "DONE (FAIL" in log and any(expected in name for name in failed)
    where = f"at step {steps[-1]}" if steps else ""
    return caught, (f"fault {number} {'caught' if caught else 'NOT caught'} by {', '.join(failed) or 'nothing'} "
                    f"{where} in {time.time() - start:.0f} s, log {work / 'sby.log'}")


def main():
    build, depth, engine, limit, files = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4]), sys.argv[5:]
    rows = []
    for line in (ROOT / "dv" / "formal" / "link_faults.tsv").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            rows.append(line.split("\t"))
    # Run only the rows listed in LINK_FAULT_ROWS, for example 2,5
    chosen = os.environ.get("LINK_FAULT_ROWS")
    numbers = [int(text) for text in chosen.split(",")] if chosen else range(1, len(rows) + 1)
    jobs = int(os.environ.get("LINK_FAULT_JOBS", "4"))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_fault, number, rows[number - 1], build, depth, engine, limit, files)
                   for number in numbers]
        results = []
        for future in futures:
            caught, text = future.result()
            print(f"link-faults: {text}", flush=True)
            results.append(caught)
    print(f"link-faults: {sum(results)} of {len(results)} faults caught")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
