# Four-socket order of U and presence writes

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import SNOOP_OPCODES, die_events, name, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP, COMP_DATA, READ_UNIQUE, SNP_RESP, SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, E, I, M, S  # noqa: E402

ANSWERS = (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)
READS = {"read_shared": fl.OP_READ_SHARED, "read_unique": fl.OP_READ_UNIQUE, "clean_unique": fl.OP_CLEAN_UNIQUE}


def link_request(bench, requester, home, line, request):
    """The requester's REQ header for the line on its link to the home, as (edge, header), or None."""
    return first(sent(bench, requester, home, (READS[request],), line), lambda item: True)


def phase_snoops(bench, home, target, line, request):
    """Snoops of the line from the home to target sent after the request left its requester, as (edge, header)."""
    return sent(bench, home, target, SNOOP_OPCODES, line, after=request[0])


def grant_of(bench, socket):
    """The first CompData to the socket's die since the probe started, as an event, or None."""
    return first(die_events(bench, socket, "dat_out", lambda m: m.op == COMP_DATA), lambda event: True)


def local_snoop(bench, home, line, after=0):
    """The first local-home snoop of the line taken by the home bridge after an edge, and its answer event."""
    snoop = first(die_events(bench, home, "snp_in", lambda m: m.line == line, after), lambda event: True)
    if snoop is None:
        return None, None
    answers = die_events(bench, home, "rsp_out", lambda m: m.op == SNP_RESP and m.txnid == snoop[3].txnid, snoop[0]) + \
        die_events(bench, home, "dat_out", lambda m: m.op == SNP_RESP_DATA and m.txnid == snoop[3].txnid, snoop[0])
    return snoop, min(answers, key=lambda event: event[0]) if answers else None


def snooped_after_invalid(bench, home, socket, line):
    """The first edge at which the socket answered a snoop of the line with I, and the snoops sent to it later."""
    answers = sent(bench, socket, home, ANSWERS)
    for stamp, header in sent(bench, home, socket, SNOOP_OPCODES, line):
        answer = first(answers, lambda item: item[1].txnid == header.txnid, stamp)
        if answer is not None and answer[1].state == I:
            later = [(when, h.opcode, h.fwd) for when, h in sent(bench, home, socket, SNOOP_OPCODES, line)
                     if when > answer[0]]
            return answer[0], later
    return None, []


