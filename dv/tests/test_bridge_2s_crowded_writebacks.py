# Two-socket allocation wait under a WriteBack stream

import os
import random
import sys
from collections import Counter
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, new_bench  # noqa: E402
from test_bridge_2s_crowded_wait import LineWatch  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import SNP_BACK_INV, WRITE_BACK, E, I, M, S  # noqa: E402
from tlm.stress import RequestWaits, random_traffic, request_bound  # noqa: E402

HOME, REQUESTER = 0, 1
SET_INDEX = 0x3A1
LINES = 64
HALF_DELAY = 1
HOME_LATENCY = 20
# The local home grants the target's reads later than the stream's requests
GRANT_LATENCY = 50
STREAM_EDGES = 12000
RATE = 0.5
ROUNDS = 8
ROUND_LIMIT = 3000
WINDOW = 100
# Stream seeds, one case each
SEEDS = (11, 12, 13)


class WritebackStepper:
    """One caching agent that writes back whatever it reads.

    A line in I is read (ReadUnique three times in four), a line granted E is stored to and written
    back at once, M is written back and S is evicted, so every read is followed by a WriteBack or
    Evict of its line.
    """

    def __init__(self, agent, rng):
        self.agent = agent
        self.rng = rng

    def random_step(self):
        agent = self.agent
        line = self.rng.choice(agent.lines)
        if agent.busy(line):
            return
        state = agent.state.get(line, I)
        if state == I:
            agent.operate("read_unique" if self.rng.random() < 0.75 else "read_shared", line)
        elif state == S:
            agent.operate("evict", line)
        else:
            if state == E:
                agent.store(line)
            agent.operate("write_back", line)


