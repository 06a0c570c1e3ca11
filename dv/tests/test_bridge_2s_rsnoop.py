# Two-socket remote snoops against pending requests

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, die_snoops_of, finish, first, handshakes, home_snoop_answer,  # noqa: E402
                            link_answer, link_headers, modify, new_bench, peer, start_probe)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import SOCKETS  # noqa: E402
from tlm.refmodel import (COMP, COMP_ACK, COMP_DATA, LINE_SHIFT, SNP_NAMES, SNP_RESP, SNP_RESP_DATA,  # noqa: E402
                          SNP_SHARED, SNP_UNIQUE, WRITE_DATA, E, I, M)

SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)


def snoops_to(bench, requester, line):
    """Snoops of line sent over the link to requester, as (edge, header)."""
    return link_headers(bench, peer(requester), SNOOP_OPCODES, line << LINE_SHIFT)


def arrival(bench, requester, header):
    """Edge at which a snoop header reached the requester's PHY input."""
    found = first(bench.watches[peer(requester)].rx_headers, lambda h: h[1].opcode == header.opcode
                  and h[1].txnid == header.txnid and h[1].addr == header.addr)
    return found[0] if found else None


async def home_snoop_started(bench, home, before, limit=2000, what="home snoop"):
    total = lambda: sum(handshakes(bench, home, "snp_in", op) for op in SNP_NAMES)  # noqa: E731
    await bench.wait_until(lambda: total() > before, limit, what)


def home_snoops_total(bench, home):
    return sum(handshakes(bench, home, "snp_in", op) for op in SNP_NAMES)


# Read with no response yet
async def read_meets_snoop(bench, requester, line, request):
    world = bench.world
    home = peer(requester)
    agent = world.agent(requester, line)
    core = world.agent(home, line)
    label = f"{request} of line {line:#x} by socket {requester}"
    await bench.operate(requester, "read_shared", line)
    start_probe(bench)
    bench.info(f"{label}: socket {requester} holds S; home core takes the line, then the request is issued")
    before = home_snoops_total(bench, home)
    core.operate("read_unique", line)
    await home_snoop_started(bench, home, before, what=f"{label}: home snoop")
    agent.operate(request, line)
    await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
    await bench.cycles(4 * bench.half_delay + 20)

    request_in = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].line == line)
    remote = snoops_to(bench, requester, line)
    die = die_snoops_of(bench, requester, line)
    data = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_out" and e[3].op == COMP_DATA
                 and request_in is not None and e[3].txnid == request_in[3].txnid)
    reached = arrival(bench, requester, remote[0][1]) if remote else None
    bench.info(f"{label}: request taken at edge {request_in and request_in[0]}, snoop at the requester's PHY edge "
               f"{reached}, die snoop edge {die[0][0] if die else None}, CompData edge {data and data[0]}")
    if request_in is None or reached is None or request_in[0] >= reached:
        bench.fail(f"{label}: setup did not put the request in the tracker before the snoop arrived "
                   f"(request edge {request_in and request_in[0]}, snoop arrival {reached})")
        return
    if len(die) != 1 or die[0][3].op != SNP_UNIQUE:
        bench.fail(f"{label}: expected exactly one SnpUnique at the die of socket {requester}, saw {[e[3] for e in die]}")
        return
    if data is None or die[0][0] >= data[0]:
        bench.fail(f"{label}: the snoop reached the die at edge {die[0][0]}, not before the request's CompData "
                   f"(edge {data and data[0]}), so it did not go to the die at once")
    answer = first(bench.events, lambda e: e[1] == requester and e[2] in ("rsp_in", "dat_in")
                   and e[3].op in (SNP_RESP, SNP_RESP_DATA) and e[3].txnid == die[0][3].txnid)
    reply = link_answer(bench, requester, remote[0][1], remote[0][0])
    if answer is None or reply is None or reply[1].state != I or reply[1].dirty or answer[3].state != I:
        bench.fail(f"{label}: expected the die's clean answer with state I to reach the home, saw die "
                   f"{answer and answer[3]}, link {reply and reply[1]}")
    if data is not None and (data[3].state not in (E, M) or data[3].data != world.model.golden.get(line)):
        bench.fail(f"{label}: expected CompData E or M with the latest value after the snoop, saw {data[3]}")
    bench.expect_state(requester, line, (E, M))
    await bench.operate(requester, "evict", line)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_snoop_vs_read_no_response(dut):
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        await read_meets_snoop(bench, requester, world.lines[home][0], "read_unique")
        bench.check(f"ReadUnique of socket {requester}")
    bench.probing = False
    await finish(bench, "test_snoop_vs_read_no_response")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_clean_unique_after_snoop(dut):
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        await read_meets_snoop(bench, requester, world.lines[home][1], "clean_unique")
        bench.check(f"CleanUnique of socket {requester}")
    bench.probing = False
    await finish(bench, "test_clean_unique_after_snoop")


