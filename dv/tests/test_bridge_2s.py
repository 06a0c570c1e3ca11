# Two-socket bridge tests

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from simbuild import bridge_2s_cases  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR, FILTER_SETS, HOME_RANGES, SOCKETS, Bench, World, hole_line, home_line  # noqa: E402
from tlm.refmodel import (CLEAN_UNIQUE, COMP, COMP_ACK, COMP_DATA, ERR_DBID, EVICT, LINE_SHIFT,  # noqa: E402
                          READ_SHARED, READ_UNIQUE, REQ_NAMES, SNP_BACK_INV, SNP_NAMES, SNP_RESP, SNP_RESP_DATA,
                          SNP_SHARED, SNP_UNIQUE, WRITE_BACK, WRITE_DATA, E, I, M, S)

ROOT = DV_DIR.parent
SEED = int(os.environ.get("MCB_SEED", "1"))
IDLE_BOUND = 6
SNOOP_MISS_BOUND = 4
THROUGHPUT_TARGET = 0.72
COUNTER_DECODE = CSR["CSR_CNT_BASE"] + 4 * (4 * CSR["CNT_DECODE"] + 0)


async def new_bench(dut, half_delay=4, seed=1, ranges=HOME_RANGES, **world):
    bench = Bench(dut, half_delay, ranges)
    await bench.start()
    bench.info(f"bring-up with L = {2 * half_delay}, seed {seed}")
    await bench.bring_up(world_options=world, seed=seed)
    return bench


def peer(socket):
    return 1 - socket


def handshakes(bench, socket, channel, op):
    return bench.world.env.handshakes[(socket, channel, op)]


def first(events, predicate, after=0):
    for event in events:
        if event[0] >= after and predicate(event):
            return event
    return None


async def finish(bench, what, error_log_clean=True):
    bench.info("draining")
    await bench.drain()
    if error_log_clean:
        await bench.expect_no_errors()
    bench.check(what)
    stats = bench.world.model.stats
    bench.info(f"{what}: drained with every check clean, model saw {sum(v for k, v in stats.items() if k.startswith('req_in'))} bridge requests, "
               f"{sum(v for k, v in stats.items() if k.startswith('grant'))} grants, link messages "
               f"0->1 {dict(bench.watches[0].total)}, 1->0 {dict(bench.watches[1].total)}")


# Reads and writebacks
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_read_remote(dut):
    bench = await new_bench(dut)
    world = bench.world
    for requester in SOCKETS:
        home = peer(requester)
        line = world.lines[home][0]
        bench.info(f"socket {requester} ReadShared of line {line:#x}, homed on socket {home}")
        start = bench.edge_now()
        agent = await bench.operate(requester, "read_shared", line)
        bench.expect_state(requester, line, (S,))
        if agent.data.get(line) != world.homes[home].memory[line]:
            bench.fail(f"socket {requester} read line {line:#x}: data differs from the golden memory of home {home}")
        bench.info(f"granted S after {bench.edge_now() - start} edges with the home's data")
    await bench.cycles(4 * bench.half_delay + 40)
    for requester in SOCKETS:
        if not handshakes(bench, requester, "rsp_in", COMP_ACK) or not handshakes(bench, peer(requester), "rsp_out", COMP_ACK):
            bench.fail(f"read by socket {requester}: CompAck missing at the requester or at the home")
    await finish(bench, "test_read_remote")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_writeback(dut):
    bench = await new_bench(dut)
    world = bench.world
    for requester in SOCKETS:
        home = peer(requester)
        line = world.lines[home][1]
        bench.info(f"socket {requester} takes line {line:#x} unique, stores and writes it back")
        agent = await bench.operate(requester, "read_unique", line)
        bench.expect_state(requester, line, (E, M))
        await bench.operate(requester, "store", line)
        value = agent.data[line]
        presented = handshakes(bench, home, "req_out", WRITE_BACK)
        await bench.operate(requester, "write_back", line)
        bench.expect_state(requester, line, (I,))
        if handshakes(bench, home, "req_out", WRITE_BACK) != presented + 1:
            bench.fail(f"WriteBack of line {line:#x} from socket {requester}: no CA-B WriteBack reached home {home}")
        if world.homes[home].memory.get(line) != value:
            bench.fail(f"WriteBack of line {line:#x}: home {home} memory does not hold the stored value")
        bench.info(f"home {home} memory holds the stored value; reading it back on socket {home} and socket {requester}")
        core = await bench.operate(home, "read_shared", line)
        if core.data.get(line) != value:
            bench.fail(f"home core of socket {home} reads line {line:#x} without the written-back value")
        again = await bench.operate(requester, "read_shared", line)
        bench.expect_state(requester, line, (S,))
        if again.data.get(line) != value:
            bench.fail(f"socket {requester} rereads line {line:#x} without the written-back value")
    await finish(bench, "test_writeback")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_read_unique(dut):
    bench = await new_bench(dut)
    world = bench.world
    for requester in SOCKETS:
        home = peer(requester)
        clean, dirty, shared = world.lines[home][2:5]
        bench.info(f"socket {requester} ReadUnique of clean line {clean:#x}")
        await bench.operate(requester, "read_unique", clean)
        bench.expect_state(requester, clean, (E,))

        bench.info(f"home core of socket {home} modifies line {dirty:#x}; the home passes dirty data")
        await bench.operate(home, "read_unique", dirty)
        await bench.operate(home, "store", dirty)
        value = world.agent(home, dirty).data[dirty]
        world.homes[home].pass_dirty = True
        agent = await bench.operate(requester, "read_unique", dirty)
        world.homes[home].pass_dirty = False
        bench.expect_state(requester, dirty, (M,))
        if agent.data.get(dirty) != value:
            bench.fail(f"socket {requester} ReadUnique of line {dirty:#x} lacks the home core's modified data")

        bench.info(f"socket {requester} upgrades line {shared:#x} from S with ReadUnique")
        await bench.operate(requester, "read_shared", shared)
        await bench.operate(requester, "read_unique", shared)
        bench.expect_state(requester, shared, (E,))
    grants = {key: value for key, value in world.model.stats.items() if key.startswith("grant.")}
    bench.info(f"grants {grants}")
    await finish(bench, "test_read_unique")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_clean_unique(dut):
    bench = await new_bench(dut)
    world = bench.world
    for requester in SOCKETS:
        home = peer(requester)
        line, lost = world.lines[home][5:7]
        bench.info(f"socket {requester} CleanUnique of line {line:#x} held in S")
        await bench.operate(requester, "read_shared", line)
        unique_before = handshakes(bench, home, "req_out", READ_UNIQUE)
        data_before = handshakes(bench, requester, "dat_out", COMP_DATA)
        await bench.operate(requester, "clean_unique", line)
        bench.expect_state(requester, line, (E, M))
        if handshakes(bench, requester, "dat_out", COMP_DATA) != data_before + 1:
            bench.fail(f"CleanUnique of line {line:#x} by socket {requester} was not answered with CompData")
        if handshakes(bench, home, "req_out", READ_UNIQUE) != unique_before + 1:
            bench.fail(f"CleanUnique of line {line:#x} was not presented to home {home} as ReadUnique")
        if handshakes(bench, home, "req_out", CLEAN_UNIQUE):
            bench.fail(f"bridge {home} presented a CleanUnique to its local home")
        await bench.operate(requester, "store", line)

        bench.info(f"socket {requester} loses line {lost:#x} to the home core, then CleanUnique with dirty data at the home")
        await bench.operate(requester, "read_shared", lost)
        await bench.operate(home, "read_unique", lost)
        bench.expect_state(requester, lost, (I,))
        await bench.operate(home, "store", lost)
        value = world.agent(home, lost).data[lost]
        world.homes[home].pass_dirty = True
        agent = await bench.operate(requester, "clean_unique", lost)
        world.homes[home].pass_dirty = False
        bench.expect_state(requester, lost, (M,))
        if agent.data.get(lost) != value:
            bench.fail(f"CleanUnique of lost line {lost:#x}: the requester did not install the home core's data")
    await finish(bench, "test_clean_unique")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_evict(dut):
    bench = await new_bench(dut, stall=0.0, gap=0.0)
    world = bench.world
    await bench.wait_filter_cleared()
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        for line, grab in ((world.lines[home][0], "read_shared"), (world.lines[home][1], "read_unique")):
            await bench.operate(requester, grab, line)
            presented = sum(handshakes(bench, home, "req_out", op) for op in REQ_NAMES)
            comps = handshakes(bench, requester, "rsp_out", COMP)
            bench.info(f"socket {requester} evicts line {line:#x} held in {'ISEM'[bench.state_of(requester, line)]}")
            await bench.operate(requester, "evict", line)
            if handshakes(bench, requester, "rsp_out", COMP) != comps + 1:
                bench.fail(f"Evict of line {line:#x} by socket {requester} got no Comp")
            if sum(handshakes(bench, home, "req_out", op) for op in REQ_NAMES) != presented:
                bench.fail(f"Evict of line {line:#x} caused a CA-B request at home {home}")

            bench.info(f"home core of socket {home} takes line {line:#x}; the snoop of CA-B must miss the filter")
            snooped = sum(handshakes(bench, requester, "snp_out", op) for op in SNP_NAMES)
            bench.events.clear()
            await bench.operate(home, "read_unique", line)
            if sum(handshakes(bench, requester, "snp_out", op) for op in SNP_NAMES) != snooped:
                bench.fail(f"snoop of evicted line {line:#x} reached socket {requester}")
            snoop = first(bench.events, lambda e: e[1] == home and e[2] == "snp_in")
            if snoop is None:
                bench.fail(f"home {home} did not snoop CA-B for line {line:#x} after its Evict")
            else:
                answer = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_out_valid"
                               and e[3]["opcode"] == SNP_RESP and e[3]["txnid"] == snoop[3].txnid)
                latency = answer[0] - snoop[0] if answer else None
                bench.info(f"filter-miss snoop answered after {latency} edges")
                if latency is None or latency > SNOOP_MISS_BOUND:
                    bench.fail(f"filter-miss snoop of evicted line {line:#x}: SnpResp valid {latency} edges after the "
                               f"snoop transfer, bound {SNOOP_MISS_BOUND}")
            await bench.operate(home, "evict", line)
    bench.probing = False
    await finish(bench, "test_evict")


