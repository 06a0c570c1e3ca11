# Four-socket snoop behind a delayed WriteBack Comp

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import name, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import WRITE_DATA  # noqa: E402
from tlm.writeback import EXTRA_TXNID, ExtraSnoop, Kicker, check_error_log  # noqa: E402

REQUESTER = 1
HOME = 0
HOMES = (0, 2, 3)
# WriteBacks per home whose Comps are let go together, the last one to HOME being the snooped line
BURST = 16
KICK_LINES = 24


class CompFlit:
    """Picks the flit for the extra snoop: the one that carries the WriteBack's Comp, or the first after it that has
    room."""

    def __init__(self, comp_txnid, same_flit):
        self.comp_txnid = comp_txnid
        self.same_flit = same_flit
        self.comp_passed = False

    def carries_comp(self, headers):
        return any(header.opcode == fl.OP_COMP and header.txnid == self.comp_txnid for header in headers)

    def takes_snoop(self, headers):
        if self.same_flit:
            return self.carries_comp(headers)
        if self.comp_passed:
            return True
        self.comp_passed = self.carries_comp(headers)
        return False


def world_lines():
    lines = {home: [home_line(home, 0x500 + k) for k in range(BURST)] for home in HOMES}
    lines[REQUESTER] = [home_line(REQUESTER, 0x600 + k) for k in range(KICK_LINES)]
    return lines


def comps_queued(bench, home):
    driver = bench.world.env.drivers[(home, "rsp_in")]
    return len(driver.queue) + (driver.current is not None)


