# Four-socket read in a crowded filter set

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import FILTER_SETS, bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish  # noqa: E402
from test_bridge_4s_protocol import protocol_bench  # noqa: E402
from tlm.bench4s import home_line  # noqa: E402
from tlm.refmodel import COMP_DATA  # noqa: E402
from tlm.stress import TransactionAges, random_traffic  # noqa: E402

HOME = 0
SENDERS = (1, 2)
SET = 0x2C5
LINES = 64
HALF_DELAY = 4
HOME_LATENCY = 20
WAYS = 16

# Link wait of the die request bound: 256 tracker entries of both bridges at 1.25 flits each, both directions
LINK_WAIT = round(2 * 256 * 1.25)


def line_wait(loop, home):
    """One round trip on the line: the loop, the local home and the four 6-cycle budgets of each direction."""
    return loop + home + 48


def request_bound_2s(loop, home):
    """The die request bound under load that the specification gives for 2S."""
    return 5 * line_wait(loop, home) + LINK_WAIT


def request_bound_4s(loop, home):
    """The 2S bound with one more round trip on the line for the read's own remote phase."""
    return request_bound_2s(loop, home) + line_wait(loop, home)


async def watch_request(bench, sent_at, bound, granted, what):
    """Fail once the request has waited longer than the bound without its CompData."""
    while not granted:
        if bench.edge_now() - sent_at > bound:
            bench.fail(f"{what}, sent at edge {sent_at}, has no CompData after {bound} edges, the die request bound")
            return
        await RisingEdge(bench.clk)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_crowded_set_two_senders(dut):
    """A CleanUnique of a line in a crowded set of socket 0's home completes within the die request bound.

    Sockets 1 and 2 keep requests open on 64 lines of one filter set of home 0, four times the ways
    of the set, each taking a random step with probability 1/2 in every cycle, so new requests of
    the set arrive while earlier allocations need a victim. Every die ready input is high. Line X
    of the set is kept out of the random traffic, and 1,000 edges into it socket 1 sends CleanUnique
    of X from I, whose allocation needs a victim. X meets no other request on its line, so the die
    request bound applies to it. The lines that both sockets use can wait behind each other's
    transactions, which the bound does not count, so they are watched only for a hang, at four
    times the bound.
    """
    loop = 2 * HALF_DELAY
    bound_2s = request_bound_2s(loop, HOME_LATENCY)
    bound = request_bound_4s(loop, HOME_LATENCY)
    lines = {HOME: [home_line(HOME, SET + FILTER_SETS * way) for way in range(LINES)]}
    target = lines[HOME][5]
    bench = await protocol_bench(dut, lines=lines, half_delay=HALF_DELAY, home_latency=HOME_LATENCY)
    world = bench.world
    bench.info(f"L = {loop}, H = {HOME_LATENCY}: the 2S die request bound 5 (L + H + 48) + {LINK_WAIT} is {bound_2s} "
               f"edges, and with one more round trip for a remote phase the 4S bound is {bound} edges")

    # Keep X out of the random traffic
    agents = [world.agent(socket, target) for socket in SENDERS]
    for agent in agents:
        agent.lines = [line for line in agent.lines if line != target]

    # Record the CompData of X at socket 1
    granted = []

    def observe(edge, socket, channel, msg):
        if socket == SENDERS[0] and channel == "dat_out" and msg.op == COMP_DATA:
            if agents[0].by_txnid.get(msg.txnid) == target:
                granted.append(edge)

    bench.listeners.append(observe)
    ages = TransactionAges(bench, 4 * bound)
    rng = random.Random(1)
    bench.info(f"sockets {SENDERS}: steady requests over {LINES - 1} lines of set {SET:#x} of home {HOME}, "
               f"{LINES // WAYS} times its ways, line X = {target:#x} kept out")
    await random_traffic(bench, agents, rng, 1000, 0.5, "crowded set")

    # Send the CleanUnique of X into the traffic
    sent_at = bench.edge_now()
    what = f"socket {SENDERS[0]}'s CleanUnique of line X = {target:#x}"
    if not agents[0].operate("clean_unique", target):
        bench.fail(f"{what} could not be sent")
    bench.info(f"{what} sent at edge {sent_at}")
    watcher = cocotb.start_soon(watch_request(bench, sent_at, bound, granted, what))
    await random_traffic(bench, agents, rng, 5000, 0.5, "crowded set")
    await bench.drain()
    watcher.cancel()
    ages.stop()
    bench.listeners.remove(observe)

    # Check the CleanUnique and the set's victims
    backinv = world.model.stats["remote_snoop.SnpBackInv"]
    bench.info(f"ages: {ages.report()}; {backinv} back-invalidations")
    if not granted:
        bench.fail(f"{what} received no CompData")
    else:
        wait = granted[0] - sent_at
        bench.info(f"{what} completed after {wait} edges, bound {bound}")
        if wait > bound:
            bench.fail(f"{what} took {wait} edges, bound {bound}")
    if not backinv:
        bench.fail("no back-invalidation reached a remote socket, so the set was never full")
    await finish(bench, "test_crowded_set_two_senders")


TEST_NAMES = ["test_crowded_set_two_senders"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_crowded_wait = bridge_4s_cases(__name__, TEST_NAMES)
