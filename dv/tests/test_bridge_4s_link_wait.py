# Four-socket requests beside a link that is not up

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR  # noqa: E402
from tlm.bench4s import LINKS, SOCKETS, Bench4, home_line, link_of, peer_of  # noqa: E402
from tlm.refmodel import COMP_DATA, LINE_SHIFT, S  # noqa: E402

HALF_DELAY = 4
HOME_LATENCY = 20
REQUESTER = 0
LATE_HOME = 3
LATE_LINK = link_of(REQUESTER, LATE_HOME)

# Idle-link budgets of the specification: REQ to its PHY slot 6, remote REQ flit to die REQ valid 8 (4S),
# home CompData to its flit 6, CompData flit to die DAT valid 6, and the PHY loop L
IDLE_ROUND_TRIP = 6 + 8 + 6 + 6 + 2 * HALF_DELAY + HOME_LATENCY
# Twice the idle round trip and 100 edges more, for the allocation and the die channels
COMPLETION_BOUND = 2 * IDLE_ROUND_TRIP + 100
# Four times the 6-edge REQ budget, as the four requests are taken one a cycle
SEND_BOUND = 4 * 6
# Edges to wait for the four reads before the late link is enabled
OBSERVE = 2000


def late_pair(socket, other):
    return {socket, other} == {REQUESTER, LATE_HOME}


def link_mask(socket):
    return sum(1 << link for link in range(LINKS) if not late_pair(socket, peer_of(socket, link)))


async def bring_up_without_late_link(bench, world_options, seed=1):
    """Form every link except the one between REQUESTER and LATE_HOME, which REQUESTER leaves disabled."""
    await bench.system_reset(seed=seed, world_options=world_options)
    bench.info("programming every socket, with LINK_CTRL bit "
               f"{LATE_LINK} of socket {REQUESTER} left clear")
    tasks = [cocotb.start_soon(bench.program(socket, enable=False)) for socket in SOCKETS]
    for task in tasks:
        await task
    bench.address_map.load()
    for socket in SOCKETS:
        mask = link_mask(socket) if socket == REQUESTER else (1 << LINKS) - 1
        await bench.apb[socket].write(CSR["CSR_LINK_CTRL"], mask)
    wanted = {socket: sum(1 << (4 * link) for link in range(LINKS) if not late_pair(socket, peer_of(socket, link)))
              for socket in SOCKETS}
    start = bench.edge_now()
    while True:
        status = {socket: await bench.link_status(socket) for socket in SOCKETS}
        if all(status[socket] & 0x111 == wanted[socket] for socket in SOCKETS):
            break
        if bench.edge_now() - start > 3000:
            bench.fail(f"links not up as planned after 3000 edges, LINK_STATUS {[hex(v) for v in status.values()]}")
        bench.check("bring-up without the late link")
        await bench.cycles(8)
    bench.info(f"five links up {bench.edge_now() - start} edges after LINK_CTRL, socket {REQUESTER} link {LATE_LINK} "
               f"to socket {LATE_HOME} disabled")
    await bench.cycles(4 * bench.half_delay + 60)
    await bench.wait_filter_cleared()