# Local-home snoops
async def snoop_once(bench, home, op, line):
    """Snoop CA-B from a local home and return (transfer edge, answer edge, answer message)."""
    answered = []
    bench.events.clear()
    world = bench.world
    world.homes[home]._snoop_cab(line, op, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered, 2000, f"{SNP_NAMES[op]} of line {line:#x} at home {home}")
    transfer = first(bench.events, lambda e: e[1] == home and e[2] == "snp_in")
    valid = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_out_valid" and e[3]["opcode"] == SNP_RESP
                  and e[3]["txnid"] == transfer[3].txnid)
    message = first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out", "dat_out") and e[3].txnid == transfer[3].txnid
                    and e[3].op in (SNP_RESP, SNP_RESP_DATA))
    return transfer, valid, message


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_local_snoop_miss(dut):
    bench = await new_bench(dut, stall=0.0, gap=0.0)
    world = bench.world
    await bench.wait_filter_cleared()
    bench.probing = True
    worst = 0
    for home in SOCKETS:
        for index, op in enumerate((SNP_SHARED, SNP_UNIQUE, SNP_BACK_INV, SNP_SHARED, SNP_UNIQUE)):
            line = world.lines[home][index]
            transfer, valid, message = await snoop_once(bench, home, op, line)
            latency = valid[0] - transfer[0] if valid else None
            bench.info(f"home {home} {SNP_NAMES[op]} of line {line:#x}: SnpResp valid {latency} edges after the transfer")
            if latency is None or latency > SNOOP_MISS_BOUND:
                bench.fail(f"filter-miss {SNP_NAMES[op]} line {line:#x} at socket {home}: expected SnpResp valid within "
                           f"{SNOOP_MISS_BOUND} edges, saw {latency}")
            else:
                worst = max(worst, latency)
            if message is None or message[3].op != SNP_RESP or message[3].state != I or message[3].err:
                bench.fail(f"filter-miss {SNP_NAMES[op]} line {line:#x} at socket {home}: expected SnpResp I without err, "
                           f"saw {message[3] if message else None}")
            await bench.cycles(10)
    bench.probing = False
    bench.info(f"filter-miss snoop latency, worst {worst} edges (bound {SNOOP_MISS_BOUND})")
    await finish(bench, "test_local_snoop_miss")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_local_snoop_hit(dut):
    bench = await new_bench(dut)
    world = bench.world
    for remote in SOCKETS:
        home = peer(remote)
        dirty_line, shared_line = world.lines[home][2:4]

        bench.info(f"socket {remote} holds line {dirty_line:#x} in M; home core of socket {home} reads it")
        agent = await bench.operate(remote, "read_unique", dirty_line)
        await bench.operate(remote, "store", dirty_line)
        value = agent.data[dirty_line]
        remote_snoops = handshakes(bench, remote, "snp_out", SNP_SHARED)
        core = await bench.operate(home, "read_shared", dirty_line)
        if handshakes(bench, remote, "snp_out", SNP_SHARED) != remote_snoops + 1:
            bench.fail(f"SnpShared for line {dirty_line:#x} did not reach socket {remote}")
        bench.expect_state(remote, dirty_line, (S, I))
        if core.data.get(dirty_line) != value or world.homes[home].memory.get(dirty_line) != value:
            bench.fail(f"SnpShared of M line {dirty_line:#x}: modified data did not return to home {home}")

        bench.info(f"home core of socket {home} takes line {dirty_line:#x} unique; socket {remote} must drop it")
        await bench.operate(home, "read_unique", dirty_line)
        bench.expect_state(remote, dirty_line, (I,))

        bench.info(f"socket {remote} holds line {shared_line:#x} in S; home core takes it unique")
        await bench.operate(remote, "read_shared", shared_line)
        unique_snoops = handshakes(bench, remote, "snp_out", SNP_UNIQUE)
        await bench.operate(home, "read_unique", shared_line)
        if handshakes(bench, remote, "snp_out", SNP_UNIQUE) != unique_snoops + 1:
            bench.fail(f"SnpUnique for line {shared_line:#x} did not reach socket {remote}")
        bench.expect_state(remote, shared_line, (I,))
    stats = {key: value for key, value in world.model.stats.items() if key.startswith("home_snoop")}
    bench.info(f"local snoop outcomes {stats}")
    await finish(bench, "test_local_snoop_hit")


