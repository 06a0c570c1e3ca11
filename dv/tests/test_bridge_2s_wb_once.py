# Two-socket WriteBack data given once

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, first, link_headers, modify, new_bench, start_probe  # noqa: E402
from test_bridge_2s_wb_given import ExtraSnoop, Kicker, check_error_log, world_lines  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import (COMP, LINE_SHIFT, READ_SHARED, SNP_RESP_DATA, WRITE_BACK, WRITE_DATA,  # noqa: E402
                          I)

REQUESTER = 0
HOME = 1
HALF_DELAY = 16
# Die answer delay that puts the answer after the WriteBack's beat
LATE_ANSWER = 150
# Edges to wait for a home Comp that a WriteBack completed at the requesting bridge never gets
COMP_WINDOW = 400


def die_events(bench, socket, channel, predicate=lambda msg: True, after=0):
    return [event for event in bench.events if event[1] == socket and event[2] == channel and event[0] >= after
            and predicate(event[3])]


# Slots of the tracker's same-line store, shared by all lines
STORE_SLOTS = 8
# One held line more than the store has slots, so that the last second request waits in the REQ input skid
HELD_LINES = STORE_SLOTS + 1


class Blocker:
    """Holds the die REQ input of the requester behind requests for a line whose Evict is not yet completed.

    Each held line gets an Evict whose Comp is held on die_rsp_out, so its tracker entry stays, and then a
    ReadShared from the socket's other requester. The first STORE_SLOTS of these ReadShareds fill the same-line
    store, and the last one waits in the two-entry REQ input skid. A ReadShared of a spare line takes the other skid
    entry, so the next request stays offered on die_req_in. A second spare ReadShared is then the one offered, and the
    next request stays queued in the die with its valid low.
    """

    def __init__(self, bench, lines, spares):
        self.bench = bench
        self.lines = list(lines)
        self.spares = spares
        dies = bench.world.dies[REQUESTER]
        self.owners = [dies.owner(line) for line in self.lines]
        self.seconds = [next(agent for agent in dies.agents if agent is not owner) for owner in self.owners]
        self.responses = bench.world.env.monitors[(REQUESTER, "rsp_out")]
        self.restall = False
        self.evict_txnids = set()
        self.waiting_comps = set()
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        # Stall die_rsp_out again in the cycle after the last Evict's Comp, ahead of the WriteBack's Comp
        if self.restall and socket == REQUESTER and channel == "rsp_out" and msg.op == COMP:
            if msg.txnid not in self.waiting_comps:
                self.bench.fail(f"setup let Comp txnid {msg.txnid} pass die_rsp_out ahead of the held Evicts' Comps")
            self.waiting_comps.discard(msg.txnid)
            if not self.waiting_comps:
                self.responses.stall = 1.0
                self.restall = False

    async def hold(self, label):
        bench = self.bench
        for line in self.lines:
            await bench.operate(REQUESTER, "read_unique", line)

        # Evict every held line with die_rsp_out stalled
        self.responses.stall = 1.0
        start = bench.edge_now()
        bench.info(f"{label}: Evict of {len(self.lines)} lines from {self.lines[0]:#x} with die_rsp_out stalled, then "
                   f"a second ReadShared of each")
        for owner, line in zip(self.owners, self.lines):
            owner.operate("evict", line)
            self.evict_txnids.add(next(txnid for txnid, pending in owner.by_txnid.items() if pending == line))

        def home_comps():
            return [item for item in bench.watches[HOME].rx_headers
                    if item[1].opcode == fl.OP_COMP and item[0] >= start]

        await bench.wait_until(lambda: len(home_comps()) >= len(self.lines), 2000,
                               f"{label}: the home's Comps for the Evicts")

        # Fill the same-line store and one skid entry
        for second, line in zip(self.seconds, self.lines):
            second.request(READ_SHARED, line)
        held = set(self.lines)
        await bench.wait_until(lambda: len(die_events(bench, REQUESTER, "req_in", lambda msg: msg.op == READ_SHARED
                                                      and msg.line in held, after=start)) == len(self.lines), 500,
                               f"{label}: the second ReadShareds")
        for spare in self.spares:
            bench.world.agent(REQUESTER, spare).operate("read_shared", spare)
        await bench.cycles(8)

    def release(self, stall_again=False):
        self.restall = stall_again
        self.waiting_comps = set(self.evict_txnids)
        self.responses.stall = 0.0

    def done(self):
        world = self.bench.world
        return (not any(owner.busy(line) for owner, line in zip(self.owners, self.lines))
                and not any(second.busy(line) for second, line in zip(self.seconds, self.lines))
                and not any(world.agent(REQUESTER, spare).busy(spare) for spare in self.spares))