class WritebackWindows:
    """WriteBacks of the requester in every WINDOW-edge window, to show how closely they follow."""

    def __init__(self, bench, lines):
        self.bench = bench
        self.lines = set(lines)
        self.windows = Counter()
        self.start = bench.edge_now()
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket == REQUESTER and channel == "req_in" and msg.op == WRITE_BACK and msg.line in self.lines:
            self.windows[(edge - self.start) // WINDOW] += 1

    def stop(self):
        self.bench.listeners.remove(self.observe)
        spanned = (self.bench.edge_now() - self.start) // WINDOW
        return sum(1 for index in range(spanned) if self.windows[index]), spanned


class BackInvalidations:
    """Edges of the SnpBackInvs that reach the requester for some lines."""

    def __init__(self, bench, lines):
        self.bench = bench
        self.lines = set(lines)
        self.edges = []
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket == REQUESTER and channel == "snp_out" and msg.op == SNP_BACK_INV and msg.line in self.lines:
            self.edges.append(edge)

    def since(self, edge):
        return sum(1 for stamp in self.edges if stamp >= edge)

    def stop(self):
        self.bench.listeners.remove(self.observe)


async def target_rounds(bench, owner, target, victims, traffic):
    """Send a ReadUnique of the target as a SnpBackInv of its set reaches the requester, then write it back.

    A victim is only taken from a full set, so the ReadUnique finds the set full unless a WriteBack
    frees a way first. Returns the issue edges, and stops early when the stream ends first.
    """
    issued = []
    for round_index in range(ROUNDS):
        seen = len(victims.edges)
        await bench.wait_until(lambda: len(victims.edges) > seen or traffic.done(), STREAM_EDGES,
                               f"a SnpBackInv of set {SET_INDEX:#x}")
        if traffic.done():
            break
        issued.append(bench.edge_now())
        owner.operate("read_unique", target)
        bench.info(f"socket {REQUESTER}: ReadUnique {round_index + 1} of line {target:#x} issued at edge {issued[-1]}, "
                   f"as a SnpBackInv of the set arrives")
        await bench.wait_until(lambda: not owner.busy(target), ROUND_LIMIT,
                               f"ReadUnique {round_index + 1} of line {target:#x}")
        if owner.state.get(target, I) not in (E, M):
            bench.fail(f"ReadUnique {round_index + 1} of line {target:#x} left it in state "
                       f"{owner.state.get(target, I)}")
        bench.info(f"round {round_index + 1}: {victims.since(issued[-1])} SnpBackInvs of the set while the ReadUnique "
                   f"was open")

        # Modify and write back the target, so the next ReadUnique needs a way again
        owner.store(target)
        owner.operate("write_back", target)
        await bench.wait_until(lambda: not owner.busy(target), ROUND_LIMIT,
                               f"WriteBack {round_index + 1} of line {target:#x}")
        bench.check(f"round {round_index + 1}")
    return issued


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_crowded_writeback_stream(dut):
    """ReadUniques that need a victim in a set that a WriteBack stream keeps full.

    The requester reads 63 of 64 lines of one filter set and writes each back or evicts it soon after,
    so WriteBacks and Evicts make half of the stream. Whenever a SnpBackInv of the set reaches the
    requester, which shows that the set is full, the requester sends a ReadUnique of the remaining
    line, which the local home grants 50 cycles after its request, then stores to it and writes it
    back. Every request of that line must be answered within the die request bound, counted with the
    longer answer time, and its CompData must carry the reference model's value. The requests of
    the stream are held to the same bound.
    """
    members = [home_line(HOME, SET_INDEX + FILTER_SETS * k) for k in range(LINES)]
    target, stream = members[0], members[1:]
    lines = {HOME: members, REQUESTER: [home_line(REQUESTER, 0x10)]}
    seed = int(os.environ.get("MCB_SEED", SEEDS[0]))
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, stall=0.0, gap=0.0, home_latency=HOME_LATENCY,
                            lines=lines)
    world = bench.world
    bench.probing = True
    loop = 2 * HALF_DELAY
    bound = request_bound(loop, GRANT_LATENCY)
    rng = random.Random(seed)
    agents = [agent for agent in world.dies[REQUESTER].agents if agent.lines]
    for agent in agents:
        agent.lines = [line for line in agent.lines if line != target]
    steppers = [WritebackStepper(agent, rng) for agent in agents]
    owner = world.agent(REQUESTER, target)
    world.homes[HOME].line_latency[target] = GRANT_LATENCY
    watch = LineWatch(bench, target, bound)
    victims = BackInvalidations(bench, stream)
    waits = RequestWaits(bench, REQUESTER, bound)
    bench.info(f"socket {REQUESTER}: WriteBack stream over {len(stream)} lines of set {SET_INDEX:#x} of home {HOME} "
               f"for {STREAM_EDGES} edges with L = {loop} and seed {seed}, {ROUNDS} ReadUniques of line {target:#x}, "
               f"bound {bound} edges")

    # Let the filter finish its clearing after reset
    await bench.wait_filter_cleared()
    bench.info(f"filter clearing over at edge {bench.edge_now()}")

    # Stream, and read the target whenever the set is full
    windows = WritebackWindows(bench, stream)
    progress = lambda: f"longest wait so far {waits.worst()[0]} edges"  # noqa: E731
    traffic = cocotb.start_soon(random_traffic(bench, steppers, rng, STREAM_EDGES, RATE, "writeback stream",
                                               extra=progress))
    issued = await target_rounds(bench, owner, target, victims, traffic)
    await traffic
    covered, spanned = windows.stop()
    victims.stop()
    bench.info(f"stream over: WriteBacks of the set in {covered} of {spanned} {WINDOW}-edge windows, "
               f"{len(victims.edges)} SnpBackInvs of the set, ReadUniques of line {target:#x} sent at edges {issued}")

    # Let the last requests finish, then judge every wait
    await bench.drain()
    watch.stop()
    waits.stop()
    wait, line, txnid, start = waits.worst()
    bench.info(f"longest die request wait {wait} edges (line {line and hex(line)}, txnid {txnid}, accepted at edge "
               f"{start}), bound {bound}; by kind: {waits.report()}")
    late = waits.judge()
    if late:
        bench.info(f"{late} die requests took longer than {bound} edges")
    if len(issued) < ROUNDS:
        bench.fail(f"only {len(issued)} of {ROUNDS} ReadUniques of line {target:#x} were sent, because no more "
                   f"SnpBackInvs of the set reached the requester before the stream ended")
    await finish(bench, "test_crowded_writeback_stream")


TEST_NAMES = ["test_crowded_writeback_stream"]

# One pytest case per cocotb test and seed, each run from the shared 2S build
test_bridge_2s_crowded_writebacks = bridge_2s_cases(__name__, TEST_NAMES, seeds={name: SEEDS for name in TEST_NAMES})