def request_events(bench, line):
    """Edges of one read of REQUESTER: die transfer, link header and die CompData, each None when not seen."""
    address = line << LINE_SHIFT
    taken = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "req_in" and e[3].addr == address)
    home = bench.address_map(line)
    sent = first(bench.watch[(REQUESTER, home)].tx_headers,
                 lambda h: h[1].opcode == fl.OP_READ_SHARED and h[1].addr == address)
    done = taken and first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "dat_out" and e[3].op == COMP_DATA
                           and e[3].txnid == taken[3].txnid)
    return taken and taken[0], sent and sent[0], done and done[0]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_requests_beside_disabled_link(dut):
    """Only the transactions that need a link that is not UP wait for it.

    The rule checked is the specification's "While a link is DISABLED or in INIT, transactions that
    need it wait", read as applying to those transactions alone. Socket 0 reads a line of socket 3
    while its link 2 is disabled, then four lines of sockets 1 and 2. The four must be sent at once
    and complete within COMPLETION_BOUND while the first waits, and the first must complete once
    link 2 is enabled and UP.
    """
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    lines = {home: [home_line(home, 0x40 + k) for k in range(4)] for home in SOCKETS}
    await bring_up_without_late_link(bench, {"lines": lines, "stall": 0.0, "gap": 0.0, "home_latency": HOME_LATENCY})
    world = bench.world
    blocked = lines[LATE_HOME][0]
    others = [lines[home][k] for home in (1, 2) for k in range(2)]
    problems = []

    # Issue the blocked read, then four reads to up links
    start_probe(bench)
    bench.info(f"socket {REQUESTER} ReadShared of line {blocked:#x}, homed on socket {LATE_HOME} behind its disabled "
               f"link {LATE_LINK}")
    world.agent(REQUESTER, blocked).operate("read_shared", blocked)
    await bench.cycles(20)
    bench.info(f"socket {REQUESTER} ReadShared of {[hex(line) for line in others]}, homed on sockets 1 and 2")
    for line in others:
        world.agent(REQUESTER, line).operate("read_shared", line)

    # Wait for the four to complete, within the bound or until the observed wait has passed
    began = bench.edge_now()
    agents = [world.agent(REQUESTER, line) for line in others]
    while any(agent.busy(line) for agent, line in zip(agents, others)) and bench.edge_now() - began < OBSERVE:
        await bench.cycles(1)
    for line in others:
        taken, sent, done = request_events(bench, line)
        wait = None if done is None or taken is None else done - taken
        bench.info(f"line {line:#x} (home {bench.address_map(line)}): taken at edge {taken}, on the link at edge {sent}, "
                   f"CompData at edge {done}, {wait} edges")
        if taken is None:
            problems.append(f"ReadShared of line {line:#x} was not taken on die_req_in")
            continue
        if sent is None or sent - taken > SEND_BOUND:
            problems.append(f"ReadShared of line {line:#x} taken at edge {taken} was "
                            f"{'not sent' if sent is None else f'sent at edge {sent}'} on its UP link, bound {SEND_BOUND} "
                            f"edges")
        if done is None or done - taken > COMPLETION_BOUND:
            problems.append(f"ReadShared of line {line:#x} taken at edge {taken} "
                            f"{'did not complete' if done is None else f'completed at edge {done}'} within "
                            f"{COMPLETION_BOUND} edges")
    taken, sent, done = request_events(bench, blocked)
    if taken is None:
        problems.append(f"ReadShared of line {blocked:#x} was not taken on die_req_in")
    if sent is not None or done is not None:
        problems.append(f"ReadShared of line {blocked:#x} left on the disabled link (edge {sent}) or completed "
                        f"(edge {done}) before the link was enabled")
    bench.info(f"after {bench.edge_now() - began} edges: {len(problems)} problems with the four reads to UP links")

    # Enable the late link and let the blocked read complete
    bench.info(f"enabling socket {REQUESTER} link {LATE_LINK}")
    await bench.apb[REQUESTER].write(CSR["CSR_LINK_CTRL"], (1 << LINKS) - 1)
    start = bench.edge_now()
    while not await bench.link_status(REQUESTER) & (1 << (4 * LATE_LINK)):
        if bench.edge_now() - start > 3000:
            bench.fail(f"socket {REQUESTER} link {LATE_LINK} not up 3000 edges after it was enabled")
        bench.check("late link bring-up")
        await bench.cycles(4)
    up = bench.edge_now()
    bench.info(f"socket {REQUESTER} link {LATE_LINK} up {up - start} edges after it was enabled")
    await bench.wait_until(world.idle, 2000, "every read to complete")
    taken, sent, done = request_events(bench, blocked)
    bench.info(f"line {blocked:#x}: on the link at edge {sent}, CompData at edge {done}")
    if sent is None or sent < start or done is None or done - up > COMPLETION_BOUND:
        problems.append(f"ReadShared of line {blocked:#x}: sent at edge {sent} and completed at edge {done}, expected "
                        f"after link {LATE_LINK} came up at edge {up} and within {COMPLETION_BOUND} edges of it")
    for line in [blocked] + others:
        bench.expect_state(REQUESTER, line, (S,))
        if world.agent(REQUESTER, line).data.get(line) != world.homes[bench.address_map(line)].memory[line]:
            problems.append(f"line {line:#x}: data differs from the golden memory of its home")
    await finish(bench, "test_requests_beside_disabled_link")
    for problem in problems:
        bench.fail(problem)
    bench.check("test_requests_beside_disabled_link")


TEST_NAMES = ["test_requests_beside_disabled_link"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_link_wait = bridge_4s_cases(__name__, TEST_NAMES)
