# Two-socket request waits in crowded filter sets

import os
import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, new_bench  # noqa: E402
from test_bridge_2s_crowded_wait import back_invalidations, clean_unique_at_victim  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line, set_lines  # noqa: E402
from tlm.refmodel import READS, E, I, S  # noqa: E402
from tlm.stress import RequestWaits, random_traffic, request_bound  # noqa: E402

HOME, REQUESTER = 0, 1
HALF_DELAY = 1
HOME_LATENCY = 20
# The local home grants the CleanUnique's ReadUnique later than the stream's requests
GRANT_LATENCY = 50
RATE = 0.5
STREAM_EDGES = 12000
# Longest drain of a case after its stream
DRAIN_EDGES = 20000

# The mixed stream: 64 lines of one set
STREAM_SET = 0x2C7
STREAM_LINES = 64
STREAM_CROSSINGS = 4
# Stream seeds, one case each
STREAM_SEEDS = (3, 4, 5)

# Two sets whose indices differ only in the top bit
FIRST_SET = 0x1E3
SECOND_SET = FIRST_SET ^ (FILTER_SETS >> 1)
SET_LINES = 40
SET_CROSSINGS = 3
SET_SEEDS = (5, 6, 7)


def set_name(line):
    return f"set {line % FILTER_SETS:#x}"


class SerialStepper:
    """Requests of one set from one agent, never more than one open at a time.

    A line in I is read, and one time in four a held line is written back or evicted instead, so the
    set stays full and nearly every read needs a victim.
    """

    def __init__(self, agent, lines, rng):
        self.agent = agent
        self.lines = list(lines)
        self.rng = rng

    def random_step(self):
        agent = self.agent
        if any(agent.busy(line) for line in self.lines):
            return
        held = [line for line in self.lines if agent.state.get(line, I) != I]
        free = [line for line in self.lines if agent.state.get(line, I) == I]
        if held and (not free or self.rng.random() < 0.25):
            line = self.rng.choice(held)
            state = agent.state[line]
            if state == S:
                agent.operate("evict", line)
                return
            if state == E:
                agent.store(line)
            agent.operate("write_back", line)
            return
        agent.operate(self.rng.choice(("read_shared", "read_unique")), self.rng.choice(free))


class Steppers:
    """Several steppers that random_traffic drives as one agent."""

    def __init__(self, *steppers):
        self.steppers = steppers

    def random_step(self):
        for stepper in self.steppers:
            stepper.random_step()


