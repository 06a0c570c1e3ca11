# Four-socket random stress on crowded filter sets

import os
import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import FILTER_SETS, bridge_4s_cases  # noqa: E402
from tlm.bench4s import LINKS, SOCKETS, Bench4, home_line  # noqa: E402
from tlm.stress import Corruption, TransactionAges, finish_random, pressure_lines, random_traffic  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
EDGES = int(os.environ.get("MCB_STRESS_EDGES", "10000"))
HALF_DELAY = 8
HOME_LATENCY = 40
CORRUPTION = 1 / 1500
# Two sets of each home, 32 lines each, twice the ways of a set, so held lines are back-invalidated often
SETS = (9, 10)
LINES_PER_SET = 32
# A hang detector only: the specification states no die request bound for 4S
AGE_LIMIT = 4 * (5 * (2 * HALF_DELAY + HOME_LATENCY + 48) + 640)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_random_three_hop(dut):
    """Random traffic from two agents per socket on all four sockets over 64 lines per home.

    Every socket uses every home's lines, so reads meet remote holders and run remote phases with
    three-hop forwarding, while the two crowded sets of each home back-invalidate all the time. Every link
    direction corrupts flits and every die input and output stalls at random.
    """
    seed = SEED
    rng = random.Random(seed)
    lines = pressure_lines(home_line, SOCKETS, SETS, FILTER_SETS, LINES_PER_SET)
    pass_dirty = tuple(rng.random() < 0.5 for _ in SOCKETS)
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    bench.info(f"seed {seed}: bring-up of four sockets with L = {2 * HALF_DELAY}, a {FILTER_SETS}-set filter, "
               f"homes pass dirty data {pass_dirty}")
    await bench.bring_up(seed=seed, world_options={"agents_per_socket": 2, "lines": lines, "stall": 0.4, "gap": 0.3,
                                                   "home_latency": HOME_LATENCY, "pass_dirty": pass_dirty,
                                                   "filter_sets": FILTER_SETS})
    world = bench.world
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    for agent in agents:
        agent.offsets = True
    ages = TransactionAges(bench, AGE_LIMIT)
    corruption = Corruption(bench, seed, CORRUPTION)
    stats = world.model.stats
    await random_traffic(bench, agents, rng, EDGES, 0.3, "random traffic",
                         extra=lambda: f"{stats['remote_snoop.SnpBackInv']} back-invalidation snoops, "
                                       f"{corruption.faults()} flits corrupted")

    every = sum(1 << (4 * link) for link in range(LINKS))
    await finish_random(bench, ages, corruption, lambda link: link & 0xBBB == every)
    forwarded = sum(value for key, value in stats.items()
                    if key.startswith("grant.ReadShared") and key.endswith((".E", ".M")))
    if not stats["remote_snoop.SnpUnique"] or not stats["remote_snoop.SnpShared"]:
        bench.fail("no SnpShared or SnpUnique reached a die")
    bench.info(f"figures: {world.completed()} die requests, {stats['remote_snoop.SnpBackInv']} back-invalidation "
               f"snoops, {forwarded} ReadShared granted E or M, {corruption.faults()} corrupted flits; "
               + ", ".join(f"{key} {value}" for key, value in sorted(stats.items()) if not key.startswith("violation")))
    bench.check("test_random_three_hop")


TEST_NAMES = ["test_random_three_hop"]
SEEDS = {"test_random_three_hop": (5, 21)}

# One pytest case per cocotb test and seed, each run from the shared 4S build
test_bridge_4s_random = bridge_4s_cases(__name__, TEST_NAMES, seeds=SEEDS)
