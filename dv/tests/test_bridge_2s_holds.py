# Two-socket holds on one line at the home bridge

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, finish, first, handshakes, home_snoop_answer,  # noqa: E402
                            link_headers, modify, new_bench, peer, start_probe)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR, SOCKETS, Bench, home_line  # noqa: E402
from tlm.refmodel import (COMP, COMP_DATA, LINE_SHIFT, READ_UNIQUE, SNP_NAMES, SNP_RESP,  # noqa: E402
                          SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, E, I, M, S)

SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)


def home_snoops_total(bench, home):
    return sum(handshakes(bench, home, "snp_in", op) for op in SNP_NAMES)


async def home_snoop_started(bench, home, before, what):
    await bench.wait_until(lambda: home_snoops_total(bench, home) > before, 2000, what)


def event(bench, socket, channel, predicate=lambda msg: True):
    return first(bench.events, lambda e: e[1] == socket and e[2] == channel and predicate(e[3]))


async def soft_wait(bench, predicate, limit):
    """Wait up to limit edges for predicate and return whether it came true, without failing."""
    for _ in range(limit):
        if predicate():
            return True
        await RisingEdge(bench.clk)
        bench.check("waiting")
    return bool(predicate())


def cab_request(bench, home, line, op):
    return event(bench, home, "req_out", lambda msg: msg.op == op and msg.line == line)


# Remote request behind a local snoop
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_remote_request_during_snoop(dut):
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        line = world.lines[home][0]
        agent = await bench.operate(requester, "read_shared", line)
        core = world.agent(home, line)
        label = f"ReadUnique of line {line:#x} by socket {requester} behind a local snoop"
        start_probe(bench)
        bench.info(f"{label}: home core takes the line; the die of socket {requester} answers the snoop 150 edges late")
        agent.snoop_delay = 150
        before = home_snoops_total(bench, home)
        core.operate("read_unique", line)
        await home_snoop_started(bench, home, before, f"{label}: home snoop")
        agent.operate("read_unique", line)
        await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
        agent.snoop_delay = 0
        await bench.cycles(8)
        snoop, answer = home_snoop_answer(bench, home, line)
        presented = cab_request(bench, home, line, READ_UNIQUE)
        arrived = first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_READ_UNIQUE
                        and h[1].addr == line << LINE_SHIFT)
        bench.info(f"{label}: request at the home PHY edge {arrived and arrived[0]}, local snoop answered edge "
                   f"{answer and answer[0]}, CA-B ReadUnique edge {presented and presented[0]}")
        if arrived is None or answer is None or arrived[0] >= answer[0]:
            bench.fail(f"{label}: setup did not bring the request to the home while the snoop was in the snoop table")
        elif presented is None or presented[0] <= answer[0]:
            bench.fail(f"{label}: the request was presented to the local home at edge {presented and presented[0]}, "
                       f"before the local snoop was answered at edge {answer[0]}")
        bench.expect_state(requester, line, (E, M))
        await bench.operate(requester, "evict", line)
        await bench.operate(home, "evict", line)
    bench.probing = False
    await finish(bench, "test_remote_request_during_snoop")