async def cross_clean_uniques(bench, owner, target, count, traffic):
    """Send up to count CleanUniques of target while traffic runs, each as the home bridge back-invalidates it.

    Returns the edges at which the CleanUniques were sent.
    """
    issued = []
    while len(issued) < count:
        edge = await clean_unique_at_victim(bench, owner, target, None, STREAM_EDGES + DRAIN_EDGES, traffic)
        if edge is None:
            break
        issued.append(edge)
    return issued


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_crowded_stream_waits(dut):
    """Every request of the mixed stream is answered within the die request bound.

    The requester streams ReadShared, ReadUnique, CleanUnique, Evict and WriteBack over 63 of 64
    lines of one filter set and sends CleanUniques of the remaining line as the home bridge
    back-invalidates it, which the local home grants 50 cycles after its request. Every die request
    of the requester, whatever its line, must be answered within the die request bound, counted with
    the longer answer time. The longest wait of each request kind is reported.
    """
    members = set_lines(HOME, STREAM_SET, STREAM_LINES)
    target, stream = members[0], members[1:]
    lines = {HOME: members, REQUESTER: [home_line(REQUESTER, 0x10)]}
    seed = int(os.environ.get("MCB_SEED", STREAM_SEEDS[0]))
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, stall=0.0, gap=0.0, home_latency=HOME_LATENCY,
                            lines=lines)
    world = bench.world
    bench.probing = True
    loop = 2 * HALF_DELAY
    bound = request_bound(loop, GRANT_LATENCY)
    agents = [agent for agent in world.dies[REQUESTER].agents if agent.lines]
    for agent in agents:
        agent.lines = [line for line in agent.lines if line != target]
    owner = world.agent(REQUESTER, target)
    waits = RequestWaits(bench, REQUESTER, bound)
    bench.info(f"socket {REQUESTER}: stream over {len(stream)} lines of set {STREAM_SET:#x} of home {HOME} for "
               f"{STREAM_EDGES} edges with L = {loop} and seed {seed}, {STREAM_CROSSINGS} CleanUniques of line "
               f"{target:#x}, every request bound {bound} edges")

    # Let the filter finish its clearing after reset
    await bench.wait_filter_cleared()
    bench.info(f"filter clearing over at edge {bench.edge_now()}")

    # Stream, and cross back-invalidations of the target with CleanUniques
    progress = lambda: f"longest wait so far {waits.worst()[0]} edges"  # noqa: E731
    traffic = cocotb.start_soon(random_traffic(bench, agents, random.Random(seed), STREAM_EDGES, RATE, "crowded set",
                                               extra=progress))
    crossings = await cross_clean_uniques(bench, owner, target, STREAM_CROSSINGS, traffic)
    await traffic
    bench.info(f"stream over with {len(crossings)} CleanUniques of line {target:#x}, sent at edges {crossings}")

    # Let the last requests finish, then judge every wait
    await bench.drain(limit=DRAIN_EDGES)
    waits.stop()
    wait, line, txnid, start = waits.worst()
    bench.info(f"longest die request wait {wait} edges (line {line:#x}, txnid {txnid}, accepted at edge {start}), "
               f"bound {bound}; by kind: {waits.report()}")
    late = waits.judge()
    bench.info(f"{late} of {sum(waits.completed.values())} die requests took longer than {bound} edges")
    if not world.model.stats["remote_snoop.SnpBackInv"]:
        bench.fail("no back-invalidation reached the requester, so the set was never full")
    await finish(bench, "test_crowded_stream_waits")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_two_crowded_sets(dut):
    """A set that holds requests after a refused allocation holds none of another crowded set.

    One requester crowds two sets of the same home whose indices differ only in the top bit. The
    first set takes the mixed stream over 39 lines, with CleanUniques of its 40th line sent as
    the home bridge back-invalidates it. The second set is kept full by requests over 40 lines sent
    one at a time, so its allocations find a way at their first try and are never refused. Every
    request must be answered within the die request bound, counted with the longer answer time.
    A request of the second set meets nothing on its line, so it may wait only for the link and for
    its own round trip, and a read also for its victim's back-invalidation.
    """
    first, second = set_lines(HOME, FIRST_SET, SET_LINES), set_lines(HOME, SECOND_SET, SET_LINES)
    target, stream = first[0], first[1:]
    lines = {HOME: first + second, REQUESTER: [home_line(REQUESTER, 0x10)]}
    seed = int(os.environ.get("MCB_SEED", SET_SEEDS[0]))
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, stall=0.0, gap=0.0, home_latency=HOME_LATENCY,
                            lines=lines)
    world = bench.world
    bench.probing = True
    loop = 2 * HALF_DELAY
    bound = request_bound(loop, GRANT_LATENCY)

    # Take the link term and the line round trip from the die request bound
    round_trip = loop + HOME_LATENCY + 48
    link_term = request_bound(loop, HOME_LATENCY) - 5 * round_trip
    read_bound = link_term + 2 * round_trip
    release_bound = link_term + round_trip
    serial_bound = lambda op: read_bound if op in READS else release_bound  # noqa: E731
    rng = random.Random(seed)
    owner = world.agent(REQUESTER, target)
    for agent in world.dies[REQUESTER].agents:
        agent.lines = list(stream) if agent is owner else []
    serial = SerialStepper(owner, second, rng)
    waits = RequestWaits(bench, REQUESTER, bound, group=set_name)
    second_waits = RequestWaits(bench, REQUESTER, serial_bound, lines=second,
                                figure=f"the wait of a request that meets nothing on its line in set {SECOND_SET:#x}")
    bench.info(f"socket {REQUESTER}: stream over {len(stream)} lines of set {FIRST_SET:#x} with {SET_CROSSINGS} "
               f"CleanUniques of line {target:#x}, serial requests over {len(second)} lines of set {SECOND_SET:#x}, "
               f"{STREAM_EDGES} edges with L = {loop} and seed {seed}; every request bound {bound} edges, set "
               f"{SECOND_SET:#x} reads {read_bound} and WriteBacks and Evicts {release_bound}")

    # Let the filter finish its clearing after reset
    await bench.wait_filter_cleared()
    bench.info(f"filter clearing over at edge {bench.edge_now()}")

    # Stream over both sets, and cross back-invalidations of the target with CleanUniques
    progress = lambda: f"completed by set {dict(waits.completed)}, longest {waits.worst()[0]} edges"  # noqa: E731
    traffic = cocotb.start_soon(random_traffic(bench, [Steppers(owner, serial)], rng, STREAM_EDGES, RATE,
                                               "two crowded sets", extra=progress))
    crossings = await cross_clean_uniques(bench, owner, target, SET_CROSSINGS, traffic)
    await traffic
    bench.info(f"stream over with {len(crossings)} CleanUniques of line {target:#x}, sent at edges {crossings}")

    # Let the last requests finish, then judge every wait
    await bench.drain(limit=DRAIN_EDGES)
    waits.stop()
    second_waits.stop()
    for index in (FIRST_SET, SECOND_SET):
        wait, line, txnid, start = waits.worst(f"set {index:#x}")
        bench.info(f"set {index:#x}: {waits.completed[f'set {index:#x}']} requests answered, longest wait {wait} edges "
                   f"(line {line and hex(line)}, txnid {txnid}, accepted at edge {start})")
    bench.info(f"by kind: {waits.report()}")
    second_late = second_waits.judge()
    late = waits.judge()
    bench.info(f"{second_late} requests of set {SECOND_SET:#x} above their own figure, {late} requests above "
               f"{bound} edges")
    for members in (first, second):
        if not any(back_invalidations(bench, line) for line in members):
            bench.fail(f"no line of set {members[0] % FILTER_SETS:#x} was back-invalidated, so the set was never full")
    await finish(bench, "test_two_crowded_sets")


TEST_NAMES = ["test_crowded_stream_waits", "test_two_crowded_sets"]

# One pytest case per cocotb test and seed, each run from the shared 2S build
test_bridge_2s_crowded_sets = bridge_2s_cases(
    __name__,
    TEST_NAMES,
    seeds={"test_crowded_stream_waits": STREAM_SEEDS, "test_two_crowded_sets": SET_SEEDS},
)