# WriteBacks crossing snoops
def link_headers(bench, sender, opcodes, address=None, after=0):
    return [(stamp, header) for stamp, header in bench.watches[sender].tx_headers
            if header.opcode in opcodes and (address is None or header.addr == address) and stamp >= after]


def link_answer(bench, sender, snoop_header, after):
    answers = link_headers(bench, sender, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA), after=after)
    return first(answers, lambda item: item[1].txnid == snoop_header.txnid)


def start_probe(bench):
    bench.events.clear()
    for watch in bench.watches:
        watch.tx_headers.clear()
        watch.rx_headers.clear()
        watch.rx_messages.clear()


def die_snoops_of(bench, socket, line):
    return [event for event in bench.events if event[1] == socket and event[2] == "snp_out" and event[3].line == line]


def cab_writebacks_of(bench, home, line):
    return [event for event in bench.events if event[1] == home and event[2] == "req_out" and event[3].op == WRITE_BACK
            and event[3].line == line]


def home_snoop_answer(bench, home, line):
    """The local-home snoop of line at home, with the bridge's answer message, as events."""
    snoop = first(bench.events, lambda e: e[1] == home and e[2] == "snp_in" and e[3].line == line)
    if snoop is None:
        return None, None
    answer = first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out", "dat_out")
                   and e[3].op in (SNP_RESP, SNP_RESP_DATA) and e[3].txnid == snoop[3].txnid)
    return snoop, answer


async def modify(bench, socket, line):
    agent = await bench.operate(socket, "read_unique", line)
    await bench.operate(socket, "store", line)
    return agent, agent.data[line]


async def crossing_snoop_first(bench, requester, line, hold_beat):
    """The local home snoops CA-B before the requester's WriteBack reaches the home bridge."""
    world = bench.world
    home = peer(requester)
    address = line << LINE_SHIFT
    agent, value = await modify(bench, requester, line)
    core = world.agent(home, line)
    label = f"snoop first, line {line:#x}, socket {requester}{', WriteData held' if hold_beat else ''}"
    bench.info(f"{label}: home core asks for the line, then socket {requester} writes it back")
    start_probe(bench)
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) > snoops, 1000, f"{label}: home snoop")
    beats = world.env.drivers[(requester, "dat_in")]
    if hold_beat:
        beats.gap = 1.0
    agent.operate("write_back", line)
    if hold_beat:
        await bench.cycles(6 * bench.half_delay)
        beats.gap = 0.0
    await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
    await bench.cycles(8)

    snoop, answer = home_snoop_answer(bench, home, line)
    arrived = first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_WRITE_BACK and h[1].addr == address)
    if snoop is None or arrived is None or arrived[0] < snoop[0]:
        bench.fail(f"{label}: setup did not give the intended order (snoop edge {snoop and snoop[0]}, "
                   f"WriteBack at the home edge {arrived and arrived[0]})")
    seen = answer[3] if answer else None
    if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: expected SnpRespData I dirty with the written-back value to the local home, saw {seen}")
    if die_snoops_of(bench, requester, line):
        bench.fail(f"{label}: the die of socket {requester} was snooped although its WriteBack was under way")
    remote = link_headers(bench, home, (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV), address)
    if len(remote) != 1:
        bench.fail(f"{label}: expected one snoop to socket {requester} on the link, saw {len(remote)}")
    else:
        reply = link_answer(bench, requester, remote[0][1], remote[0][0])
        if reply is None or reply[1].opcode != fl.OP_SNP_RESP_DATA or not reply[1].dirty:
            bench.fail(f"{label}: expected the requesting bridge to answer SnpRespData dirty from its writeback buffer, "
                       f"saw {reply[1] if reply else None}")
        beat = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_in" and e[3].op == WRITE_DATA)
        if hold_beat and reply is not None and beat is not None and reply[0] <= beat[0]:
            bench.fail(f"{label}: snoop answered at edge {reply[0]} before the WriteData beat at edge {beat[0]}")
    if cab_writebacks_of(bench, home, line):
        bench.fail(f"{label}: the stale WriteBack was presented to local home {home}")
    comp = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP)
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp[3] if comp else None}")
    if core.data.get(line) != value or world.homes[home].memory.get(line) != value:
        bench.fail(f"{label}: the home core or memory lacks the written-back value")
    bench.info(f"{label}: snoop at the home edge {snoop and snoop[0]}, WriteBack there edge {arrived and arrived[0]}, "
               f"answer {seen.op if seen else None} at edge {answer and answer[0]}")
    await bench.operate(home, "evict", line)


