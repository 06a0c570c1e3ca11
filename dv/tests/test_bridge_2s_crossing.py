# Two-socket WriteBacks crossing local-home snoops, each arrival order forced

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, die_snoops_of, finish, first, handshakes, home_snoop_answer,  # noqa: E402
                            link_answer, link_headers, modify, new_bench, peer, start_probe, writeback_meets_two_snoops)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, SOCKETS, home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, SNP_RESP, SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, WRITE_DATA, E, I, M  # noqa: E402

SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)
HALF_DELAY = 16


def received(bench, receiver, opcodes, address):
    """(edge, header) of every header of opcodes with address that socket receiver accepted from its link."""
    return [(stamp, header) for stamp, header in bench.watches[1 - receiver].rx_headers
            if header.opcode in opcodes and header.addr == address]


def link_comp(bench, home, txnid):
    return first(link_headers(bench, home, (fl.OP_COMP,)), lambda item: item[1].txnid == txnid)


async def drain_rsp_credits(bench, requester, extra, label):
    """Leave the home with no RSP credit: the requester reads the extra lines and evicts them with its RSP credit
    returns held, so each Evict's Comp uses one."""
    world = bench.world
    bench.info(f"{label}: socket {requester} takes {len(extra)} lines and evicts them with its RSP credit returns "
               f"held, so home {1 - requester} has no RSP credit")
    for line in extra:
        world.agent(requester, line).operate("read_shared", line)
    await bench.wait_until(lambda: world.idle(), 5000, f"{label}: {len(extra)} reads")
    bench.hold_credits(requester, fl.RSP)
    for line in extra:
        world.agent(requester, line).operate("evict", line)
    await bench.wait_until(lambda: world.idle(), 5000, f"{label}: {len(extra)} Evicts")


async def write_back_and_release_compack(bench, requester, victim, back, held, kicks, label):
    """The requester writes the victim back, and its held link CompAck goes on once the WriteBack is at the home.

    Reads of the kick lines make the requester send flits until the CompAck is injected. Returns the
    value written back and the kick lines not used.
    """
    world = bench.world
    agent = world.agent(requester, victim)
    if not agent.store(victim) or not agent.operate("write_back", victim):
        bench.fail(f"{label}: socket {requester} could not store and write back the victim")
    value = agent.data[victim]
    await bench.wait_until(lambda: received(bench, 1 - requester, (fl.OP_WRITE_BACK,), victim << LINE_SHIFT), 1000,
                           f"{label}: WriteBack at the home")
    await bench.cycles(20)
    bench.info(f"{label}: WriteBack at the home; the held CompAck goes on")
    back.inject(held, after=bench.edge_now())
    spare = iter(kicks)
    while back.pending():
        await bench.cycles(2 * bench.half_delay)
        if back.pending():
            line = next(spare)
            world.agent(requester, line).operate("read_shared", line)
    return value, spare


async def return_rsp_credits(bench, requester, spare):
    """Return the RSP credits held from the requester, reading kick lines so that they ride on flits."""
    async def kick():
        line = next(spare)
        bench.world.agent(requester, line).operate("read_shared", line)

    await bench.give_credits(requester, fl.RSP, None, kick)


