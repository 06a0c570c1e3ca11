# Two-socket WriteBacks crossing local-home snoops, each arrival order forced

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, die_snoops_of, finish, first, handshakes, home_snoop_answer,  # noqa: E402
                            link_answer, link_headers, modify, new_bench, peer, start_probe, writeback_meets_two_snoops)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, SNP_RESP, SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, WRITE_DATA, I  # noqa: E402

SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)
HALF_DELAY = 16


def received(bench, receiver, opcodes, address):
    """(edge, header) of every header of opcodes with address that socket receiver accepted from its link."""
    return [(stamp, header) for stamp, header in bench.watches[1 - receiver].rx_headers
            if header.opcode in opcodes and header.addr == address]


def link_comp(bench, home, txnid):
    return first(link_headers(bench, home, (fl.OP_COMP,)), lambda item: item[1].txnid == txnid)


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
    home after the snoop and after the back-invalidation that waits for it.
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


TEST_NAMES = ["test_crossing_snoop_first", "test_crossing_snoop_before_beat", "test_crossing_writeback_first",
              "test_crossing_two_snoops"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_crossing = bridge_2s_cases(__name__, TEST_NAMES)
