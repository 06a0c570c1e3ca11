# Two-socket WriteBack stream

import os
import sys
from collections import Counter
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

TESTS_DIR = Path(__file__).resolve().parent
DV_DIR = TESTS_DIR.parent
for folder in (str(TESTS_DIR), str(DV_DIR)):
    if folder not in sys.path:
        sys.path.insert(0, folder)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, handshakes, new_bench  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import ADVERTISED, home_line  # noqa: E402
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

    # Sample the sender's REQ credits and the spacing of CA-B WriteBacks at the home in the window
    watch = bench.watches[1]
    credit_samples = []
    home_edges = []
    presented_last = presented_before
    while bench.edge_now() < start + warmup + window:
        while issued < count and len(driver.queue) < 2:
            agent.request(WRITE_BACK, lines[0][issued])
            issued += 1
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = counters()
        if "begin" in marks:
            credit_samples.append(watch.credit_in[fl.REQ] - watch.used[fl.REQ])
            presented_now = handshakes(bench, 0, "req_out", WRITE_BACK)
            if presented_now != presented_last:
                home_edges.append(bench.edge_now())
                presented_last = presented_now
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
    bench.info(f"REQ credits free at socket 1's PHY, of {ADVERTISED[fl.REQ]}: mean "
               f"{sum(credit_samples) / len(credit_samples):.1f}, least {min(credit_samples)}, most {max(credit_samples)}")
    gaps = Counter(b - a for a, b in zip(home_edges, home_edges[1:]))
    bench.info("edges between CA-B WriteBacks at home 0: " +
               ", ".join(f"{gap}: {gaps[gap]}" for gap in sorted(gaps)))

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


# One pytest case, run from the shared 2S build
test_bridge_2s_writeback_stream = bridge_2s_cases(__name__, ["test_writeback_stream"])
