# Two-socket WriteBack take against its sender recheck

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, finish, home_snoop_answer, link_headers, modify, new_bench,  # noqa: E402
                            start_probe)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import SNP_RESP_DATA, SNP_UNIQUE, I  # noqa: E402

HALF_DELAY = 2
HOME = 0
REQUESTER = 1
VICTIM_SET = 0x3A0
# Cycles from the newcomer's read to the local snoop, negative when the snoop goes first
OFFSETS = range(-4, 40)


async def take_against_recheck(bench, offset, line, blocker, newcomer):
    """A local-home snoop takes a WriteBack near the cycle a victim choice makes it look its sender up again.

    The home die holds die_req_out_ready low behind a read of blocker, so the WriteBack of line
    waits in the proxy's request pick with its sender found present. The requester then reads
    newcomer, which takes a victim with presence in a full set, and the local home snoops line
    offset cycles after that read. Near one offset the take meets the new sender lookup.
    """
    world = bench.world
    label = f"offset {offset}"
    _, value = await modify(bench, REQUESTER, line)
    start_probe(bench)
    requests = world.env.monitors[(HOME, "req_out")]
    requests.stall = 1.0

    # Queue a read at the stalled output, then the WriteBack behind it
    world.agent(REQUESTER, blocker).operate("read_shared", blocker)
    await bench.cycles(4 * HALF_DELAY + 40)
    world.agent(REQUESTER, line).operate("write_back", line)
    await bench.cycles(4 * HALF_DELAY + 40)
    if cab_writebacks_of(bench, HOME, line):
        bench.fail(f"{label}: setup failed, the WriteBack of {line:#x} left while die_req_out was stalled")

    # Start the victim choice and the snoop the given cycles apart
    answered = []
    home = world.homes[HOME]
    if offset < 0:
        home._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
        await bench.cycles(-offset)
        world.agent(REQUESTER, newcomer).operate("read_shared", newcomer)
    else:
        world.agent(REQUESTER, newcomer).operate("read_shared", newcomer)
        await bench.cycles(offset)
        home._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.cycles(4 * HALF_DELAY + 40)
    requests.stall = 0.0
    await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label}: the snoop answer and every request")

    # Check the victim choice and the answer against the value the requester wrote
    if not link_headers(bench, HOME, (fl.OP_SNP_BACK_INV,)):
        bench.fail(f"{label}: setup failed, the read of {newcomer:#x} back-invalidated no victim")
    _, answer = home_snoop_answer(bench, HOME, line)
    seen = answer[3] if answer else None
    if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: line {line:#x}: expected SnpRespData I dirty with the WriteBack's data, saw {seen}")
    if cab_writebacks_of(bench, HOME, line):
        bench.fail(f"{label}: the taken WriteBack of {line:#x} was presented to the local home")
    bench.info(f"{label}: snoop of {line:#x} answered at edge {answered[0]}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_take_meets_recheck(dut):
    members = [home_line(HOME, VICTIM_SET + FILTER_SETS * k) for k in range(16 + len(OFFSETS))]
    written = [home_line(HOME, 0x500 + k) for k in range(len(OFFSETS))]
    blockers = [home_line(HOME, 0x600 + k) for k in range(len(OFFSETS))]
    lines = {HOME: members + written + blockers, 1 - HOME: []}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines)
    bench.info(f"socket {REQUESTER} reads the 16 lines of set {VICTIM_SET:#x} of home {HOME}")
    for member in members[:16]:
        await bench.operate(REQUESTER, "read_shared", member)
    bench.probing = True

    for step, offset in enumerate(OFFSETS):
        bench.info(f"step {step + 1} of {len(OFFSETS)}: local snoop {offset} cycles after the victim read")
        await take_against_recheck(bench, offset, written[step], blockers[step], members[16 + step])
        bench.check(f"take against recheck, offset {offset}")
    bench.probing = False
    await finish(bench, "test_take_meets_recheck")


TEST_NAMES = ["test_take_meets_recheck"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_take_recheck = bridge_2s_cases(__name__, TEST_NAMES)