# Read complete and waiting for the die CompAck
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_snoop_vs_read_unacked(dut):
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        for index, grab in ((2, "read_shared"), (3, "read_unique")):
            line = world.lines[home][index]
            agent = world.agent(requester, line)
            core = world.agent(home, line)
            label = f"{grab} of line {line:#x} by socket {requester}"
            start_probe(bench)
            acks = world.env.drivers[(requester, "rsp_in")]
            acks.gap = 1.0
            bench.info(f"{label}: die CompAck held; home core asks for the line")
            agent.operate(grab, line)
            await bench.wait_until(lambda: not agent.busy(line), 2000, f"{label}: CompData")
            before = home_snoops_total(bench, home)
            core.operate("read_unique", line)
            await home_snoop_started(bench, home, before, what=f"{label}: home snoop")
            await bench.cycles(8 * bench.half_delay)
            release = bench.edge_now()
            acks.gap = 0.0
            await bench.wait_until(lambda: not core.busy(line), 2000, f"{label}: home core read")
            await bench.cycles(8)
            ack = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_in" and e[3].op == COMP_ACK)
            die = die_snoops_of(bench, requester, line)
            bench.info(f"{label}: CompAck released at edge {release}, taken at edge {ack and ack[0]}, die snoop at edge "
                       f"{die[0][0] if die else None}")
            if ack is None or not die:
                bench.fail(f"{label}: expected the CompAck and then one die snoop, saw CompAck {ack}, snoops {die}")
            elif ack[0] < release or die[0][0] <= ack[0]:
                bench.fail(f"{label}: the snoop reached the die at edge {die[0][0]}, before its CompAck was taken at "
                           f"edge {ack[0]} (held until edge {release})")
            bench.expect_state(requester, line, (I,))
            if core.data.get(line) != world.model.golden.get(line):
                bench.fail(f"{label}: home core read a stale value")
            await bench.operate(home, "evict", line)
    bench.probing = False
    await finish(bench, "test_snoop_vs_read_unacked")


