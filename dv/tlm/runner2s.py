# Two-socket build and run for pytest

import shutil
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TESTS_DIR = ROOT / "dv" / "tests"
DV_DIR = ROOT / "dv"


def file_list(path):
    """Sources and include folders of a .f file, paths relative to the repository root."""
    sources, includes = [], []
    for raw in path.read_text().splitlines():
        text = raw.split("//")[0].split("#")[0].strip()
        if not text:
            continue
        if text.startswith("+incdir+"):
            includes += [ROOT / part for part in text[len("+incdir+"):].split("+") if part]
        elif text.startswith("-f "):
            more_sources, more_includes = file_list(ROOT / text[3:].strip())
            sources += more_sources
            includes += more_includes
        elif not text.startswith("-"):
            sources.append(ROOT / text if (ROOT / text).exists() else path.parent / text)
    return sources, includes


def build(build_dir):
    """Build the 2S testbench top with the bound checkers into build_dir."""
    from cocotb_tools import runner as cocotb_runner

    top = ROOT / "rtl" / "mcb_bridge_2s.v"
    listing = ROOT / "rtl" / "mcb_2s.f"
    assert top.exists(), "rtl/mcb_bridge_2s.v does not exist, so the 2S testbench cannot be built"
    sources, includes = file_list(listing)
    if top not in sources:
        sources.append(top)
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"rtl/mcb_2s.f names missing files: {missing}"
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "dv" / "sva").glob("*.sv"))
    sources.append(ROOT / "dv" / "tb" / "mcb_bridge_2s_tb.sv")
    sources = list(dict.fromkeys(sources))
    includes = list(dict.fromkeys(includes + [ROOT / "rtl" / "include", ROOT / "rtl" / "common"]))
    for path in (str(TESTS_DIR), str(DV_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sim = cocotb_runner.get_runner("verilator")

    # Reuse a simulator built from the same sources when one is newer than all of them
    inputs = sources + [path for folder in includes for path in folder.glob("*") if path.is_file()]
    newest = max(path.stat().st_mtime for path in inputs)
    binary = Path(build_dir) / "mcb_bridge_2s_tb"
    fresh = lambda folder: (folder / binary.name).exists() and (folder / binary.name).stat().st_mtime > newest  # noqa: E731
    if not fresh(Path(build_dir)):
        for folder in sorted((ROOT / "build").glob("bridge_2s*")):
            if folder != Path(build_dir) and fresh(folder):
                print(f"bridge 2s: copying the up-to-date build in {folder} to {build_dir}")
                shutil.copytree(folder, build_dir, dirs_exist_ok=True, symlinks=True)
                break
    if fresh(Path(build_dir)):
        print(f"bridge 2s: {binary} is newer than every source, so it is not rebuilt")
        sim._build_command = lambda: []
    else:
        print(f"bridge 2s: building {len(sources)} sources into {build_dir}")
    sim.build(
        sources=sources,
        includes=includes,
        hdl_toplevel="mcb_bridge_2s_tb",
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"],
        timescale=("1ns", "1ps"),
        always=True,
    )
    return sim


def run(sim, build_dir, module, name, label=None, env=None):
    """Run one cocotb test of module and assert that it passed."""
    label = label or name
    results = build_dir / f"results_{label}.xml"
    if results.exists():
        results.unlink()
    print(f"bridge 2s: running {module}::{label}")
    try:
        sim.test(
            hdl_toplevel="mcb_bridge_2s_tb",
            test_module=module,
            test_dir=build_dir,
            build_dir=build_dir,
            testcase=[name],
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
            extra_env=env or {},
            results_xml=str(results),
            log_file=build_dir / f"{label}.log",
        )
    except (RuntimeError, SystemExit) as failure:
        print(f"bridge 2s: {label}: simulator reported failure ({failure})")
    assert results.exists(), f"{label}: the simulator wrote no results (see {build_dir / (label + '.log')})"
    cases = ElementTree.parse(results).findall(".//testcase")
    failed = [case for case in cases if case.find("failure") is not None or case.find("error") is not None]
    assert cases and not failed, f"{label} failed (see {build_dir / (label + '.log')})"