# Local snoop meeting a proxy transaction in its home phase
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_home_phase_snoop(dut):
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        line = world.lines[home][1]
        agent = await bench.operate(requester, "read_shared", line)
        core = world.agent(home, line)
        label = f"local snoop of line {line:#x} meets the home phase of socket {requester}'s ReadUnique"
        start_probe(bench)
        bench.info(f"{label}: home core asks first, then socket {requester} upgrades")
        core.operate("read_unique", line)
        agent.operate("read_unique", line)
        await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
        await bench.cycles(8)
        presented = cab_request(bench, home, line, READ_UNIQUE)
        snoop, answer = home_snoop_answer(bench, home, line)
        granted = event(bench, home, "dat_in", lambda msg: msg.op == COMP_DATA and presented is not None
                        and msg.txnid == presented[3].txnid)
        edges = [item[0] if item else None for item in (presented, snoop, answer, granted)]
        bench.info(f"{label}: CA-B ReadUnique edge {edges[0]}, local snoop edge {edges[1]}, answer edge {edges[2]}, "
                   f"local home grant edge {edges[3]}")
        if None in edges or not edges[0] < edges[1] < edges[3]:
            bench.fail(f"{label}: setup did not bring the snoop while the request waited at the local home ({edges})")
        elif edges[2] >= edges[3]:
            bench.fail(f"{label}: the snoop was answered at edge {edges[2]}, not ahead of the local home's grant at "
                       f"edge {edges[3]}")
        if answer is not None and (answer[3].state != I):
            bench.fail(f"{label}: expected the snoop answered I, saw {answer[3]}")
        bench.expect_state(requester, line, (E, M))
        await bench.operate(requester, "evict", line)
    bench.probing = False
    await finish(bench, "test_home_phase_snoop")