# WriteBack and Evict in flight
async def writeback_meets_snoop(bench, requester, line, op, hold_beat):
    world = bench.world
    home = peer(requester)
    agent, value = await modify(bench, requester, line)
    core = world.agent(home, line)
    label = (f"{SNP_NAMES[op]} meets WriteBack of line {line:#x} from socket {requester}, "
             f"{'before' if hold_beat else 'after'} its WriteData beat")
    start_probe(bench)
    bench.info(f"{label}: home core asks for the line, then the WriteBack is issued")
    before = home_snoops_total(bench, home)
    core.operate("read_shared" if op == SNP_SHARED else "read_unique", line)
    await home_snoop_started(bench, home, before, what=f"{label}: home snoop")
    beats = world.env.drivers[(requester, "dat_in")]
    if hold_beat:
        beats.gap = 1.0
    agent.operate("write_back", line)
    if hold_beat:
        await bench.cycles(6 * bench.half_delay)
        beats.gap = 0.0
    await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
    await bench.cycles(4 * bench.half_delay + 20)

    remote = snoops_to(bench, requester, line)
    if len(remote) != 1:
        bench.fail(f"{label}: expected one snoop to socket {requester} on the link, saw {len(remote)}")
        return
    stamp, header = remote[0]
    reached = arrival(bench, requester, header)
    request_in = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].line == line)
    beat = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_in" and e[3].op == WRITE_DATA)
    reply = link_answer(bench, requester, header, stamp)
    if request_in is None or reached is None or request_in[0] >= reached:
        bench.fail(f"{label}: setup did not put the WriteBack in the tracker before the snoop arrived")
    if hold_beat and (beat is None or reached is None or beat[0] <= reached):
        bench.fail(f"{label}: setup did not hold the WriteData beat past the snoop's arrival")
    bench.info(f"{label}: snoop arrived edge {reached}, beat edge {beat and beat[0]}, answer "
               f"{reply and (reply[1].opcode, reply[1].state, reply[1].dirty)} at edge {reply and reply[0]}")
    if reply is None or reply[1].opcode != fl.OP_SNP_RESP_DATA or reply[1].state != I or not reply[1].dirty:
        bench.fail(f"{label}: expected SnpRespData I dirty from the writeback buffer, saw {reply and reply[1]}")
    elif beat is not None and reply[0] <= beat[0]:
        bench.fail(f"{label}: answered at edge {reply[0]}, before the WriteData beat was taken at edge {beat[0]}")
    if die_snoops_of(bench, requester, line):
        bench.fail(f"{label}: the die was snooped although its WriteBack was in flight")
    if cab_writebacks_of(bench, home, line):
        bench.fail(f"{label}: the stale WriteBack was presented to the local home")
    comp = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP)
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
    _, answer = home_snoop_answer(bench, home, line)
    if answer is None or answer[3].op != SNP_RESP_DATA or not answer[3].dirty or answer[3].data != value:
        bench.fail(f"{label}: the local home expected SnpRespData dirty with the written-back value, saw {answer and answer[3]}")
    if world.homes[home].memory.get(line) != value or core.data.get(line) != value:
        bench.fail(f"{label}: the home's memory or core lacks the written-back value")
    await bench.operate(home, "evict", line)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_snoop_vs_writeback(dut):
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        cases = ((SNP_SHARED, False), (SNP_SHARED, True), (SNP_UNIQUE, False), (SNP_UNIQUE, True))
        for index, (op, hold_beat) in enumerate(cases):
            await writeback_meets_snoop(bench, requester, world.lines[home][index], op, hold_beat)
            bench.check(f"WriteBack case {index} of socket {requester}")
    bench.probing = False
    await finish(bench, "test_snoop_vs_writeback")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_snoop_vs_evict(dut):
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        for index, grab in ((4, "read_shared"), (5, "read_unique")):
            line = world.lines[home][index]
            agent = await bench.operate(requester, grab, line)
            core = world.agent(home, line)
            label = f"Evict of line {line:#x} held in {'ISEM'[agent.state.get(line, I)]} by socket {requester}"
            start_probe(bench)
            before = home_snoops_total(bench, home)
            core.operate("read_unique", line)
            await home_snoop_started(bench, home, before, what=f"{label}: home snoop")
            agent.operate("evict", line)
            await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
            await bench.cycles(4 * bench.half_delay + 20)
            remote = snoops_to(bench, requester, line)
            request_in = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].line == line)
            if len(remote) != 1:
                bench.fail(f"{label}: expected one snoop to socket {requester}, saw {len(remote)}")
                continue
            reached = arrival(bench, requester, remote[0][1])
            reply = link_answer(bench, requester, remote[0][1], remote[0][0])
            comp = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP)
            bench.info(f"{label}: Evict taken edge {request_in and request_in[0]}, snoop arrived edge {reached}, answer "
                       f"{reply and reply[1].opcode} at edge {reply and reply[0]}, Comp edge {comp and comp[0]}")
            if request_in is None or reached is None or request_in[0] >= reached:
                bench.fail(f"{label}: setup did not put the Evict in the tracker before the snoop arrived")
            if reply is None or reply[1].opcode != fl.OP_SNP_RESP or reply[1].state != I:
                bench.fail(f"{label}: expected SnpResp I without data, saw {reply and reply[1]}")
            if die_snoops_of(bench, requester, line):
                bench.fail(f"{label}: the die was snooped although it had issued Evict")
            if comp is None or comp[3].err or (reply is not None and comp[0] < reply[0]):
                bench.fail(f"{label}: expected the Evict's Comp after the snoop answer, saw {comp}")
            _, answer = home_snoop_answer(bench, home, line)
            if answer is None or answer[3].op != SNP_RESP or answer[3].state != I:
                bench.fail(f"{label}: the local home expected SnpResp I, saw {answer and answer[3]}")
            await bench.operate(home, "evict", line)
    bench.probing = False
    await finish(bench, "test_snoop_vs_evict")


TESTS = ["test_snoop_vs_read_no_response", "test_clean_unique_after_snoop", "test_snoop_vs_read_unacked",
         "test_snoop_vs_writeback", "test_snoop_vs_evict"]


# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_rsnoop = bridge_2s_cases(
    __name__,
    TESTS,
)
