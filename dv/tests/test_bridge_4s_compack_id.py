# Four-socket CA-B IDs while CompAcks wait for die_rsp_out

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
from test_bridge_4s import finish, new_bench  # noqa: E402
from tlm.bench4s import DEFAULT_SPLIT, LINKS, SOCKETS, home_line, peer_of  # noqa: E402
from tlm.grant_hold import PROXY_ENTRIES, IdReuse, StallBursts, held_grant_round  # noqa: E402
from tlm.stress import OpenRequests, TransactionAges, pressure_lines, random_traffic  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
HOME = 0
HALF_DELAY = 4
# Each requester sends as many reads as the home's REQ credits on its link, 128 in all
SOURCES = [(peer_of(HOME, link), DEFAULT_SPLIT[link]) for link in range(LINKS)]
MORE = [(1, 6), (2, 5), (3, 5)]
SWEEP = [(grants, choice, early) for grants in (4, 5, 6) for choice, early in (("first", True), ("spread", False))]
RANDOM_EDGES = int(os.environ.get("MCB_STRESS_EDGES", "2500"))
RANDOM_LATENCY = 120
# Two crowded sets that every requester uses, and lines of other sets that each requester has alone
CROWDED_SETS = (0x31, 0x32)
CROWDED_PER_SET = 24
OWN_LINES = 48
# The home's die_rsp_out drops its ready for longer stretches, so that CompAcks wait while entries turn over
ACK_CLOSED = (30, 160)
ACK_OPENED = (20, 120)
AGE_LIMIT = 20000


async def held_bench(dut, rounds):
    """A bench whose home holds the lines of rounds held-grant rounds, with every die ready input high."""
    count = rounds * (PROXY_ENTRIES + sum(count for _, count in MORE))
    lines = {HOME: [home_line(HOME, index) for index in range(count)]}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=SEED, stall=0.0, gap=0.0, lines=lines)
    await bench.wait_filter_cleared()
    return bench, iter(lines[HOME])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_compack_waits_six_grants(dut):
    """The proxy keeps a read's txnid until its CompAck to the local home has left on die_rsp_out.

    Sockets 1, 2 and 3 send 43, 43 and 42 ReadShared of distinct lines of home 0, its REQ credits on
    each link, which fill every proxy entry, and the local home holds their grants. With
    die_rsp_out_ready low the home grants six of them, so six CompAcks wait for die_rsp_out, and the
    three sockets send 16 more reads. die_rsp_out_ready then rises and the home grants the rest. No
    CA-B request may carry a txnid whose CompAck has not been transferred, every CompAck must name an
    outstanding grant once, and every read must complete with the home's data.
    """
    bench, lines = await held_bench(dut, 1)
    reuse = IdReuse(bench, HOME)
    await held_grant_round(bench, HOME, SOURCES, MORE, lines, 6, "last", random.Random(SEED), False, "six grants")
    bench.info(reuse.report())
    reuse.stop()
    await finish(bench, "test_compack_waits_six_grants")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_compack_waits_sweep(dut):
    """As test_compack_waits_six_grants with 4, 5 and 6 grants, the lowest or a seeded spread of proxy
    entries granted, and the other reads granted before or after die_rsp_out_ready rises."""
    rng = random.Random(SEED)
    bench, lines = await held_bench(dut, len(SWEEP))
    reuse = IdReuse(bench, HOME)
    for step, (grants, choice, early) in enumerate(SWEEP):
        label = f"step {step + 1} of {len(SWEEP)}, {grants} grants of the {choice} entries, rest granted " \
                f"{'before' if early else 'after'} ready rises"
        await held_grant_round(bench, HOME, SOURCES, MORE, lines, grants, choice, rng, early, label)
    bench.info(reuse.report())
    reuse.stop()
    await finish(bench, "test_compack_waits_sweep")


def random_lines():
    """Home 0's lines of the random case, and the share of each requester."""
    crowded = pressure_lines(home_line, [HOME], CROWDED_SETS, FILTER_SETS, CROWDED_PER_SET)[HOME]
    requesters = [socket for socket in SOCKETS if socket != HOME]
    own = {socket: [home_line(HOME, 0x200 + len(requesters) * index + rank) for index in range(OWN_LINES)]
           for rank, socket in enumerate(requesters)}
    shares = {socket: own[socket] + crowded for socket in requesters}
    return crowded + [line for socket in requesters for line in own[socket]], shares


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_compack_stalls(dut):
    """Sockets 1, 2 and 3 keep requests open on lines of home 0 while die outputs stall.

    Each socket has 48 lines of its own, spread over the filter, and all three share 48 lines of two
    crowded sets, where reads run remote phases and back-invalidate. The local home answers CA-B in
    120 cycles, so the proxy entries stay full and each freed entry is taken at once, and a read of
    a socket's own line is presented as soon as its lookup answers. Every die output of every socket
    drops its ready for stretches of 8 to 80 cycles, the home's die_rsp_out for 30 to 160, and the home
    core works on the same lines. The
    local home checks every CA-B ID, and the reference model every grant and the memory at the end.
    """
    rng = random.Random(SEED)
    every, shares = random_lines()
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=SEED, stall=0.2, gap=0.2, lines={HOME: every},
                            home_latency=RANDOM_LATENCY)
    world = bench.world
    await bench.wait_filter_cleared()
    reuse = IdReuse(bench, HOME)
    ages = TransactionAges(bench, AGE_LIMIT)
    outputs = [(socket, channel) for socket in SOCKETS for channel in ("req_out", "snp_out", "rsp_out", "dat_out")]
    stalls = StallBursts(bench, [key for key in outputs if key != (HOME, "rsp_out")], random.Random(SEED + 100))
    acks = StallBursts(bench, [(HOME, "rsp_out")], random.Random(SEED + 300), closed=ACK_CLOSED, opened=ACK_OPENED)
    loads = [OpenRequests(world, socket, share, random.Random(SEED + 200 + socket)) for socket, share in shares.items()]
    core = world.dies[HOME].agents
    stats = world.model.stats
    await random_traffic(bench, loads + core, rng, RANDOM_EDGES, 0.5, "open requests under stalls", report=500,
                         extra=lambda: f"{sum(load.open_lines() for load in loads)} lines open, "
                                       f"{stats['remote_snoop.SnpBackInv']} back-invalidations; {reuse.report()}")
    stalls.stop()
    acks.stop()
    bench.info("traffic stopped; draining")
    await finish(bench, "test_random_compack_stalls")
    ages.stop()
    bench.info(f"ages: {ages.report()}")
    bench.info(f"figures: {world.completed()} die requests, {stats['remote_snoop.SnpBackInv']} back-invalidations, "
               f"{stats['remote_snoop.SnpShared'] + stats['remote_snoop.SnpUnique']} other remote snoops, "
               f"{stalls.bursts + acks.bursts} ready drops ({acks.bursts} of the home's die_rsp_out); {reuse.report()}")
    if not stats["remote_snoop.SnpBackInv"] or not reuse.reused:
        bench.fail("the traffic sent no back-invalidation or reused no CA-B ID, so the case checked nothing it aims at")
    reuse.stop()
    bench.check("test_random_compack_stalls")


TEST_NAMES = ["test_compack_waits_six_grants", "test_compack_waits_sweep", "test_random_compack_stalls"]
SEEDS = {"test_compack_waits_sweep": (1, 2), "test_random_compack_stalls": (1, 2)}

# One pytest case per cocotb test and seed, each run from the shared 4S build
test_bridge_4s_compack_id = bridge_4s_cases(__name__, TEST_NAMES, seeds=SEEDS)
