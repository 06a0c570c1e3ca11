# Two-socket bridge fairness under saturating traffic

import os
import random
import sys
from collections import Counter
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import new_bench  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP, COMP_ACK, COMP_DATA, EVICT, REQ_NAMES, SNP_RESP, SNP_RESP_DATA, WRITE_BACK  # noqa: E402
from tlm.stress import request_bound  # noqa: E402

TRACKER_ENTRIES = 128
REQ_CREDITS = 128
HALF_DELAY = 8
HOME_LATENCY = 200


class LatencyLog:
    """Die transactions of both bridges from handshake to completion, and tracker occupancy."""

    def __init__(self, bench):
        self.bench = bench
        self.open = {}
        self.snoops = {}
        self.latency = Counter()
        self.worst = {}
        self.snoop_worst = (0, None, None, None)
        self.live = Counter()
        self.peak = Counter()
        self.completed = 0
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if channel == "req_in":
            self.open[(socket, msg.txnid)] = (edge, msg)
            self.live[socket] += 1
            self.peak[socket] = max(self.peak[socket], self.live[socket])
        elif (channel, msg.op) in (("rsp_out", COMP), ("dat_out", COMP_DATA)):
            start, request = self.open.pop((socket, msg.txnid))
            took = edge - start
            kind = REQ_NAMES[request.op]
            self.completed += 1
            self.latency[(took // 100) * 100] += 1
            if took > self.worst.get(kind, (0,))[0]:
                self.worst[kind] = (took, socket, request.line, start)
            if request.op in (WRITE_BACK, EVICT):
                self.live[socket] -= 1
        elif (channel, msg.op) == ("rsp_in", COMP_ACK):
            self.live[socket] -= 1
        elif channel == "snp_in":
            self.snoops[(socket, msg.txnid)] = (edge, msg.line)
        elif (channel, msg.op) in (("rsp_out", SNP_RESP), ("dat_out", SNP_RESP_DATA)):
            start, line = self.snoops.pop((socket, msg.txnid), (None, None))
            if start is not None and edge - start > self.snoop_worst[0]:
                self.snoop_worst = (edge - start, socket, line, start)

    def longest(self):
        return max((value[0] for value in self.worst.values()), default=0)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_fairness_saturated(dut):
    cycles = int(os.environ.get("MCB_FAIRNESS_CYCLES", "15000"))
    seed = 29
    rng = random.Random(seed)
    lines = {home: [home_line(home, k * 37) for k in range(640)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, agents_per_socket=4, stall=0.0, gap=0.0,
                            home_latency=HOME_LATENCY, lines=lines)
    world = bench.world
    bench.watchdog = 20000
    bound = request_bound(2 * HALF_DELAY, HOME_LATENCY)
    log = LatencyLog(bench)
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    drivers = {socket: world.env.drivers[(socket, "req_in")] for socket in SOCKETS}
    bench.info(f"{len(agents)} caching agents over {sum(len(v) for v in lines.values())} lines, L = {2 * HALF_DELAY}, "
               f"local home answers after {HOME_LATENCY} cycles, {cycles} cycles of traffic, request bound {bound} cycles")

    least_credits = [REQ_CREDITS] * 2
    blocked = Counter()
    start = bench.edge_now()
    while bench.edge_now() < start + cycles:
        for socket in SOCKETS:
            if len(drivers[socket].queue) < 4:
                for agent in world.dies[socket].agents:
                    if rng.random() < 0.5:
                        agent.random_step()
        await ReadOnly()
        for socket in SOCKETS:
            ports = bench.ports[socket]
            if int(ports.die_req_in_valid.value) and not int(ports.die_req_in_ready.value):
                blocked[socket] += 1
        for watch in bench.watches:
            held = watch.credit_in[fl.REQ] - watch.used[fl.REQ]
            least_credits[watch.sender] = min(least_credits[watch.sender], held)
        await RisingEdge(bench.clk)
        bench.check("saturating traffic")
        now = bench.edge_now() - start
        if now % 5000 == 0:
            bench.info(f"{now} cycles: {log.completed} die requests completed, tracker peak {dict(log.peak)}, "
                       f"least REQ credits {least_credits}, longest so far {log.longest()} cycles")

    bench.info("traffic stopped, draining")
    await bench.drain(limit=40000)
    await bench.expect_no_errors()
    if log.open:
        key, (edge, request) = next(iter(log.open.items()))
        bench.fail(f"{len(log.open)} die requests never completed, first socket {key[0]} {REQ_NAMES[request.op]} "
                   f"line {request.line:#x} from edge {edge}")

    bench.info(f"{log.completed} die requests completed, latency histogram by 100 cycles {dict(sorted(log.latency.items()))}")
    for kind, (took, socket, line, edge) in sorted(log.worst.items()):
        bench.info(f"longest {kind}: {took} cycles, socket {socket}, line {line:#x}, accepted at edge {edge}")
    took, socket, line, edge = log.snoop_worst
    bench.info(f"longest local-home snoop: {took} cycles, socket {socket}, line {line and hex(line)}, taken at edge {edge}")
    bench.info(f"tracker entries in use at most {dict(log.peak)}, die REQ backpressure cycles {dict(blocked)}, "
               f"least REQ credits held by each sender {least_credits}")
    for socket in SOCKETS:
        if log.peak[socket] < TRACKER_ENTRIES:
            bench.fail(f"socket {socket}: at most {log.peak[socket]} tracker entries were in use, so the load did not "
                       f"saturate the tracker")
        if least_credits[socket] > 0:
            bench.fail(f"socket {socket}: never ran out of REQ credits (least {least_credits[socket]}), so the load did "
                       f"not saturate the peer's proxy entries")
    if log.completed < cycles // 10:
        bench.fail(f"only {log.completed} die requests completed in {cycles} cycles")
    if log.longest() > bound:
        kind = max(log.worst, key=lambda name: log.worst[name][0])
        took, socket, line, edge = log.worst[kind]
        bench.fail(f"{kind} of line {line:#x} at socket {socket}, accepted at edge {edge}, took {took} cycles, "
                   f"bound {bound} (L = {2 * HALF_DELAY}, home {HOME_LATENCY})")
    bench.check("test_fairness_saturated")


TEST_NAMES = ["test_fairness_saturated"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_fairness = bridge_2s_cases(__name__, TEST_NAMES)
