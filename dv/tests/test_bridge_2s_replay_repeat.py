# Two-socket replay whose replayed copies are corrupted too

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, handshakes, new_bench  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import home_line  # noqa: E402
from tlm.refmodel import COMP_DATA, READ_SHARED  # noqa: E402

HALF_DELAY = 50
REPLAY_MARGIN = 12
WARMUP = 1000
AFTER_FAULT = 3000
READS = 5000


class RepeatedFault:
    """Corrupts the first new sequenced flit sent from start_edge on, then its first `replays` replayed copies.

    Every copy of that seq is kept with the edge it is sampled at the receiving phy_rx_flit, up to the
    first good one.
    """

    def __init__(self, bench, sender, start_edge, replays):
        self.bench = bench
        self.watch = bench.watches[sender]
        self.channel = self.watch.channel
        self.channel.keep_log = False
        self.start_edge = start_edge
        self.replays_left = replays
        self.seq = None
        self.copies = []
        self.settled = False
        self._push = self.channel.push
        self.channel.push = self.push
        self.channel.add_rule(self.rule, "corrupt", count=1 + replays)

    def rule(self, decoded, index, cycle):
        if decoded.kind != fl.KIND_SEQ:
            return False
        if self.seq is None:
            if cycle >= self.start_edge and self.watch.last_was_new and self.watch.last_seq == decoded.seq:
                self.seq = decoded.seq
                return True
            return False
        if self.replays_left and not self.watch.last_was_new and decoded.seq == self.seq:
            self.replays_left -= 1
            return True
        return False

    def push(self, cycle, valid, value):
        record = self._push(cycle, valid, value)
        if record is None or self.seq is None or self.settled:
            return record
        flit = fl.Flit.decode(record.flit)
        if flit.kind == fl.KIND_SEQ and flit.seq == self.seq:
            self.copies.append(record)
            self.bench.info(f"link {self.watch.name}: copy {len(self.copies)} of seq {self.seq} sent at edge "
                            f"{record.cycle_in}, at the receiver at edge {record.cycle_out}, "
                            f"{'corrupted' if record.corrupted else 'good'}")
            self.settled = not record.corrupted
        return record


def check_bound(bench, fault, replays):
    """From each corrupted copy of the seq to the next copy, both at the receiving PHY port, at most L + 12."""
    bound = 2 * HALF_DELAY + REPLAY_MARGIN
    copies = fault.copies
    name = fault.watch.name
    if fault.seq is None:
        bench.fail(f"link {name}: no sequenced flit was corrupted")
        return
    corrupted = [record.corrupted for record in copies]
    if corrupted[:replays + 1] != [True] * (replays + 1):
        bench.fail(f"link {name}: seq {fault.seq} copies corrupted {corrupted}, expected the first {replays + 1}")
    if not copies or copies[-1].corrupted:
        bench.fail(f"link {name}: seq {fault.seq} never reached the receiver good ({len(copies)} copies)")
    for number, (record, following) in enumerate(zip(copies, copies[1:]), 1):
        took = following.cycle_out - record.cycle_out
        bench.info(f"link {name}: seq {fault.seq} copy {number} corrupted at edge {record.cycle_out}, next copy at "
                   f"edge {following.cycle_out}, {took} cycles (bound L + 12 = {bound})")
        if took > bound:
            bench.fail(f"link {name}: seq {fault.seq} copy {number} corrupted at edge {record.cycle_out}, next copy "
                       f"arrived {took} cycles later at edge {following.cycle_out}, bound L + 12 = {bound}")
    if copies:
        bench.info(f"link {name}: good copy of seq {fault.seq} {copies[-1].cycle_out - copies[0].cycle_out} cycles "
                   f"after its first corrupted copy")


def check_delivery(bench, requested):
    """Every CompData leaves the home on the link once and reaches the requester's die once, in link order."""
    sent = [header.txnid for _, header in bench.watches[0].tx_headers if header.opcode == fl.OP_COMP_DATA]
    delivered = [msg.dbid for _, socket, channel, msg in bench.events
                 if socket == 1 and channel == "dat_out" and msg.op == COMP_DATA]
    bench.info(f"{requested} reads issued, {len(sent)} CompData sent on the link, {len(delivered)} delivered to the die")
    if not len(sent) == len(delivered) == requested:
        bench.fail(f"{requested} reads issued, {len(sent)} CompData sent on the link, {len(delivered)} at the die")
    for position, (link, die) in enumerate(zip(sent, delivered)):
        if link != die:
            bench.fail(f"CompData {position} at the die carries tracker entry {die}, the link sent entry {link} in "
                       f"that place")
            break


async def run_case(dut, replays):
    lines = {0: [home_line(0, k) for k in range(READS)], 1: []}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(1, lines[0][0])
    driver = world.env.drivers[(1, "req_in")]
    bench.probing = True
    start = bench.edge_now()
    fault = RepeatedFault(bench, 0, start + WARMUP, replays)
    bench.info(f"socket 1 streams ReadShared of lines homed on socket 0, L = {2 * HALF_DELAY}; from edge "
               f"{start + WARMUP} the next new flit 0->1 and its first {replays} replayed copies are corrupted")

    # Stream sequential reads
    issued = 0
    while bench.edge_now() < start + WARMUP + AFTER_FAULT and issued < READS:
        while issued < READS and len(driver.queue) < 2:
            agent.request(READ_SHARED, lines[0][issued])
            issued += 1
        await RisingEdge(bench.clk)
        bench.check("sequential reads with a repeated fault")
        now = bench.edge_now() - start
        if now % 1000 == 0:
            bench.info(f"{now} edges of traffic, {handshakes(bench, 1, 'dat_out', COMP_DATA)} lines received")
    bench.info(f"{issued} reads issued; draining")
    await finish(bench, f"repeated fault with {replays} corrupted replayed copies", error_log_clean=False)
    check_bound(bench, fault, replays)
    check_delivery(bench, issued)
    bench.check(f"replay bound with {replays} corrupted replayed copies")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_first_replay_corrupted(dut):
    """The flit with seq s and its first replayed copy are both corrupted. Each copy of s that arrives corrupted
    must be followed by the next copy of s within L + 12 cycles, the bound of the replay target, and every
    message must arrive exactly once and in order.
    """
    await run_case(dut, 1)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_two_replays_corrupted(dut):
    """As test_first_replay_corrupted, with the first two replayed copies of s corrupted."""
    await run_case(dut, 2)


TEST_NAMES = ["test_first_replay_corrupted", "test_two_replays_corrupted"]

# Cases that fail on the design today, each a strict expected failure
KNOWN_FAILURES = {
    "test_first_replay_corrupted": "a corrupted first replayed copy leaves the receiver waiting with its epoch "
                                   "unchanged, so the sender ignores the repeated request and only the replay timer "
                                   "replays again, long past L + 12",
    "test_two_replays_corrupted": "each corrupted replayed copy is recovered only by the replay timer, long past "
                                  "L + 12",
}

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_replay_repeat = bridge_2s_cases(__name__, TEST_NAMES, known_failures=KNOWN_FAILURES)
