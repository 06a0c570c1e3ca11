# Four-socket domain-unique bit after Evicts and local downgrades

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import HOME, die_events, name, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP_ACK, COMP_DATA, SNP_RESP, SNP_RESP_DATA, SNP_SHARED, E, I, M, S  # noqa: E402

SNOOPS = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE)


def read_request(bench, requester, line, opcode):
    """The requester's REQ header for the line on its link to the home, as (edge, header), or None."""
    return first(sent(bench, requester, HOME, (opcode,), line), lambda item: True)


def snoops_for(bench, target, line, request):
    """Remote-phase snoops from the home to target that name the request's tracker entry as forwarding target."""
    return [(stamp, header) for stamp, header in sent(bench, HOME, target, SNOOPS, line, after=request[0])
            if header.fwd and header.dbid == request[1].txnid]


def local_answer(bench, line, after=0):
    """The first local-home snoop of the line at HOME taken after an edge, and the bridge's answer edge."""
    snoop = first(die_events(bench, HOME, "snp_in", lambda m: m.line == line, after), lambda event: True)
    if snoop is None:
        return None, None
    answers = die_events(bench, HOME, "rsp_out", lambda m: m.op == SNP_RESP and m.txnid == snoop[3].txnid, snoop[0]) + \
        die_events(bench, HOME, "dat_out", lambda m: m.op == SNP_RESP_DATA and m.txnid == snoop[3].txnid, snoop[0])
    return snoop, min(answers, key=lambda event: event[0]) if answers else None


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_evict_leaves_unique_bit(dut):
    """An Evict that completes after a unique grant leaves U set.

    U is written on grants and cleared by local downgrades only, so the stale Evict of socket 3,
    which completes after socket 2's ReadUnique was granted E, must leave U = 1. Socket 1's
    ReadShared then finds socket 2 present with U = 1, and the decision table sends socket 2 a
    forwarding SnpUnique and grants socket 1 E or M. The Evict is issued 0 to 24 edges after the
    ReadUnique, one sweep step per line, with the ReadShared 16 edges after the Evict, so that the
    Evict meets the ReadUnique's remote phase at socket 3 and waits behind it at the home.
    """
    reader, owner, evicter = 1, 2, 3
    offsets = list(range(0, 26, 2))
    lines = {HOME: [home_line(HOME, 0x300 + k) for k in range(len(offsets))]}
    bench = await protocol_bench(dut, lines=lines)
    world = bench.world
    outcomes = {}

    for offset, line in zip(offsets, lines[HOME]):
        label = f"line {line:#x}, Evict {offset} edges after the ReadUnique"
        await bench.operate(evicter, "read_shared", line)
        await bench.cycles(4 * bench.half_delay + 20)
        bench.info(f"{label}: socket {evicter} holds S; socket {owner} ReadUnique, socket {evicter} Evict, socket {reader} "
                   f"ReadShared {offset + 16} edges after the ReadUnique")
        start_probe(bench)
        world.agent(owner, line).operate("read_unique", line)
        await bench.cycles(offset)
        world.agent(evicter, line).operate("evict", line)
        await bench.cycles(16)
        world.agent(reader, line).operate("read_shared", line)
        await bench.wait_until(world.idle, 3000, f"{label}: the three requests to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Find both grants and the snoops of the ReadShared
        unique = read_request(bench, owner, line, fl.OP_READ_UNIQUE)
        shared = read_request(bench, reader, line, fl.OP_READ_SHARED)
        owner_data = first(die_events(bench, owner, "dat_out", lambda m: m.op == COMP_DATA), lambda e: True)
        reader_data = first(die_events(bench, reader, "dat_out", lambda m: m.op == COMP_DATA), lambda e: True)
        if None in (unique, shared, owner_data, reader_data):
            bench.fail(f"{label}: a read left no trace (ReadUnique {unique is not None}, ReadShared {shared is not None}, "
                       f"CompData to socket {owner} {owner_data is not None}, to socket {reader} {reader_data is not None})")
            bench.check(label)
        to_owner = snoops_for(bench, owner, line, shared)
        granted = reader_data[3].state
        owner_first = owner_data[0] < reader_data[0]
        outcomes[offset] = (owner_first, [(h.opcode, h.fwd) for _, h in to_owner], name(granted))
        bench.info(f"{label}: socket {owner} granted {name(owner_data[3].state)} at edge {owner_data[0]}, socket {reader}'s "
                   f"read snooped socket {owner} with {[(stamp, h.opcode, h.fwd) for stamp, h in to_owner]} and was "
                   f"granted {name(granted)} at edge {reader_data[0]}")
        if owner_first and owner_data[3].state in (E, M):
            if [h.opcode for _, h in to_owner] != [fl.OP_SNP_UNIQUE] or granted not in (E, M):
                bench.fail(f"{label}: socket {owner} held E from its ReadUnique, so U = 1 and socket {reader}'s ReadShared "
                           f"must send it one forwarding SnpUnique and be granted E or M, saw snoops "
                           f"{[(h.opcode, h.fwd) for _, h in to_owner]} and grant {name(granted)}")
        bench.expect_state(owner, line, (I, S))
        bench.check(label)
    bench.info(f"outcomes per Evict offset (ReadUnique granted first, snoops of socket {owner}, grant): {outcomes}")
    await finish(bench, "test_evict_leaves_unique_bit")


async def downgrade_sweep(dut, test_name, first_line, offsets, home_latency, anchor_name, anchor):
    """Socket 3's ReadUnique and socket 2's ReadShared of one line, then the home core's ReadShared offset edges
    after anchor, once per offset and line."""
    owner, reader = 3, 2
    lines = {HOME: [home_line(HOME, first_line + k) for k in range(len(offsets))]}
    bench = await protocol_bench(dut, lines=lines, home_latency=home_latency)
    world = bench.world
    outcomes = {}

    for offset, line in zip(offsets, lines[HOME]):
        label = f"line {line:#x}, local ReadShared {offset} edges after {anchor_name}"
        core = world.agent(HOME, line)
        bench.info(f"{label}: socket {owner} ReadUnique, socket {reader} ReadShared 6 edges later")
        start_probe(bench)
        begin = bench.edge_now()
        world.agent(owner, line).operate("read_unique", line)
        await bench.cycles(6)
        world.agent(reader, line).operate("read_shared", line)
        await bench.wait_until(lambda: anchor(bench, begin), 2000, f"{label}: {anchor_name}")
        await bench.cycles(offset)
        core.operate("read_shared", line)
        await bench.wait_until(world.idle, 3000, f"{label}: every request to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Order the local snoop's answer against socket 2's remote-phase snoop of socket 3
        shared = read_request(bench, reader, line, fl.OP_READ_SHARED)
        snoop, answer = local_answer(bench, line, begin)
        owner_data = first(die_events(bench, owner, "dat_out", lambda m: m.op == COMP_DATA), lambda e: True)
        reader_data = first(die_events(bench, reader, "dat_out", lambda m: m.op == COMP_DATA), lambda e: True)
        if shared is None or reader_data is None or owner_data is None:
            bench.fail(f"{label}: socket {owner}'s ReadUnique or socket {reader}'s ReadShared left no trace")
            bench.check(label)
        to_owner = snoops_for(bench, owner, line, shared)
        granted = reader_data[3].state
        phase = to_owner[0][0] if to_owner else None
        downgraded = answer[0] if answer else None
        outcomes[offset] = (downgraded, phase, [(h.opcode, h.fwd) for _, h in to_owner], name(granted))
        bench.info(f"{label}: socket {owner} granted {name(owner_data[3].state)}; local snoop "
                   f"{snoop and snoop[3].op} taken at edge {snoop and snoop[0]}, answered at edge {downgraded}; socket "
                   f"{reader}'s read snooped socket {owner} with {[(stamp, h.opcode, h.fwd) for stamp, h in to_owner]} "
                   f"and was granted {name(granted)} at edge {reader_data[0]}; home core holds "
                   f"{name(core.state.get(line, I))}")
        if snoop is None or snoop[3].op != SNP_SHARED or answer is None:
            bench.fail(f"{label}: the home core's ReadShared did not downgrade CA-B with an answered SnpShared")
        elif phase is not None and phase > downgraded:
            late = [h.opcode for stamp, h in to_owner if stamp > downgraded and h.opcode == fl.OP_SNP_UNIQUE]
            if late or granted != S:
                bench.fail(f"{label}: the local SnpShared was answered at edge {downgraded}, so U = 0 when socket "
                           f"{reader}'s remote phase snooped socket {owner} at edge {phase}; a forwarding SnpShared and "
                           f"a grant of S expected, saw {[(h.opcode, h.fwd) for _, h in to_owner]} and {name(granted)}")
        holders = [socket for socket in SOCKETS if socket != HOME and bench.state_of(socket, line) in (E, M)]
        if holders and core.state.get(line, I) != I:
            bench.fail(f"{label}: sockets {holders} hold the line unique while the home core holds it")
        bench.check(label)
    bench.info(f"outcomes per offset (local answer edge, remote snoop edge, snoops, grant): {outcomes}")
    await finish(bench, test_name)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_downgrade_before_release(dut):
    """A local downgrade that follows a unique grant leaves U clear for the next remote read.

    U is cleared by a snoop from the local home and written only by grants, so once the local
    SnpShared has downgraded socket 3 to S, socket 2's ReadShared, which waited behind socket 3's
    ReadUnique, must send socket 3 a forwarding SnpShared and be granted S. When socket 2's remote
    phase starts before the local snoop is answered, the snoop waits for it and SnpUnique is
    right. The home core's ReadShared is issued 0 to 39 edges after the bridge's CA-B CompAck, so
    the local snoop meets the end of socket 3's proxy transaction at every point.
    """
    await downgrade_sweep(dut, "test_downgrade_before_release", 0x380, list(range(0, 40, 3)), 10, "the CA-B CompAck",
                          lambda bench, begin: die_events(bench, HOME, "rsp_out", lambda m: m.op == COMP_ACK, begin))


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_downgrade_at_compack(dut):
    """As test_downgrade_before_release, with the local SnpShared right behind the CA-B CompAck.

    The local home answers in 1 cycle, and the home core's ReadShared is issued 0 to 28 edges after
    the local home's CompData to CA-B, so from the first steps on it waits at the local home for
    the CA-B CompAck and its SnpShared follows that CompAck by a cycle or two.
    """
    await downgrade_sweep(dut, "test_downgrade_at_compack", 0x3C0, list(range(0, 30, 2)), 1, "the CompData to CA-B",
                          lambda bench, begin: die_events(bench, HOME, "dat_in", lambda m: m.op == COMP_DATA, begin))


TEST_NAMES = ["test_evict_leaves_unique_bit", "test_downgrade_before_release", "test_downgrade_at_compack"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_u_bit = bridge_4s_cases(__name__, TEST_NAMES)
