# Two-socket CA-B IDs while CompAcks wait for die_rsp_out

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
from test_bridge_2s import finish, new_bench  # noqa: E402
from tlm.bench2s import SOCKETS, home_line  # noqa: E402
from tlm.grant_hold import PROXY_ENTRIES, IdReuse, StallBursts, held_grant_round  # noqa: E402
from tlm.stress import OpenRequests, TransactionAges, pressure_lines, random_traffic  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
HOME, REQUESTER = 0, 1
HALF_DELAY = 4
MORE_READS = 16
# Grants released with die_rsp_out_ready low, which proxy entries they free, and whether the rest is
# granted before die_rsp_out_ready rises
SWEEP = [(grants, choice, early) for grants in (4, 5, 6) for choice, early in (("last", False), ("spread", True))]
RANDOM_EDGES = int(os.environ.get("MCB_STRESS_EDGES", "24000"))
RANDOM_LATENCY = 120
SETS = (0x31, 0x32, 0x33, 0x34)
LINES_PER_SET = 40
AGE_LIMIT = 20000


async def held_bench(dut, rounds):
    """A bench whose home holds the lines of rounds held-grant rounds, with every die ready input high."""
    lines = {HOME: [home_line(HOME, index) for index in range(rounds * (PROXY_ENTRIES + MORE_READS))], REQUESTER: []}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=SEED, stall=0.0, gap=0.0, lines=lines)
    await bench.wait_filter_cleared()
    return bench, iter(lines[HOME])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_compack_waits_six_grants(dut):
    """The proxy keeps a read's txnid until its CompAck to the local home has left on die_rsp_out.

    Socket 1 sends 128 ReadShared of distinct lines of home 0, which fill every proxy entry, and the
    local home holds their grants. With die_rsp_out_ready low the home grants six of them, so six
    CompAcks wait for die_rsp_out, and socket 1 sends 16 more reads. die_rsp_out_ready then rises and
    the home grants the rest. No CA-B request may carry a txnid whose CompAck has not been
    transferred, every CompAck must name an outstanding grant once, and every read must complete
    with the home's data.
    """
    bench, lines = await held_bench(dut, 1)
    reuse = IdReuse(bench, HOME)
    await held_grant_round(bench, HOME, [(REQUESTER, PROXY_ENTRIES)], [(REQUESTER, MORE_READS)], lines, 6, "last",
                           random.Random(SEED), False, "six grants")
    bench.info(reuse.report())
    reuse.stop()
    await finish(bench, "test_compack_waits_six_grants")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_compack_waits_sweep(dut):
    """As test_compack_waits_six_grants with 4, 5 and 6 grants, the highest or a seeded spread of proxy
    entries granted, and the other reads granted after or before die_rsp_out_ready rises."""
    rng = random.Random(SEED)
    bench, lines = await held_bench(dut, len(SWEEP))
    reuse = IdReuse(bench, HOME)
    for step, (grants, choice, early) in enumerate(SWEEP):
        label = f"step {step + 1} of {len(SWEEP)}, {grants} grants of the {choice} entries, rest granted " \
                f"{'before' if early else 'after'} ready rises"
        await held_grant_round(bench, HOME, [(REQUESTER, PROXY_ENTRIES)], [(REQUESTER, MORE_READS)], lines, grants,
                               choice, rng, early, label)
    bench.info(reuse.report())
    reuse.stop()
    await finish(bench, "test_compack_waits_sweep")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_random_compack_stalls(dut):
    """Socket 1 keeps a request open on 160 lines of four crowded sets of home 0 while die outputs stall.

    The local home answers CA-B in 120 cycles, so the proxy entries stay full and each freed entry is
    taken at once. Every die output of both sockets drops its ready for stretches of 8 to 80 cycles,
    the home core works on the same lines, and the sets back-invalidate all the time. The local home
    checks every CA-B ID, and the reference model every grant and the memory at the end.
    """
    rng = random.Random(SEED)
    lines = pressure_lines(home_line, [HOME], SETS, FILTER_SETS, LINES_PER_SET)
    lines[REQUESTER] = []
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=SEED, stall=0.2, gap=0.2, lines=lines,
                            home_latency=RANDOM_LATENCY)
    world = bench.world
    await bench.wait_filter_cleared()
    reuse = IdReuse(bench, HOME)
    ages = TransactionAges(bench, AGE_LIMIT)
    stalls = StallBursts(bench, [(socket, channel) for socket in SOCKETS for channel in
                                 ("req_out", "snp_out", "rsp_out", "dat_out")], random.Random(SEED + 100))
    load = OpenRequests(world, REQUESTER, lines[HOME], random.Random(SEED + 200))
    core = world.dies[HOME].agents
    stats = world.model.stats
    await random_traffic(bench, [load] + core, rng, RANDOM_EDGES, 0.5, "open requests under stalls", report=2000,
                         extra=lambda: f"{load.open_lines()} lines open, {stats['remote_snoop.SnpBackInv']} "
                                       f"back-invalidations; {reuse.report()}")
    stalls.stop()
    bench.info("traffic stopped; draining")
    await finish(bench, "test_random_compack_stalls")
    ages.stop()
    bench.info(f"ages: {ages.report()}")
    bench.info(f"figures: {world.completed()} die requests, {stats['remote_snoop.SnpBackInv']} back-invalidations, "
               f"{stalls.bursts} ready drops; {reuse.report()}")
    if not stats["remote_snoop.SnpBackInv"] or not reuse.reused:
        bench.fail("the traffic sent no back-invalidation or reused no CA-B ID, so the case checked nothing it aims at")
    reuse.stop()
    bench.check("test_random_compack_stalls")


TEST_NAMES = ["test_compack_waits_six_grants", "test_compack_waits_sweep", "test_random_compack_stalls"]
SEEDS = {"test_compack_waits_sweep": (1, 2), "test_random_compack_stalls": (1, 2)}

# One pytest case per cocotb test and seed, each run from the shared 2S build
test_bridge_2s_compack_id = bridge_2s_cases(__name__, TEST_NAMES, seeds=SEEDS)
