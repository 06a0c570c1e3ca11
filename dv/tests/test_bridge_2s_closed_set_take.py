# Two-socket WriteBack held on a closed filter set and taken by a local snoop

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, die_snoops_of, finish, first, home_snoop_answer, link_headers,  # noqa: E402
                            modify, new_bench, start_probe)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import set_lines  # noqa: E402
from tlm.coverage import socket_probe  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, SNP_RESP, SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, I  # noqa: E402

HOME, REQUESTER = 0, 1
HALF_DELAY = 2
HOME_LATENCY = 20
SET_INDEX = 0x2E9
WAYS = 16
# Reads of new lines of the full set sent just ahead of the WriteBack, so their allocations refuse each other
BURST = 4
# Cycles from the reads' issue to the WriteBack's, so that it reaches activation once the set has closed
WRITEBACK_DELAY = 8
# Cycles from the WriteBack's die_req_in transfer to the local home's snoop, which die_snp_in takes one edge later
OFFSETS = range(0, 40)
# Home side, remote REQ flit to die REQ valid (2S), by which the request has reached the proxy
ARRIVAL_BOUND = 6
HOLDS = ("ent_set_wait", "set_wake")


def hold_probe(bench):
    """Count the home proxy's cycles with a request held on a closed set and with a set opening that wakes one."""
    return socket_probe(bench, HOME, HOLDS, "the closed set")


