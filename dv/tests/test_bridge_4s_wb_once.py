# Four-socket WriteBack data given once

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, new_bench, start_probe  # noqa: E402
from test_bridge_4s_protocol import arrived, die_events, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, READ_SHARED, SNP_RESP_DATA, WRITE_BACK, WRITE_DATA, I  # noqa: E402

HOME = 1
OWNER = 2
READER = 3
HALF_DELAY = 16
EXTRA_TXNID = 50
KICK_LINES = 120
LATE_ANSWER = 150
COMP_WINDOW = 400


def link_editor(bench, sender, receiver):
    """A FlitEditor on one direction of the mesh."""
    editor = FlitEditor.__new__(FlitEditor)
    editor.bench = bench
    editor.sender = sender
    editor.watch = bench.watch[(sender, receiver)]
    editor.channel = editor.watch.channel
    editor.log = []
    return editor


def drop_rule(editor, rule):
    editor.channel.rules = [item for item in editor.channel.rules if item[0] is not rule]


class Kicker:
    """ReadShared by the home socket of spare lines homed on the owner, so that sequenced flits cross both ways."""

    def __init__(self, bench):
        self.bench = bench
        self.lines = iter(bench.world.lines[OWNER][:KICK_LINES])

    def kick(self):
        line = next(self.lines)
        self.bench.world.agent(HOME, line).operate("read_shared", line)

    async def until_done(self, editor, what, limit=3000):
        start = self.bench.edge_now()
        while editor.pending():
            if self.bench.edge_now() - start > limit:
                self.bench.fail(f"{what}: PHY edit not applied after {limit} edges")
                self.bench.check(what)
            self.kick()
            await self.bench.cycles(2 * self.bench.half_delay)


class ExtraSnoop:
    """A SnpShared from the home to the owner that the home bridge's filter no longer justifies.

    It is added to the home's link stream at the PHY, and the owner's SnpResp to it is taken out before the home
    bridge, with the RSP credit it cost handed back. A SnpRespData cannot be taken out and reaches the home bridge
    as a response for a free entry.
    """

    def __init__(self, bench, line):
        self.bench = bench
        self.line = line
        self.towards = link_editor(bench, HOME, OWNER)
        self.back = link_editor(bench, OWNER, HOME)
        self.armed = True
        self.sent_edge = None
        self.removed_before = 0
        self.remove_rule = None

    def matches(self, header):
        return self.armed and header.opcode == fl.OP_SNP_RESP and header.txnid == EXTRA_TXNID

    def send(self):
        header = fl.Header(opcode=fl.OP_SNP_SHARED, src=HOME, txnid=EXTRA_TXNID, addr=self.line << LINE_SHIFT)
        now = self.bench.edge_now()
        self.sent_edge = now
        self.towards.inject(header.encode(), after=now)
        self.removed_before = len(self.back.watch.removed)
        self.remove_rule = self.back.remove(self.matches, after=now)
        # Return the SNP credit that the home bridge never spent
        self.back.credit(fl.SNP, -1, after=now)

    def answer(self):
        if self.sent_edge is None:
            return None
        answers = sent(self.bench, OWNER, HOME, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA), after=self.sent_edge)
        return first(answers, lambda item: item[1].txnid == EXTRA_TXNID)

    def arrival(self):
        found = first(arrived(self.bench, HOME, OWNER, (fl.OP_SNP_SHARED,), after=self.sent_edge),
                      lambda item: item[1].txnid == EXTRA_TXNID and item[1].addr == self.line << LINE_SHIFT)
        return found[0] if found else None

    async def exchange(self, kicker, label):
        bench = self.bench
        self.send()
        await kicker.until_done(self.towards, f"{label}: extra snoop")
        await bench.wait_until(lambda: self.arrival() is not None, 1000, f"{label}: the extra snoop at socket {OWNER}")
        arrived_edge = self.arrival()
        await bench.wait_until(lambda: self.answer() is not None or bench.edge_now() > arrived_edge + 200, 1000,
                               f"{label}: answer or 200 edges")
        return arrived_edge

    def settle(self):
        self.armed = False
        drop_rule(self.back, self.remove_rule)
        if len(self.back.watch.removed) > self.removed_before:
            self.towards.credit(fl.RSP, 1, after=self.bench.edge_now())


