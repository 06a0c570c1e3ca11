# Two-socket hold releases and remote snoops behind partly answered reads

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import first, new_bench, peer, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, SOCKETS, home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, COMP_ACK, LINE_SHIFT, SNP_RESP, SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, WRITE_BACK, E, I, M, S  # noqa: E402

INJECTED_TXNID = 60
# Release bounds at the ports. The section "Holds on one line" of the interface specification lets a
# held snoop start its next lookup 3 cycles after its releasing event reaches the snoop engine, and a
# held remote request take the proxy's input stage 5 cycles after its event under steady link input.
# The Performance budgets of the same specification cover the paths on either side: 6 cycles for a
# flit to reach its consumer (CompData flit to die DAT valid), 4 from a snoop's lookup to its answer
# (filter-miss local snoop) and 6 from the proxy's input to die REQ valid (remote REQ flit to die REQ
# valid, 2S). The snoop answer that frees a snoop-table entry is sampled at the port no earlier than
# the entry leaves the table.
SNOOP_RELEASE_BOUND = 6 + 3 + 4
REQUEST_RELEASE_BOUND = 5 + 6


class AckHold:
    """Holds the die's CompAck for one line of one caching agent until released."""

    def __init__(self, bench, socket, line):
        self.env = bench.world.env
        self.agent = bench.world.agent(socket, line)
        self.socket = socket
        self.line = line
        self.held = []
        self.armed = False
        self.receive = self.agent.receive
        self.send = self.env.send
        self.agent.receive = self._receive
        self.env.send = self._send

    def _receive(self, channel, msg):
        self.armed = channel == "dat_out" and self.agent.by_txnid.get(msg.txnid) == self.line
        try:
            return self.receive(channel, msg)
        finally:
            self.armed = False

    def _send(self, socket, channel, msg, on_accept=None):
        if self.armed and socket == self.socket and channel == "rsp_in" and msg.op == COMP_ACK:
            self.held.append((msg, on_accept))
            return
        self.send(socket, channel, msg, on_accept)

    def release(self):
        self.agent.receive = self.receive
        self.env.send = self.send
        for msg, on_accept in self.held:
            self.send(self.socket, "rsp_in", msg, on_accept)
        held, self.held = self.held, []
        return held


def die_snoops(bench, socket, line):
    return [event for event in bench.events if event[1] == socket and event[2] == "snp_out" and event[3].line == line]


