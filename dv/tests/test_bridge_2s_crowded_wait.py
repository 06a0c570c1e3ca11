# Two-socket allocation wait in a crowded filter set

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, new_bench  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import CLEAN_UNIQUE, COMP, COMP_DATA, LINE_SHIFT, REQ_NAMES, I, M, S  # noqa: E402
from tlm.stress import TransactionAges, random_traffic, request_bound  # noqa: E402

HOME, REQUESTER = 0, 1
SET_INDEX = 0x2C7
LINES = 64
HALF_DELAY = 1
HOME_LATENCY = 20
# The local home grants the CleanUnique's ReadUnique later than the stream's requests
GRANT_LATENCY = 50
CROSSINGS = 4
STREAM_EDGES = 12000
CROSSING_LIMIT = 4000
RATE = 0.5


class LineWatch:
    """Every request of the requester for one line, each to be answered within bound edges.

    A CompData must carry the value that the reference model holds for the line. The model sees the
    CompData after this listener, so its golden value is still the one the request must read.
    """

    def __init__(self, bench, line, bound):
        self.bench = bench
        self.line = line
        self.bound = bound
        self.open = {}
        self.clean_unique_waits = []
        bench.listeners.append(self.observe)
        self.task = cocotb.start_soon(self.watch())

    def observe(self, edge, socket, channel, msg):
        if socket != REQUESTER:
            return
        if channel == "req_in" and msg.line == self.line:
            self.open[msg.txnid] = (edge, msg.op)
            return
        if (channel, msg.op) not in (("dat_out", COMP_DATA), ("rsp_out", COMP)) or msg.txnid not in self.open:
            return
        start, op = self.open.pop(msg.txnid)
        if op == CLEAN_UNIQUE:
            self.clean_unique_waits.append(edge - start)
        if channel == "dat_out":
            expected = self.bench.world.model.golden.get(self.line, 0)
            if msg.data != expected:
                self.bench.fail(f"CompData of line {self.line:#x} carries {msg.data:#x}, the reference model "
                                f"expects {expected:#x}")
        self.bench.info(f"{REQ_NAMES[op]} of line {self.line:#x} answered after {edge - start} edges "
                        f"(bound {self.bound})")

    async def watch(self):
        while True:
            await RisingEdge(self.bench.clk)
            now = self.bench.edge_now()
            for txnid, (start, op) in self.open.items():
                if now - start > self.bound:
                    self.bench.fail(f"{REQ_NAMES[op]} of line {self.line:#x} (txnid {txnid}) accepted at edge "
                                    f"{start} is not answered after {self.bound} edges, the die request bound")
                    self.bench.check("request of the watched line")

    def stop(self):
        self.task.cancel()
        self.bench.listeners.remove(self.observe)


def back_invalidations(bench, line):
    return [stamp for stamp, header in bench.watches[HOME].tx_headers
            if header.opcode == fl.OP_SNP_BACK_INV and header.addr >> LINE_SHIFT == line]


async def clean_unique_at_victim(bench, agent, line, limit, answer_limit=None, traffic=None):
    """Send the CleanUnique of a shared line as the home bridge sends its back-invalidation.

    The CleanUnique crosses the SnpBackInv, so at the home it waits behind the back-invalidation and
    then needs a way of its own in the crowded set. A read shares the line again whenever the
    requester does not hold it shared. With a limit of None the crossing is awaited for as long as
    traffic runs. Returns the edge the CleanUnique was sent at, or None when traffic ended first.
    """
    home = bench.world.homes[HOME]
    start = bench.edge_now()
    seen = len(back_invalidations(bench, line))
    while limit is None or bench.edge_now() - start < limit:
        if traffic is not None and traffic.done():
            return None
        await RisingEdge(bench.clk)
        if agent.busy(line):
            continue
        state = agent.state.get(line, I)
        sent = len(back_invalidations(bench, line))
        if state == S and sent > seen:
            home.line_latency[line] = GRANT_LATENCY
            agent.operate("clean_unique", line)
            issued = bench.edge_now()
            bench.info(f"socket {REQUESTER}: CleanUnique of line {line:#x} issued at edge {issued}, as the "
                       f"home bridge sends its SnpBackInv")
            await bench.wait_until(lambda: not agent.busy(line), answer_limit or limit,
                                   f"the CleanUnique of line {line:#x}")
            home.line_latency.pop(line, None)
            return issued
        seen = sent
        if state != S:
            agent.operate({I: "read_shared", M: "write_back"}.get(state, "evict"), line)
    bench.fail(f"no back-invalidation of line {line:#x} met its shared copy within {limit} edges")
    bench.check("CleanUnique crossing")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_crowded_clean_unique(dut):
    """CleanUniques in a crowded set are answered within the die request bound while the stream goes on.

    The requester streams ReadShared, ReadUnique, CleanUnique, Evict and WriteBack over 63 of 64 lines of
    one filter set, so allocations of the set need victims while new requests of the set keep arriving.
    The remaining line is read shared, and each time the home bridge sends its SnpBackInv the
    requester sends a CleanUnique of it, which the local home grants 50 cycles after its request.
    Every request of that line must be answered within the die request bound, counted with the
    longer answer time, and its CompData must carry the reference model's value.
    """
    members = [home_line(HOME, SET_INDEX + FILTER_SETS * k) for k in range(LINES)]
    target, stream = members[0], members[1:]
    lines = {HOME: members, REQUESTER: [home_line(REQUESTER, 0x10)]}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, home_latency=HOME_LATENCY, lines=lines)
    world = bench.world
    bench.probing = True
    loop = 2 * HALF_DELAY
    bound = request_bound(loop, GRANT_LATENCY)
    agents = [agent for agent in world.dies[REQUESTER].agents if agent.lines]
    for agent in agents:
        agent.lines = [line for line in agent.lines if line != target]
    owner = world.agent(REQUESTER, target)
    ages = TransactionAges(bench, 1 << 30)
    watch = LineWatch(bench, target, bound)
    bench.info(f"socket {REQUESTER}: stream over {len(stream)} lines of set {SET_INDEX:#x} of home {HOME} for "
               f"{STREAM_EDGES} edges with L = {loop}, {CROSSINGS} CleanUniques of line {target:#x} at its "
               f"back-invalidations, bound {bound} edges")

    # Let the filter finish its clearing after reset, which takes one cycle for every four sets
    await bench.cycles(FILTER_SETS // 4)
    bench.info(f"filter clearing over at edge {bench.edge_now()}")

    # Stream, and cross each back-invalidation of the target with a CleanUnique
    traffic = cocotb.start_soon(random_traffic(bench, agents, random.Random(3), STREAM_EDGES, RATE, "crowded set"))
    for crossing in range(CROSSINGS):
        await clean_unique_at_victim(bench, owner, target, CROSSING_LIMIT)
        if traffic.done():
            bench.fail(f"the stream ended before CleanUnique {crossing + 1} of line {target:#x} was answered")
        bench.check(f"CleanUnique {crossing + 1}")
    bench.info(f"CleanUnique waits of line {target:#x}: {watch.clean_unique_waits} edges (bound {bound}), "
               f"stream still running")

    await traffic
    watch.stop()
    ages.stop()
    bench.info(f"ages: {ages.report()}; {world.model.stats['remote_snoop.SnpBackInv']} back-invalidations")
    await finish(bench, "test_crowded_clean_unique")


TEST_NAMES = ["test_crowded_clean_unique"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_crowded_wait = bridge_2s_cases(__name__, TEST_NAMES)