# Slots of the tracker's same-line store, shared by all lines
STORE_SLOTS = 8
# One held line more than the store has slots, so that the last second request waits in the REQ input skid
HELD_LINES = STORE_SLOTS + 1


class Blocker:
    """Holds the die REQ input of the owner behind a second request for a line whose Evict is not yet completed.

    Each held line gets an Evict whose Comp is held on die_rsp_out, so its tracker entry stays, and then a
    ReadShared from the socket's other requester. The first STORE_SLOTS of these ReadShareds fill the same-line
    store, and the last one waits in the two-entry REQ input skid. One spare ReadShared takes the other skid entry,
    and a second one is then the request offered on die_req_in.
    """

    def __init__(self, bench, lines, spares):
        self.bench = bench
        self.lines = list(lines)
        self.spares = spares
        dies = bench.world.dies[OWNER]
        self.owners = [dies.owner(line) for line in self.lines]
        self.seconds = [next(agent for agent in dies.agents if agent is not owner) for owner in self.owners]
        self.responses = bench.world.env.monitors[(OWNER, "rsp_out")]
        self.restall = False
        self.evict_txnids = set()
        self.waiting_comps = set()
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        # Stall die_rsp_out again in the cycle after the last Evict's Comp, ahead of the WriteBack's Comp
        if self.restall and socket == OWNER and channel == "rsp_out" and msg.op == COMP:
            if msg.txnid not in self.waiting_comps:
                self.bench.fail(f"setup let Comp txnid {msg.txnid} pass die_rsp_out ahead of the held Evicts' Comps")
            self.waiting_comps.discard(msg.txnid)
            if not self.waiting_comps:
                self.responses.stall = 1.0
                self.restall = False

    async def hold(self, label):
        bench = self.bench
        for line in self.lines:
            await bench.operate(OWNER, "read_unique", line)

        # Evict every held line with die_rsp_out stalled
        self.responses.stall = 1.0
        start = bench.edge_now()
        bench.info(f"{label}: Evict of {len(self.lines)} lines from {self.lines[0]:#x} with die_rsp_out stalled, then "
                   f"a second ReadShared of each")
        for owner, line in zip(self.owners, self.lines):
            owner.operate("evict", line)
            self.evict_txnids.add(next(txnid for txnid, pending in owner.by_txnid.items() if pending == line))

        def home_comps():
            return arrived(bench, HOME, OWNER, (fl.OP_COMP,), after=start)

        await bench.wait_until(lambda: len(home_comps()) >= len(self.lines), 2000,
                               f"{label}: the home's Comps for the Evicts")

        # Fill the same-line store and one skid entry
        for second, line in zip(self.seconds, self.lines):
            second.request(READ_SHARED, line)
        held = set(self.lines)
        await bench.wait_until(lambda: len(die_events(bench, OWNER, "req_in", lambda msg: msg.op == READ_SHARED
                                                      and msg.line in held, after=start)) == len(self.lines), 500,
                               f"{label}: the second ReadShareds")
        for spare in self.spares:
            bench.world.agent(OWNER, spare).operate("read_shared", spare)
        await bench.cycles(8)

    def release(self, stall_again=False):
        self.restall = stall_again
        self.waiting_comps = set(self.evict_txnids)
        self.responses.stall = 0.0

    def done(self):
        world = self.bench.world
        return (not any(owner.busy(line) for owner, line in zip(self.owners, self.lines))
                and not any(second.busy(line) for second, line in zip(self.seconds, self.lines))
                and not any(world.agent(OWNER, spare).busy(spare) for spare in self.spares))


async def check_error_log(bench):
    for socket in SOCKETS:
        status = await bench.error_status(socket)
        if status:
            kind = await bench.apb[socket].read(CSR["CSR_ERR_KIND"])
            bench.fail(f"socket {socket} ERR_STATUS {status:#x} (ERR_KIND {kind:#x})")