async def snoop_behind_partial_read(bench, requester, target, evicted, read):
    """A remote snoop of a line whose read has its CompData but not yet the die's CompAck.

    The snoop rides in the middle of a train of Comps for Evicts, so other
    tracker entries retire in every cycle around its arrival and while it waits.
    """
    world = bench.world
    home = peer(requester)
    label = f"socket {requester}, line {target:#x}"
    agent = world.agent(requester, target)
    agent.clean_without_data = True
    for line in evicted:
        world.agent(requester, line).operate("read_shared", line)
    await bench.wait_until(lambda: not any(world.agent(requester, line).busy(line) for line in evicted), 5000,
                           f"{label}: {len(evicted)} lines to evict later")
    start_probe(bench)

    bench.info(f"{label}: ReadShared with the die's CompAck held back")
    hold = AckHold(bench, requester, target)
    agent.operate("read_shared", target)
    await bench.wait_until(lambda: hold.held, 2000, f"{label}: CompData and the held CompAck")
    data_edge = bench.edge_now()

    bench.info(f"{label}: {len(evicted)} Evicts; a SnpShared from home {home} is injected into the PHY with their "
               f"eighth Comp")
    towards = FlitEditor(bench, home)
    back = FlitEditor(bench, requester)
    header = fl.Header(opcode=fl.OP_SNP_SHARED, src=home, txnid=INJECTED_TXNID, addr=target << LINE_SHIFT).encode()
    comps = []

    def eighth_comp(headers):
        comps.extend(item for item in headers if item.opcode == fl.OP_COMP)
        return len(comps) >= 8

    towards.inject(header, after=data_edge, carrying=eighth_comp)
    back.remove(lambda h: h.opcode == fl.OP_SNP_RESP and h.txnid == INJECTED_TXNID)
    back.credit(fl.SNP, -1, after=data_edge)
    retire_start = bench.edge_now()
    for line in evicted:
        world.agent(requester, line).operate("evict", line)
    await bench.wait_until(lambda: not towards.pending(), 2000, f"{label}: a flit to carry the injected snoop")
    for line in read:
        world.agent(requester, line).operate("read_shared", line)
    others = evicted + read
    await bench.wait_until(lambda: not any(world.agent(requester, line).busy(line) for line in others), 3000,
                           f"{label}: the other requests")
    await bench.cycles(40)
    retired = [event for event in bench.events if event[0] >= retire_start and event[1] == requester
               and ((event[2] == "rsp_out" and event[3].op != COMP_ACK) or (event[2] == "rsp_in" and event[3].op == COMP_ACK))]
    early = die_snoops(bench, requester, target)
    arrival = towards.log[0][0] + bench.half_delay
    around = sorted(event[0] for event in retired if arrival <= event[0] <= arrival + 12)
    bench.info(f"{label}: {len(retired)} other completions and CompAcks since edge {retire_start}, at edges {around} "
               f"in the 12 edges after the snoop's flit reached the PHY (edge {arrival}); die snoops of the line so far "
               f"{len(early)}")
    if len(retired) < len(others):
        bench.fail(f"{label}: expected {len(others)} other requests to retire around the snoop, saw {len(retired)}")
    if early:
        bench.fail(f"{label}: the remote snoop reached the die at edge {early[0][0]} while its read still waited for the "
                   f"die's CompAck (CompData at edge {data_edge})")

    bench.info(f"{label}: release the CompAck; the snoop must then reach the die")
    released = hold.release()
    dbid = released[0][0].txnid
    await bench.wait_until(lambda: die_snoops(bench, requester, target), 1000, f"{label}: the snoop at the die")
    ack = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_in" and e[3].op == COMP_ACK
                and e[3].txnid == dbid, after=data_edge)
    snoop = die_snoops(bench, requester, target)[-1]
    bench.info(f"{label}: CompAck taken at edge {ack and ack[0]}, snoop at the die at edge {snoop[0]}")
    if ack is None or snoop[0] <= ack[0]:
        bench.fail(f"{label}: snoop at the die at edge {snoop[0]}, not after the CompAck (edge {ack and ack[0]})")
    if snoop[3].op != SNP_SHARED:
        bench.fail(f"{label}: the die got snoop opcode {snoop[3].op}, SnpShared was injected")
    await bench.wait_until(lambda: len(back.log) >= 2, 2000, f"{label}: the answer and the SNP credit at the PHY")
    towards.credit(fl.RSP, +1)
    for line in read:
        await bench.operate(requester, "evict", line)
    await bench.wait_until(lambda: not towards.pending(), 2000, f"{label}: an RSP credit return to raise")
    bench.expect_state(requester, target, (S,))
    agent.clean_without_data = False
    bench.info(f"{label}: PHY edits {towards.log + back.log}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_snoop_behind_partial_read(dut):
    lines = {home: [home_line(home, 0x300 + k) for k in range(60)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    for requester in SOCKETS:
        pool = lines[peer(requester)]
        await snoop_behind_partial_read(bench, requester, pool[0], pool[1:49], pool[49:53])
        bench.check(f"snoop behind a partly answered read at socket {requester}")
    bench.probing = False
    await bench.drain()
    await bench.expect_no_errors()
    bench.check("test_snoop_behind_partial_read")


# Hold releases at the home bridge
def release_figure(bench, label, ends, next_step, bound):
    if ends is None or next_step is None:
        bench.fail(f"{label}: events missing (hold end {ends}, next step {next_step})")
        return None
    took = next_step - ends
    bench.info(f"{label}: hold ended at edge {ends}, next step at the ports at edge {next_step}, {took} cycles "
               f"(bound {bound})")
    # Collect misses and report them at the end, so every figure is measured
    if took > bound:
        bench.release_misses.append(f"{label}: {took} cycles from the end of the hold (edge {ends}) to the next step "
                                    f"(edge {next_step}), bound {bound}")
    if took < 0:
        bench.fail(f"{label}: the held item moved at edge {next_step}, before its hold ended at edge {ends}")
    return took


async def snoop_held_by_backinv(bench, requester, members):
    """A local-home snoop of a line under back-invalidation waits until the back-invalidation ends."""
    world = bench.world
    home = peer(requester)
    label = f"snoop held by a back-invalidation, socket {requester}"
    bench.info(f"{label}: fill set {members[0] % FILTER_SETS:#x} of home {home} with 16 shared lines")
    for line in members[:16]:
        await bench.operate(requester, "read_shared", line)
    start_probe(bench)
    snoops = world.env.monitors[(requester, "snp_out")]
    snoops.stall = 1.0
    newcomer = members[16]
    bench.info(f"{label}: read {newcomer:#x}, the 17th line of the set, with the die's snoop input stalled")
    world.agent(requester, newcomer).operate("read_shared", newcomer)
    await bench.wait_until(lambda: link_headers(bench, home, (fl.OP_SNP_BACK_INV,)), 2000, f"{label}: SnpBackInv on the link")
    sent, backinv = link_headers(bench, home, (fl.OP_SNP_BACK_INV,))[0]
    victim = backinv.addr >> LINE_SHIFT
    bench.info(f"{label}: SnpBackInv of victim {victim:#x} left at edge {sent}; the local home snoops the victim")
    answered = []
    world.homes[home]._snoop_cab(victim, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: first(bench.events, lambda e: e[1] == home and e[2] == "snp_in" and e[3].line == victim),
                           500, f"{label}: the local-home snoop taken")
    await bench.cycles(4 * bench.half_delay + 40)
    held = first(bench.events, lambda e: e[1] == home and e[2] == "snp_in" and e[3].line == victim)
    early = first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out_valid",) and e[3]["txnid"] == held[3].txnid
                  and e[3]["opcode"] in (SNP_RESP,))
    if answered or early:
        bench.fail(f"{label}: the snoop of victim {victim:#x} was answered while its back-invalidation was out")
    snoops.stall = 0.0
    await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label}: the snoop answer and the read")
    await bench.cycles(8)
    reply = first(link_headers(bench, requester, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA), rx=True),
                  lambda item: item[1].txnid == backinv.txnid)
    valid = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_out_valid" and e[3]["opcode"] == SNP_RESP
                  and e[3]["txnid"] == held[3].txnid)
    answer = first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out", "dat_out") and e[3].txnid == held[3].txnid
                   and e[3].op in (SNP_RESP, SNP_RESP_DATA))
    if answer is None or answer[3].op != SNP_RESP or answer[3].state != I:
        bench.fail(f"{label}: expected SnpResp I for the back-invalidated victim, saw {answer[3] if answer else None}")
    bench.expect_state(requester, victim, (I,))
    return release_figure(bench, label, reply and reply[0], valid and valid[0], SNOOP_RELEASE_BOUND)


