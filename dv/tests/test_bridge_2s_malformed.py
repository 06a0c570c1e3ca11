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

from simbuild import KnownFailure, bridge_2s_cases  # noqa: E402
from test_bridge_2s import new_bench, peer  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import ADVERTISED, SOCKETS  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, COMP_DATA, LINE_SHIFT, REQ_NAMES, SNP_RESP, SNP_RESP_DATA  # noqa: E402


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
    avoid = frozenset(busy_lines(world) | tracked.lines_since(injected_at - 30))
    in_flight = set(tracked.open)
    dropped = list(watch.dropped)
    bench.info(f"malformed flit sent at edge {injected_at}; reference receiver dropped "
               f"{[message.describe() for _, message in dropped]}; {len(avoid)} lines busy or just completed are left "
               f"alone from now on")

    done_before = tracked.done
    await traffic(bench, agents, rng, 3000, avoid)
    bench.watchdog = 10 ** 9
    await bench.wait_until(lambda: not (set(tracked.open) - in_flight), 10000, "the traffic after the malformed flit")
    await bench.cycles(4 * bench.half_delay + 200)
    after = tracked.done - done_before
    stuck = dict(tracked.open)
    bench.info(f"{after} die transactions completed after the malformed flit; never completed: "
               f"{[(key, value) for key, value in stuck.items()]}")

    # Check the transactions against the dropped messages
    dropped_lines = {fl.Header.decode(message.hdr).addr >> LINE_SHIFT for _, message in dropped
                     if message.cls in (fl.REQ, fl.SNP)}
    stuck_lines = {value[2] for value in stuck.values()}
    if len(stuck_lines) > len(dropped):
        bench.fail(f"{len(stuck_lines)} lines have die transactions that never completed, more than the {len(dropped)} "
                   f"dropped messages can hold: {[hex(line) for line in stuck_lines]}")
    if not stuck_lines <= avoid:
        bench.fail(f"die transactions that started after the malformed flit never completed: "
                   f"{[hex(line) for line in stuck_lines - avoid]}")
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
# Cases that fail on the design today, each with the failure it must end in
KNOWN_FAILURES = {
    "test_malformed_unknown_opcode": KnownFailure(
        "the malformed flit now carries a SNP and a SnpResp; socket 0's later read of line 0x40008 and the local "
        "home's snoop of it never complete, and whether they wait on the snoop whose answer was dropped (which the "
        "case does not leave alone, because a SnpResp names no line) or on a fault is not yet traced",
        r"ERROR .* timed out after 10000 edges waiting for the traffic after the malformed flit\. Open: socket 0 "
        r"agent pending \{'0x40008': 0\}"),
}

test_bridge_2s_malformed = bridge_2s_cases(__name__, TEST_NAMES, known_failures=KNOWN_FAILURES)
