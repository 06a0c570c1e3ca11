# Four-socket back-invalidation victim with an active read

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import HOME, cab_reads, die_events, modify, name, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS  # noqa: E402
from tlm.bench4s import home_line  # noqa: E402
from tlm.refmodel import COMP_DATA, WRITE_BACK, WRITE_DATA, E, I, M  # noqa: E402

OWNER, FILLER, REQUESTER = 1, 2, 3
FIRST_SET = 0x5C0
# Edges from the ReadUnique of V to the read of the 17th line, negative when that read goes first
OFFSETS = list(range(-10, 42, 2))


def set_members(index):
    return [home_line(HOME, index + FILTER_SETS * k) for k in range(17)]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_read_of_dirty_victim(dut):
    """A read of a dirty back-invalidation victim reaches the local home only after the victim's WriteBack.

    The specification chooses a victim among the ways that are neither busy nor reserved, so a
    victim never has an active transaction, and a remote request for a line under
    back-invalidation waits until the back-invalidation ends and then allocates again. Socket 1
    holds V in M, the oldest line of a full set whose other 15 lines socket 2 holds in S. Socket
    3 reads V unique, and socket 2 reads a 17th line of the set, from 10 edges before to 40 edges
    after, one sweep step per set. At every offset socket 3 must get V's dirty value, and when V
    is the victim no CA-B read of V may reach the local home before V's CA-B WriteBack.
    """
    lines = {HOME: [line for step in range(len(OFFSETS)) for line in set_members(FIRST_SET + step)]}
    bench = await protocol_bench(dut, lines=lines)
    world = bench.world
    outcomes = {}

    for step, offset in enumerate(OFFSETS):
        members = set_members(FIRST_SET + step)
        victim, fills, newcomer = members[0], members[1:16], members[16]
        label = f"set {(FIRST_SET + step) % FILTER_SETS:#x}, 17th read {offset} edges after the ReadUnique of V"

        # Fill the set, V first so that it is the oldest way
        value = await modify(bench, OWNER, victim)
        for line in fills:
            world.agent(FILLER, line).operate("read_shared", line)
        await bench.wait_until(world.idle, 3000, f"{label}: the 15 fills")
        await bench.cycles(4 * bench.half_delay + 40)

        # Race the ReadUnique of V against the read that fills the 17th way
        bench.info(f"{label}: socket {OWNER} holds V {victim:#x} in M; socket {REQUESTER} ReadUnique of V and socket "
                   f"{FILLER} ReadShared of {newcomer:#x}")
        start_probe(bench)
        order = [(0, REQUESTER, "read_unique", victim), (offset, FILLER, "read_shared", newcomer)]
        order.sort(key=lambda item: item[0])
        elapsed = order[0][0]
        for at, socket, operation, line in order:
            await bench.cycles(at - elapsed)
            elapsed = at
            world.agent(socket, line).operate(operation, line)
        await bench.wait_until(world.idle, 4000, f"{label}: both reads to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Find V's back-invalidation, its WriteBack and the reads of V at the local home
        backinv = first(sent(bench, HOME, OWNER, (fl.OP_SNP_BACK_INV,), victim), lambda item: True)
        writeback = first(die_events(bench, HOME, "req_out", lambda m: m.op == WRITE_BACK and m.line == victim),
                          lambda event: True)
        written = writeback and first(die_events(bench, HOME, "dat_out", lambda m: m.op == WRITE_DATA
                                                 and m.txnid == writeback[3].txnid), lambda event: True)
        reads = cab_reads(bench, HOME, victim)
        data = first(die_events(bench, REQUESTER, "dat_out", lambda m: m.op == COMP_DATA), lambda event: True)
        outcome = "victim" if backinv else "kept"
        outcomes[offset] = outcome
        bench.info(f"{label}: SnpBackInv of V at edge {backinv and backinv[0]}, CA-B WriteBack of V at edge "
                   f"{writeback and writeback[0]} with its data at edge {written and written[0]}, CA-B reads of V at "
                   f"edges {[event[0] for event in reads]}, socket {REQUESTER} granted "
                   f"{data and name(data[3].state)} at edge {data and data[0]}")

        # Check the order at the local home and the value socket 3 received
        if backinv and writeback is None:
            bench.fail(f"{label}: V was back-invalidated while socket {OWNER} held it in M, and no CA-B WriteBack of V "
                       f"followed")
        early = [event[0] for event in reads if written is None or event[0] < written[0]]
        if writeback is not None and early:
            bench.fail(f"{label}: CA-B read of V presented at edge {early[0]}, before V's CA-B WriteBack data at edge "
                       f"{written and written[0]}")
        holder = world.agent(REQUESTER, victim)
        if holder.state.get(victim, I) not in (E, M) or holder.data.get(victim) != value:
            bench.fail(f"{label}: socket {REQUESTER} holds V in {name(holder.state.get(victim, I))} "
                       f"{'with' if holder.data.get(victim) == value else 'without'} socket {OWNER}'s value, E or M with "
                       f"it expected")
        bench.expect_state(OWNER, victim, (I,))
        bench.check(label)
    bench.info(f"V chosen as the victim per offset: {outcomes}")
    if "victim" not in outcomes.values():
        bench.fail("V was never the victim of the 17th read, so the case was not reached")
    await finish(bench, "test_read_of_dirty_victim")


TEST_NAMES = ["test_read_of_dirty_victim"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_victim_active = bridge_4s_cases(
    __name__,
    TEST_NAMES,
    known_failures={
        "test_read_of_dirty_victim": "with socket 2's 17th read 4 edges ahead of socket 3's ReadUnique of V, which "
        "socket 1 holds in M, the ReadUnique is presented to the local home before the back-invalidation of V has "
        "written V back, so the local home returns the stale value",
    },
)