async def request_held_by_snoop(bench, requester, line):
    """A remote request for a line with a local-home snoop in the snoop table waits until the snoop completes."""
    world = bench.world
    home = peer(requester)
    label = f"request held by a snoop, socket {requester}"
    await bench.operate(requester, "read_shared", line)
    start_probe(bench)
    snoops = world.env.monitors[(requester, "snp_out")]
    snoops.stall = 1.0
    answered = []
    bench.info(f"{label}: the local home snoops line {line:#x}, held by socket {requester}, with the die's snoop input stalled")
    world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: link_headers(bench, home, (fl.OP_SNP_UNIQUE,), line << LINE_SHIFT), 1000,
                           f"{label}: SnpUnique on the link")
    agent = world.agent(requester, line)
    agent.operate("read_unique", line)
    await bench.wait_until(lambda: link_headers(bench, requester, (fl.OP_READ_UNIQUE,), line << LINE_SHIFT, rx=True), 1000,
                           f"{label}: ReadUnique at the home")
    await bench.cycles(2 * bench.half_delay + 40)
    early = first(bench.events, lambda e: e[1] == home and e[2] == "req_out_valid" and e[3]["addr"] == line << LINE_SHIFT)
    if early:
        bench.fail(f"{label}: the ReadUnique was presented at edge {early[0]} while the snoop of its line was in the table")
    snoops.stall = 0.0
    await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label}: the snoop answer and the ReadUnique")
    await bench.cycles(8)
    snoop = first(bench.events, lambda e: e[1] == home and e[2] == "snp_in" and e[3].line == line)
    answer = first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out", "dat_out") and e[3].txnid == snoop[3].txnid
                   and e[3].op in (SNP_RESP, SNP_RESP_DATA))
    presented = first(bench.events, lambda e: e[1] == home and e[2] == "req_out_valid" and e[3]["addr"] == line << LINE_SHIFT)
    bench.expect_state(requester, line, (E, M))
    return release_figure(bench, label, answer and answer[0], presented and presented[0], REQUEST_RELEASE_BOUND)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_hold_release(dut):
    lines = {home: [home_line(home, 0x1B7 + FILTER_SETS * k) for k in range(17)] + [home_line(home, 0x55)]
             for home in SOCKETS}
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    bench.release_misses = []
    figures = []
    for requester in SOCKETS:
        pool = lines[peer(requester)]
        figures.append(await snoop_held_by_backinv(bench, requester, pool[:17]))
        figures.append(await request_held_by_snoop(bench, requester, pool[17]))
        bench.check(f"hold releases at socket {peer(requester)}")
    bench.probing = False
    bench.info(f"release cycles: snoop behind a back-invalidation {figures[0::2]} (bound {SNOOP_RELEASE_BOUND}), "
               f"request behind a snoop {figures[1::2]} (bound {REQUEST_RELEASE_BOUND})")
    await bench.drain()
    await bench.expect_no_errors()
    for miss in bench.release_misses:
        bench.fail(miss)
    bench.check("test_hold_release")