async def held_writeback_taken(dut, offset):
    """A WriteBack held on a closed set meets a local-home snoop of its line offset cycles after its transfer.

    The requester fills one set with 15 shared lines and then takes line L unique and modifies it, so
    L is the set's newest way. It then sends ReadShareds of BURST new lines of the set back to back,
    and the WriteBack of L WRITEBACK_DELAY cycles later. The reads need victims in the full set while
    the others are still in the proxy's input and activation stages, so their allocations are answered
    RETRY and the set closes, and the WriteBack reaches activation while it is closed and is held
    until it opens. The local home snoops L offset cycles after the WriteBack's die_req_in transfer.
    Near one offset the snoop takes the held WriteBack and its entry is freed in the cycle the set
    opens.

    Whatever the offset, the snoop is answered with the WriteBack's data and the WriteBack gets Comp I.
    Either the snoop met the WriteBack unpresented (SnpRespData I dirty with its data, and no CA-B
    WriteBack of L), or the WriteBack was presented first (one CA-B WriteBack of L with the data,
    and SnpResp I after the local home's Comp for it). A snoop that arrives once the WriteBack has
    reached the proxy sends nothing to the requester, and one that arrives earlier may snoop it.
    """
    members = set_lines(HOME, SET_INDEX, WAYS + BURST)
    fills, line, newcomers = members[:WAYS - 1], members[WAYS - 1], members[WAYS:]
    lines = {HOME: members, REQUESTER: []}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, home_latency=HOME_LATENCY, lines=lines)
    world = bench.world
    label = f"offset {offset}"
    await bench.wait_filter_cleared()

    # Fill the set, with the line to be written back taken last
    bench.info(f"socket {REQUESTER} fills set {SET_INDEX:#x} of home {HOME} and modifies line {line:#x} last")
    for fill in fills:
        world.agent(REQUESTER, fill).operate("read_shared", fill)
    await bench.wait_until(world.idle, 3000, "the reads that fill the set")
    agent, value = await modify(bench, REQUESTER, line)
    await bench.cycles(4 * HALF_DELAY + 40)

    # Send the reads and the WriteBack back to back, then snoop the line
    start_probe(bench)
    bench.probing = True
    probe = hold_probe(bench)
    for newcomer in newcomers:
        world.agent(REQUESTER, newcomer).operate("read_shared", newcomer)
    await bench.cycles(WRITEBACK_DELAY)
    agent.operate("write_back", line)
    writeback = lambda: first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "req_in"  # noqa: E731
                              and e[3].op == WRITE_BACK and e[3].line == line)
    await bench.wait_until(writeback, 200, f"{label}: the WriteBack of {line:#x} at die_req_in")
    sent = writeback()[0]
    await bench.cycles(max(0, sent + offset - bench.edge_now()))
    answered = []
    world.homes[HOME]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label}: the snoop answer and every request")
    await bench.cycles(8)
    probe.stop()

    # Find the snoop, its answer, the WriteBack's arrival and completion
    snoop, answer = home_snoop_answer(bench, HOME, line)
    arrival = first(bench.watches[REQUESTER].rx_headers, lambda h: h[1].opcode == fl.OP_WRITE_BACK
                    and h[1].addr >> LINE_SHIFT == line)
    comp = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "rsp_out" and e[3].op == COMP
                 and e[3].txnid == writeback()[3].txnid)
    presented = cab_writebacks_of(bench, HOME, line)
    held = probe.cycles[(HOME, "ent_set_wait")]
    opened = probe.first.get((HOME, "set_wake"))
    bench.info(f"{label}: WriteBack sent at edge {sent}, at the home PHY at edge {arrival and arrival[0]}, snoop "
               f"taken at edge {snoop and snoop[0]} ({snoop and snoop[0] - sent} after the WriteBack), answered at "
               f"edge {answer and answer[0]}, WriteBack Comp at edge {comp and comp[0]}; {len(presented)} CA-B "
               f"WriteBacks of the line; requests held on a closed set for {held} cycles, first wake at edge "
               f"{opened} ({opened and opened - sent} after the WriteBack)")

    # Check the setup: a full set that closed, with the line never chosen as a victim
    victims = [header.addr >> LINE_SHIFT for _, header in link_headers(bench, HOME, (fl.OP_SNP_BACK_INV,))]
    if not victims:
        bench.fail(f"{label}: setup failed, no read of the burst back-invalidated a victim, so the set was not full")
    if line in victims:
        bench.fail(f"{label}: setup failed, line {line:#x} was chosen as a victim before its WriteBack")
    if not held:
        bench.fail(f"{label}: setup failed, no request was held on a closed set")

    # Check the answer and the WriteBack's completion
    seen = answer[3] if answer else None
    if presented:
        cab_comp = first(bench.events, lambda e: e[1] == HOME and e[2] == "rsp_in" and e[3].op == COMP
                         and e[3].txnid == presented[0][3].txnid)
        if len(presented) != 1 or seen is None or (seen.op, seen.state) != (SNP_RESP, I):
            bench.fail(f"{label}: the WriteBack was presented {len(presented)} times, so the snoop must be answered "
                       f"SnpResp I, saw {seen}")
        elif cab_comp is None or answer[0] <= cab_comp[0]:
            bench.fail(f"{label}: the snoop was answered at edge {answer[0]}, not after the local home's Comp for the "
                       f"presented WriteBack at edge {cab_comp and cab_comp[0]}")
    elif seen is None or (seen.op, seen.state, seen.dirty, seen.data) != (SNP_RESP_DATA, I, 1, value):
        bench.fail(f"{label}: the WriteBack was never presented, so the snoop must be answered SnpRespData I dirty "
                   f"with its data {value:#x}, saw {seen}")
    if world.homes[HOME].memory.get(line) != value:
        bench.fail(f"{label}: the memory of home {HOME} does not hold the WriteBack's data for line {line:#x}")
    if comp is None or comp[3].state != I or comp[3].err:
        bench.fail(f"{label}: the WriteBack of {line:#x} expected Comp I without err, saw {comp and comp[3]}")
    if snoop and arrival and snoop[0] >= arrival[0] + ARRIVAL_BOUND and die_snoops_of(bench, REQUESTER, line):
        bench.fail(f"{label}: socket {REQUESTER} was snooped for {line:#x} although its WriteBack reached the home "
                   f"at edge {arrival[0]}, before the snoop at edge {snoop[0]}")
    bench.probing = False
    await finish(bench, f"held WriteBack taken, {label}")


def offset_case(offset):
    async def case(dut):
        await held_writeback_taken(dut, offset)

    case.__name__ = case.__qualname__ = f"test_held_writeback_taken_at_{offset}"
    return cocotb.test(timeout_time=4, timeout_unit="ms")(case)


# One cocotb test per offset, so a checker that stops the simulation ends only its own
for _offset in OFFSETS:
    globals()[f"test_held_writeback_taken_at_{_offset}"] = offset_case(_offset)

TEST_NAMES = [f"test_held_writeback_taken_at_{offset}" for offset in OFFSETS]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_closed_set_take = bridge_2s_cases(__name__, TEST_NAMES)