async def crossing_writeback_first(bench, requester, line):
    """The local home snoops CA-B after the home bridge has presented the requester's WriteBack."""
    world = bench.world
    home = peer(requester)
    address = line << LINE_SHIFT
    agent, value = await modify(bench, requester, line)
    label = f"WriteBack first, line {line:#x}, socket {requester}"
    bench.info(f"{label}: the local home snoops once the CA-B WriteBack is taken")
    start_probe(bench)
    presented = handshakes(bench, home, "req_out", WRITE_BACK)
    agent.operate("write_back", line)
    await bench.wait_until(lambda: handshakes(bench, home, "req_out", WRITE_BACK) > presented, 1000, f"{label}: CA-B WriteBack")
    answered = []
    world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered and not agent.busy(line), 3000, f"{label}: snoop answer and Comp")
    await bench.cycles(8)

    snoop, answer = home_snoop_answer(bench, home, line)
    home_comp = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_in" and e[3].op == COMP)
    seen = answer[3] if answer else None
    if seen is None or seen.op != SNP_RESP or seen.state != I:
        bench.fail(f"{label}: expected SnpResp I to the local home, saw {seen}")
    elif home_comp is None or answer[0] <= home_comp[0]:
        bench.fail(f"{label}: snoop answered at edge {answer[0]}, before the local home's Comp for the WriteBack "
                   f"at edge {home_comp and home_comp[0]}")
    if link_headers(bench, home, (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV), address) or die_snoops_of(bench, requester, line):
        bench.fail(f"{label}: socket {requester} was snooped after its WriteBack cleared its presence")
    if len(cab_writebacks_of(bench, home, line)) != 1 or world.homes[home].memory.get(line) != value:
        bench.fail(f"{label}: expected one CA-B WriteBack carrying the stored value")
    bench.info(f"{label}: CA-B WriteBack edge {snoop and snoop[0]}, home Comp edge {home_comp and home_comp[0]}, "
               f"answer {seen.op if seen else None} at edge {answer and answer[0]}")


async def writeback_meets_two_snoops(bench, requester, victim, fills, newcomer, beat_after_snoop=False):
    """A local-home snoop and a back-invalidation both meet one WriteBack at the requesting bridge.

    With beat_after_snoop the WriteData beat is held at the die until the local-home snoop has reached
    the requesting bridge, so the WriteBack cannot reach the home before the snoop leaves it.
    """
    world = bench.world
    home = peer(requester)
    address = victim << LINE_SHIFT
    agent = world.agent(requester, victim)
    core = world.agent(home, victim)
    label = f"two snoops, victim {victim:#x}, socket {requester}"
    latency = world.homes[home].latency
    world.homes[home].latency = 120
    bench.info(f"{label}: socket {requester} fills the set with {len(fills)} shared lines")
    for line in fills:
        await bench.operate(requester, "read_shared", line)
    start_probe(bench)

    bench.info(f"{label}: ReadUnique of the victim with its CompAck held at the die")
    acks = world.env.drivers[(requester, "rsp_in")]
    acks.gap = 1.0
    agent.operate("read_unique", victim)
    await bench.wait_until(lambda: not agent.busy(victim), 2000, f"{label}: CompData of the victim")
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    core.operate("read_unique", victim)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) > snoops, 2000, f"{label}: home snoop")

    bench.info(f"{label}: upgrades keep the other ways busy while the newcomer {newcomer:#x} allocates")
    for line in fills:
        agent.operate("read_unique", line)
    world.agent(requester, newcomer).operate("read_shared", newcomer)
    await bench.cycles(40 + 2 * bench.half_delay)
    beats = world.env.drivers[(requester, "dat_in")]
    if beat_after_snoop:
        beats.gap = 1.0
    if not agent.store(victim) or not agent.operate("write_back", victim):
        bench.fail(f"{label}: socket {requester} could not store and write back the victim in state "
                   f"{'ISEM'[agent.state.get(victim, I)]}")
    value = agent.data[victim]
    acks.gap = 0.0
    if beat_after_snoop:
        await bench.wait_until(lambda: first(bench.watches[home].rx_headers, lambda h: h[1].addr == address
                                             and h[1].opcode in (fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)),
                               2000, f"{label}: a snoop of the victim at socket {requester}")
        await bench.cycles(20)
        beats.gap = 0.0
    await bench.wait_until(lambda: world.idle(), 5000, f"{label}: all requests to complete")
    bench.info(f"{label}: home core writes a newer value and writes the line back")
    if core.state.get(victim, I) in (E, M):
        await bench.operate(home, "store", victim)
        newer = core.data[victim]
        await bench.operate(home, "write_back", victim)
    else:
        newer = None
        bench.fail(f"{label}: home core holds the victim in {'ISEM'[core.state.get(victim, I)]} after its ReadUnique")
    await bench.cycles(4 * bench.half_delay + 40)

    snoop, answer = home_snoop_answer(bench, home, victim)
    seen = answer[3] if answer else None
    if seen is None or seen.op != SNP_RESP_DATA or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: expected SnpRespData dirty with the WriteBack's value to the local home, saw {seen}")
    remote = link_headers(bench, home, (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV), address)
    invalidated = sorted({header.addr >> LINE_SHIFT for _, header in link_headers(bench, home, (fl.OP_SNP_BACK_INV,))})
    bench.info(f"{label}: snoops of the victim on the link {[(stamp, header.opcode) for stamp, header in remote]}, "
               f"back-invalidated lines {[hex(line) for line in invalidated]}")
    # The requester's CompAck and WriteBack travel in different link classes, so either may reach the
    # home first. If the WriteBack is there before the held snoop goes out, the snoop is answered from
    # the proxy's line buffer. Either way the snoop clears the requester, so the back-invalidation of
    # the victim, which waits for the snoop, leaves the requester out.
    writeback = first(bench.watches[requester].rx_headers,
                      lambda h: h[1].opcode == fl.OP_WRITE_BACK and h[1].addr == address)
    snooped = first(remote, lambda item: item[1].opcode == fl.OP_SNP_UNIQUE)
    writeback_first = writeback is not None and (snooped is None or writeback[0] < snooped[0])
    bench.info(f"{label}: WriteBack at the home at edge {writeback and writeback[0]}, SnpUnique of the victim sent at "
               f"edge {snooped and snooped[0]}: {'WriteBack' if writeback_first else 'snoop'} first")
    expected = [] if writeback_first else [fl.OP_SNP_UNIQUE]
    if [header.opcode for _, header in remote] != expected:
        bench.fail(f"{label}: expected opcodes {expected} of the victim to socket {requester}, saw "
                   f"{[header.opcode for _, header in remote]}; back-invalidated lines {[hex(line) for line in invalidated]}")
    if writeback_first and answer is not None and answer[0] <= writeback[0]:
        bench.fail(f"{label}: the snoop was answered at edge {answer[0]}, before the WriteBack reached the home at "
                   f"edge {writeback[0]}")
    replies = [link_answer(bench, requester, header, stamp) for stamp, header in remote]
    shapes = [(reply[1].opcode, reply[1].dirty) if reply else None for reply in replies]
    if not writeback_first and shapes != [(fl.OP_SNP_RESP_DATA, 1)]:
        bench.fail(f"{label}: expected the writeback buffer to answer SnpRespData dirty, saw (opcode, dirty) {shapes}")
    if die_snoops_of(bench, requester, victim):
        bench.fail(f"{label}: the die of socket {requester} was snooped for the victim during its WriteBack")
    stale = cab_writebacks_of(bench, home, victim)
    if stale:
        bench.fail(f"{label}: expected no CA-B WriteBack of the victim, saw {len(stale)}, first at edge {stale[0][0]}")
    if newer is not None and world.homes[home].memory.get(victim) != newer:
        bench.fail(f"{label}: memory holds {world.homes[home].memory.get(victim):#x}, not the home core's newer value")
    again = await bench.operate(requester, "read_shared", victim)
    if newer is not None and again.data.get(victim) != newer:
        bench.fail(f"{label}: socket {requester} rereads the victim without the home core's newer value")
    world.homes[home].latency = latency


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_writeback_crosses_snoop(dut):
    lines = {}
    for home in SOCKETS:
        base = home_line(home, 0x123)
        lines[home] = [home_line(home, k) for k in range(4)] + [base + FILTER_SETS * k for k in range(17)]
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        await crossing_snoop_first(bench, requester, lines[home][0], hold_beat=False)
        await crossing_snoop_first(bench, requester, lines[home][1], hold_beat=True)
        await crossing_writeback_first(bench, requester, lines[home][2])
        aliased = lines[home][4:]
        await writeback_meets_two_snoops(bench, requester, aliased[0], aliased[1:16], aliased[16])
        bench.check(f"WriteBack crossings of socket {requester}")
    bench.probing = False
    await finish(bench, "test_writeback_crosses_snoop")