async def snoop_first_at_home(bench, requester, line, beat_after_snoop):
    """The local-home snoop is in the home bridge's snoop table when the requester's WriteBack arrives there.

    The requester issues its WriteBack as soon as the home bridge takes the snoop, so the WriteBack
    is under way at the requesting bridge before the snoop reaches it. With beat_after_snoop the
    WriteData beat is held at the requester's die until the snoop has arrived. The snoop leaves the
    home bridge's table when its combined answer is offered to the local home, which needs the
    requester's answer, so the WriteBack arrives while the snoop is in the table.
    """
    world = bench.world
    home = peer(requester)
    address = line << LINE_SHIFT
    agent, value = await modify(bench, requester, line)
    core = world.agent(home, line)
    label = (f"snoop first at home {home}, line {line:#x}, WriteData "
             f"{'after the snoop reaches' if beat_after_snoop else 'at once at'} socket {requester}")
    bench.info(f"{label}: home core asks for the line while socket {requester} holds it in M")
    start_probe(bench)
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) > snoops, 1000, f"{label}: home snoop")
    beats = world.env.drivers[(requester, "dat_in")]
    if beat_after_snoop:
        beats.gap = 1.0
    agent.operate("write_back", line)
    if beat_after_snoop:
        await bench.wait_until(lambda: received(bench, requester, SNOOP_OPCODES, address), 1000,
                               f"{label}: snoop at socket {requester}")
        await bench.cycles(20)
        beats.gap = 0.0
    await bench.wait_until(lambda: received(bench, home, (fl.OP_WRITE_BACK,), address), 1000, f"{label}: WriteBack at home")
    await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
    await bench.cycles(8)

    # Arrival order on both sides
    snoop, answer = home_snoop_answer(bench, home, line)
    arrived = received(bench, home, (fl.OP_WRITE_BACK,), address)[0]
    offered = snoop and first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out_valid", "dat_out_valid")
                              and e[3]["opcode"] in (SNP_RESP, SNP_RESP_DATA) and e[3]["txnid"] == snoop[3].txnid)
    remote = received(bench, requester, SNOOP_OPCODES, address)
    accepted = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].op == WRITE_BACK)
    beat = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_in" and e[3].op == WRITE_DATA)
    order = (f"home snoop edge {snoop and snoop[0]}, WriteBack at the home edge {arrived[0]}, WriteBack taken at socket "
             f"{requester} edge {accepted and accepted[0]}, snoop there edge {remote and remote[0][0]}, WriteData "
             f"edge {beat and beat[0]}, home snoop's answer offered edge {offered and offered[0]}")
    bench.info(f"{label}: {order}")
    if (snoop is None or arrived[0] <= snoop[0] or offered is None or offered[0] <= arrived[0] or accepted is None
            or not remote or remote[0][0] <= accepted[0]):
        bench.fail(f"{label}: setup did not give the intended order ({order})")
    if beat_after_snoop and (beat is None or remote and beat[0] <= remote[0][0]):
        bench.fail(f"{label}: setup did not hold the WriteData beat until the snoop arrived ({order})")

    # Outcome at the requesting bridge: answered from the writeback buffer
    if len(remote) != 1:
        bench.fail(f"{label}: expected one snoop to socket {requester} on the link, saw {len(remote)}")
    else:
        sent = first(link_headers(bench, home, SNOOP_OPCODES, address), lambda item: item[1].txnid == remote[0][1].txnid)
        reply = link_answer(bench, requester, remote[0][1], sent[0] if sent else 0)
        if reply is None or reply[1].opcode != fl.OP_SNP_RESP_DATA or not reply[1].dirty or reply[1].state != I:
            bench.fail(f"{label}: expected SnpRespData I dirty from the writeback buffer of socket {requester}, saw "
                       f"{reply[1] if reply else None}")
        elif beat is not None and reply[0] <= beat[0]:
            bench.fail(f"{label}: snoop answered at edge {reply[0]}, not after the WriteData beat at edge {beat[0]}")
    if die_snoops_of(bench, requester, line):
        bench.fail(f"{label}: the die of socket {requester} was snooped although its WriteBack was under way")

    # Outcome at the home bridge: no transaction while the snoop is in the table, then a stale WriteBack
    seen = answer[3] if answer else None
    if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: expected SnpRespData I dirty with the written-back value to the local home, saw {seen}")
    presented = first(bench.events, lambda e: e[1] == home and e[2] == "req_out_valid" and e[3]["addr"] == address)
    if presented is not None:
        bench.fail(f"{label}: the WriteBack was offered to local home {home} at edge {presented[0]}, but it must wait "
                   f"while the snoop is in the table and is stale once the snoop has cleared socket {requester}")
    comp_sent = link_comp(bench, home, arrived[1].txnid)
    if comp_sent is None or offered is not None and comp_sent[0] < offered[0]:
        bench.fail(f"{label}: Comp for the WriteBack left the home at edge {comp_sent and comp_sent[0]}, before the "
                   f"snoop's answer was offered to the local home at edge {offered and offered[0]}")
    comp = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP)
    if comp is None or comp[3].err or comp[3].state != I:
        bench.fail(f"{label}: the stale WriteBack expected Comp I without err, saw {comp[3] if comp else None}")
    if core.data.get(line) != value or world.homes[home].memory.get(line) != value:
        bench.fail(f"{label}: the home core or memory lacks the written-back value")
    bench.info(f"{label}: answer {seen and (seen.op, seen.state, seen.dirty)} at edge {answer and answer[0]}, Comp "
               f"left the home at edge {comp_sent and comp_sent[0]}")
    await bench.operate(home, "evict", line)


