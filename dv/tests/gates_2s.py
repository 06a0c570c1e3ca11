# Gate-level 2S run

import argparse
import os
import sys
import time
from pathlib import Path

TESTS_DIR = Path(__file__).resolve().parent
if str(TESTS_DIR) not in sys.path:
    sys.path.insert(0, str(TESTS_DIR))

import simbuild  # noqa: E402

ROOT = simbuild.ROOT
TOPLEVEL = "mcb_bridge_2s_tb"


def cell_models():
    """The ASAP7 standard-cell simulation models of the flow's platform."""
    folder = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(path) for path in models if not path.exists()]
    assert len(models) > 1 and not missing, f"no ASAP7 cell models in {folder} {missing}"
    return models


def main():
    parser = argparse.ArgumentParser(description="Run one 2S top-level case on two instances of a netlist in Icarus")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--build", required=True, type=Path, help="folder of the simulation build and its runs")
    parser.add_argument("--params", default="", help="top parameters of the netlist as name and value pairs")
    parser.add_argument("--case", default="test_writeback", help="cocotb test of test_bridge_2s")
    arguments = parser.parse_args()

    from cocotb_tools import runner as cocotb_runner

    # Gather the netlist, cell and RAM models and the testbench top without the bound checkers
    assert arguments.netlist.exists(), f"gates: netlist {arguments.netlist} not found"
    sources = [arguments.netlist.resolve()] + cell_models()
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("fakeram7_*.v"))
    sources.append(ROOT / "dv" / "tb" / f"{TOPLEVEL}.sv")
    directory = arguments.build.resolve() / "gates_2s"
    print(f"gates: building {TOPLEVEL} on {arguments.netlist} in Icarus, {len(sources)} sources", flush=True)
    started = time.monotonic()
    runner = cocotb_runner.get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel=TOPLEVEL,
        defines={"MCB_GATES": 1},
        build_dir=directory,
        timescale=("1ns", "1ps"),
        always=True,
    )
    print(f"gates: built in {time.monotonic() - started:.0f} s", flush=True)

    # Run the case with the reference model told the netlist's sizes
    started = time.monotonic()
    os.environ["PYTHONPATH"] = os.pathsep.join([str(TESTS_DIR), str(ROOT / "dv")] + [os.environ.get("PYTHONPATH", "")])
    build = simbuild.Build("gates_2s", TOPLEVEL, runner, directory)
    words = arguments.params.split()
    sizes = " ".join(f"{name}={value}" for name, value in zip(words[0::2], words[1::2]))
    environment = {"MCB_SEED": "1", "MCB_2S_PARAMS": sizes}
    try:
        simbuild.run(build, "test_bridge_2s", arguments.case, plusargs=[], extra_env=environment)
    except AssertionError as failure:
        print(f"gates: {arguments.case} FAILED on the netlist after {time.monotonic() - started:.0f} s: {failure}")
        return 1
    print(f"gates: {arguments.case} passed on the netlist in {time.monotonic() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
