# Two-socket die requests under load in one crowded filter set

import os
import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import KnownFailure, bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, new_bench  # noqa: E402
from tlm.bench2s import HOME_RANGES, SECOND_RANGE_0, home_line, set_lines  # noqa: E402
from tlm.stress import OpenRequests, RequestWaits, TransactionAges, random_traffic, request_bound  # noqa: E402

HOME, REQUESTER = 0, 1
HALF_DELAY = 8
HOME_LATENCY = 40
# The requester's die answers each snoop this many cycles after it arrives
SNOOP_DELAY = 10
SNOOP_ANSWER_LIMIT = 20
SET_INDEX = 0x1D5
LINES = 128
LOAD_EDGES = 8000
DRAIN_EDGES = 30000
# Load seeds, one case each
SEEDS = (1, 2, 3)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_crowded_set_open_lines(dut):
    """Every die request of a socket that keeps 128 lines of one filter set busy ends within the bound.

    The requester keeps a request open on every one of 128 lines of one set of the home for 8,000
    cycles, sending one whenever a line has none, so the set's 16 ways are asked for eight times
    over. The home's second range holds the lines past the first 64. The local home answers each
    CA-B request 40 cycles after its transfer, the requester's die answers each snoop 10 cycles after
    it arrives, and every die ready input is high. Each request must end within the die request
    bound 5 (L + H + 48) + 640 with L = 16 and H = 40, from its die_req_in transfer to its Comp or
    CompData at the requester's die ports. The reference model checks the data of every CompData
    and snoop answer, and the memory at the end.
    """
    seed = int(os.environ.get("MCB_SEED", SEEDS[0]))
    ranges = HOME_RANGES + (SECOND_RANGE_0,)
    members = set_lines(HOME, SET_INDEX, LINES, ranges)
    lines = {HOME: members, REQUESTER: [home_line(REQUESTER, 0x10)]}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, ranges=ranges, stall=0.0, gap=0.0,
                            home_latency=HOME_LATENCY, lines=lines)
    world = bench.world
    loop = 2 * HALF_DELAY
    bound = request_bound(loop, HOME_LATENCY)
    for agent in world.dies[REQUESTER].agents:
        agent.snoop_delay = SNOOP_DELAY
    load = OpenRequests(world, REQUESTER, members, random.Random(seed))
    waits = RequestWaits(bench, REQUESTER, bound)
    ages = TransactionAges(bench, 1 << 30)
    bench.info(f"socket {REQUESTER}: a request open on each of {LINES} lines of set {SET_INDEX:#x} of home {HOME} for "
               f"{LOAD_EDGES} edges with L = {loop}, H = {HOME_LATENCY} and seed {seed}, every request bound {bound} "
               f"edges")

    # Let the filter finish its clearing after reset
    await bench.wait_filter_cleared()
    bench.info(f"filter clearing over at edge {bench.edge_now()}")

    # Keep every line busy, then let the last requests end
    progress = lambda: f"{load.open_lines()} lines open, longest wait so far {waits.worst()[0]} edges"  # noqa: E731
    await random_traffic(bench, [load], random.Random(seed), LOAD_EDGES, 1.0, "crowded set load", extra=progress)
    bench.info(f"load over, requests sent {dict(load.sent)}")
    await bench.drain(limit=DRAIN_EDGES)
    waits.stop()
    ages.stop()

    # Judge every wait and the die's snoop answers
    backinvs = world.model.stats["remote_snoop.SnpBackInv"]
    wait, line, txnid, start = waits.worst()
    answered = sum(waits.completed.values())
    bench.info(f"longest die request wait {wait} edges (line {line and hex(line)}, txnid {txnid}, accepted at edge "
               f"{start}), bound {bound}; {answered} requests answered, {backinvs} SnpBackInv; by kind: "
               f"{waits.report()}")
    bench.info(f"ages: {ages.report()}")
    late = waits.judge()
    bench.info(f"{late} of {answered} die requests took longer than {bound} edges")
    snoop_answer = ages.longest["die snoop"][0]
    if snoop_answer > SNOOP_ANSWER_LIMIT:
        bench.fail(f"the requester's die answered a snoop {snoop_answer} edges after it arrived, more than the "
                   f"{SNOOP_ANSWER_LIMIT} edges the load allows")
    if not backinvs:
        bench.fail("no back-invalidation reached the requester, so the set was never full")
    await finish(bench, "test_crowded_set_open_lines")


TEST_NAMES = ["test_crowded_set_open_lines"]

# Cases that fail on the design today, each with the failure it must end in
KNOWN_FAILURES = {
    "test_crowded_set_open_lines": {
        2: KnownFailure(
            "every die request ends within the bound (longest 1081 edges), but one SnpBackInv answer of the "
            "requester's die is transferred 23 edges after the snoop arrived, beyond the 20 the load allows; the die "
            "hands each answer over 10 edges after arrival, so the rest is spent in its own die_dat_in or "
            "die_rsp_in queue or at the bridge's ready",
            r"^\s*24410\.75ns ERROR .* the requester's die answered a snoop 23 edges after it arrived, more than the "
            r"20 edges the load allows$"),
    },
}

# One pytest case per cocotb test and seed, each run from the shared 2S build
test_bridge_2s_crowded_load = bridge_2s_cases(__name__, TEST_NAMES, seeds={name: SEEDS for name in TEST_NAMES},
                                              known_failures=KNOWN_FAILURES)