async def writeback_from_proxy_buffer(bench, requester, line):
    """A local-home snoop meets a WriteBack that waits unpresented at the home, its sender still present.

    The requester's link CompAck for its ReadUnique is held back at the PHY, so
    the WriteBack that follows waits in its proxy entry behind the grant.
    """
    world = bench.world
    home = peer(requester)
    address = line << LINE_SHIFT
    label = f"WriteBack answered from the proxy buffer, line {line:#x}, socket {requester}"
    back = FlitEditor(bench, requester)
    for watch in bench.watches:
        watch.tx_headers.clear()
        watch.rx_headers.clear()
    bench.events.clear()
    back.remove(lambda header: header.opcode == fl.OP_COMP_ACK, after=bench.edge_now())
    agent = await bench.operate(requester, "read_unique", line)
    await bench.wait_until(lambda: not back.pending(), 1000, f"{label}: the link CompAck held at the PHY")
    held = back.watch.removed[-1].encode()
    grants = [header.dbid for _, header in bench.watches[home].tx_headers if header.opcode == fl.OP_COMP_DATA]
    bench.info(f"{label}: link CompAck txnid {back.watch.removed[-1].txnid} held at the PHY; CompData grant entries "
               f"sent since the read {grants}")
    if grants != [back.watch.removed[-1].txnid]:
        bench.fail(f"{label}: the CompAck held at the PHY does not acknowledge the ReadUnique's CompData")
    await bench.operate(requester, "store", line)
    value = agent.data[line]
    agent.operate("write_back", line)
    await bench.wait_until(lambda: any(header.opcode == fl.OP_WRITE_BACK and header.addr == address
                                       for _, header in bench.watches[requester].rx_headers), 1000, f"{label}: WriteBack at the home")
    await bench.cycles(20)
    if [event for event in bench.events if event[1] == home and event[2] == "req_out" and event[3].line == line
            and event[3].op == WRITE_BACK]:
        bench.fail(f"{label}: the WriteBack was presented while its sender's CompAck was outstanding")
    answered = []
    world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered, 1000, f"{label}: the snoop answer")
    snoop = next((event for event in bench.events if event[1] == home and event[2] == "snp_in" and event[3].line == line), None)
    answer = next((event for event in bench.events if snoop and event[1] == home and event[2] in ("rsp_out", "dat_out")
                   and event[3].txnid == snoop[3].txnid and event[3].op in (SNP_RESP, SNP_RESP_DATA)), None)
    seen = answer[3] if answer else None
    bench.info(f"{label}: local-home snoop answered with {seen}")
    if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != value:
        bench.fail(f"{label}: expected SnpRespData I dirty with the WriteBack's line from the proxy buffer, saw {seen}")
    if any(header.opcode in (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE) and header.addr == address
           for _, header in bench.watches[home].tx_headers):
        bench.fail(f"{label}: socket {requester} was snooped although its WriteBack waited at the home")
    back.inject(held, after=bench.edge_now())
    await bench.wait_until(lambda: not agent.busy(line) and not back.pending(), 2000, f"{label}: the WriteBack's Comp")
    await bench.cycles(2 * bench.half_delay + 20)
    if [event for event in bench.events if event[1] == home and event[2] == "req_out" and event[3].line == line
            and event[3].op == WRITE_BACK]:
        bench.fail(f"{label}: the WriteBack answered from the proxy buffer was presented to the local home")
    comp = next((event for event in bench.events if event[1] == requester and event[2] == "rsp_out" and event[3].op == COMP), None)
    if comp is None or comp[3].err or comp[3].state != I:
        bench.fail(f"{label}: expected Comp I without err for the WriteBack, saw {comp[3] if comp else None}")
    bench.info(f"{label}: WriteBack completed with {comp[3] if comp else None}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_writeback_behind_open_grant(dut):
    lines = {home: [home_line(home, 0x49 + k) for k in range(4)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    for requester in SOCKETS:
        await writeback_from_proxy_buffer(bench, requester, lines[peer(requester)][0])
        bench.check(f"WriteBack behind an open grant at socket {peer(requester)}")
    bench.probing = False
    await bench.drain()
    await bench.expect_no_errors()
    bench.check("test_writeback_behind_open_grant")


def link_headers(bench, sender, opcodes, address=None, rx=False):
    watch = bench.watches[sender]
    return [(stamp, header) for stamp, header in (watch.rx_headers if rx else watch.tx_headers)
            if header.opcode in opcodes and (address is None or header.addr == address)]


TEST_NAMES = ["test_snoop_behind_partial_read", "test_hold_release", "test_writeback_behind_open_grant"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_release = bridge_2s_cases(
    __name__,
    TEST_NAMES,
)
