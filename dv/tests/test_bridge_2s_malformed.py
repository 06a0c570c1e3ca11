# Two-socket bridge malformed flit tests

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import new_bench, peer  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import ADVERTISED, SOCKETS  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, COMP_DATA, LINE_SHIFT, REQ_NAMES, SNP_RESP, SNP_RESP_DATA  # noqa: E402

READS = (fl.OP_READ_SHARED, fl.OP_READ_UNIQUE, fl.OP_CLEAN_UNIQUE)


# Offsets and kinds from the APB registers and Errors sections of the interface specification
ERR_KIND = 0x030
ERR_STATUS = 0x040
LINK_STATUS = 0x00C
KIND_PROTOCOL = 5
COUNTER_PROTOCOL = 0x080 + 4 * (4 * 4 + 0)


class Transactions:
    """Die transactions of both sockets, requests and local-home snoops, from handshake to completion."""

    def __init__(self, bench):
        self.open = {}
        self.done = 0
        self.recent = []
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if channel == "req_in":
            self.open[(socket, "request", msg.txnid)] = (edge, REQ_NAMES[msg.op], msg.line)
        elif channel == "snp_in":
            self.open[(socket, "snoop", msg.txnid)] = (edge, "snoop", msg.line)
        elif (channel, msg.op) in (("rsp_out", COMP), ("dat_out", COMP_DATA)):
            self.finish(edge, (socket, "request", msg.txnid))
        elif (channel, msg.op) in (("rsp_out", SNP_RESP), ("dat_out", SNP_RESP_DATA)):
            self.finish(edge, (socket, "snoop", msg.txnid))

    def finish(self, edge, key):
        entry = self.open.pop(key, None)
        if entry is not None:
            self.done += 1
            self.recent.append((edge, entry[2]))

    def lines_since(self, edge):
        """Lines whose transactions completed at or after edge, such as a read whose CompAck is still on the link."""
        return {line for stamp, line in self.recent if stamp >= edge}


def last_header(headers, before, predicate):
    for stamp, header in reversed(headers):
        if stamp < before and predicate(header):
            return stamp, header
    return None


def held_line(bench, sender, stamp, message):
    """Line that a dropped message leaves open, or None. An RSP message names its line through the IDs of
    the messages it answers, which are looked up in the link headers of both directions."""
    header = fl.Header.decode(message.hdr)
    forward = bench.watches[sender].tx_headers
    backward = bench.watches[peer(sender)].tx_headers
    if message.cls in (fl.REQ, fl.SNP):
        return header.addr >> LINE_SHIFT
    found = None
    if header.opcode in (fl.OP_COMP, fl.OP_COMP_DATA):
        found = last_header(backward, stamp, lambda h: h.cls == fl.REQ and h.txnid == header.txnid)
    elif header.opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA):
        found = last_header(backward, stamp, lambda h: h.cls == fl.SNP and h.txnid == header.txnid)
    elif header.opcode == fl.OP_COMP_ACK:
        # A CompAck names the grant-table entry, which the dbid of the acknowledged Comp or CompData carries
        for sent, answer in reversed(backward):
            if sent >= stamp or answer.opcode not in (fl.OP_COMP, fl.OP_COMP_DATA) or answer.dbid != header.txnid:
                continue
            found = last_header(forward, sent, lambda h: h.opcode in READS and h.txnid == answer.txnid)
            if found is not None:
                break
    return None if found is None else found[1].addr >> LINE_SHIFT


def busy_lines(world):
    lines = set()
    for socket in SOCKETS:
        for agent in world.dies[socket].agents:
            lines |= set(agent.pending) | set(agent.snooping)
        home = world.homes[socket]
        lines |= set(home.active) | {line for line, _ in home.snoops.values()} | set(home.grants.values())
        lines |= set(home.cab_writebacks.values()) | {line for line, queue in home.queue.items() if queue}
    return lines


async def traffic(bench, agents, rng, cycles, avoid=frozenset()):
    for _ in range(cycles):
        for agent in agents:
            if rng.random() < 0.25:
                line = rng.choice(agent.lines)
                if line not in avoid:
                    agent.lines, keep = [line], agent.lines
                    agent.random_step()
                    agent.lines = keep
        await RisingEdge(bench.clk)
        bench.check("random traffic")


