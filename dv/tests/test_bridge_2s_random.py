# Two-socket random stress on crowded filter sets

import os
import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import FILTER_SETS, bridge_2s_cases  # noqa: E402
from tlm.bench2s import SOCKETS, Bench, home_line  # noqa: E402
from tlm.refmodel import SNP_SHARED  # noqa: E402
from tlm.stress import Corruption, TransactionAges, finish_random, pressure_lines, pulse_ready, random_traffic  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
EDGES = int(os.environ.get("MCB_STRESS_EDGES", "12000"))
HALF_DELAY = 8
HOME_LATENCY = 40
CORRUPTION = 1 / 1500
# Two sets of each home, 32 lines each, twice the ways of a set, so held lines are back-invalidated often
SETS = (5, 6)
LINES_PER_SET = 32
# A hang detector, not the die request target: that target holds only with every die ready input high
AGE_LIMIT = 4 * (5 * (2 * HALF_DELAY + HOME_LATENCY + 48) + 640)


async def random_crowded_sets(dut, rsp_stall):
    """Random traffic from two agents per socket over 64 lines per home, with corruption and die backpressure.

    rsp_stall is the chance that die_rsp_out_ready is low in a cycle. Every other die output stalls
    with chance 0.4, and every die input leaves a gap with chance 0.3.
    """
    seed = SEED
    rng = random.Random(seed)
    lines = pressure_lines(home_line, SOCKETS, SETS, FILTER_SETS, LINES_PER_SET)
    pass_dirty = (rng.random() < 0.5, rng.random() < 0.5)
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    bench.info(f"seed {seed}: bring-up with L = {2 * HALF_DELAY}, a {FILTER_SETS}-set filter, homes pass dirty "
               f"data {pass_dirty}")
    await bench.bring_up(seed=seed, world_options={"agents_per_socket": 2, "lines": lines, "stall": 0.4, "gap": 0.3,
                                                   "home_latency": HOME_LATENCY, "pass_dirty": pass_dirty,
                                                   "filter_sets": FILTER_SETS})
    world = bench.world
    for socket in SOCKETS:
        world.env.monitors[(socket, "rsp_out")].stall = rsp_stall
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    for agent in agents:
        agent.offsets = True
    ages = TransactionAges(bench, AGE_LIMIT)
    corruption = Corruption(bench, seed, CORRUPTION)
    stats = world.model.stats
    await random_traffic(bench, agents, rng, EDGES, 0.4, "random traffic",
                         extra=lambda: f"{stats['remote_snoop.SnpBackInv']} back-invalidation snoops, "
                                       f"{corruption.faults()} flits corrupted")

    await finish_random(bench, ages, corruption, lambda link: link & 0xB == 1)
    bench.info(f"figures: {world.completed()} die requests, {stats['remote_snoop.SnpBackInv']} back-invalidation "
               f"snoops, {stats['cab.WriteBack']} CA-B WriteBacks, {corruption.faults()} corrupted flits; "
               + ", ".join(f"{key} {value}" for key, value in sorted(stats.items()) if not key.startswith("violation")))
    bench.check("random traffic on crowded filter sets")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_crowded_sets(dut):
    await random_crowded_sets(dut, 0.4)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_crowded_sets_rsp_ready(dut):
    """As test_random_crowded_sets with die_rsp_out_ready always high."""
    await random_crowded_sets(dut, 0.0)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_miss_answer_meets_held_rsp(dut):
    """A filter-miss answer and a held RSP message reach a full die RSP output together.

    Socket 0 holds four lines of home 1 shared and keeps die_rsp_out_ready low. It evicts three of
    them, so their three Comps fill the RSP output and one waits in front of it. Its local home
    snoops a line of its own that no socket holds, whose filter-miss answer must also wait for
    room. die_rsp_out_ready then rises for one cycle at a time. Every message must reach the die
    in turn, and the bridge's own handshake checkers must stay quiet.
    """
    lines = {0: [home_line(0, 0x40 + k) for k in range(4)], 1: [home_line(1, 0x20 + k) for k in range(4)]}
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    await bench.bring_up(world_options={"lines": lines, "stall": 0.0, "gap": 0.0, "filter_sets": FILTER_SETS})
    world = bench.world
    for line in lines[1]:
        await bench.operate(0, "read_shared", line)
    await bench.cycles(4 * HALF_DELAY + 40)
    output = world.env.monitors[(0, "rsp_out")]
    output.stall = 1.0
    bench.info("socket 0 holds die_rsp_out_ready low and evicts three lines of home 1")
    for line in lines[1][:3]:
        world.agent(0, line).operate("evict", line)
    await bench.cycles(4 * HALF_DELAY + 40)
    done = []
    for line in lines[0]:
        world.homes[0]._snoop_cab(line, SNP_SHARED, lambda line=line: done.append(line))
        await bench.cycles(1)
    bench.info("home 0 snoops four of its lines that no socket holds; die_rsp_out_ready now rises one cycle in four")
    await pulse_ready(bench, output, 40)
    await bench.wait_until(lambda: len(done) == 4 and world.idle(), 2000, "every answer and Comp")
    await bench.drain()
    bench.check("test_miss_answer_meets_held_rsp")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_backinv_writebacks_at_stalled_dat(dut):
    """Back-invalidations of dirty victims while the home's die DAT output is stalled.

    Socket 0 holds 16 lines of one set of home 1 modified. Home 1 keeps die_dat_out_ready low and
    socket 0 reads six more lines of the set, so six dirty victims are back-invalidated and their
    CA-B WriteBacks wait for the DAT output. die_dat_out_ready then rises one cycle in four. Every
    WriteData must reach the die with the stored value, and the bridge's handshake checkers must stay
    quiet while the output is stalled.
    """
    members = [home_line(1, 5 + FILTER_SETS * k) for k in range(22)]
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    await bench.bring_up(world_options={"lines": {0: [], 1: members}, "stall": 0.0, "gap": 0.0,
                                        "filter_sets": FILTER_SETS})
    world = bench.world
    bench.info("socket 0 takes 16 lines of one set of home 1 and modifies them")
    for line in members[:16]:
        await bench.operate(0, "read_unique", line)
        await bench.operate(0, "store", line)
    await bench.cycles(4 * HALF_DELAY + 40)
    output = world.env.monitors[(1, "dat_out")]
    output.stall = 1.0
    bench.info("home 1 holds die_dat_out_ready low; socket 0 reads six more lines of the set")
    for line in members[16:]:
        world.agent(0, line).operate("read_shared", line)
    await bench.cycles(300)
    bench.info("die_dat_out_ready now rises one cycle in four")
    await pulse_ready(bench, output, 100)
    await bench.wait_until(world.idle, 3000, "every read and WriteBack")
    await bench.drain()
    bench.check("test_backinv_writebacks_at_stalled_dat")


TEST_NAMES = ["test_random_crowded_sets", "test_random_crowded_sets_rsp_ready", "test_miss_answer_meets_held_rsp",
              "test_backinv_writebacks_at_stalled_dat"]
SEEDS = {"test_random_crowded_sets": (3, 14, 27), "test_random_crowded_sets_rsp_ready": (3, 14)}

# One pytest case per cocotb test and seed, each run from the shared 2S build
test_bridge_2s_random = bridge_2s_cases(__name__, TEST_NAMES, seeds=SEEDS)