async def writeback_first_at_home(bench, requester, line):
    """The WriteBack is presented at the home bridge, then the local home snoops the line before its Comp.

    The local home answers CA-B's WriteBack 200 cycles after its data, so the snoop waits a long
    time in the snoop table.
    """
    world = bench.world
    home = peer(requester)
    address = line << LINE_SHIFT
    agent, value = await modify(bench, requester, line)
    label = f"WriteBack first at home {home}, line {line:#x}, socket {requester}"
    latency = world.homes[home].latency
    world.homes[home].latency = 200
    start_probe(bench)
    presented = handshakes(bench, home, "req_out", WRITE_BACK)
    agent.operate("write_back", line)
    await bench.wait_until(lambda: handshakes(bench, home, "req_out", WRITE_BACK) > presented, 1000, f"{label}: CA-B WriteBack")
    answered = []
    world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered and not agent.busy(line), 3000, f"{label}: snoop answer and Comp")
    world.homes[home].latency = latency
    await bench.cycles(8)

    snoop, answer = home_snoop_answer(bench, home, line)
    taken = first(bench.events, lambda e: e[1] == home and e[2] == "req_out" and e[3].op == WRITE_BACK)
    home_comp = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_in" and e[3].op == COMP)
    seen = answer[3] if answer else None
    bench.info(f"{label}: CA-B WriteBack edge {taken and taken[0]}, snoop edge {snoop and snoop[0]}, local home's Comp "
               f"edge {home_comp and home_comp[0]}, answer {seen and (seen.op, seen.state)} at edge {answer and answer[0]}")
    if snoop is None or taken is None or snoop[0] <= taken[0]:
        bench.fail(f"{label}: setup did not give the intended order")
    if seen is None or seen.op != SNP_RESP or seen.state != I:
        bench.fail(f"{label}: expected SnpResp I to the local home, saw {seen}")
    elif home_comp is None or answer[0] <= home_comp[0]:
        bench.fail(f"{label}: snoop answered at edge {answer[0]}, before the local home's Comp for the WriteBack at edge "
                   f"{home_comp and home_comp[0]}")
    if link_headers(bench, home, SNOOP_OPCODES, address) or die_snoops_of(bench, requester, line):
        bench.fail(f"{label}: socket {requester} was snooped after its WriteBack cleared its presence")
    if len(cab_writebacks_of(bench, home, line)) != 1 or world.homes[home].memory.get(line) != value:
        bench.fail(f"{label}: expected one CA-B WriteBack carrying the stored value")
    comp = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP)
    if comp is None or comp[3].err or comp[3].state != I:
        bench.fail(f"{label}: the WriteBack expected Comp I without err, saw {comp[3] if comp else None}")