async def writeback_given_once(dut, given, second, queued=False, forward=False):
    """The owner's die answers a snoop of line X with its WriteBack's data while the WriteBack waits on die_req_in.

    The snoop is a SnpUnique from the home for its core, or with forward a forwarding SnpUnique for socket
    READER's ReadUnique. given, queued and second are as in the 2S cases. The writer of the new value (the home
    core or READER) must not see it overwritten, and the WriteBack's data must reach the home die once, or never
    when it was forwarded.
    """
    lines = {HOME: [home_line(HOME, 0x300 + k) for k in range(HELD_LINES + 3)],
             OWNER: [home_line(OWNER, 0x200 + k) for k in range(KICK_LINES)]}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines,
                            agents_per_socket=STORE_SLOTS + 2)
    world = bench.world
    world.model.several_requesters = True
    kicker = Kicker(bench)
    line = lines[HOME][0]
    held_lines = lines[HOME][1:HELD_LINES + 1]
    spares = lines[HOME][HELD_LINES + 1:HELD_LINES + (3 if queued else 2)]
    writer = READER if forward else HOME
    place = "queued in the die" if queued else "offered"
    snoop = "forwarding SnpUnique" if forward else "SnpUnique"
    label = (f"line {line:#x}, {snoop}, WriteBack {place}, answer {'before' if given else 'after'} the beat, second "
             f"snoop {second}")
    agent = await bench.operate(OWNER, "read_unique", line)
    await bench.operate(OWNER, "store", line)
    value = agent.data[line]
    start_probe(bench)

    # Queue the WriteBack behind a request the bridge cannot take
    blocker = Blocker(bench, held_lines, spares)
    await blocker.hold(label)
    agent.snoop_delay = 0 if given else LATE_ANSWER
    bench.info(f"{label}: socket {OWNER} writes the line back behind the waiting ReadShared")
    agent.operate("write_back", line)
    issued = bench.edge_now()
    writeback_txnid = next(txnid for txnid, pending in agent.by_txnid.items() if pending == line)
    await bench.cycles(8)
    if die_events(bench, OWNER, "req_in", lambda msg: msg.op == WRITE_BACK and msg.line == line):
        bench.fail(f"{label}: setup could not hold the WriteBack on die_req_in")
    driver = world.env.drivers[(OWNER, "req_in")]
    offered = driver.current is not None and driver.current[0].op == WRITE_BACK
    if offered == queued:
        bench.fail(f"{label}: setup has the WriteBack {'offered' if offered else 'queued'} on die_req_in")
    bench.info(f"{label}: WriteBack {place}")

    # Snoop the line for the writer
    taker = world.agent(writer, line)
    taker.operate("read_unique", line)
    await bench.wait_until(lambda: die_events(bench, OWNER, "snp_out", lambda msg: msg.line == line), 2000,
                           f"{label}: {snoop} at the owner's die")
    if given:
        await bench.wait_until(lambda: die_events(bench, OWNER, "dat_in", lambda msg: msg.op == SNP_RESP_DATA),
                               500, f"{label}: the die's answer")

    # Hold the home's Comp at the PHY
    comp_hold = None
    if second == "held":
        comp_hold = link_editor(bench, HOME, OWNER)
        comp_rule = comp_hold.remove(lambda header: header.opcode == fl.OP_COMP, after=bench.edge_now())

    def comp_waiting():
        return comp_hold is not None and any(rule[0] is comp_rule for rule in comp_hold.channel.rules)

    blocker.release(stall_again=second == "stalled")
    await bench.wait_until(lambda: not taker.busy(line), 2000, f"{label}: grant to socket {writer}")
    await bench.operate(writer, "store", line)
    await bench.wait_until(lambda: die_events(bench, OWNER, "dat_in", lambda msg: msg.op == WRITE_DATA), 2000,
                           f"{label}: the WriteData beat")
    beat = die_events(bench, OWNER, "dat_in", lambda msg: msg.op == WRITE_DATA)[0]

    # Wait for the home's Comp, or for the die's own Comp
    def home_comp():
        return arrived(bench, HOME, OWNER, (fl.OP_COMP,), after=beat[0] + 1)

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
        drop_rule(comp_hold, comp_rule)
        comp_hold = None
        bench.info(f"{label}: no home Comp to hold, because the WriteBack did not go on the link")

    # Send the later SnpShared
    bench.info(f"{label}: socket {writer} wrote the line, so a later SnpShared goes to socket {OWNER}")
    extra = ExtraSnoop(bench, line)
    arrived_edge = await extra.exchange(kicker, label)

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
    answer_event = first(die_events(bench, OWNER, "dat_in", lambda msg: msg.op == SNP_RESP_DATA), lambda e: True)
    snoops = die_events(bench, OWNER, "snp_out", lambda msg: msg.line == line)
    # Pick the WriteBack's Comp by txnid, because Evict Comps of the held lines can still follow the beat
    comp = first(die_events(bench, OWNER, "rsp_out", lambda msg: msg.op == COMP and msg.txnid == writeback_txnid),
                 lambda e: e[0] > beat[0])
    answer = extra.answer()
    bench.info(f"{label}: WriteBack issued at edge {issued}, die answer at {answer_event and answer_event[0]}, beat "
               f"dirty {beat[3].dirty} at {beat[0]}, later snoop at {arrived_edge}, answered {answer and answer[1]}, die "
               f"Comp {comp and comp[0]}")
    if answer_event is None or answer_event[3].data != value:
        bench.fail(f"{label}: setup did not have the die answer with its WriteBack's data ({answer_event})")
    elif given != (answer_event[0] < beat[0]) or beat[3].dirty != (0 if given else 1):
        bench.fail(f"{label}: setup put the answer at edge {answer_event[0]} and the beat, dirty {beat[3].dirty}, at "
                   f"edge {beat[0]}")
    if forward and not arrived(bench, OWNER, READER, (fl.OP_COMP_DATA,)):
        bench.fail(f"{label}: setup forwarded no CompData from socket {OWNER} to socket {READER}")

    # Check the later snoop's answer and the die's Comp
    if answer is None:
        bench.fail(f"{label}: the later SnpShared got no answer")
    elif answer[1].opcode != fl.OP_SNP_RESP or answer[1].state != I:
        bench.fail(f"{label}: the later SnpShared was answered opcode {answer[1].opcode} state {answer[1].state} "
                   f"dirty {answer[1].dirty}; expected SnpResp I because the die gave its data away")
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
    for event in snoops[1:]:
        if comp is None or event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped again at edge {event[0]} before its WriteBack's Comp")

    # Check where the WriteBack's data went
    deliveries = die_events(bench, HOME, "dat_out", lambda msg: msg.op in (SNP_RESP_DATA, WRITE_DATA)
                            and msg.data == value)
    expected = 0 if forward else 1
    if len(deliveries) != expected:
        bench.fail(f"{label}: the WriteBack's data reached the home die {len(deliveries)} times, at edges "
                   f"{[event[0] for event in deliveries]}; expected {expected}")
    if given:
        early = sent(bench, OWNER, HOME, (fl.OP_WRITE_BACK,), line=line, after=issued)
        if early:
            bench.fail(f"{label}: the WriteBack went on the link at edge {early[0][0]} after the die gave its data; "
                       f"expected Comp at the requesting bridge")

    # Write the new value back and drain
    await bench.operate(writer, "write_back", line)
    await finish(bench, label, error_log_clean=False)
    await check_error_log(bench)
    bench.check(label)


