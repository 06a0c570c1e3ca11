# Two-socket back-invalidation victim with a proxy transaction under way

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import cab_writebacks_of, finish, first, link_headers, new_bench, start_probe  # noqa: E402
from test_bridge_2s_wb_given import restore, set_aside  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import EVICT, LINE_SHIFT, READ_SHARED, WRITE_BACK  # noqa: E402

REQUESTER = 1
HOME = 0
HALF_DELAY = 16
WAYS = 16
# Cycles from the 17th ReadShared to the first WriteBack or Evict of the 16 set members, negative when
# that many of them go first. The report's case is 1.
OFFSETS = (-6, -4, -2, -1, 0, 1, 2, 3, 4, 6, 8, 12)


def set_lines(index):
    """Seventeen lines of one filter set homed on HOME, a different set for every offset."""
    base = 0x140 + 3 * index
    return [home_line(HOME, base + FILTER_SETS * way) for way in range(WAYS + 1)]


def short(value):
    """Low 64 bits of a line, enough to tell two values apart in a report."""
    return f"{value & ((1 << 64) - 1):#018x}..."


def world_lines():
    lines = [line for index in range(len(OFFSETS)) for line in set_lines(index)]
    return {HOME: lines, REQUESTER: []}


async def issue(bench, plan):
    """Run (cycle, action) pairs, each action at its cycle counted from now, in list order within a cycle."""
    start = bench.edge_now()
    pending = sorted(plan, key=lambda item: item[0])
    while pending:
        now = bench.edge_now() - start
        while pending and pending[0][0] <= now:
            pending.pop(0)[1]()
        await RisingEdge(bench.clk)
        bench.check("issuing the race")


def race_plan(agent, newcomer, members, op, offset):
    """The 17th ReadShared at cycle max(0, -offset), the members' requests one a cycle from max(0, offset)."""
    read_at = max(0, -offset)
    first_at = max(0, offset)
    plan = [(read_at, lambda: agent.request(READ_SHARED, newcomer))]
    for position, line in enumerate(members):
        plan.append((first_at + position, lambda line=line: agent.request(op, line)))
    return plan


async def fill_set(bench, members, modify):
    world = bench.world
    for line in members:
        world.agent(REQUESTER, line).operate("read_unique", line)
    await bench.wait_until(lambda: world.idle(), 4000, "set members read unique")
    values = {}
    if modify:
        for line in members:
            agent = world.agent(REQUESTER, line)
            if not agent.store(line):
                bench.fail(f"socket {REQUESTER} cannot store line {line:#x}")
            values[line] = agent.data[line]
    # Let the CompAcks reach the home before the race
    await bench.cycles(4 * bench.half_delay + 40)
    return values


def back_invalidated(bench, members):
    return {line: [stamp for stamp, _ in link_headers(bench, HOME, (fl.OP_SNP_BACK_INV,), line << LINE_SHIFT)]
            for line in members}


def evict_comps(bench, members):
    """Edge at which the home bridge sent the Comp for each member's Evict, matched by tracker entry."""
    requests = {header.addr >> LINE_SHIFT: (stamp, header.txnid) for stamp, header in bench.watches[REQUESTER].tx_headers
                if header.opcode == fl.OP_EVICT}
    comps = link_headers(bench, HOME, (fl.OP_COMP,))
    found = {}
    for line in members:
        if line not in requests:
            continue
        sent, entry = requests[line]
        comp = first(comps, lambda item: item[1].txnid == entry, after=sent)
        found[line] = comp[0] if comp else None
    return found