def crossing_lines():
    return {home: [home_line(home, 0x2C0 + k) for k in range(4)] for home in SOCKETS}


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_crossing_snoop_first(dut):
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=crossing_lines())
    bench.probing = True
    for requester in SOCKETS:
        await snoop_first_at_home(bench, requester, bench.world.lines[peer(requester)][0], beat_after_snoop=False)
        bench.check(f"snoop first at home {peer(requester)}")
    bench.probing = False
    await finish(bench, "test_crossing_snoop_first")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_crossing_snoop_before_beat(dut):
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=crossing_lines())
    bench.probing = True
    for requester in SOCKETS:
        await snoop_first_at_home(bench, requester, bench.world.lines[peer(requester)][1], beat_after_snoop=True)
        bench.check(f"snoop before the WriteData beat at socket {requester}")
    bench.probing = False
    await finish(bench, "test_crossing_snoop_before_beat")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_crossing_writeback_first(dut):
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=crossing_lines())
    bench.probing = True
    for requester in SOCKETS:
        await writeback_first_at_home(bench, requester, bench.world.lines[peer(requester)][2])
        bench.check(f"WriteBack first at home {peer(requester)}")
    bench.probing = False
    await finish(bench, "test_crossing_writeback_first")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_crossing_two_snoops(dut):
    """The local-home snoop, held for the requester's CompAck, reaches it before its WriteBack leaves.

    The WriteData beat is held at the die until the snoop has arrived, so the WriteBack reaches the
    home after the snoop. The snoop clears the requester, so the back-invalidation that waits for it
    sends the requester nothing.
    """
    lines = {home: [home_line(home, 0x2E5 + FILTER_SETS * k) for k in range(17)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    for requester in SOCKETS:
        aliased = lines[peer(requester)]
        await writeback_meets_two_snoops(bench, requester, aliased[0], aliased[1:16], aliased[16], beat_after_snoop=True)
        bench.check(f"two snoops meeting the WriteBack of socket {requester}")
    bench.probing = False
    await finish(bench, "test_crossing_two_snoops")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_crossing_backinv_after_proxy_answer(dut):
    """The WriteBack reaches the home first and answers the local snoop, then the held back-invalidation goes out.

    Socket 1 reads the victim unique and the home core asks for it, so the local-home snoop waits for
    socket 1's CompAck. Upgrades of the other 15 ways and a 17th read make the victim's
    back-invalidation wait behind that snoop. Socket 1's link CompAck is held in the PHY model until
    its WriteBack has reached the home, so the snoop, woken by the CompAck, is answered from the
    proxy's line buffer and clears socket 1. The home has no RSP credit left, so the WriteBack's Comp
    waits while the back-invalidation may leave. Socket 1 is no longer present, so no data of the
    victim may come back to the local home after the home core has written it.
    """
    requester, home = 1, 0
    members = [home_line(home, 0x3A1 + FILTER_SETS * k) for k in range(17)]
    extra = [home_line(home, 0x800 + k) for k in range(128)]
    kicks = [home_line(home, 0x40 + k) for k in range(40)]
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0,
                            lines={home: members + extra + kicks, requester: []})
    world = bench.world
    victim, fills, newcomer = members[0], members[1:16], members[16]
    address = victim << LINE_SHIFT
    core = world.agent(home, victim)
    label = f"victim {victim:#x}, socket {requester}"

    await drain_rsp_credits(bench, requester, extra, label)
    for line in fills:
        await bench.operate(requester, "read_shared", line)
    # Let the fills' CompAcks cross before the next one is held
    await bench.cycles(4 * bench.half_delay + 20)
    bench.probing = True
    start_probe(bench)

    bench.info(f"{label}: ReadUnique of the victim; its link CompAck is held at the PHY")
    back = FlitEditor(bench, requester)
    back.remove(lambda header: header.opcode == fl.OP_COMP_ACK, after=bench.edge_now())
    world.homes[home].latency = 120
    await bench.operate(requester, "read_unique", victim)
    await bench.wait_until(lambda: not back.pending(), 1000, f"{label}: the link CompAck held at the PHY")
    held = back.watch.removed[-1].encode()
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    core.operate("read_unique", victim)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) > snoops, 2000, f"{label}: home snoop")
    for line in fills:
        world.agent(requester, line).operate("read_unique", line)
    world.agent(requester, newcomer).operate("read_shared", newcomer)
    await bench.cycles(40 + 2 * bench.half_delay)
    value, spare = await write_back_and_release_compack(bench, requester, victim, back, held, kicks, label)

    # Let the home core write the line as soon as it has it
    await bench.wait_until(lambda: not core.busy(victim), 3000, f"{label}: the home core's ReadUnique")
    if core.state.get(victim, I) in (E, M):
        core.store(victim)
        newer = core.data[victim]
    else:
        newer = None
        bench.fail(f"{label}: home core holds the victim in {'ISEM'[core.state.get(victim, I)]} after its ReadUnique")
    bench.info(f"{label}: home core wrote a newer value at edge {bench.edge_now()}")
    # Wait without stopping at the first model fault, so the order of events is reported
    for _ in range(4 * bench.half_delay + 80):
        await RisingEdge(bench.clk)

    snoop, answer = home_snoop_answer(bench, home, victim)
    backinv = [(stamp, header) for stamp, header in link_headers(bench, home, (fl.OP_SNP_BACK_INV,), address)]
    stale = cab_writebacks_of(bench, home, victim)
    seen = answer[3] if answer else None
    bench.info(f"{label}: local snoop answered {seen and (seen.op, seen.dirty)} at edge {answer and answer[0]}, "
               f"SnpBackInv of the victim at edges {[stamp for stamp, _ in backinv]}, CA-B WriteBacks of the victim at "
               f"edges {[event[0] for event in stale]}")
    if seen is None or seen.op != SNP_RESP_DATA or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: setup did not give the proxy-buffer answer, saw {seen}")
    late = [stamp for stamp, _ in backinv if answer is not None and stamp > answer[0]]
    if late:
        bench.fail(f"{label}: SnpBackInv of the victim sent to socket {requester} at edge {late[0]}, after the local "
                   f"snoop's answer at edge {answer[0]} cleared that socket's presence")
    if stale:
        bench.fail(f"{label}: CA-B WriteBack of the victim at edge {stale[0][0]} after its data answered the local snoop; "
                   f"it carries socket {requester}'s old value over the home core's newer one")
    replies = [first(bench.watches[requester].rx_headers, lambda h, header=header: h[1].txnid == header.txnid
                     and h[1].opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA) and h[0] > stamp) for stamp, header in backinv]
    comp = first(bench.watches[home].tx_headers, lambda h: h[1].opcode == fl.OP_COMP)
    bench.info(f"{label}: SnpBackInv answers at the home {[(reply[0], reply[1].opcode, reply[1].dirty) for reply in replies if reply]}, "
               f"first Comp sent by home {home} at edge {comp and comp[0]}")
    bench.check(f"{label}: order of the crossing")

    bench.info(f"{label}: returning the held RSP credits")

    await return_rsp_credits(bench, requester, spare)
    await bench.wait_until(lambda: world.idle(), 5000, f"{label}: all requests to complete")
    if newer is not None:
        await bench.operate(home, "write_back", victim)
        if world.homes[home].memory.get(victim) != newer:
            bench.fail(f"{label}: home memory does not hold the home core's newer value")
    bench.probing = False
    await finish(bench, "test_crossing_backinv_after_proxy_answer")


TEST_NAMES = ["test_crossing_snoop_first", "test_crossing_snoop_before_beat", "test_crossing_writeback_first",
              "test_crossing_two_snoops", "test_crossing_backinv_after_proxy_answer"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_crossing = bridge_2s_cases(__name__, TEST_NAMES)