# WriteBack waiting unpresented at the proxy
async def blocked_request_out(bench, home, blocker, what):
    """Stall die_req_out of home and leave a CA-B ReadShared of blocker offered there."""
    world = bench.world
    requester = peer(home)
    world.env.monitors[(home, "req_out")].stall = 1.0
    world.agent(requester, blocker).operate("read_shared", blocker)
    await bench.wait_until(lambda: event(bench, home, "req_out_valid", lambda fields: fields["addr"] == blocker << LINE_SHIFT),
                           500, f"{what}: blocking request offered")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_writeback_answered_from_proxy(dut):
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        line, blocker = world.lines[home][2], world.lines[home][3]
        agent, value = await modify(bench, requester, line)
        core = world.agent(home, line)
        label = f"WriteBack of line {line:#x} from socket {requester} waiting unpresented"
        start_probe(bench)
        await blocked_request_out(bench, home, blocker, label)
        bench.info(f"{label}: die_req_out stalled behind a read of {blocker:#x}; WriteBack, then the home core asks")
        agent.operate("write_back", line)
        await bench.wait_until(lambda: first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_WRITE_BACK),
                               500, f"{label}: WriteBack at the home")
        await bench.cycles(12)
        before = home_snoops_total(bench, home)
        core.operate("read_unique", line)
        await home_snoop_started(bench, home, before, f"{label}: home snoop")
        stalled = await soft_wait(bench, lambda: home_snoop_answer(bench, home, line)[1], 300)
        released = bench.edge_now()
        world.env.monitors[(home, "req_out")].stall = 0.0
        await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line) and world.idle(), 3000,
                               f"{label}: all to complete")
        await bench.cycles(4 * bench.half_delay + 20)
        snoop, answer = home_snoop_answer(bench, home, line)
        offered = event(bench, home, "req_out_valid", lambda fields: fields["addr"] == line << LINE_SHIFT)
        if offered is not None and snoop is not None and offered[0] <= snoop[0]:
            bench.fail(f"{label}: setup failed, the WriteBack was offered on die_req_out at edge {offered[0]}, before "
                       f"the snoop at edge {snoop[0]}")
        seen = answer[3] if answer else None
        if not stalled:
            bench.fail(f"{label}: the local snoop was not answered within 300 edges while die_req_out was stalled; it was "
                       f"answered {seen and (seen.op, seen.state, seen.dirty)} at edge {answer and answer[0]}, after "
                       f"die_req_out was released at edge {released}")
        if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != value:
            bench.fail(f"{label}: expected SnpRespData I dirty with the WriteBack's data from the proxy, saw {seen}")
        if link_headers(bench, home, SNOOP_OPCODES, line << LINE_SHIFT):
            bench.fail(f"{label}: the home bridge snooped socket {requester} instead of answering from the WriteBack")
        if cab_writebacks_of(bench, home, line):
            bench.fail(f"{label}: the WriteBack was presented to the local home after its data answered the snoop")
        comp = event(bench, requester, "rsp_out", lambda msg: msg.op == COMP)
        if comp is None or comp[3].err:
            bench.fail(f"{label}: expected Comp without err for the WriteBack, saw {comp and comp[3]}")
        if core.data.get(line) != value:
            bench.fail(f"{label}: the home core did not read the written-back value")
        bench.info(f"{label}: answer {seen and (seen.op, seen.state, seen.dirty)} at edge {answer and answer[0]}, "
                   f"Comp at edge {comp and comp[0]}")
        await bench.operate(home, "evict", line)
        await bench.operate(requester, "evict", blocker)
    bench.probing = False
    await finish(bench, "test_writeback_answered_from_proxy")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_writeback_answered_behind_grant(dut):
    half_delay = 8
    requester, home = 1, 0
    line = home_line(home, 0x21)
    lines = {home: [line], requester: [home_line(requester, 0x420 + k) for k in range(40)]}
    bench = Bench(dut, half_delay)
    await bench.start()
    bench.hold_credits(home, fl.RSP)
    bench.info(f"bring-up with every RSP credit of socket {requester} held in the PHY model")
    await bench.bring_up(world_options={"stall": 0.0, "gap": 0.0, "lines": lines}, seed=5)
    world = bench.world
    bench.probing = True
    spare = iter(lines[requester])

    async def kick():
        spare_line = next(spare)
        world.agent(home, spare_line).operate("read_shared", spare_line)

    core = world.agent(home, line)
    label = f"WriteBack of line {line:#x} from socket {requester} behind its own unacknowledged grant"
    bench.info(f"{label}: ReadUnique and store while the CompAck cannot leave, then WriteBack")
    agent, value = await modify(bench, requester, line)
    agent.operate("write_back", line)
    await bench.wait_until(lambda: first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_WRITE_BACK),
                           500, f"{label}: WriteBack at the home")
    await bench.cycles(12)
    before = home_snoops_total(bench, home)
    core.operate("read_unique", line)
    await home_snoop_started(bench, home, before, f"{label}: home snoop")
    answered = await soft_wait(bench, lambda: home_snoop_answer(bench, home, line)[1], 300)
    released = bench.edge_now()
    bench.info(f"{label}: returning the RSP credits")
    await bench.give_credits(home, fl.RSP, None, kick)
    await bench.wait_until(lambda: world.idle(), 3000, f"{label}: all to complete")
    await bench.cycles(4 * half_delay + 20)
    snoop, answer = home_snoop_answer(bench, home, line)
    seen = answer[3] if answer else None
    offered = event(bench, home, "req_out_valid", lambda fields: fields["addr"] == line << LINE_SHIFT
                    and fields["opcode"] == WRITE_BACK)
    comp = event(bench, requester, "rsp_out", lambda msg: msg.op == COMP)
    bench.info(f"{label}: snoop edge {snoop and snoop[0]}, answer {seen and (seen.op, seen.state, seen.dirty)} at edge "
               f"{answer and answer[0]}, credits returned from edge {released}, WriteBack offered to the local home at "
               f"edge {offered and offered[0]}, Comp at edge {comp and comp[0]}")
    if offered is not None and snoop is not None and offered[0] <= snoop[0]:
        bench.fail(f"{label}: setup failed, the WriteBack was offered to the local home before the snoop")
    if not answered:
        bench.fail(f"{label}: the local snoop was not answered within 300 edges while the WriteBack waited unpresented")
    if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: expected SnpRespData I dirty with the WriteBack's data from the proxy, saw {seen}")
    if link_headers(bench, home, SNOOP_OPCODES, line << LINE_SHIFT):
        bench.fail(f"{label}: the home bridge snooped socket {requester} instead of answering from the WriteBack")
    if cab_writebacks_of(bench, home, line):
        bench.fail(f"{label}: the WriteBack was presented to the local home after its data answered the snoop")
    if comp is None or comp[3].err:
        bench.fail(f"{label}: expected Comp without err for the WriteBack, saw {comp and comp[3]}")
    if core.data.get(line) != value:
        bench.fail(f"{label}: the home core did not read the written-back value")
    bench.probing = False
    await finish(bench, "test_writeback_answered_behind_grant")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_snoop_stale_writeback(dut):
    half_delay = 16
    requester, home = 1, 0
    offsets = range(-2, 9, 2)
    lines = {home: [home_line(home, k) for k in range(len(offsets))],
             requester: [home_line(requester, 0x400 + k) for k in range(40)]}
    bench = Bench(dut, half_delay)
    await bench.start()
    bench.hold_credits(home, fl.REQ)
    bench.info(f"bring-up with every REQ credit of socket {requester} held in the PHY model")
    await bench.bring_up(world_options={"stall": 0.0, "gap": 0.0, "lines": lines}, seed=3)
    world = bench.world
    bench.probing = True
    spare = iter(lines[requester])

    async def kick():
        line = next(spare)
        world.agent(home, line).operate("read_shared", line)

    for index, offset in enumerate(offsets):
        line = lines[home][index]
        core = world.agent(home, line)
        label = f"stale WriteBack of line {line:#x} from socket {requester}, second snoop at offset {offset}"
        await bench.give_credits(home, fl.REQ, 1, kick)
        agent, value = await modify(bench, requester, line)
        start_probe(bench)
        bench.info(f"{label}: first snoop crosses the WriteBack, which waits for a REQ credit")
        before = home_snoops_total(bench, home)
        core.operate("read_unique", line)
        await home_snoop_started(bench, home, before, f"{label}: first snoop")
        agent.operate("write_back", line)
        await bench.wait_until(lambda: not core.busy(line), 2000, f"{label}: home core grant")
        await bench.operate(home, "store", line)
        newer = core.data[line]
        await bench.operate(home, "write_back", line)
        bench.info(f"{label}: home core wrote a newer value; passing one REQ credit to socket {requester}")
        sent = lambda: first(bench.watches[requester].tx_headers, lambda h: h[1].opcode == fl.OP_WRITE_BACK  # noqa: E731
                             and h[1].addr == line << LINE_SHIFT)
        await bench.give_credits(home, fl.REQ, 1, kick)
        await bench.wait_until(sent, 500, f"{label}: WriteBack on the link")
        wait = sent()[0] + half_delay + offset - bench.edge_now() - 1
        if wait > 0:
            await bench.cycles(wait)
        answered = []
        world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
        await bench.wait_until(lambda: answered and not agent.busy(line), 2000, f"{label}: second snoop and Comp")
        await bench.cycles(8)
        arrived = first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_WRITE_BACK
                        and h[1].addr == line << LINE_SHIFT)
        snoops = [e for e in bench.events if e[1] == home and e[2] == "snp_in" and e[3].line == line]
        second = snoops[-1] if len(snoops) == 2 else None
        answer = event(bench, home, "rsp_out", lambda msg: second is not None and msg.txnid == second[3].txnid) or \
            event(bench, home, "dat_out", lambda msg: second is not None and msg.txnid == second[3].txnid)
        comp = event(bench, requester, "rsp_out", lambda msg: msg.op == COMP)
        bench.info(f"{label}: WriteBack at the home PHY edge {arrived and arrived[0]}, second snoop edge "
                   f"{second and second[0]}, answer {answer and answer[3].op} edge {answer and answer[0]}, "
                   f"Comp at the requester edge {comp and comp[0]}")
        if second is None or answer is None:
            bench.fail(f"{label}: expected two local snoops and an answer to the second, saw {len(snoops)}")
        elif answer[3].op != SNP_RESP or answer[3].state != I:
            bench.fail(f"{label}: the second snoop expected SnpResp I (the sender is no longer present), "
                       f"saw {answer[3]}")
        if cab_writebacks_of(bench, home, line):
            bench.fail(f"{label}: the stale WriteBack was presented to the local home")
        if comp is None or comp[3].err:
            bench.fail(f"{label}: expected Comp without err for the stale WriteBack, saw {comp and comp[3]}")
        if world.homes[home].memory.get(line) != newer:
            bench.fail(f"{label}: memory lost the home core's newer value")
        bench.check(label)
    bench.info("returning every banked REQ credit")
    await bench.give_credits(home, fl.REQ, None, kick)
    bench.probing = False
    await finish(bench, "test_snoop_stale_writeback")