async def malformed_mid_traffic(dut, variant, sender, seed):
    rng = random.Random(seed)
    bench = await new_bench(dut, half_delay=4, seed=seed, agents_per_socket=2, lines_per_home=128)
    bench.probing = True
    world = bench.world
    tracked = Transactions(bench)
    receiver = peer(sender)
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    bench.info(f"random traffic, then a malformed flit ({variant}) from socket {sender} to socket {receiver}")
    await traffic(bench, agents, rng, 1000)

    editor = FlitEditor(bench, sender)
    watch = bench.watches[sender]
    if variant == "second":
        # The copy returns one RSP credit that the sender never paid, so take one off first
        opposite = FlitEditor(bench, receiver)
        opposite.credit(fl.RSP, -1, after=bench.edge_now())
        while opposite.pending():
            await traffic(bench, agents, rng, 1)
        await bench.cycles(bench.half_delay + 4)
    editor.malform(variant, after=bench.edge_now(), carrying=lambda headers: len(headers) >= 2)
    while editor.pending():
        await traffic(bench, agents, rng, 1)
    injected_at = bench.edge_now()
    await bench.cycles(2 * bench.half_delay + 8)
    dropped = list(watch.dropped)
    held = set()
    for stamp, message in dropped:
        line = held_line(bench, sender, stamp, message)
        if line is None:
            bench.fail(f"dropped {message.describe()} names no message sent before it")
        else:
            held.add(line)
    bench.check("finding the lines of the dropped messages")
    avoid = frozenset(busy_lines(world) | tracked.lines_since(injected_at - 30) | held)
    in_flight = set(tracked.open)
    bench.info(f"malformed flit sent at edge {injected_at}; reference receiver dropped "
               f"{[message.describe() for _, message in dropped]}, which hold lines {[hex(line) for line in held]}; "
               f"{len(avoid)} lines busy, held or just completed are left alone from now on")

    # Let transactions of held lines stay open, as a dropped message leaves them waiting until reset
    def new_open():
        return [key for key, value in tracked.open.items() if key not in in_flight and value[2] not in held]

    done_before = tracked.done
    await traffic(bench, agents, rng, 3000, avoid)
    bench.watchdog = 10 ** 9
    await bench.wait_until(lambda: not new_open(), 10000, "the traffic after the malformed flit")
    await bench.cycles(4 * bench.half_delay + 200)
    after = tracked.done - done_before
    stuck = dict(tracked.open)
    bench.info(f"{after} die transactions completed after the malformed flit; never completed: "
               f"{[(key, value) for key, value in stuck.items()]}")

    # Check the transactions against the dropped messages
    dropped_lines = {fl.Header.decode(message.hdr).addr >> LINE_SHIFT for _, message in dropped
                     if message.cls in (fl.REQ, fl.SNP)}
    stuck_lines = {value[2] for value in stuck.values()}
    if not stuck_lines <= held:
        bench.fail(f"die transactions of lines that no dropped message holds never completed: "
                   f"{[hex(line) for line in stuck_lines - held]}")
    bench.info(f"lines named by dropped requests and snoops {[hex(line) for line in dropped_lines]}")
    if not dropped_lines <= stuck_lines:
        bench.fail(f"transactions of dropped requests or snoops completed: lines {[hex(line) for line in dropped_lines - stuck_lines]}")
    if after < 100:
        bench.fail(f"only {after} die transactions completed after the malformed flit")

    # Check the error log and the link
    apb = bench.apb[receiver]
    status = await apb.read(ERR_STATUS)
    kind = await apb.read(ERR_KIND)
    protocol = await apb.read(COUNTER_PROTOCOL)
    link = [await bench.link_status(socket) for socket in SOCKETS]
    bench.info(f"socket {receiver}: ERR_STATUS {status:#x}, ERR_KIND {kind:#010x}, PROTOCOL counter {protocol}; "
               f"LINK_STATUS {[hex(value) for value in link]}")
    if status != 1 << KIND_PROTOCOL or kind != (1 << 31) | KIND_PROTOCOL or protocol < 1:
        bench.fail(f"socket {receiver}: expected a PROTOCOL error on link 0 as the only error kind (ERR_STATUS "
                   f"{1 << KIND_PROTOCOL:#x}, ERR_KIND {(1 << 31) | KIND_PROTOCOL:#x}, counter at least 1), saw "
                   f"ERR_STATUS {status:#x}, ERR_KIND {kind:#x}, counter {protocol}")
    other = await bench.error_status(sender)
    if other:
        bench.fail(f"socket {sender} logged ERR_STATUS {other:#x} for a malformed flit it sent")
    for socket, value in zip(SOCKETS, link):
        if value & 0xB != 1:
            bench.fail(f"socket {socket} LINK_STATUS {value:#x} after the malformed flit: expected up, not down, no replay wait")
    # Every credit comes back, those of the dropped messages included
    for other_watch in bench.watches:
        held = [other_watch.credit_in[c] - other_watch.used[c] for c in fl.CLASSES]
        bench.info(f"socket {other_watch.sender} holds credits {dict(zip(fl.CLASS_NAMES, held))}")
        for c in fl.CLASSES:
            if held[c] != ADVERTISED[c]:
                bench.fail(f"socket {other_watch.sender} holds {held[c]} {fl.CLASS_NAMES[c]} credits after the traffic "
                           f"drained, {ADVERTISED[c]} advertised")
    bench.check(f"malformed flit ({variant})")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_malformed_unknown_opcode(dut):
    await malformed_mid_traffic(dut, "unknown", 1, 41)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_malformed_second_of_class(dut):
    await malformed_mid_traffic(dut, "second", 0, 43)


TEST_NAMES = ["test_malformed_unknown_opcode", "test_malformed_second_of_class"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_malformed = bridge_2s_cases(__name__, TEST_NAMES)