# Case 1: a WriteBack of the victim loses its data
async def writebacks_race(bench, index, offset, lost):
    world = bench.world
    lines = set_lines(index)
    members, newcomer = lines[:WAYS], lines[WAYS]
    label = f"offset {offset}, set {lines[0] % FILTER_SETS:#x}"
    values = await fill_set(bench, members, modify=True)
    start_probe(bench)
    agent = world.agent(REQUESTER, newcomer)
    bench.info(f"{label}: socket {REQUESTER} holds 16 lines of the set in M; ReadShared of a 17th and "
               f"WriteBack of all 16")
    await issue(bench, race_plan(agent, newcomer, members, WRITE_BACK, offset))
    await bench.wait_until(lambda: world.idle(), 4000, f"{label}: requests to complete")
    await bench.cycles(4 * bench.half_delay + 40)

    # Check every member's data at the local home
    memory = world.homes[HOME].memory
    wrong = [line for line in members if memory.get(line) != values[line]]
    victims = {line: stamps for line, stamps in back_invalidated(bench, members).items() if stamps}
    written = {line for line in members if cab_writebacks_of(bench, HOME, line)}
    bench.info(f"{label}: back-invalidated {[hex(line) for line in victims]}, CA-B WriteBacks of "
               f"{len(written)} of 16 members, {len(wrong)} members without their data at the local home")
    for line in wrong:
        lost.setdefault(offset, []).append(line)
        bench.fail(f"{label}: line {line:#x} written back by socket {REQUESTER} but the local home holds "
                   f"{short(memory.get(line, 0))}, not its data {short(values[line])}"
                   f"{' (back-invalidated at edges ' + str(victims[line]) + ')' if line in victims else ''}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_victim_writeback_data(dut):
    """The data of every WriteBack reaches the local home when the 17th line's allocation of a full filter set
    races the WriteBacks of all 16 set members.

    A victim is chosen among the ways that are neither busy nor reserved, so a victim never has an active
    transaction. A member whose WriteBack is active cannot be the victim, and one chosen before its
    WriteBack activates is back-invalidated from the socket's writeback buffer and written back to the
    local home by CA-B. The offset between the ReadShared and the WriteBacks is swept, and every line is
    checked against the golden memory.
    """
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=world_lines())
    bench.probing = True
    lost = {}
    failures = []
    for index, offset in enumerate(OFFSETS):
        try:
            await writebacks_race(bench, index, offset, lost)
        except AssertionError:
            pass
        set_aside(bench, failures, f"offset {offset}")
    bench.info(f"offsets that lost a WriteBack's data: {sorted(lost)}")
    restore(bench, failures, "offsets")
    await finish(bench, "test_victim_writeback_data")


# Case 2: SnpBackInv to a socket that evicted the victim
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_victim_evict_presence(dut):
    """No SnpBackInv goes to a socket whose presence was cleared for the victim after its choice.

    The 17th line's allocation of a full filter set races the Evicts of all 16 set members, with the offset
    swept. The back-invalidation checker (a_back_inv_presence) flags a SnpBackInv sent to a socket that
    was cleared after the victim choice. At the ports, a SnpBackInv of a member sent after the home bridge
    answered that member's Evict breaks the rule, because the Evict was either active at victim choice or
    cleared the socket after it.
    """
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=world_lines())
    world = bench.world
    bench.probing = True
    reached = []
    for index, offset in enumerate(OFFSETS):
        lines = set_lines(index)
        members, newcomer = lines[:WAYS], lines[WAYS]
        label = f"offset {offset}, set {lines[0] % FILTER_SETS:#x}"
        await fill_set(bench, members, modify=False)
        start_probe(bench)
        agent = world.agent(REQUESTER, newcomer)
        bench.info(f"{label}: socket {REQUESTER} holds 16 lines of the set in E; ReadShared of a 17th and Evict "
                   f"of all 16")
        await issue(bench, race_plan(agent, newcomer, members, EVICT, offset))
        await bench.wait_until(lambda: world.idle(), 4000, f"{label}: requests to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Check each back-invalidation of a member against its Evict's Comp
        victims = {line: stamps for line, stamps in back_invalidated(bench, members).items() if stamps}
        comps = evict_comps(bench, members)
        bench.info(f"{label}: back-invalidated {[(hex(line), stamps) for line, stamps in victims.items()]}, Evict "
                   f"Comps sent at {[comps.get(line) for line in victims]}")
        if victims:
            reached.append(offset)
        for line, stamps in victims.items():
            comp = comps.get(line)
            late = [stamp for stamp in stamps if comp is not None and stamp > comp]
            if late:
                bench.fail(f"{label}: SnpBackInv of line {line:#x} sent to socket {REQUESTER} at edge {late[0]}, "
                           f"after the home bridge answered that socket's Evict of it at edge {comp}")
        bench.check(f"{label}")
    bench.info(f"offsets at which an evicting member was back-invalidated: {reached}")
    if not reached:
        bench.fail("no offset back-invalidated an evicting member, so the race was not reached")
    await finish(bench, "test_victim_evict_presence")


TEST_NAMES = ["test_victim_writeback_data", "test_victim_evict_presence"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_victim_active = bridge_2s_cases(__name__, TEST_NAMES)