# Back-invalidation
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_backinv(dut):
    lines = {home: [home_line(home, 0x2A5 + FILTER_SETS * k) for k in range(17)] for home in SOCKETS}
    bench = await new_bench(dut, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    bench.probing = True
    for requester, dirty in ((1, True), (0, False)):
        home = peer(requester)
        members = lines[home]
        label = f"socket {requester}, {'modified' if dirty else 'shared'} lines of home {home}"
        bench.info(f"{label}: fill the 16 ways of set {members[0] % FILTER_SETS:#x}")
        start_probe(bench)
        values = {}
        for line in members[:16]:
            if dirty:
                agent, values[line] = await modify(bench, requester, line)
            else:
                await bench.operate(requester, "read_shared", line)
        if any(event[1] == requester and event[2] == "snp_out" for event in bench.events):
            bench.fail(f"{label}: socket {requester} was snooped while the set still had free ways")

        allocations = 0
        for round_index in range(3):
            idle = [line for line in members if bench.state_of(requester, line) == I]
            if not idle:
                bench.fail(f"{label}: no line of the set left to read in round {round_index}")
                break
            line = idle[0]
            before = handshakes(bench, requester, "snp_out", SNP_BACK_INV)
            cab_before = handshakes(bench, home, "req_out", WRITE_BACK)
            mark = bench.edge_now()
            await bench.operate(requester, "read_shared", line)
            allocations += 1
            bench.expect_state(requester, line, (S,))
            victims = [event for event in bench.events if event[0] >= mark and event[1] == requester
                       and event[2] == "snp_out" and event[3].op == SNP_BACK_INV]
            bench.info(f"{label}: read of {line:#x} back-invalidated {[hex(event[3].line) for event in victims]}")
            if handshakes(bench, requester, "snp_out", SNP_BACK_INV) != before + 1 or len(victims) != 1:
                bench.fail(f"{label}: read of {line:#x} into a full set: expected one SnpBackInv at socket {requester}, "
                           f"saw {handshakes(bench, requester, 'snp_out', SNP_BACK_INV) - before}")
                continue
            victim = victims[0][3].line
            if victim not in members or victim == line:
                bench.fail(f"{label}: SnpBackInv of line {victim:#x}, which is not a held line of the set")
            bench.expect_state(requester, victim, (I,))
            await bench.cycles(4 * bench.half_delay + 60)
            written = handshakes(bench, home, "req_out", WRITE_BACK) - cab_before
            if dirty and (written != 1 or world.homes[home].memory.get(victim) != values.get(victim)):
                bench.fail(f"{label}: dirty victim {victim:#x} expected one CA-B WriteBack carrying its value, saw {written}")
            if not dirty and written:
                bench.fail(f"{label}: clean victim {victim:#x} caused {written} CA-B WriteBacks")
        bench.info(f"{label}: rereading every line of the set")
        for line in members:
            if bench.state_of(requester, line) == I:
                await bench.operate(requester, "read_shared", line)
                allocations += 1
            await bench.operate(home, "read_shared", line)
            core = world.agent(home, line)
            if core.data.get(line) != world.model.golden.get(line):
                bench.fail(f"{label}: home core reads line {line:#x} without its latest value")
            await bench.operate(home, "evict", line)
        total = sum(1 for event in bench.events if event[1] == requester and event[2] == "snp_out" and event[3].op == SNP_BACK_INV)
        bench.info(f"{label}: {total} back-invalidations for {allocations} allocations into the full set")
        if total < allocations:
            bench.fail(f"{label}: {allocations} allocations into a full set but only {total} SnpBackInv")
        bench.check(label)
    bench.probing = False
    await finish(bench, "test_backinv")


# Decode errors
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_decode_error(dut):
    bench = await new_bench(dut)
    world = bench.world
    bench.probing = True
    link_requests = [watch.total["REQ"] for watch in bench.watches]
    for socket in SOCKETS:
        cases = []
        for kind, base in (("unmapped", hole_line(0)), ("local", home_line(socket, 100))):
            for index, op in enumerate((READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT)):
                cases.append((kind, op, base + index))
        first_case = None
        for kind, op, line in cases:
            agent = world.agent(socket, line)
            bench.events.clear()
            agent.request(op, line, to_bridge=True)
            await bench.wait_until(lambda: not agent.busy(line), 500, f"{kind} {REQ_NAMES[op]} at socket {socket}")
            await bench.cycles(4)
            request = first(bench.events, lambda e: e[1] == socket and e[2] == "req_in")
            if first_case is None:
                first_case = (kind, request[3])
            channel, opcode = ("dat_out", COMP_DATA) if op in (READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE) else ("rsp_out", COMP)
            answer = first(bench.events, lambda e: e[1] == socket and e[2] == channel and e[3].op == opcode
                           and e[3].txnid == request[3].txnid)
            seen = answer[3] if answer else None
            good = seen is not None and seen.err == 1 and seen.dbid == ERR_DBID and seen.state == I and seen.data == 0
            if not good:
                bench.fail(f"socket {socket} {kind} {REQ_NAMES[op]} line {line:#x}: expected {'CompData' if channel == 'dat_out' else 'Comp'} "
                           f"of zeros with err 1, state I, dbid {ERR_DBID}; saw {seen}")
            if op == WRITE_BACK:
                beat = first(bench.events, lambda e: e[1] == socket and e[2] == "dat_in" and e[3].op == WRITE_DATA)
                if beat is None or answer is None or beat[0] > answer[0]:
                    bench.fail(f"socket {socket} {kind} WriteBack: Comp before its WriteData beat was taken")
            if channel == "dat_out":
                ack = first(bench.events, lambda e: e[1] == socket and e[2] == "rsp_in" and e[3].op == COMP_ACK
                            and e[3].txnid == ERR_DBID)
                if ack is None:
                    bench.fail(f"socket {socket} {kind} {REQ_NAMES[op]}: CompAck with txnid {ERR_DBID} not accepted")
            bench.info(f"socket {socket} {kind} {REQ_NAMES[op]} line {line:#x}: {'CompData' if channel == 'dat_out' else 'Comp'} "
                       f"err {seen.err if seen else '-'} dbid {seen.dbid if seen else '-'}")

        apb = bench.apb[socket]
        status = await apb.read(CSR["CSR_ERR_STATUS"])
        wanted = (1 << CSR["ERR_DECODE_MISS"]) | (1 << CSR["ERR_DECODE_LOCAL"])
        if status != wanted:
            bench.fail(f"socket {socket} ERR_STATUS {status:#x} after decode errors, expected {wanted:#x}")
        count = await apb.read(COUNTER_DECODE)
        if count != len(cases):
            bench.fail(f"socket {socket} DECODE counter {count}, expected {len(cases)}")
        kind_word = await apb.read(CSR["CSR_ERR_KIND"])
        address = await apb.read(CSR["CSR_ERR_ADDR_LO"]) | (await apb.read(CSR["CSR_ERR_ADDR_HI"])) << 32
        ident = await apb.read(CSR["CSR_ERR_ID"])
        captured, request = first_case
        expected_kind = CSR["ERR_DECODE_MISS"] if captured == "unmapped" else CSR["ERR_DECODE_LOCAL"]
        if kind_word != (1 << 31) | expected_kind or address != request.addr or ident != request.txnid:
            bench.fail(f"socket {socket} first error capture: ERR_KIND {kind_word:#x}, address {address:#x}, ID {ident}; "
                       f"expected ERR_KIND {(1 << 31) | expected_kind:#x}, address {request.addr:#x}, ID {request.txnid}")
        bench.info(f"socket {socket}: ERR_STATUS {status:#x}, DECODE counter {count}, ERR_KIND {kind_word:#x}")

        bench.info(f"socket {socket}: interrupt follows the enabled status bits")
        await apb.write(CSR["CSR_IRQ_ENABLE"], 1 << CSR["ERR_DECODE_MISS"])
        await bench.cycles(2)
        if not int(bench.ports[socket].irq.value):
            bench.fail(f"socket {socket} irq low with IRQ_STATUS bit 1 set and enabled")
        await apb.write(CSR["CSR_IRQ_STATUS"], 1 << CSR["ERR_DECODE_MISS"])
        await bench.cycles(2)
        if int(bench.ports[socket].irq.value):
            bench.fail(f"socket {socket} irq still high after IRQ_STATUS bit 1 was cleared")
        await apb.write(CSR["CSR_ERR_STATUS"], wanted)
        await apb.write(COUNTER_DECODE, 0)
    if [watch.total["REQ"] for watch in bench.watches] != link_requests:
        bench.fail("a decode error sent a REQ message over the link")
    bench.probing = False
    bench.info("coherent traffic still runs after the decode errors")
    await bench.operate(1, "read_shared", world.lines[0][0])
    await finish(bench, "test_decode_error")


# Random traffic
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_mixed(dut):
    seed = SEED
    rng = random.Random(seed)
    half_delay = 2 + seed % 4
    pass_dirty = (rng.random() < 0.5, rng.random() < 0.5)
    target = int(os.environ.get("MCB_REQUESTS", "3000"))
    bench = await new_bench(dut, half_delay=half_delay, seed=seed, agents_per_socket=2, lines_per_home=6,
                            pass_dirty=pass_dirty)
    world = bench.world
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    for agent in agents:
        agent.offsets = True
    bench.info(f"seed {seed}: {len(agents)} caching agents over {sum(len(v) for v in world.lines.values())} lines, "
               f"homes pass dirty data {pass_dirty}, {target} requests")
    start = bench.edge_now()
    reported = 0
    while world.completed() < target:
        for agent in agents:
            if rng.random() < 0.25:
                agent.random_step()
        await RisingEdge(bench.clk)
        bench.check("random traffic")
        if world.completed() >= reported + 500:
            reported = world.completed() // 500 * 500
            bench.info(f"{world.completed()} requests completed after {bench.edge_now() - start} edges")
    await finish(bench, f"test_random_mixed seed {seed}")
    stats = world.model.stats
    bench.info(f"figures: {world.completed()} requests in {bench.edge_now() - start} edges; "
               + ", ".join(f"{key} {value}" for key, value in sorted(stats.items()) if not key.startswith("violation")))


# Resets
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    bench = await new_bench(dut, half_delay=4, seed=5, agents_per_socket=2, lines_per_home=6)
    world = bench.world
    rng = random.Random(5)
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    bench.info("random traffic before the reset")
    for _ in range(1500):
        for agent in agents:
            if rng.random() < 0.3:
                agent.random_step()
        await RisingEdge(bench.clk)
    bench.check("traffic before reset")
    bench.info(f"resetting both bridges and dies with {world.completed()} requests done and work open: {world.describe()}")

    world.stop()
    bench.world = None
    for socket in SOCKETS:
        bench.apb[socket].idle()
        bench.assert_reset(socket)
    bench.address_map.clear()
    await bench.cycles(6)
    world = World(bench, 6, stall=0.0, gap=0.0)
    bench.world = world
    bench.probing = True
    bench.events.clear()
    early_line = home_line(0, 0)
    bench.info(f"socket 1 offers ReadShared of line {early_line:#x} and home 0 a snoop before reset ends")
    world.agent(1, early_line).request(READ_SHARED, early_line)
    snooped = []
    world.homes[0]._snoop_cab(home_line(0, 1), SNP_SHARED, lambda: snooped.append(bench.edge_now()))
    for socket in SOCKETS:
        bench.release(socket)
    release = bench.edge_now()
    await RisingEdge(bench.clk)
    await RisingEdge(bench.clk)
    ident = await bench.apb[0].read(CSR["CSR_ID"])
    if ident != CSR["CSR_ID_VALUE"]:
        bench.fail(f"APB read of ID starting at the third edge after release returned {ident:#x}, expected {CSR['CSR_ID_VALUE']:#x}")
    bench.info(f"first APB read after release: ID {ident:#x}")
    await bench.cycles(4)
    for socket in SOCKETS:
        rise = bench.ready_rise[socket]
        for name in ("req_in", "snp_in", "rsp_in", "dat_in"):
            if rise.get(name) is None or rise[name] > 4:
                bench.fail(f"socket {socket} die_{name}_ready first high {rise.get(name)} edges after release, bound 4")
        bench.info(f"socket {socket} die ready rise, edges after release: {rise}")
    request = first(bench.events, lambda e: e[1] == 1 and e[2] == "req_in")
    if request is None or request[0] - release != bench.ready_rise[1].get("req_in"):
        bench.fail(f"first-cycle request: ready rose {bench.ready_rise[1].get('req_in')} edges after release, transfer at "
                   f"{request[0] - release if request else None}")
    snoop = first(bench.events, lambda e: e[1] == 0 and e[2] == "snp_in")
    if snoop is None or snoop[0] - release != bench.ready_rise[0].get("snp_in"):
        bench.fail(f"first-cycle snoop: ready rose {bench.ready_rise[0].get('snp_in')} edges after release, transfer at "
                   f"{snoop[0] - release if snoop else None}")

    bench.info("reprogramming both sockets")
    await bench.program_both()
    later_line = home_line(0, 2)
    bench.info(f"socket 1 ReadShared of line {later_line:#x} offered before the link is up")
    world.agent(1, later_line).request(READ_SHARED, later_line)
    await bench.wait_link_up()
    await bench.wait_until(lambda: snooped and world.idle(), 3000, "the first-cycle accesses to complete")
    # The range table is at its reset value when the first-cycle request is decoded
    early = first(bench.events, lambda e: e[1] == 1 and e[2] == "dat_out" and e[3].txnid == request[3].txnid)
    bench.info(f"first-cycle request completed: {early[3] if early else None}")
    if early is None or not early[3].err or early[3].dbid != ERR_DBID:
        bench.fail(f"first-cycle ReadShared (range table at reset): expected a DECODE_MISS CompData with err and dbid "
                   f"{ERR_DBID}, saw {early[3] if early else None}")
    bench.expect_state(1, later_line, (S,))
    bench.probing = False

    bench.info("random traffic after the reset")
    world.set_pressure(0.3, 0.3)
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    for _ in range(1500):
        for agent in agents:
            if rng.random() < 0.3:
                agent.random_step()
        await RisingEdge(bench.clk)
    await finish(bench, "test_reset_mid_traffic", error_log_clean=False)
    status = [await bench.error_status(socket) for socket in SOCKETS]
    if status != [0, 1 << CSR["ERR_DECODE_MISS"]]:
        bench.fail(f"ERR_STATUS after the reset test {[hex(value) for value in status]}, expected ['0x0', '0x2']")
    bench.check("test_reset_mid_traffic")


async def program_after_release(bench, socket):
    await bench.cycles(2)
    await bench.program(socket)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_staggered_release(dut):
    loop = 40
    bench = Bench(dut, loop // 2)
    await bench.start()
    plans = [(0, 0), (1, 0), (loop // 4, 1), (loop // 2, 0), (loop, 0), (loop, 1), (3 * loop, 1)]
    for index, (stagger, early) in enumerate(plans):
        late = 1 - early
        bench.info(f"reset release stagger {stagger} edges, socket {early} first (L = {loop})")
        if bench.world is not None:
            bench.world.stop()
            bench.world = None
        for socket in SOCKETS:
            bench.apb[socket].idle()
            bench.assert_reset(socket)
        bench.address_map.clear()
        await bench.cycles(6)
        bench.world = World(bench, 40 + index)
        bench.release(early)
        programming = [cocotb.start_soon(program_after_release(bench, early))]
        if stagger:
            await bench.cycles(stagger)
        bench.release(late)
        programming.append(cocotb.start_soon(program_after_release(bench, late)))
        for task in programming:
            await task
        bench.address_map.load()
        took = await bench.wait_link_up(limit=4000)
        bench.info(f"link up {took} edges after both were programmed")
        for requester in SOCKETS:
            line = bench.world.lines[peer(requester)][index % 6]
            await bench.operate(requester, "read_shared", line)
            bench.expect_state(requester, line, (S,))
        await bench.drain()
        await bench.expect_no_errors()
        bench.check(f"stagger {stagger}")
    bench.info(f"link formed for all {len(plans)} release staggers")


# Performance
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_idle_latency(dut):
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0)
    world = bench.world
    await bench.wait_filter_cleared()
    bench.probing = True
    figures = {"request to PHY": [], "home REQ flit to die": [], "home CompData to PHY": [], "CompData flit to die": []}
    misses = []
    for trial in range(3):
        for requester in SOCKETS:
            home = peer(requester)
            line = world.lines[home][trial]
            address = line << LINE_SHIFT
            out_watch = bench.watches[requester]
            back_watch = bench.watches[home]
            bench.events.clear()
            for watch in bench.watches:
                watch.tx_headers.clear()
                watch.rx_headers.clear()
                watch.rx_messages.clear()
            await bench.operate(requester, "read_shared", line)
            await bench.cycles(4 * bench.half_delay + 20)

            request = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].addr == address)
            sent = first(out_watch.tx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED and h[1].addr == address)
            arrived = first(out_watch.rx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED and h[1].addr == address)
            presented = first(bench.events, lambda e: e[1] == home and e[2] == "req_out_valid" and e[3]["addr"] == address)
            cab = first(bench.events, lambda e: e[1] == home and e[2] == "req_out" and e[3].addr == address)
            home_data = first(bench.events, lambda e: e[1] == home and e[2] == "dat_in" and e[3].op == COMP_DATA
                              and cab is not None and e[3].txnid == cab[3].txnid)
            if None in (request, sent, arrived, presented, cab, home_data):
                bench.fail(f"trial {trial} socket {requester}: missing events {[x is None for x in (request, sent, arrived, presented, cab, home_data)]}")
                continue
            tracker = sent[1].txnid
            data_sent = first(back_watch.tx_headers, lambda h: h[1].opcode == fl.OP_COMP_DATA and h[1].txnid == tracker,
                              after=home_data[0])
            data_arrived = first(back_watch.rx_messages, lambda m: m[1].opcode == fl.OP_COMP_DATA
                                 and fl.Header.decode(m[1].hdr).txnid == tracker)
            delivered = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_out_valid"
                              and e[3]["opcode"] == COMP_DATA and e[3]["txnid"] == request[3].txnid)
            if None in (data_sent, data_arrived, delivered):
                bench.fail(f"trial {trial} socket {requester}: missing CompData events")
                continue
            measured = {
                "request to PHY": (request[0], sent[0]),
                "home REQ flit to die": (arrived[0], presented[0]),
                "home CompData to PHY": (home_data[0], data_sent[0]),
                "CompData flit to die": (data_arrived[0], delivered[0]),
            }
            for name, (begin, end) in measured.items():
                figures[name].append(end - begin)
                if end - begin > IDLE_BOUND:
                    misses.append(f"{name}, read {trial} of line {line:#x} by socket {requester}: start edge {begin}, "
                                  f"end edge {end}, {end - begin} edges, bound {IDLE_BOUND}")
            bench.info(f"trial {trial} socket {requester}: " + ", ".join(f"{k} {e - b}" for k, (b, e) in measured.items()))
    bench.probing = False
    for name, values in figures.items():
        bench.info(f"{name}: {values} edges, worst {max(values) if values else None} (bound {IDLE_BOUND})")
    await finish(bench, "test_idle_latency")
    for miss in misses:
        bench.fail(miss)
    bench.check("test_idle_latency targets")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_seq_read_throughput(dut):
    window = int(os.environ.get("MCB_WINDOW", "10000"))
    warmup = 1000
    count = warmup + window + 1000
    lines = {0: [home_line(0, k) for k in range(count)], 1: []}
    bench = await new_bench(dut, half_delay=50, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(1, lines[0][0])
    driver = world.env.drivers[(1, "req_in")]
    home = world.homes[0]

    # Calibrate the home so that its CompData is offered exactly 40 edges after the CA-B request transfer
    for attempt in range(3):
        bench.probing = True
        bench.events.clear()
        line = lines[0][count - 1 - attempt]
        await bench.operate(1, "read_shared", line)
        await bench.cycles(8)
        bench.probing = False
        request = first(bench.events, lambda e: e[1] == 0 and e[2] == "req_out")
        answer = first(bench.events, lambda e: e[1] == 0 and e[2] == "dat_in" and e[3].op == COMP_DATA)
        ack = first(bench.events, lambda e: e[1] == 1 and e[2] == "rsp_in" and e[3].op == COMP_ACK)
        data = first(bench.events, lambda e: e[1] == 1 and e[2] == "dat_out" and e[3].op == COMP_DATA)
        delay = answer[0] - request[0]
        bench.info(f"home answers {delay} edges after the CA-B request (latency setting {home.latency}), "
                   f"CompAck {ack[0] - data[0]} edge after the CompData")
        if delay == 40:
            break
        home.latency += 40 - delay
    else:
        bench.fail(f"could not set the home's answer to 40 edges after the request, last {delay}")
    await bench.cycles(300)
    bench.info(f"socket 1 streams ReadShared over {count} lines homed on socket 0, L = 100, 40-cycle home, window {window} edges")
    if window < 10000:
        bench.info(f"window shortened to {window} edges")
    received = lambda: handshakes(bench, 1, "dat_out", COMP_DATA)  # noqa: E731

    def counters():
        return {"edge": bench.edge_now(), "CompData at requester": received(),
                "requests accepted": handshakes(bench, 1, "req_in", READ_SHARED),
                "CA-B requests": handshakes(bench, 0, "req_out", READ_SHARED),
                "home CompData": handshakes(bench, 0, "dat_in", COMP_DATA),
                "CA-B CompAck": handshakes(bench, 0, "rsp_out", COMP_ACK),
                "new flits 1->0": bench.watches[1].total["new"], "new flits 0->1": bench.watches[0].total["new"],
                "used slots 1->0": bench.watches[1].total["slots"], "used slots 0->1": bench.watches[0].total["slots"]}

    issued = 0
    start = bench.edge_now()
    marks = {}
    while bench.edge_now() < start + warmup + window:
        while issued < count - 3 and len(driver.queue) < 2:
            agent.request(READ_SHARED, lines[0][issued])
            issued += 1
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = counters()
        if now % 1000 == 0:
            bench.info(f"{now} edges of traffic, {received()} lines received")
        await RisingEdge(bench.clk)
        bench.check("sequential reads")
    marks["end"] = counters()
    edges = marks["end"]["edge"] - marks["begin"]["edge"]
    rates = {name: (marks["end"][name] - marks["begin"][name]) / edges for name in marks["end"] if name != "edge"}
    rate = rates["CompData at requester"]
    bench.info(f"sequential ReadShared: {rate * edges:.0f} CompData beats in {edges} edges = {rate:.4f} lines per cycle "
               f"(target {THROUGHPUT_TARGET}, ceiling 0.8)")
    bench.info("per-cycle rates in the window: " + ", ".join(f"{name} {value:.3f}" for name, value in rates.items()))
    await finish(bench, "test_seq_read_throughput")
    if rate < THROUGHPUT_TARGET:
        bench.fail(f"sequential read throughput {rate:.4f} lines per cycle over {edges} edges, target {THROUGHPUT_TARGET}")
    bench.check("test_seq_read_throughput target")


TEST_NAMES = [
    "test_read_remote",
    "test_writeback",
    "test_read_unique",
    "test_clean_unique",
    "test_evict",
    "test_local_snoop_miss",
    "test_local_snoop_hit",
    "test_writeback_crosses_snoop",
    "test_backinv",
    "test_decode_error",
    "test_random_mixed",
    "test_reset_mid_traffic",
    "test_staggered_release",
    "test_idle_latency",
    "test_seq_read_throughput",
]
RANDOM_SEEDS = (11, 23, 37)

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s = bridge_2s_cases(
    __name__,
    TEST_NAMES,
    seeds={"test_random_mixed": RANDOM_SEEDS},
)