# WriteBack presented and snoop waiting for its Comp
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_writeback_home_phase_snoop(dut):
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        line = world.lines[home][4]
        agent, value = await modify(bench, requester, line)
        core = world.agent(home, line)
        label = f"presented WriteBack of line {line:#x} from socket {requester}"
        start_probe(bench)
        bench.info(f"{label}: die_req_out of the home stalled; WriteBack, then the home core reads")
        world.env.monitors[(home, "req_out")].stall = 1.0
        agent.operate("write_back", line)
        await bench.wait_until(lambda: event(bench, home, "req_out_valid", lambda f: f["addr"] == line << LINE_SHIFT),
                               500, f"{label}: WriteBack offered")
        before = home_snoops_total(bench, home)
        core.operate("read_shared", line)
        await home_snoop_started(bench, home, before, f"{label}: home snoop")
        await bench.cycles(50)
        world.env.monitors[(home, "req_out")].stall = 0.0
        await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, f"{label}: both to complete")
        await bench.cycles(8)
        snoop, answer = home_snoop_answer(bench, home, line)
        comp = event(bench, home, "rsp_in", lambda msg: msg.op == COMP)
        seen = answer[3] if answer else None
        bench.info(f"{label}: snoop edge {snoop and snoop[0]}, local home Comp edge {comp and comp[0]}, answer "
                   f"{seen and seen.op} edge {answer and answer[0]}")
        if seen is None or comp is None or answer[0] <= comp[0]:
            bench.fail(f"{label}: the snoop was answered at edge {answer and answer[0]}, not after the local home's "
                       f"Comp for the WriteBack at edge {comp and comp[0]}")
        elif seen.op != SNP_RESP or seen.state != I:
            bench.fail(f"{label}: expected SnpResp I without data, saw {seen}")
        if core.data.get(line) != value or world.model.golden.get(line) != value:
            bench.fail(f"{label}: the home core did not read the written-back value")
        if event(bench, requester, "rsp_out", lambda msg: msg.op == COMP) is None:
            bench.fail(f"{label}: the WriteBack got no Comp")
        await bench.operate(home, "evict", line)
    bench.probing = False
    await finish(bench, "test_writeback_home_phase_snoop")


