# Two-socket back-invalidation that waits in the proxy while a local snoop clears its victim's holder

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s_crossing import (drain_rsp_credits, return_rsp_credits,  # noqa: E402
                                     write_back_and_release_compack)
from test_bridge_2s import (cab_writebacks_of, finish, handshakes, home_snoop_answer, link_headers, new_bench,  # noqa: E402
                            start_probe)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.coverage import socket_probe  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import LINE_SHIFT, SNP_RESP_DATA, SNP_UNIQUE, E, I, M  # noqa: E402

HALF_DELAY = 16
SNOOP_ENTRIES = 64
RESERVED = 8
# Checker counters of back-invalidations taken by the snoop engine after a clear of their victim, and of
# those whose request from the proxy already left the cleared socket out
CLEARED_TAKES = "cleared_takes_q"
CLEARED_OFFERS = "cleared_offers_q"


def cleared_probe(bench, home):
    """Count, from the bridge checker of the home socket, back-invalidations taken after a clear of their victim."""
    return socket_probe(bench, home, (CLEARED_TAKES, CLEARED_OFFERS), "the case")


async def backinv_behind_full_table(dut, queued):
    """A back-invalidation that finds the snoop table full misses no presence clear made while it waits.

    Socket 1 reads the victim unique with its link CompAck held, so the home core's ReadUnique
    snoop of the victim waits for that CompAck in the snoop table. Local-home snoops of 55 other
    lines and 8 back-invalidations of another set, all held at socket 1's stalled snoop input, fill
    the other 63 entries. With queued, a ninth back-invalidation of that set then waits in the
    proxy's request register, so the victim's waits behind it in its entry. Upgrades of the
    victim's 15 set mates and a 17th read then choose the victim. Socket 1 writes the victim back,
    and the released CompAck lets the local snoop take that WriteBack from the proxy's line buffer
    and clear socket 1. The home has no RSP credit, so the WriteBack's Comp waits and socket 1's
    writeback buffer still holds the old line when the back-invalidation is taken. The home core
    writes the line and writes it back. No SnpBackInv may reach socket 1 after the snoop's answer,
    and memory must end with the golden value.
    """
    requester, home = 1, 0
    members = [home_line(home, 0x3A1 + FILTER_SETS * k) for k in range(17)]
    others = [home_line(home, 0x2C4 + FILTER_SETS * k) for k in range(16 + RESERVED + int(queued))]
    snooped = [home_line(home, 0x900 + k) for k in range(SNOOP_ENTRIES - RESERVED - 1)]
    extra = [home_line(home, 0x800 + k) for k in range(128)]
    kicks = [home_line(home, 0x40 + k) for k in range(40)]
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0,
                            lines={home: members + others + snooped + extra + kicks, requester: []})
    world = bench.world
    victim, fills, newcomer = members[0], members[1:16], members[16]
    address = victim << LINE_SHIFT
    core = world.agent(home, victim)
    local_home = world.homes[home]
    label = f"victim {victim:#x}, socket {requester}"
    probe = cleared_probe(bench, home)

    await drain_rsp_credits(bench, requester, extra, label)

    bench.info(f"{label}: socket {requester} reads the victim's 15 set mates, 16 lines of set "
               f"{others[0] % FILTER_SETS:#x} and {len(snooped)} lines to be snooped, all shared")
    for line in fills + others[:16] + snooped:
        world.agent(requester, line).operate("read_shared", line)
    await bench.wait_until(lambda: world.idle(), 8000, f"{label}: shared reads")
    # Let the CompAcks cross before the next one is held
    await bench.cycles(4 * bench.half_delay + 20)
    bench.probing = True
    start_probe(bench)

    bench.info(f"{label}: ReadUnique of the victim; its link CompAck is held at the PHY")
    back = FlitEditor(bench, requester)
    back.remove(lambda header: header.opcode == fl.OP_COMP_ACK, after=bench.edge_now())
    local_home.latency = 120
    await bench.operate(requester, "read_unique", victim)
    await bench.wait_until(lambda: not back.pending(), 1000, f"{label}: the link CompAck held at the PHY")
    held = back.watch.removed[-1].encode()
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    core.operate("read_unique", victim)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) > snoops, 2000, f"{label}: home snoop")

    bench.info(f"{label}: socket {requester} stalls its snoop input; home {home} snoops {len(snooped)} more lines")
    world.env.monitors[(requester, "snp_out")].stall = 1.0
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    for line in snooped:
        local_home._snoop_cab(line, SNP_UNIQUE, lambda: None)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) == snoops + len(snooped), 3000,
                           f"{label}: {len(snooped)} local-home snoops taken")

    bench.info(f"{label}: {RESERVED} newcomers to set {others[0] % FILTER_SETS:#x} fill the reserved entries")
    for line in others[16:16 + RESERVED]:
        world.agent(requester, line).operate("read_shared", line)
    await bench.wait_until(lambda: len(link_headers(bench, home, (fl.OP_SNP_BACK_INV,))) == RESERVED, 3000,
                           f"{label}: {RESERVED} SnpBackInv on the link")
    table_full = bench.edge_now()
    if queued:
        bench.info(f"{label}: a ninth newcomer's back-invalidation waits in the proxy's request register")
        world.agent(requester, others[-1]).operate("read_shared", others[-1])
        await bench.cycles(40 + 2 * bench.half_delay)
        if len(link_headers(bench, home, (fl.OP_SNP_BACK_INV,))) != RESERVED:
            bench.fail(f"{label}: the ninth back-invalidation left, so the snoop table was not full")

    bench.info(f"{label}: upgrades of the 15 set mates and a 17th read choose the victim while the table is full")
    for line in fills:
        world.agent(requester, line).operate("read_unique", line)
    world.agent(requester, newcomer).operate("read_shared", newcomer)
    await bench.cycles(40 + 2 * bench.half_delay)
    early = link_headers(bench, home, (fl.OP_SNP_BACK_INV,), address)
    if early:
        bench.fail(f"{label}: SnpBackInv of the victim left at edge {early[0][0]}, so the snoop table was not full")
    value, spare = await write_back_and_release_compack(bench, requester, victim, back, held, kicks, label)

    # Let the home core write the line and write it back as soon as it has it
    await bench.wait_until(lambda: not core.busy(victim), 3000, f"{label}: the home core's ReadUnique")
    newer = None
    if core.state.get(victim, I) in (E, M) and core.store(victim):
        newer = core.data[victim]
        core.operate("write_back", victim)
        bench.info(f"{label}: home core wrote a newer value and wrote it back at edge {bench.edge_now()}")
    else:
        bench.fail(f"{label}: home core holds the victim in {'ISEM'[core.state.get(victim, I)]} after its ReadUnique")
    # Wait without stopping at the first model fault, so the order of events is reported
    for _ in range(4 * bench.half_delay + 120):
        await RisingEdge(bench.clk)

    bench.info(f"{label}: socket {requester} takes its held snoops, which frees the snoop table")
    world.env.monitors[(requester, "snp_out")].stall = 0.0
    for _ in range(8 * bench.half_delay + 400):
        await RisingEdge(bench.clk)

    snoop, answer = home_snoop_answer(bench, home, victim)
    seen = answer[3] if answer else None
    backinv = link_headers(bench, home, (fl.OP_SNP_BACK_INV,), address)
    stale = cab_writebacks_of(bench, home, victim)
    taken = probe.peak[(home, CLEARED_TAKES)]
    offered = probe.peak[(home, CLEARED_OFFERS)]
    bench.info(f"{label}: table full at edge {table_full}, local snoop answered {seen and (seen.op, seen.dirty)} at edge "
               f"{answer and answer[0]}, SnpBackInv of the victim at edges {[stamp for stamp, _ in backinv]}, CA-B "
               f"WriteBacks of the victim at edges {[event[0] for event in stale]}, back-invalidations taken after a "
               f"clear of their victim {taken}, of them offered without the cleared socket {offered}")
    if seen is None or seen.op != SNP_RESP_DATA or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: setup did not give the proxy-buffer answer, saw {seen}")
    if queued and not offered:
        bench.fail(f"{label}: no back-invalidation was offered by the proxy without a socket cleared while it waited in "
                   f"its entry, so the case was not reached or the proxy kept the socket")
    if not queued and taken <= offered:
        bench.fail(f"{label}: no back-invalidation offered before a clear of its victim was taken after it, so the case "
                   f"was not reached")
    late = [stamp for stamp, _ in backinv if answer is not None and stamp > answer[0]]
    if late:
        bench.fail(f"{label}: SnpBackInv of the victim sent to socket {requester} at edge {late[0]}, after the local "
                   f"snoop's answer at edge {answer[0]} cleared that socket's presence")
    if stale:
        bench.fail(f"{label}: CA-B WriteBack of the victim at edge {stale[0][0]} after its data answered the local snoop")

    bench.info(f"{label}: the held RSP credits go back")
    await return_rsp_credits(bench, requester, spare)
    await bench.wait_until(lambda: world.idle(), 8000, f"{label}: all requests to complete")
    golden = world.model.golden.get(victim)
    memory = local_home.memory.get(victim)
    if newer is not None and golden != newer:
        bench.fail(f"{label}: golden memory holds {golden:#x}, not the home core's value {newer:#x}")
    if memory != golden:
        bench.fail(f"{label}: home memory holds {memory:#x} for the victim, the golden memory {golden:#x}")
    bench.check(f"{label}: the victim's data")
    probe.stop()
    bench.probing = False
    return bench


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_backinv_offered_in_proxy(dut):
    """The victim's back-invalidation waits in the proxy's request register while the local snoop clears."""
    bench = await backinv_behind_full_table(dut, queued=False)
    await finish(bench, "test_backinv_offered_in_proxy")


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_backinv_queued_in_proxy(dut):
    """The victim's back-invalidation waits in its proxy entry, behind another one, while the local snoop clears."""
    bench = await backinv_behind_full_table(dut, queued=True)
    await finish(bench, "test_backinv_queued_in_proxy")


TEST_NAMES = ["test_backinv_offered_in_proxy", "test_backinv_queued_in_proxy"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_stale_presence = bridge_2s_cases(__name__, TEST_NAMES)