async def snoop_behind_comp(dut, same_flit, what):
    """Socket 1 writes back 16 lines to each of homes 0, 2 and 3, and the homes' Comps are held at their
    dies and let go together, so the three links of socket 1 offer Comps in every cycle and share its
    receive routing. The Comp for the last WriteBack to home 0 waits behind the others, and a SnpShared
    of that line follows it in the same flit or the next one with room. The Comp gave the WriteBack's data
    to the home, so the snoop must be answered SnpResp I, and the home must receive the line's data once.
    """
    lines = world_lines()
    bench = await protocol_bench(dut, lines=lines, home_latency=4)
    world = bench.world
    line = lines[HOME][-1]
    label = f"line {line:#x}"

    # Take every line of the burst in M
    bench.info(f"socket {REQUESTER} takes {BURST} lines of each of homes {HOMES} in M")
    owned = [item for home in HOMES for item in lines[home]]
    for item in owned:
        world.agent(REQUESTER, item).operate("read_unique", item)
    await bench.wait_until(lambda: all(not world.agent(REQUESTER, item).busy(item) for item in owned), 6000,
                           "the reads of the burst lines")
    for item in owned:
        if not world.agent(REQUESTER, item).store(item):
            bench.fail(f"setup: socket {REQUESTER} cannot write line {item:#x}")
    bench.check("setup")
    value = world.agent(REQUESTER, line).data[line]
    await bench.cycles(4 * bench.half_delay + 20)

    # Hold the homes' Comps at their dies while the WriteBacks go out, the snooped line last
    start_probe(bench)
    for home in HOMES:
        world.env.drivers[(home, "rsp_in")].gap = 1.0
    order = [item for index in range(BURST) for item in (lines[2][index], lines[3][index], lines[HOME][index])]
    for item in order:
        world.agent(REQUESTER, item).operate("write_back", item)
    await bench.wait_until(lambda: all(comps_queued(bench, home) == BURST for home in HOMES), 4000,
                           f"{BURST} Comps held at each home die")
    writeback = first(sent(bench, REQUESTER, HOME, (fl.OP_WRITE_BACK,), line), lambda item: True)
    if writeback is None:
        bench.fail(f"{label}: setup: socket {REQUESTER}'s WriteBack never went on its link to home {HOME}")
        bench.check("setup")
    bench.info(f"{label}: {BURST} Comps held at each home; WriteBack txnid {writeback[1].txnid}")

    # Put the snoop in the Comp's flit and let every home go at once
    extra = ExtraSnoop(bench, line, FlitEditor(bench, HOME, REQUESTER), FlitEditor(bench, REQUESTER, HOME))
    extra.send(carrying=CompFlit(writeback[1].txnid, same_flit).takes_snoop)
    released = bench.edge_now()
    for home in HOMES:
        world.env.drivers[(home, "rsp_in")].gap = 0.0
    await bench.wait_until(lambda: extra.arrival() is not None, 2000, f"{label}: the extra snoop at socket {REQUESTER}")
    arrived = extra.arrival()
    comp = first(extra.towards.watch.rx_headers, lambda item: item[1].opcode == fl.OP_COMP
                 and item[1].txnid == writeback[1].txnid)
    agent = world.agent(REQUESTER, line)
    kicker = Kicker(bench, HOME, world.lines[REQUESTER][:KICK_LINES], 4 * bench.half_delay)
    await extra.close(kicker, label, lambda: not agent.busy(line), 2000, "the die's Comp")
    await kicker.until_done(extra.back, f"{label}: SNP credit")

    # Count the RSP traffic of the burst at the requester's PHY
    routed = {home: len([item for item in bench.watch[(home, REQUESTER)].rx_headers
                         if item[1].opcode == fl.OP_COMP and item[0] <= (arrived or 0)]) for home in HOMES}
    answer = extra.answer()
    data_sent = sent(bench, REQUESTER, HOME, (fl.OP_WRITE_BACK,), line) + [
        item for item in sent(bench, REQUESTER, HOME, (fl.OP_SNP_RESP_DATA,)) if item[1].txnid == EXTRA_TXNID]
    home_writes = [event for event in bench.events if event[1] == HOME and event[2] == "dat_out"
                   and event[3].op == WRITE_DATA and event[3].data == value]
    bench.info(f"{label}: Comps let go at edge {released}; the WriteBack's Comp reached socket {REQUESTER} at edge "
               f"{comp and comp[0]} and the extra snoop at edge {arrived}; Comps at socket {REQUESTER} by then per home "
               f"{routed}; answer {answer and (answer[1].opcode, name(answer[1].state), answer[1].dirty)} at edge "
               f"{answer and answer[0]}; line data sent to home {HOME} at edges {[item[0] for item in data_sent]}")

    # Check the setup, the answer and the single copy of the data
    if comp is None or arrived is None or (comp[0] != arrived if same_flit else comp[0] >= arrived):
        bench.fail(f"{label}: setup did not put the extra snoop {'in' if same_flit else 'after'} the Comp's flit "
                   f"(Comp {comp}, snoop edge {arrived})")
    extra.check_answer(label, f"the Comp that reached socket {REQUESTER} no later than the snoop gave the "
                              f"WriteBack's data to the home")
    if len(data_sent) != 1:
        bench.fail(f"{label}: socket {REQUESTER} sent the line's data to home {HOME} {len(data_sent)} times, once "
                   f"expected")
    if len(home_writes) != 1:
        bench.fail(f"{label}: home {HOME}'s die took the WriteBack's data {len(home_writes)} times, once expected")
    bench.check(label)
    await finish(bench, what, error_log_clean=False)
    await check_error_log(bench, SOCKETS)
    bench.check(what)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_snoop_in_routed_comp_flit(dut):
    """A snoop in the flit of the home's Comp for a WriteBack is decided after that Comp, which waits behind the
    other links' Comps in the receive routing."""
    await snoop_behind_comp(dut, True, "test_snoop_in_routed_comp_flit")


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_snoop_after_routed_comp(dut):
    """A snoop in a flit after the home's Comp for a WriteBack is decided after that Comp, which waits behind the
    other links' Comps in the receive routing."""
    await snoop_behind_comp(dut, False, "test_snoop_after_routed_comp")


TEST_NAMES = ["test_snoop_in_routed_comp_flit", "test_snoop_after_routed_comp"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_comp_order = bridge_4s_cases(__name__, TEST_NAMES)