# Dirty answers to a CA-B ReadShared
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_dirty_shared(dut):
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0)
    world = bench.world
    bench.probing = True
    requester, home = 1, 0
    line, flagged, faulty = world.lines[home][5:8]
    label = f"line {line:#x}"
    bench.info(f"{label}: home core modifies; socket {requester} reads shared, evicts; home core reads again")
    await modify(bench, home, line)
    value = world.model.golden[line]
    reader = await bench.operate(requester, "read_shared", line)
    if reader.data.get(line) != value:
        bench.fail(f"{label}: the remote ReadShared did not return the home core's modified value")
    await bench.operate(requester, "evict", line)
    await bench.operate(home, "evict", line)
    core = await bench.operate(home, "read_shared", line)
    if core.data.get(line) != world.model.golden.get(line) or world.homes[home].memory.get(line) != value:
        bench.fail(f"{label}: after the remote Evict the local read returned {core.data.get(line):#x}, golden "
                   f"{world.model.golden.get(line):#x}")
    await bench.operate(home, "evict", line)
    await bench.expect_no_errors()
    bench.check("clean ReadShared")

    bench.info(f"line {flagged:#x}: the local home marks its clean CompData to a CA-B ReadShared dirty")
    await modify(bench, home, flagged)
    world.homes[home].dirty_shared = "flag"
    reader = await bench.operate(requester, "read_shared", flagged)
    world.homes[home].dirty_shared = None
    bench.expect_state(requester, flagged, (S,))
    if reader.data.get(flagged) != world.model.golden.get(flagged):
        bench.fail(f"line {flagged:#x}: the requester did not get the data of the dirty-marked CompData")
    await bench.cycles(20)
    apb = bench.apb[home]
    status = await apb.read(CSR["CSR_ERR_STATUS"])
    kind = await apb.read(CSR["CSR_ERR_KIND"])
    address = await apb.read(CSR["CSR_ERR_ADDR_LO"]) | (await apb.read(CSR["CSR_ERR_ADDR_HI"])) << 32
    bench.info(f"line {flagged:#x}: ERR_STATUS {status:#x}, ERR_KIND {kind:#x}, ERR_ADDR {address:#x}")
    wanted = 1 << CSR["ERR_DIRTY_SHARED"]
    if status != wanted or kind != (1 << 31) | CSR["ERR_DIRTY_SHARED"] or address != flagged << LINE_SHIFT:
        bench.fail(f"line {flagged:#x}: expected ERR_STATUS {wanted:#x}, ERR_KIND {(1 << 31) | CSR['ERR_DIRTY_SHARED']:#x} "
                   f"and ERR_ADDR {flagged << LINE_SHIFT:#x}, saw {status:#x}, {kind:#x}, {address:#x}")
    if await bench.error_status(requester):
        bench.fail(f"socket {requester} logged an error for the dirty answer of the peer's local home")
    await apb.write(CSR["CSR_ERR_STATUS"], status)
    await apb.write(CSR["CSR_IRQ_STATUS"], status)
    await bench.operate(requester, "evict", flagged)
    await bench.operate(home, "evict", flagged)
    bench.check("dirty-marked ReadShared")

    bench.info(f"line {faulty:#x}: the local home passes dirty data unwritten; the model must report a grant fault")
    await modify(bench, home, faulty)
    world.homes[home].dirty_shared = "data"
    agent = world.agent(requester, faulty)
    agent.operate("read_shared", faulty)
    for _ in range(1000):
        await RisingEdge(bench.clk)
        if bench.errors or not agent.busy(faulty):
            break
    grant_faults = [text for text in bench.errors if "[grant]" in text]
    bench.info(f"line {faulty:#x}: checks raised {bench.errors[:2]}")
    if len(grant_faults) != 1:
        bench.fail(f"line {faulty:#x}: expected the model to raise one grant fault, saw {bench.errors}")
    else:
        bench.errors.remove(grant_faults[0])
    status = await bench.error_status(home)
    if not status & (1 << CSR["ERR_DIRTY_SHARED"]):
        bench.fail(f"line {faulty:#x}: ERR_STATUS {status:#x} lacks DIRTY_SHARED")
    # The model stops at its first fault, so the die's CompAck for this grant matches nothing
    bench.errors = [text for text in bench.errors if "CompAck" not in text]
    bench.probing = False
    bench.world.stop()
    bench.world = None
    bench.check("test_dirty_shared")
    bench.info("test_dirty_shared: clean, dirty-marked and dirty answers handled as specified")


TESTS = ["test_remote_request_during_snoop", "test_home_phase_snoop", "test_writeback_answered_from_proxy",
         "test_writeback_answered_behind_grant",
         "test_snoop_stale_writeback", "test_writeback_home_phase_snoop", "test_dirty_shared"]


# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_holds = bridge_2s_cases(__name__, TESTS)
