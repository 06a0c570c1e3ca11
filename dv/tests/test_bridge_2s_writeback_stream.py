# Two-socket WriteBack stream

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge

TESTS_DIR = Path(__file__).resolve().parent
DV_DIR = TESTS_DIR.parent
for folder in (str(TESTS_DIR), str(DV_DIR)):
    if folder not in sys.path:
        sys.path.insert(0, folder)

from test_bridge_2s import ROOT, file_list, finish, handshakes, new_bench  # noqa: E402
from tlm.bench2s import home_line  # noqa: E402
from tlm.refmodel import COMP, READ_UNIQUE, WRITE_BACK, E, I  # noqa: E402

LINK_CEILING = 0.8


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_writeback_stream(dut):
    window = int(os.environ.get("MCB_WB_WINDOW", "4000"))
    warmup = 500
    count = warmup + window + 200
    lines = {0: [home_line(0, k) for k in range(count)], 1: []}
    bench = await new_bench(dut, half_delay=50, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(1, lines[0][0])
    driver = world.env.drivers[(1, "req_in")]
    home = world.homes[0]

    # Take every line unique, then modify it
    bench.info(f"socket 1 takes {count} lines homed on socket 0 unique, L = 100")
    issued = 0
    while issued < count or not agent.idle():
        while issued < count and len(driver.queue) < 2:
            agent.request(READ_UNIQUE, lines[0][issued])
            issued += 1
        await RisingEdge(bench.clk)
        bench.check("ReadUnique set-up")
    for line in lines[0]:
        bench.expect_state(1, line, (E,))
        if not agent.store(line):
            bench.fail(f"socket 1 cannot store to line {line:#x}")
    values = {line: agent.data[line] for line in lines[0]}
    await bench.cycles(300)

    # Stream WriteBacks and count them in a window after the warm-up
    bench.info(f"socket 1 streams WriteBack over {count} lines, window {window} edges after {warmup}")

    def counters():
        return {"edge": bench.edge_now(),
                "Comp at requester": handshakes(bench, 1, "rsp_out", COMP),
                "WriteBacks accepted": handshakes(bench, 1, "req_in", WRITE_BACK),
                "REQ headers 1->0": bench.watches[1].total["REQ"],
                "CA-B WriteBacks at home": handshakes(bench, 0, "req_out", WRITE_BACK),
                "new flits 1->0": bench.watches[1].total["new"],
                "used slots 1->0": bench.watches[1].total["slots"]}

    comps_before = handshakes(bench, 1, "rsp_out", COMP)
    presented_before = handshakes(bench, 0, "req_out", WRITE_BACK)
    issued = 0
    start = bench.edge_now()
    marks = {}
    while bench.edge_now() < start + warmup + window:
        while issued < count and len(driver.queue) < 2:
            agent.request(WRITE_BACK, lines[0][issued])
            issued += 1
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = counters()
        if now % 1000 == 0:
            bench.info(f"{now} edges of traffic, {handshakes(bench, 1, 'rsp_out', COMP) - comps_before} WriteBacks completed")
        await RisingEdge(bench.clk)
        bench.check("WriteBack stream")
    marks["end"] = counters()
    if issued >= count:
        bench.fail(f"all {count} lines were written back before the window closed, so the window was not saturated")
    edges = marks["end"]["edge"] - marks["begin"]["edge"]
    rates = {name: (marks["end"][name] - marks["begin"][name]) / edges for name in marks["end"] if name != "edge"}
    rate = rates["REQ headers 1->0"]
    bench.info(f"WriteBack stream: {rate * edges:.0f} WriteBacks sent on the link in {edges} edges = {rate:.4f} lines per cycle "
               f"(link ceiling {LINK_CEILING})")
    bench.info("per-cycle rates in the window: " + ", ".join(f"{name} {value:.3f}" for name, value in rates.items()))

    # Let the rest finish and check every line at the home
    await finish(bench, "test_writeback_stream")
    done = handshakes(bench, 1, "rsp_out", COMP) - comps_before
    presented = handshakes(bench, 0, "req_out", WRITE_BACK) - presented_before
    if done != issued:
        bench.fail(f"{issued} WriteBacks issued but {done} Comps reached socket 1")
    if presented != issued:
        bench.fail(f"{issued} WriteBacks issued but {presented} CA-B WriteBacks reached home 0")
    wrong = [line for line in lines[0][:issued] if home.memory.get(line) != values[line]]
    if wrong:
        bench.fail(f"{len(wrong)} written-back lines differ at home 0, first {wrong[0]:#x}")
    for line in lines[0][:issued]:
        bench.expect_state(1, line, (I,))
    bench.info(f"{issued} WriteBacks completed, home 0 memory holds every written value")
    bench.check("test_writeback_stream")


BUILD_DIR = ROOT / "build" / "bridge_2s_writeback_stream"


@pytest.fixture(scope="module")
def writeback_stream_build():
    from cocotb_tools import runner as cocotb_runner

    top = ROOT / "rtl" / "mcb_bridge_2s.v"
    sources, includes = file_list(ROOT / "rtl" / "mcb_2s.f")
    if top not in sources:
        sources.append(top)
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"rtl/mcb_2s.f names missing files: {missing}"
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "dv" / "sva").glob("*.sv"))
    sources.append(ROOT / "dv" / "tb" / "mcb_bridge_2s_tb.sv")
    sources = list(dict.fromkeys(sources))
    includes = list(dict.fromkeys(includes + [ROOT / "rtl" / "include", ROOT / "rtl" / "common"]))
    print(f"writeback stream: building {len(sources)} sources into {BUILD_DIR}")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=sources,
        includes=includes,
        hdl_toplevel="mcb_bridge_2s_tb",
        build_dir=BUILD_DIR,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"],
        timescale=("1ns", "1ps"),
        always=True,
    )
    return sim


def test_bridge_2s_writeback_stream(writeback_stream_build):
    import xml.etree.ElementTree as ElementTree

    results = BUILD_DIR / "results_test_writeback_stream.xml"
    if results.exists():
        results.unlink()
    print("writeback stream: running test_writeback_stream")
    try:
        writeback_stream_build.test(
            hdl_toplevel="mcb_bridge_2s_tb",
            test_module="test_bridge_2s_writeback_stream",
            test_dir=BUILD_DIR,
            build_dir=BUILD_DIR,
            testcase=["test_writeback_stream"],
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
            extra_env={"MCB_SEED": "1"},
            results_xml=str(results),
            log_file=BUILD_DIR / "test_writeback_stream.log",
        )
    except (RuntimeError, SystemExit) as failure:
        print(f"writeback stream: simulator reported failure ({failure})")
    assert results.exists(), f"the simulator wrote no results (see {BUILD_DIR / 'test_writeback_stream.log'})"
    cases = ElementTree.parse(results).findall(".//testcase")
    failed = [case for case in cases if case.find("failure") is not None or case.find("error") is not None]
    assert cases and not failed, f"test_writeback_stream failed (see {BUILD_DIR / 'test_writeback_stream.log'})"
