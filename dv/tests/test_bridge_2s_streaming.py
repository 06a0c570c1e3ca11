# Two-socket streaming reads with an evicting cache and into full filter sets

import os
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, handshakes, link_headers, new_bench  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import COMP, COMP_DATA, EVICT, LINE_SHIFT, READ_SHARED, E, I, S  # noqa: E402

FILTER_WAYS = 16
HELD_LINES = 8


def window_rates(marks):
    edges = marks["end"]["edge"] - marks["begin"]["edge"]
    return edges, {name: (marks["end"][name] - marks["begin"][name]) / edges for name in marks["end"] if name != "edge"}


# Reads while the remote cache evicts a line per read
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stream_reads_evicting(dut):
    window = int(os.environ.get("MCB_STREAM_WINDOW", "5000"))
    warmup = 1000
    count = 2 * (warmup + window)
    lines = {0: [home_line(0, k) for k in range(count)], 1: []}
    bench = await new_bench(dut, half_delay=50, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(1, lines[0][0])
    driver = world.env.drivers[(1, "req_in")]
    home = world.homes[0]
    bench.info(f"socket 1 streams ReadShared over lines homed on socket 0 and evicts its oldest line once it holds "
               f"{HELD_LINES}, L = 100, home latency setting {home.latency}, window {window} edges after {warmup}")

    def counters():
        return {"edge": bench.edge_now(),
                "CompData at requester": handshakes(bench, 1, "dat_out", COMP_DATA),
                "Evicts accepted": handshakes(bench, 1, "req_in", EVICT),
                "Evict Comps": handshakes(bench, 1, "rsp_out", COMP),
                "new flits 1->0": bench.watches[1].total["new"],
                "new flits 0->1": bench.watches[0].total["new"]}

    reading = deque()
    held = deque()
    issued = 0
    evicted = 0
    start = bench.edge_now()
    marks = {}
    while bench.edge_now() < start + warmup + window:
        # Move completed reads into the held list in issue order
        while reading and reading[0] not in agent.pending and agent.state.get(reading[0], I) in (S, E):
            held.append(reading.popleft())

        # Evict the oldest held line first, then read the next one
        while len(driver.queue) < 2:
            if len(held) > HELD_LINES and agent.request(EVICT, held[0]):
                held.popleft()
                evicted += 1
            elif issued < count and agent.request(READ_SHARED, lines[0][issued]):
                reading.append(lines[0][issued])
                issued += 1
            else:
                break
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = counters()
        if now % 1000 == 0:
            bench.info(f"{now} edges of traffic, {issued} reads and {evicted} evicts issued")
        await RisingEdge(bench.clk)
        bench.check("evicting read stream")
    marks["end"] = counters()
    if issued >= count:
        bench.fail(f"all {count} lines were read before the window closed, so the window was not saturated")
    edges, rates = window_rates(marks)
    bench.info(f"evicting read stream: {rates['CompData at requester']:.4f} lines per cycle and "
               f"{rates['Evicts accepted']:.4f} evicts per cycle over {edges} edges")
    bench.info("per-cycle rates in the window: " + ", ".join(f"{name} {value:.3f}" for name, value in rates.items()))

    # Drain and check every line
    await finish(bench, "test_stream_reads_evicting")
    if rates["CompData at requester"] <= 0 or rates["Evicts accepted"] <= 0:
        bench.fail("the stream made no progress in the window")
    for line in lines[0][:evicted]:
        bench.expect_state(1, line, (I,))
    wrong = [line for line in lines[0][:issued] if line in agent.data and agent.data[line] != home.memory.get(line, 0)]
    if wrong:
        bench.fail(f"{len(wrong)} lines read by socket 1 differ from home 0 memory, first {wrong[0]:#x}")
    bench.check("test_stream_reads_evicting")


# Reads into filter sets that are already full
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stream_into_full_filter(dut):
    window = int(os.environ.get("MCB_STREAM_WINDOW", "5000"))
    warmup = 1000
    sets = [0x240 + bank for bank in range(4)]
    per_set = 3 * FILTER_WAYS
    members = {index: [home_line(0, index + FILTER_SETS * k) for k in range(per_set)] for index in sets}
    order = [members[index][k] for k in range(per_set) for index in sets]
    lines = {0: order, 1: []}
    bench = await new_bench(dut, half_delay=50, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(1, order[0])
    driver = world.env.drivers[(1, "req_in")]
    home = world.homes[0]

    # Fill every way of the four sets, one set in each filter bank
    bench.info(f"socket 1 fills sets {[hex(index) for index in sets]} of home 0 with {FILTER_WAYS} lines each")
    fill = order[:FILTER_WAYS * len(sets)]
    bench.probing = True
    issued = 0
    while issued < len(fill) or not agent.idle():
        while issued < len(fill) and len(driver.queue) < 2:
            agent.request(READ_SHARED, fill[issued])
            issued += 1
        await RisingEdge(bench.clk)
        bench.check("filling the sets")
    await bench.cycles(300)
    backinv_before = len(link_headers(bench, 0, (fl.OP_SNP_BACK_INV,)))
    if backinv_before:
        bench.fail(f"{backinv_before} SnpBackInv sent while the sets were filled, before any set was full")

    bench.info(f"socket 1 streams ReadShared into the full sets, L = 100, window {window} edges after {warmup}")

    def counters():
        return {"edge": bench.edge_now(),
                "CompData at requester": handshakes(bench, 1, "dat_out", COMP_DATA),
                "SnpBackInv sent": len(link_headers(bench, 0, (fl.OP_SNP_BACK_INV,))),
                "new flits 0->1": bench.watches[0].total["new"],
                "new flits 1->0": bench.watches[1].total["new"]}

    # Cycle over the lines, reading each one that socket 1 no longer holds
    cursor = len(fill)
    start = bench.edge_now()
    marks = {}
    while bench.edge_now() < start + warmup + window:
        for _ in range(len(order)):
            if len(driver.queue) >= 2:
                break
            line = order[cursor]
            cursor = (cursor + 1) % len(order)
            if agent.state.get(line, I) == I and agent.request(READ_SHARED, line):
                issued += 1
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = counters()
        if now % 1000 == 0:
            bench.info(f"{now} edges of traffic, {issued - len(fill)} reads into full sets issued")
        await RisingEdge(bench.clk)
        bench.check("read stream into full sets")
    marks["end"] = counters()
    edges, rates = window_rates(marks)
    bench.info(f"read stream into full sets: {rates['CompData at requester']:.4f} lines per cycle, "
               f"{rates['SnpBackInv sent']:.4f} SnpBackInv per cycle over {edges} edges")
    bench.info("per-cycle rates in the window: " + ", ".join(f"{name} {value:.3f}" for name, value in rates.items()))

    # Every read past the ways of its set back-invalidates exactly one line held by socket 1
    await finish(bench, "test_stream_into_full_filter")
    backinvs = link_headers(bench, 0, (fl.OP_SNP_BACK_INV,))
    expected = issued - len(fill)
    bench.info(f"{len(backinvs)} SnpBackInv sent for {expected} reads into full sets")
    if len(backinvs) != expected:
        bench.fail(f"{len(backinvs)} SnpBackInv sent for {expected} reads into full sets, one each expected")
    victims = [header.addr >> LINE_SHIFT for _, header in backinvs]
    strangers = [line for line in victims if line not in set(order)]
    if strangers:
        bench.fail(f"SnpBackInv of lines socket 1 never read, first {strangers[0]:#x}")
    held = [line for line in order if agent.state.get(line, I) != I]
    per_set_held = {index: sum(1 for line in held if line in set(members[index])) for index in sets}
    bench.info(f"lines socket 1 still holds per set: {per_set_held}")
    if any(value > FILTER_WAYS for value in per_set_held.values()):
        bench.fail(f"socket 1 holds more lines of a set than the filter has ways: {per_set_held}")
    wrong = [line for line in held if agent.data.get(line) != home.memory.get(line, 0)]
    if wrong:
        bench.fail(f"{len(wrong)} lines held by socket 1 differ from home 0 memory, first {wrong[0]:#x}")
    bench.check("test_stream_into_full_filter")


# Two pytest cases, run from the shared 2S build
test_bridge_2s_streaming = bridge_2s_cases(__name__, ["test_stream_reads_evicting", "test_stream_into_full_filter"])