SHAPES = {
    "test_given_offered_comp_held": (True, "held", False, False),
    "test_given_offered_comp_passed": (True, "passed", False, False),
    "test_given_offered_die_comp_stalled": (True, "stalled", False, False),
    "test_given_queued_comp_held": (True, "held", True, False),
    "test_given_queued_comp_passed": (True, "passed", True, False),
    "test_given_queued_die_comp_stalled": (True, "stalled", True, False),
    "test_late_answer_comp_held": (False, "held", True, False),
    "test_late_answer_comp_passed": (False, "passed", True, False),
    "test_late_answer_die_comp_stalled": (False, "stalled", True, False),
    "test_forward_given_offered_comp_held": (True, "held", False, True),
    "test_forward_given_queued_comp_held": (True, "held", True, True),
    "test_forward_given_queued_die_comp_stalled": (True, "stalled", True, True),
    "test_forward_late_answer_comp_held": (False, "held", True, True),
}


def shape_test(name):
    given, second, queued, forward = SHAPES[name]

    async def case(dut):
        await writeback_given_once(dut, given, second, queued=queued, forward=forward)

    case.__name__ = case.__qualname__ = name
    case.__doc__ = (f"{'Forwarding SnpUnique' if forward else 'SnpUnique'}, WriteBack "
                    f"{'queued in the die' if queued else 'offered on die_req_in'}, answer "
                    f"{'ahead of' if given else 'after'} the beat, later snoop with the home's Comp {second}.")
    return cocotb.test(timeout_time=12, timeout_unit="ms")(case)


for _name in SHAPES:
    globals()[_name] = shape_test(_name)

TEST_NAMES = list(SHAPES)

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_wb_once = bridge_4s_cases(__name__, TEST_NAMES)
