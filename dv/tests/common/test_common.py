"""Pytest entry for the common-library tests on Verilator."""

import os
import pathlib
import subprocess
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
TEST_DIR = pathlib.Path(__file__).resolve().parent
RTL_COMMON = ROOT / "rtl" / "common"
SVA_DIR = ROOT / "dv" / "sva"
MACRO_MODELS = sorted((RTL_COMMON / "sim").glob("fakeram7_*.v"))

# The case modules are imported by name inside the simulator, and simbuild from dv/tests
for folder in (TEST_DIR, TEST_DIR.parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import simbuild  # noqa: E402

INCLUDES = [ROOT / "rtl" / "include", RTL_COMMON]


def run(name, toplevel, sources, test_module, parameters=None, defines=None, env=None):
    """Build a unit testbench once, shared by every worker through simbuild, and run every case of test_module."""
    print(f"common tests: {name}")
    build = simbuild.build(f"common_{name}", toplevel, sources, includes=INCLUDES, parameters=parameters,
                           extra_arguments=["-Wall"], defines=defines)
    simbuild.run(build, test_module, None, label=name, extra_env=env, seed=1)


def test_crc32():
    sources = [
        RTL_COMMON / "mcb_crc32.v",
        RTL_COMMON / "mcb_crc32_slots.v",
        RTL_COMMON / "mcb_crc32_ctrl.v",
        TEST_DIR / "mcb_crc32_tb.v",
    ]
    run("crc32", "mcb_crc32_tb", sources, "crc_cases")


RAM_SHAPES = [
    # name, depth, width, macros
    ("ram_flops", 32, 16, False),
    ("ram_array_large", 128, 100, False),
    ("ram_macro_128x512", 128, 512, True),
    ("ram_macro_300x60", 300, 60, True),
    ("ram_macro_4096x40", 4096, 40, True),
]


@pytest.mark.parametrize("name,depth,width,macros", RAM_SHAPES, ids=[s[0] for s in RAM_SHAPES])
def test_ram(name, depth, width, macros):
    sources = [RTL_COMMON / "mcb_ram_sp.v"]
    defines = {}
    if macros:
        sources += MACRO_MODELS
        defines["MCB_ASAP7"] = 1
    run(
        name,
        "mcb_ram_sp",
        sources,
        "ram_cases",
        parameters={"DEPTH": depth, "WIDTH": width},
        defines=defines,
        env={"RAM_DEPTH": str(depth)},
    )


FIFO_SHAPES = [
    # name, width, depth, macros
    ("fifo_flops", 24, 16, False),
    ("fifo_flops_2", 8, 2, False),
    ("fifo_ram", 600, 16, False),
    ("fifo_ram_64", 72, 64, False),
    ("fifo_ram_macro", 160, 32, True),
]


@pytest.mark.parametrize("name,width,depth,macros", FIFO_SHAPES, ids=[s[0] for s in FIFO_SHAPES])
def test_fifo(name, width, depth, macros):
    sources = [RTL_COMMON / "mcb_ram_sp.v", RTL_COMMON / "mcb_onehot_mux.v", RTL_COMMON / "mcb_fifo.v",
               SVA_DIR / "mcb_sva_start.sv", SVA_DIR / "mcb_fifo_sva.sv"]
    defines = {}
    if macros:
        sources += MACRO_MODELS
        defines["MCB_ASAP7"] = 1
    run(
        name,
        "mcb_fifo",
        sources,
        "stream_cases",
        parameters={"WIDTH": width, "DEPTH": depth},
        defines=defines,
    )


def test_skid():
    sources = [RTL_COMMON / "mcb_skid.v", SVA_DIR / "mcb_sva_start.sv", SVA_DIR / "mcb_skid_sva.sv"]
    run("skid", "mcb_skid", sources, "stream_cases", parameters={"WIDTH": 40})


def test_slot():
    sources = [RTL_COMMON / "mcb_slot.v", SVA_DIR / "mcb_sva_start.sv", SVA_DIR / "mcb_slot_sva.sv"]
    run("slot", "mcb_slot", sources, "slot_cases", parameters={"WIDTH": 40})


@pytest.mark.parametrize("count", [1, 4, 5, 8])
def test_rr_arb(count):
    run(f"rr_arb_{count}", "mcb_rr_arb", [RTL_COMMON / "mcb_rr_arb.v"], "arb_cases", parameters={"N": count})


def test_reset_sync():
    run("reset_sync", "mcb_reset_sync", [RTL_COMMON / "mcb_reset_sync.v"], "reset_sync_cases")


RTL_FILES = sorted(RTL_COMMON.glob("mcb_*.v"))

ELAB_CASES = [
    # top, parameters, macros
    ("mcb_crc32", {}, False),
    ("mcb_crc32_slots", {}, False),
    ("mcb_crc32_ctrl", {}, False),
    ("mcb_skid", {"WIDTH": 40}, False),
    ("mcb_slot", {"WIDTH": 40}, False),
    ("mcb_rr_arb", {"N": 5}, False),
    ("mcb_reset_sync", {}, False),
    ("mcb_ram_sp", {"DEPTH": 64, "WIDTH": 64}, False),
    ("mcb_ram_sp", {"DEPTH": 300, "WIDTH": 60}, True),
    ("mcb_fifo", {"WIDTH": 24, "DEPTH": 16}, False),
    ("mcb_fifo", {"WIDTH": 576, "DEPTH": 128}, False),
    ("mcb_fifo", {"WIDTH": 576, "DEPTH": 128}, True),
]


def elab_id(case):
    top, parameters, macros = case
    shape = "_".join(f"{key}{value}" for key, value in parameters.items())
    return "_".join(part for part in (top, shape, "asap7" if macros else "") if part)


def command(arguments):
    print("common tests: " + " ".join(arguments))
    result = subprocess.run(arguments, capture_output=True, text=True, env={**os.environ, "TMPDIR": "/tmp"})
    assert result.returncode == 0, result.stdout + result.stderr


@pytest.mark.parametrize("case", ELAB_CASES, ids=[elab_id(case) for case in ELAB_CASES])
def test_lint_and_elab(case):
    top, parameters, macros = case
    files = [str(path) for path in RTL_FILES]
    includes = ["-I" + str(ROOT / "rtl" / "include"), "-I" + str(RTL_COMMON)]
    defines = []
    if macros:
        files += [str(path) for path in MACRO_MODELS]
        defines = ["-DMCB_ASAP7"]

    # Verilator and slang lint
    verilator_parameters = [f"-G{key}={value}" for key, value in parameters.items()]
    command(["verilator", "--lint-only", "-Wall", *includes, *defines, *verilator_parameters, "--top-module", top, *files])
    slang_parameters = [item for key, value in parameters.items() for item in ("-G", f"{key}={value}")]
    command(["slang", "-q", *includes, *defines, *slang_parameters, "--top", top, *files])

    # Elaboration with no latch and no loop
    script = (
        f"read_slang {' '.join(includes + defines + slang_parameters)} --top {top} {' '.join(files)}; "
        f"hierarchy -check -top {top}; proc; check -assert; "
        "select -assert-none t:$dlatch t:$sr t:$dlatchsr"
    )
    command(["yosys", "-q", "-p", script])


if __name__ == "__main__":
    os.sys.exit(pytest.main([__file__, "-v"]))


@pytest.mark.parametrize("count,recheck", [(1, 0), (5, 0), (8, 1), (128, 0), (128, 1)])
def test_rr_pick(count, recheck):
    run(
        f"rr_pick_{count}_{recheck}",
        "mcb_rr_pick",
        [RTL_COMMON / "mcb_rr_pick.v"],
        "pick_cases",
        parameters={"N": count, "RECHECK": recheck},
        env={"PICK_RECHECK": str(recheck)},
    )


@pytest.mark.parametrize("count", [1, 3, 4], ids=lambda count: f"rr_merge_{count}")
def test_rr_merge(count):
    run(
        f"rr_merge_{count}",
        "mcb_rr_merge",
        [RTL_COMMON / "mcb_rr_arb.v", RTL_COMMON / "mcb_rr_merge.v"],
        "merge_cases",
        parameters={"N": count, "WIDTH": 16, "SEL_W": 2},
    )