async def writeback_given_once(dut, given, second, queued=False):
    """The die answers a snoop of line X with its WriteBack's data while the WriteBack waits on die_req_in.

    given picks an answer ahead of the beat (dirty = 0) or after it (dirty = 1), and queued keeps the WriteBack in the
    die behind a request offered on die_req_in instead of offering it. second places a later SnpShared of X:
    "held" with the home's Comp for the WriteBack held at the PHY, "passed" after the die took its Comp, and
    "stalled" after the home's Comp with die_rsp_out stalled. The home core writes X in between, so the later
    snoop must be answered SnpResp I, and the WriteBack's data must reach the home once.
    """
    lines = world_lines()
    lines[HOME] = [home_line(HOME, 0x300 + k) for k in range(HELD_LINES + 3)]
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines, agents_per_socket=2)
    world = bench.world
    bench.probing = True
    world.model.several_requesters = True
    kicker = Kicker(bench)
    line = world.lines[HOME][0]
    held_lines = world.lines[HOME][1:HELD_LINES + 1]
    spares = world.lines[HOME][HELD_LINES + 1:HELD_LINES + (3 if queued else 2)]
    place = "queued in the die" if queued else "offered"
    label = f"line {line:#x}, WriteBack {place}, answer {'before' if given else 'after'} the beat, second snoop {second}"
    agent, value = await modify(bench, REQUESTER, line)
    start_probe(bench)

    # Queue the WriteBack behind a request the bridge cannot take
    blocker = Blocker(bench, held_lines, spares)
    await blocker.hold(label)
    agent.snoop_delay = 0 if given else LATE_ANSWER
    bench.info(f"{label}: socket {REQUESTER} writes the line back behind the waiting ReadShared")
    agent.operate("write_back", line)
    issued = bench.edge_now()
    writeback_txnid = next(txnid for txnid, pending in agent.by_txnid.items() if pending == line)
    await bench.cycles(8)
    if die_events(bench, REQUESTER, "req_in", lambda msg: msg.op == WRITE_BACK and msg.line == line):
        bench.fail(f"{label}: setup could not hold the WriteBack on die_req_in")
    driver = world.env.drivers[(REQUESTER, "req_in")]
    offered = driver.current is not None and driver.current[0].op == WRITE_BACK
    if offered == queued:
        bench.fail(f"{label}: setup has the WriteBack {'offered' if offered else 'queued'} on die_req_in")
    bench.info(f"{label}: WriteBack {place}")

    # Snoop the line from the home core
    core = world.agent(HOME, line)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: die_events(bench, REQUESTER, "snp_out", lambda msg: msg.line == line), 2000,
                           f"{label}: SnpUnique at the die")
    if given:
        await bench.wait_until(lambda: die_events(bench, REQUESTER, "dat_in", lambda msg: msg.op == SNP_RESP_DATA),
                               500, f"{label}: the die's answer")

    # Hold the home's Comp at the PHY
    comp_hold = None
    if second == "held":
        comp_hold = FlitEditor(bench, HOME)
        comp_rule = comp_hold.remove(lambda header: header.opcode == fl.OP_COMP, after=bench.edge_now())

    def comp_waiting():
        return comp_hold is not None and any(rule[0] is comp_rule for rule in comp_hold.channel.rules)

    blocker.release(stall_again=second == "stalled")
    await bench.wait_until(lambda: not core.busy(line), 2000, f"{label}: home core grant")
    await bench.operate(HOME, "store", line)
    await bench.wait_until(lambda: die_events(bench, REQUESTER, "dat_in", lambda msg: msg.op == WRITE_DATA), 2000,
                           f"{label}: the WriteData beat")
    beat = die_events(bench, REQUESTER, "dat_in", lambda msg: msg.op == WRITE_DATA)[0]

    # Wait for the home's Comp, or for the die's own Comp
    def home_comp():
        return any(stamp > beat[0] for stamp, header in bench.watches[HOME].rx_headers if header.opcode == fl.OP_COMP)

    if second == "held":
        await bench.wait_until(lambda: not comp_waiting() or not agent.busy(line)
                               or bench.edge_now() > beat[0] + COMP_WINDOW, COMP_WINDOW + 10,
                               f"{label}: the home's Comp held at the PHY")
    elif second == "passed":
        await bench.wait_until(lambda: not agent.busy(line), 2000, f"{label}: the die's Comp")
    else:
        await bench.wait_until(lambda: home_comp() or bench.edge_now() > beat[0] + COMP_WINDOW, COMP_WINDOW + 10,
                               f"{label}: the home's Comp")
        await bench.cycles(4 * bench.half_delay)

    # Drop the Comp hold when no WriteBack went on the link
    if comp_hold is not None and comp_waiting():
        comp_hold.channel.rules = [rule for rule in comp_hold.channel.rules if rule[0] is not comp_rule]
        comp_hold = None
        bench.info(f"{label}: no home Comp to hold, because the WriteBack did not go on the link")

    # Send the later SnpShared
    bench.info(f"{label}: home core wrote the line, so a later SnpShared goes out")
    extra = ExtraSnoop(bench, line)
    arrived = await extra.exchange(kicker, label)

    # Let the held Comp or the die's Comp go
    if comp_hold is not None:
        comp_hold.inject(comp_hold.watch.removed[-1].encode(), after=bench.edge_now())
        await kicker.until_done(comp_hold, f"{label}: held Comp")
    blocker.release()
    await bench.wait_until(lambda: extra.answer() is not None and not agent.busy(line) and blocker.done(), 3000,
                           f"{label}: the later snoop's answer and the die's Comp")
    await bench.cycles(2 * bench.half_delay)
    extra.settle()
    await kicker.until_done(extra.towards, f"{label}: RSP credit")

    # Check the setup
    answer_event = first(die_events(bench, REQUESTER, "dat_in", lambda msg: msg.op == SNP_RESP_DATA), lambda e: True)
    snoops = die_events(bench, REQUESTER, "snp_out", lambda msg: msg.line == line)
    # Pick the WriteBack's Comp by txnid, because Evict Comps of the held lines can still follow the beat
    comp = first(die_events(bench, REQUESTER, "rsp_out", lambda msg: msg.op == COMP and msg.txnid == writeback_txnid),
                 lambda e: e[0] > beat[0])
    answer = extra.answer()
    bench.info(f"{label}: WriteBack issued at edge {issued}, die answer at {answer_event and answer_event[0]}, beat "
               f"dirty {beat[3].dirty} at {beat[0]}, later snoop at {arrived}, answered {answer and answer[1]}, die Comp "
               f"{comp and comp[0]}")
    if answer_event is None or answer_event[3].data != value:
        bench.fail(f"{label}: setup did not have the die answer with its WriteBack's data ({answer_event})")
    elif given != (answer_event[0] < beat[0]) or beat[3].dirty != (0 if given else 1):
        bench.fail(f"{label}: setup put the answer at edge {answer_event[0]} and the beat, dirty {beat[3].dirty}, at "
                   f"edge {beat[0]}")

    # Check the later snoop's answer and the die's Comp
    if answer is None:
        bench.fail(f"{label}: the later SnpShared got no answer")
    elif answer[1].opcode != fl.OP_SNP_RESP or answer[1].state != I:
        bench.fail(f"{label}: the later SnpShared was answered opcode {answer[1].opcode} state {answer[1].state} "
                   f"dirty {answer[1].dirty}; expected SnpResp I because the die gave its data to the home")
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
    for event in snoops[1:]:
        if comp is None or event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped again at edge {event[0]} before its WriteBack's Comp")

    # Check that the WriteBack's data reached the home once
    deliveries = die_events(bench, HOME, "dat_out", lambda msg: msg.op in (SNP_RESP_DATA, WRITE_DATA)
                            and msg.data == value)
    if len(deliveries) != 1:
        bench.fail(f"{label}: the WriteBack's data reached the home {len(deliveries)} times, at edges "
                   f"{[event[0] for event in deliveries]}; expected once")
    if given:
        sent = link_headers(bench, REQUESTER, (fl.OP_WRITE_BACK,), address=line << LINE_SHIFT, after=issued)
        if sent:
            bench.fail(f"{label}: the WriteBack went on the link at edge {sent[0][0]} after the die gave its data; "
                       f"expected Comp at the requesting bridge")

    # Write the home core's line back and drain
    await bench.operate(HOME, "write_back", line)
    await finish(bench, label, error_log_clean=False)
    await check_error_log(bench)
    bench.check(label)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_offered_comp_held(dut):
    """WriteBack offered on die_req_in, answer ahead of the beat, later snoop while the home's Comp is held at the PHY."""
    await writeback_given_once(dut, True, "held", queued=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_offered_comp_passed(dut):
    """WriteBack offered on die_req_in, answer ahead of the beat, later snoop after the die took its Comp."""
    await writeback_given_once(dut, True, "passed", queued=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_offered_die_comp_stalled(dut):
    """WriteBack offered on die_req_in, answer ahead of the beat, later snoop while die_rsp_out holds the die's Comp."""
    await writeback_given_once(dut, True, "stalled", queued=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_queued_comp_held(dut):
    """WriteBack queued in the die, answer ahead of the beat, later snoop while the home's Comp is held at the PHY."""
    await writeback_given_once(dut, True, "held", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_queued_comp_passed(dut):
    """WriteBack queued in the die, answer ahead of the beat, later snoop after the die took its Comp."""
    await writeback_given_once(dut, True, "passed", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_queued_die_comp_stalled(dut):
    """WriteBack queued in the die, answer ahead of the beat, later snoop while die_rsp_out holds the die's Comp."""
    await writeback_given_once(dut, True, "stalled", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_late_answer_comp_held(dut):
    """WriteBack queued in the die, answer after the beat, later snoop while the home's Comp is held at the PHY."""
    await writeback_given_once(dut, False, "held", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_late_answer_comp_passed(dut):
    """WriteBack queued in the die, answer after the beat, later snoop after the die took its Comp."""
    await writeback_given_once(dut, False, "passed", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_late_answer_die_comp_stalled(dut):
    """WriteBack queued in the die, answer after the beat, later snoop while die_rsp_out holds the die's Comp."""
    await writeback_given_once(dut, False, "stalled", queued=True)


TEST_NAMES = ["test_given_offered_comp_held", "test_given_offered_comp_passed",
              "test_given_offered_die_comp_stalled", "test_given_queued_comp_held", "test_given_queued_comp_passed",
              "test_given_queued_die_comp_stalled", "test_late_answer_comp_held", "test_late_answer_comp_passed",
              "test_late_answer_die_comp_stalled"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_once = bridge_2s_cases(__name__, TEST_NAMES)
