# Four-socket read of a line whose local-home snoop update waits in the filter's slot

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import HOME, SNOOP_OPCODES, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.refmodel import LINE_SHIFT, SNP_UNIQUE, E, I, M  # noqa: E402

SET_BITS = FILTER_SETS.bit_length() - 1
ANSWERS = (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)

# Sockets of the case: the owner the local snoop clears, the reader, and the socket whose reads of
# other lines in the same filter set keep the set busy
OWNER, READER, NEIGHBOUR = 2, 1, 3
NEIGHBOUR_READS = 3

# Edges swept around the calibrated meeting of the read's filter operations and the update
SWEEP_BEFORE = 10
SWEEP_STEPS = 24


class FilterWatch:
    """Proxy operations in the home filter's compare stage, and the snoop-engine updates offered to it."""

    def __init__(self, bench):
        self.bench = bench
        self.core = bench.dut.u_socket0.u_bridge.u_filter.u_filter
        self.compares = []
        self.updates = []
        self.races = []
        self.running = True

    def clear(self):
        self.compares.clear()
        self.updates.clear()

    async def run(self):
        core = self.core
        while self.running:
            await RisingEdge(self.bench.clk)
            await ReadOnly()
            edge = self.bench.edge_now()
            update_line = None
            if int(core.se_up_valid.value):
                update_line = int(core.se_up_addr.value) >> LINE_SHIFT
                self.updates.append((edge, update_line))
            if int(core.c_valid.value) and int(core.c_respond.value):
                line = (int(core.c_tag.value) << SET_BITS) | int(core.c_set.value)
                self.compares.append((edge, line))
                if line == update_line:
                    self.races.append((edge, line))


def snoops_after_invalid(bench, owner, line, after):
    """Snoops of the line sent to owner after its first answer with state I, from edge after on."""
    snoops = sent(bench, HOME, owner, SNOOP_OPCODES, line, after)
    answers = sent(bench, owner, HOME, ANSWERS, after=after)
    for stamp, header in snoops:
        answer = first(answers, lambda item: item[1].txnid == header.txnid, stamp)
        if answer is not None and answer[1].state == I:
            return answer[0], [(when, h.opcode, h.fwd) for when, h in snoops if when > answer[0]]
    return None, []


async def own_line(bench, line):
    """Give the owner the line in E (U = 1) and settle."""
    await bench.operate(OWNER, "read_unique", line)
    await bench.cycles(4 * bench.half_delay + 20)


async def calibrate(bench, watch, line):
    """Edges from the local snoop to its filter update, and from the read to its first filter compare."""
    world = bench.world
    await own_line(bench, line)
    watch.clear()
    begin = bench.edge_now()
    answered = []
    world.homes[HOME]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered and world.idle(), 3000, "the calibration snoop to complete")
    update = first(watch.updates, lambda item: item[1] == line)
    await bench.cycles(4 * bench.half_delay + 20)
    watch.clear()
    read_begin = bench.edge_now()
    await bench.operate(READER, "read_shared", line)
    compare = first(watch.compares, lambda item: item[1] == line)
    if update is None or compare is None:
        bench.fail(f"calibration: update {update}, read compare {compare}; both expected in the home filter")
        bench.check("calibration")
    return update[0] - begin, compare[0] - read_begin


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_read_beside_held_update(dut):
    """A ReadShared whose lookup or allocation meets the local SnpUnique's filter update at the update port.

    The owner holds the line in E, so the filter shows its presence and U = 1. The local home's
    SnpUnique leaves it in I, and the snoop engine's update clears both. The reader's ReadShared is
    issued one edge later on each line, while the neighbour reads other lines of the same filter set,
    so the read's filter operations meet the update while it waits. A read that still saw the owner
    would snoop it again (SnpUnique with forwarding, for U = 1), and the owner would answer a snoop
    that the local snoop already took its line from.
    """
    count = SWEEP_STEPS + 1
    lines = [home_line(HOME, 0x120 + k) for k in range(count)]
    neighbours = {line: [line + FILTER_SETS * (k + 1) for k in range(NEIGHBOUR_READS)] for line in lines}
    bench = await protocol_bench(dut, lines={HOME: lines + [other for group in neighbours.values() for other in group]})
    world = bench.world
    watch = FilterWatch(bench)
    cocotb.start_soon(watch.run())

    calibration, sweep = lines[0], lines[1:]
    update_time, compare_time = await calibrate(bench, watch, calibration)
    bench.info(f"calibration: the update reaches the filter {update_time} edges after the local snoop, the "
               f"read's first compare {compare_time} edges after the read")

    outcomes = {}
    for step, line in enumerate(sweep):
        await own_line(bench, line)
        delay = update_time - compare_time - SWEEP_BEFORE + step
        label = f"line {line:#x}, ReadShared {delay} edges after the local SnpUnique"
        start_probe(bench)
        watch.clear()
        begin = bench.edge_now()
        answered = []
        reader = world.agent(READER, line)

        # Start the read, the neighbour's reads and the local snoop in the order the delay gives
        if delay < 0:
            reader.operate("read_shared", line)
            await bench.cycles(-delay)
        world.homes[HOME]._snoop_cab(line, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
        for other in neighbours[line]:
            world.agent(NEIGHBOUR, other).operate("read_shared", other)
        if delay >= 0:
            await bench.cycles(delay)
            reader.operate("read_shared", line)
        await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label} to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # The owner answers the local snoop I and must see no later snoop, nor forward data
        races = [edge for edge, raced in watch.races if raced == line]
        cleared, late = snoops_after_invalid(bench, OWNER, line, begin)
        forwarded = [stamp for stamp, header in sent(bench, OWNER, READER, (fl.OP_COMP_DATA,)) if
                     header.addr == line << LINE_SHIFT]
        outcomes[line] = (delay, len(races), cleared is not None)
        bench.info(f"{label}: read compared against the waiting update at edges {races}, owner answered I at "
                   f"edge {cleared}, later snoops {late}, forwarded CompData {forwarded}, reader holds "
                   f"{bench.state_of(READER, line)}")
        if cleared is None:
            bench.fail(f"{label}: socket {OWNER} never answered a snoop of the line with I")
        elif late:
            bench.fail(f"{label}: socket {OWNER} answered I at edge {cleared}, which clears its presence, and was "
                       f"snooped again at {late}")
        elif forwarded:
            bench.fail(f"{label}: socket {OWNER} forwarded CompData at {forwarded} after the local snoop took the line")
        holders = [socket for socket in SOCKETS if socket != HOME and bench.state_of(socket, line) in (E, M)]
        if len(holders) > 1:
            bench.fail(f"{label}: sockets {holders} all hold the line unique")
        bench.check(label)

    reached = [line for line, (_, races, _) in outcomes.items() if races]
    bench.info(f"outcomes (delay, compares against the waiting update, owner answered I): {outcomes}")
    if not reached:
        bench.fail("no step had the read's filter operation compared while the local snoop's update waited, so the "
                   "race was not reached")
    bench.info(f"{len(reached)} of {len(sweep)} steps reached the race")
    watch.running = False
    await finish(bench, "test_read_beside_held_update")


TEST_NAMES = ["test_read_beside_held_update"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_update_race = bridge_4s_cases(__name__, TEST_NAMES)