def unique_beside_core(bench, home, line):
    """Remote sockets that hold the line in E or M while the home core holds it."""
    core = bench.world.agent(home, line).state.get(line, I)
    holders = [socket for socket in SOCKETS if socket != home and bench.state_of(socket, line) in (E, M)]
    return holders if holders and core != I else []


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_evict_after_clean_unique(dut):
    """A sharer's Evict that completes after another sharer's CleanUnique is granted leaves U set.

    Home 2. Sockets 1 and 3 hold the line in S (U = 0). Socket 1 sends CleanUnique, and socket 3
    sends Evict 0 to 24 edges later, so the Evict meets socket 1's remote phase or waits behind its
    transaction at the home. Socket 1 is granted E, which writes U = 1, and the Evict writes no U.
    Socket 0's ReadShared, sent 16 edges after the Evict, then finds socket 1 present with U = 1,
    so the decision table asks for one forwarding SnpUnique to socket 1 and a grant of E or M, and
    never for a snoop of socket 3 once it answered I.
    """
    home, owner, evicter, reader = 2, 1, 3, 0
    offsets = list(range(0, 26, 2))
    lines = {home: [home_line(home, 0x500 + k) for k in range(len(offsets))]}
    bench = await protocol_bench(dut, lines=lines)
    world = bench.world
    outcomes = {}

    for offset, line in zip(offsets, lines[home]):
        label = f"line {line:#x}, Evict {offset} edges after the CleanUnique"

        # Share the line on sockets 1 and 3
        await bench.operate(owner, "read_shared", line)
        await bench.operate(evicter, "read_shared", line)
        await bench.cycles(4 * bench.half_delay + 20)
        bench.expect_state(owner, line, (S,))
        bench.expect_state(evicter, line, (S,))
        bench.info(f"{label}: sockets {owner} and {evicter} hold S; socket {owner} CleanUnique, socket {evicter} Evict, "
                   f"socket {reader} ReadShared {offset + 16} edges after the CleanUnique")

        # Issue the three requests
        start_probe(bench)
        world.agent(owner, line).operate("clean_unique", line)
        await bench.cycles(offset)
        world.agent(evicter, line).operate("evict", line)
        await bench.cycles(16)
        world.agent(reader, line).operate("read_shared", line)
        await bench.wait_until(world.idle, 3000, f"{label}: the three requests to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Collect the grants, the Evict's Comp and the snoops of the ReadShared
        unique = link_request(bench, owner, home, line, "clean_unique")
        shared = link_request(bench, reader, home, line, "read_shared")
        owner_data = grant_of(bench, owner)
        reader_data = grant_of(bench, reader)
        evicted = first(die_events(bench, evicter, "rsp_out", lambda m: m.op == COMP), lambda event: True)
        if None in (unique, shared, owner_data, reader_data, evicted):
            bench.fail(f"{label}: a request left no trace (CleanUnique {unique is not None}, ReadShared "
                       f"{shared is not None}, CompData to socket {owner} {owner_data is not None}, to socket {reader} "
                       f"{reader_data is not None}, Comp to socket {evicter} {evicted is not None})")
            bench.check(label)
        to_owner = [(stamp, h) for stamp, h in phase_snoops(bench, home, owner, line, shared)]
        granted = reader_data[3].state
        late_evict = evicted[0] > owner_data[0]
        answered, again = snooped_after_invalid(bench, home, evicter, line)
        outcomes[offset] = (late_evict, [(h.opcode, h.fwd) for _, h in to_owner], name(granted))
        bench.info(f"{label}: socket {owner} granted {name(owner_data[3].state)} at edge {owner_data[0]}, socket "
                   f"{evicter}'s Evict completed at edge {evicted[0]}, socket {reader}'s read snooped socket {owner} "
                   f"with {[(stamp, h.opcode, h.fwd) for stamp, h in to_owner]} and was granted {name(granted)} at "
                   f"edge {reader_data[0]}")

        # Check the read against U = 1
        if owner_data[3].state not in (E, M) or owner_data[0] > reader_data[0]:
            bench.fail(f"{label}: socket {owner}'s CleanUnique must be granted E or M before socket {reader}'s "
                       f"ReadShared, saw {name(owner_data[3].state)} at edge {owner_data[0]} against edge "
                       f"{reader_data[0]}")
        wanted = [(fl.OP_SNP_UNIQUE, 1)]
        if [(h.opcode, h.fwd) for _, h in to_owner] != wanted or granted not in (E, M):
            bench.fail(f"{label}: socket {owner} holds E from its CleanUnique, so U = 1 and socket {reader}'s ReadShared "
                       f"must send it one forwarding SnpUnique and be granted E or M, saw snoops "
                       f"{[(h.opcode, h.fwd) for _, h in to_owner]} and grant {name(granted)}")
        if again:
            bench.fail(f"{label}: socket {evicter} answered I at edge {answered}, which clears its presence, and was "
                       f"snooped again at {again}")
        bench.expect_state(owner, line, (I,))
        bench.check(label)

    # Require the order that the case is about
    reached = [offset for offset, outcome in outcomes.items() if outcome[0]]
    bench.info(f"outcomes per Evict offset (Evict completed after the grant, snoops of socket {owner}, grant): {outcomes}")
    if not reached:
        bench.fail("no step completed the Evict after the CleanUnique's grant, so the case was never reached")
    bench.info(f"the Evict completed after the grant at offsets {reached}")
    await finish(bench, "test_evict_after_clean_unique")


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_release_pending_at_downgrade(dut):
    """A local SnpShared that meets a grant's pending RELEASE leaves U clear for the next remote ReadUnique.

    Home 0, with a local home that answers CA-B in 1 cycle. Socket 3 holds the line in S and sends
    CleanUnique, which runs a home phase alone and is granted E. Socket 1's ReadUnique, sent 6 edges
    later, waits behind it. The home core's ReadShared is issued 0 to 28 edges after the local
    home's CompData to CA-B, so its SnpShared arrives while socket 3's RELEASE can still be pending.
    A remote-phase snoop of socket 3 sent after the local SnpShared was answered must not forward,
    because U = 0 or the local snoop left the table after the decision. Socket 1's read must then run
    a home phase, so that the home core loses its copy before socket 1 holds E.
    """
    home, owner, reader = 0, 3, 1
    offsets = list(range(0, 30, 2))
    lines = {home: [home_line(home, 0x540 + k) for k in range(len(offsets))]}
    bench = await protocol_bench(dut, lines=lines, home_latency=1)
    world = bench.world
    outcomes = {}

    for offset, line in zip(offsets, lines[home]):
        label = f"line {line:#x}, local ReadShared {offset} edges after the CompData to CA-B"
        core = world.agent(home, line)
        await bench.operate(owner, "read_shared", line)
        await bench.cycles(4 * bench.half_delay + 20)
        bench.info(f"{label}: socket {owner} holds S and sends CleanUnique, socket {reader} ReadUnique 6 edges later")

        # Issue the CleanUnique, the ReadUnique and the home core's ReadShared
        start_probe(bench)
        begin = bench.edge_now()
        world.agent(owner, line).operate("clean_unique", line)
        await bench.cycles(6)
        world.agent(reader, line).operate("read_unique", line)
        await bench.wait_until(lambda: die_events(bench, home, "dat_in", lambda m: m.op == COMP_DATA, begin), 2000,
                               f"{label}: the local home's CompData to CA-B")
        await bench.cycles(offset)
        core.operate("read_shared", line)
        await bench.wait_until(world.idle, 3000, f"{label}: every request to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Order the local snoop's answer against the ReadUnique's snoops
        unique = link_request(bench, reader, home, line, "read_unique")
        snoop, answer = local_snoop(bench, home, line, begin)
        owner_data = grant_of(bench, owner)
        reader_data = grant_of(bench, reader)
        if unique is None or owner_data is None or reader_data is None:
            bench.fail(f"{label}: socket {owner}'s CleanUnique or socket {reader}'s ReadUnique left no trace")
            bench.check(label)
        if snoop is None or snoop[3].op != SNP_SHARED or answer is None:
            bench.fail(f"{label}: the home core's ReadShared did not downgrade CA-B with an answered SnpShared")
            bench.check(label)
        to_owner = phase_snoops(bench, home, owner, line, unique)
        downgraded = answer[0]
        phase = [(stamp, h.fwd) for stamp, h in to_owner if h.opcode == fl.OP_SNP_UNIQUE]
        late = [(stamp, fwd) for stamp, fwd in phase if stamp > downgraded]
        quiet = [stamp for stamp, fwd in phase if not fwd]
        cab = die_events(bench, home, "req_out", lambda m: m.line == line and m.op == READ_UNIQUE, quiet[0]) if quiet else []
        outcomes[offset] = (downgraded, phase, len(cab), name(reader_data[3].state))
        bench.info(f"{label}: socket {owner} granted {name(owner_data[3].state)} at edge {owner_data[0]}; local SnpShared "
                   f"taken at edge {snoop[0]}, answered at edge {downgraded}; socket {reader}'s remote phase sent socket "
                   f"{owner} SnpUnique at (edge, fwd) {phase}, {len(cab)} CA-B ReadUnique followed, and socket {reader} was "
                   f"granted {name(reader_data[3].state)} at edge {reader_data[0]}; home core holds "
                   f"{name(core.state.get(line, I))}")

        # Check the remote phase against the downgrade
        if owner_data[3].state not in (E, M):
            bench.fail(f"{label}: socket {owner}'s CleanUnique granted {name(owner_data[3].state)}, E or M expected")
        if len(phase) > 1:
            bench.fail(f"{label}: socket {reader}'s remote phase sent socket {owner} {len(phase)} SnpUnique, one expected")
        forwarded = [item for item in late if item[1]]
        if forwarded:
            bench.fail(f"{label}: the local SnpShared was answered at edge {downgraded}, so U = 0 for socket {reader}'s "
                       f"ReadUnique, and its snoop of socket {owner} must not forward, saw {forwarded}")
        if quiet and not cab:
            bench.fail(f"{label}: socket {reader}'s remote phase snooped socket {owner}, which holds the line clean, without "
                       f"forwarding at edge {quiet[0]}, so a home phase (CA-B ReadUnique) must follow, saw none")
        if reader_data[3].state not in (E, M):
            bench.fail(f"{label}: socket {reader}'s ReadUnique granted {name(reader_data[3].state)}")
        holders = unique_beside_core(bench, home, line)
        if holders:
            bench.fail(f"{label}: sockets {holders} hold the line unique while the home core holds it")
        bench.check(label)

    # Require a remote phase decided after the downgrade
    after = [offset for offset, outcome in outcomes.items() if any(stamp > outcome[0] for stamp, _ in outcome[1])]
    bench.info(f"outcomes per offset (local answer edge, SnpUnique to socket {owner} as (edge, fwd), CA-B ReadUnique "
               f"count, grant): {outcomes}")
    if not after:
        bench.fail(f"no step snooped socket {owner} after the local downgrade, so the case was never reached")
    bench.info(f"socket {owner} was snooped after the downgrade at offsets {after}")
    await finish(bench, "test_release_pending_at_downgrade")


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_local_unique_beside_lookup(dut):
    """A local SnpUnique clears the sharers that answer I while another socket's read is looked up.

    Home 0. Sockets 1 and 3 hold the line in S (U = 0), and the home core sends ReadUnique and then
    writes the line. Socket 2's ReadShared is issued from 12 edges before to 36 edges after the
    core's request, so its lookup, remote phase and filter update meet the local SnpUnique at every
    stage. A socket that answered I is
    not snooped again (it asks for nothing more), so no forwarding SnpShared can reach a cleared
    sharer and no stale copy can go to socket 2. The reference model checks socket 2's data
    against the golden memory, which holds the core's write.
    """
    home, reader = 0, 2
    sharers = (1, 3)
    offsets = list(range(-12, 39, 3))
    lines = {home: [home_line(home, 0x580 + k) for k in range(len(offsets))]}
    bench = await protocol_bench(dut, lines=lines)
    world = bench.world
    outcomes = {}

    for offset, line in zip(offsets, lines[home]):
        label = f"line {line:#x}, socket {reader} ReadShared {offset} edges from the home core's ReadUnique"
        core = world.agent(home, line)
        for sharer in sharers:
            await bench.operate(sharer, "read_shared", line)
        await bench.cycles(4 * bench.half_delay + 20)
        for sharer in sharers:
            bench.expect_state(sharer, line, (S,))
        bench.info(f"{label}: sockets {sharers} hold S")

        # Issue the core's ReadUnique and socket 2's ReadShared
        start_probe(bench)
        begin = bench.edge_now()
        reader_agent = world.agent(reader, line)
        if offset < 0:
            reader_agent.operate("read_shared", line)
            await bench.cycles(-offset)
            core.operate("read_unique", line)
        else:
            core.operate("read_unique", line)
            await bench.cycles(offset)
            reader_agent.operate("read_shared", line)

        # Write the line from the home core once it owns it
        await bench.wait_until(lambda: not core.busy(line), 3000, f"{label}: the home core's ReadUnique")
        written = core.operate("store", line)
        await bench.wait_until(world.idle, 3000, f"{label}: every request to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Check the snoops of the cleared sharers
        snoop, answer = local_snoop(bench, home, line, begin)
        reader_data = grant_of(bench, reader)
        if reader_data is None or snoop is None or answer is None:
            bench.fail(f"{label}: socket {reader}'s ReadShared or the local snoop left no trace")
            bench.check(label)
        if snoop[3].op != SNP_UNIQUE:
            bench.fail(f"{label}: the home core's ReadUnique made local snoop opcode {snoop[3].op}, SnpUnique expected")
        cleared = {}
        for sharer in sharers:
            answered, again = snooped_after_invalid(bench, home, sharer, line)
            cleared[sharer] = answered
            if answered is None:
                bench.fail(f"{label}: socket {sharer} never answered a snoop of the line with I")
            elif again:
                bench.fail(f"{label}: socket {sharer} answered I at edge {answered}, which clears its presence, and "
                           f"was snooped again at {again}")
        outcomes[offset] = (answer[0], cleared, name(reader_data[3].state), written)
        bench.info(f"{label}: local SnpUnique taken at edge {snoop[0]}, answered at edge {answer[0]}; sharers answered "
                   f"I at {cleared}; socket {reader} granted {name(reader_data[3].state)} at edge {reader_data[0]}; "
                   f"home core wrote the line {written} and holds {name(core.state.get(line, I))}")
        holders = unique_beside_core(bench, home, line)
        if holders:
            bench.fail(f"{label}: sockets {holders} hold the line unique while the home core holds it")
        bench.check(label)
    bench.info(f"outcomes per offset (local answer edge, sharers' I answers, grant, core wrote): {outcomes}")
    await finish(bench, "test_local_unique_beside_lookup")


TEST_NAMES = ["test_evict_after_clean_unique", "test_release_pending_at_downgrade", "test_local_unique_beside_lookup"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_presence_order = bridge_4s_cases(__name__, TEST_NAMES)
