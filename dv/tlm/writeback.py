# WriteBack cases at the PHY and the dies

from . import flit as fl
from .agents import new_id
from .bench2s import CSR
from .inject import FlitEditor
from .refmodel import COMP, LINE_SHIFT, READ_SHARED, SNP_RESP_DATA, STATE_NAMES, WRITE_BACK, WRITE_DATA, I

# Snoop-table entry named by the extra snoop, which no snoop of the home bridge holds at that time
EXTRA_TXNID = 50

# Slots of the tracker's same-line store, shared by all lines
STORE_SLOTS = 8
# One held line more than the store has slots, so that the last second request waits in the REQ input skid
HELD_LINES = STORE_SLOTS + 1
# Die answer delay that puts the answer after the WriteBack's beat
LATE_ANSWER = 150
# Edges to wait for a home Comp that a WriteBack completed at the requesting bridge never gets
COMP_WINDOW = 400


def die_events(bench, socket, channel, predicate=lambda msg: True, after=0):
    return [event for event in bench.events if event[1] == socket and event[2] == channel and hasattr(event[3], "op")
            and event[0] >= after and predicate(event[3])]


async def check_error_log(bench, sockets):
    """No bridge logs an error, because the extra snoop's answer is taken out before the home bridge."""
    for socket in sockets:
        status = await bench.error_status(socket)
        if status:
            kind = await bench.apb[socket].read(CSR["CSR_ERR_KIND"])
            bench.fail(f"socket {socket} ERR_STATUS {status:#x} (ERR_KIND {kind:#x})")


def take_next_snoop(agent, line, handle):
    """Answer the die's next snoop of line with handle(msg, plain), where plain is the agent's own handling."""
    plain = agent._remote_snoop

    def snoop(msg):
        if msg.line != line:
            return plain(msg)
        agent._remote_snoop = plain
        return handle(msg, plain)

    agent._remote_snoop = snoop


def hold_write_back(agent, line):
    """Issue a WriteBack of line in the die as the agent does, without offering its REQ, for a die that gives its
    data to a snoop. Returns the WriteBack's txnid and data."""
    value = agent.data[line]
    txnid = new_id(agent.by_txnid, agent.next_txnid, *agent.txnids)
    agent.next_txnid = txnid + 1
    agent.pending[line] = WRITE_BACK
    agent.by_txnid[txnid] = line
    agent.state[line] = I
    agent.writebacks[line] = value
    agent.given.add(line)
    agent.snooping.add(line)
    return txnid, value


class Kicker:
    """ReadShared by reader of spare lines homed elsewhere, so that reader's bridge sends sequenced flits for
    the PHY edits to ride on."""

    def __init__(self, bench, reader, lines, period):
        self.bench = bench
        self.reader = reader
        self.lines = iter(lines)
        self.period = period

    async def until_done(self, editor, what, limit=3000):
        bench = self.bench
        start = bench.edge_now()
        while editor.pending():
            if bench.edge_now() - start > limit:
                bench.fail(f"{what}: PHY edit not applied after {limit} edges")
                bench.check(what)
            line = next(self.lines)
            bench.world.agent(self.reader, line).operate("read_shared", line)
            await bench.cycles(self.period)


class ExtraSnoop:
    """A SnpShared of line from the home that the home bridge's filter no longer justifies, as a superset presence
    allows.

    towards edits the home's link to the snooped socket, and back the link the other way. The snoop is added to
    the home's link stream at the PHY. The snooped bridge's SnpResp to it is taken out again before the home
    bridge, with the RSP credit it cost handed back, so the home bridge sees neither. A SnpRespData cannot be
    taken out and reaches the home bridge as a response for a free entry.
    """

    def __init__(self, bench, line, towards, back):
        self.bench = bench
        self.line = line
        self.towards = towards
        self.back = back
        self.armed = True
        self.sent_edge = None
        self.removed_before = 0
        self.remove_rule = None

    def matches(self, header):
        return self.armed and header.opcode == fl.OP_SNP_RESP and header.txnid == EXTRA_TXNID

    def send(self, carrying=None):
        """Add the snoop to the next flit that has room for it and, if given, satisfies carrying (see
        FlitEditor.inject)."""
        header = fl.Header(opcode=fl.OP_SNP_SHARED, src=self.towards.sender, txnid=EXTRA_TXNID,
                           addr=self.line << LINE_SHIFT)
        now = self.bench.edge_now()
        self.sent_edge = now
        self.towards.inject(header.encode(), after=now, carrying=carrying)
        self.removed_before = len(self.back.watch.removed)
        self.remove_rule = self.back.remove(self.matches, after=now)
        # The snooped bridge returns a SNP credit that the home bridge never spent
        self.back.credit(fl.SNP, -1, after=now)

    def answer(self):
        """(edge, header) of the snooped bridge's answer, as sent on its link."""
        if self.sent_edge is None:
            return None
        return next(((stamp, header) for stamp, header in self.back.watch.tx_headers
                     if header.opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA) and stamp >= self.sent_edge
                     and header.txnid == EXTRA_TXNID), None)

    def arrival(self):
        """Edge at which the snoop reached the snooped bridge's PHY input."""
        address = self.line << LINE_SHIFT
        return next((stamp for stamp, header in self.towards.watch.rx_headers
                     if header.opcode == fl.OP_SNP_SHARED and header.txnid == EXTRA_TXNID and header.addr == address
                     and stamp >= self.sent_edge), None)

    def check_answer(self, label, reason):
        """Fail unless the snooped bridge answered SnpResp I without data, as reason explains."""
        answer = self.answer()
        if answer is None:
            self.bench.fail(f"{label}: the extra SnpShared got no answer")
        elif answer[1].opcode != fl.OP_SNP_RESP or answer[1].state != I:
            header = answer[1]
            self.bench.fail(f"{label}: the extra SnpShared was answered opcode {header.opcode} state "
                            f"{STATE_NAMES.get(header.state, header.state)} dirty {header.dirty}; expected SnpResp I "
                            f"without data, because {reason}")

    async def exchange(self, kicker, label):
        """Send the snoop, wait for it at the snooped bridge and for its answer or 200 edges, and return its
        arrival edge."""
        bench = self.bench
        self.send()
        await kicker.until_done(self.towards, f"{label}: extra snoop")
        await bench.wait_until(lambda: self.arrival() is not None, 1000,
                               f"{label}: the extra snoop at socket {self.back.sender}")
        arrived = self.arrival()
        await bench.wait_until(lambda: self.answer() is not None or bench.edge_now() > arrived + 200, 1000,
                               f"{label}: answer or 200 edges")
        return arrived

    def settle(self):
        """Stop matching once answered, and hand back the RSP credit of an answer taken out."""
        self.armed = False
        self.back.cancel(self.remove_rule)
        if len(self.back.watch.removed) > self.removed_before:
            self.towards.credit(fl.RSP, 1, after=self.bench.edge_now())

    async def close(self, kicker, label, done, limit, what):
        """Wait for the answer and for done(), then settle and let the RSP credit go out."""
        bench = self.bench
        await bench.wait_until(lambda: self.answer() is not None and done(), limit,
                               f"{label}: answer to the extra snoop and {what}")
        await bench.cycles(2 * bench.half_delay)
        self.settle()
        await kicker.until_done(self.towards, f"{label}: RSP credit")


class Blocker:
    """Holds the die REQ input of socket behind requests for a line whose Evict is not yet completed.

    Each held line gets an Evict whose Comp is held on die_rsp_out, so its tracker entry stays, and then a
    ReadShared from the socket's other requester. The first STORE_SLOTS of these ReadShareds fill the same-line
    store, and the last one waits in the two-entry REQ input skid. A ReadShared of a spare line takes the other skid
    entry, so the next request stays offered on die_req_in. A second spare ReadShared is then the one offered, and the
    next request stays queued in the die with its valid low.
    """

    def __init__(self, bench, socket, home, lines, spares):
        self.bench = bench
        self.socket = socket
        self.home = home
        self.lines = list(lines)
        self.spares = spares
        dies = bench.world.dies[socket]
        self.owners = [dies.owner(line) for line in self.lines]
        self.seconds = [next(agent for agent in dies.agents if agent is not owner) for owner in self.owners]
        self.responses = bench.world.env.monitors[(socket, "rsp_out")]
        self.restall = False
        self.evict_txnids = set()
        self.waiting_comps = set()
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        # Stall die_rsp_out again in the cycle after the last Evict's Comp, ahead of the WriteBack's Comp
        if self.restall and socket == self.socket and channel == "rsp_out" and msg.op == COMP:
            if msg.txnid not in self.waiting_comps:
                self.bench.fail(f"setup let Comp txnid {msg.txnid} pass die_rsp_out ahead of the held Evicts' Comps")
            self.waiting_comps.discard(msg.txnid)
            if not self.waiting_comps:
                self.responses.stall = 1.0
                self.restall = False

    async def hold(self, label):
        bench = self.bench
        for line in self.lines:
            await bench.operate(self.socket, "read_unique", line)

        # Evict every held line with die_rsp_out stalled
        self.responses.stall = 1.0
        start = bench.edge_now()
        bench.info(f"{label}: Evict of {len(self.lines)} lines from {self.lines[0]:#x} with die_rsp_out stalled, then "
                   f"a second ReadShared of each")
        for owner, line in zip(self.owners, self.lines):
            owner.operate("evict", line)
            self.evict_txnids.add(next(txnid for txnid, pending in owner.by_txnid.items() if pending == line))
        arrivals = bench.watch[(self.home, self.socket)].rx_headers
        await bench.wait_until(lambda: len([item for item in arrivals if item[1].opcode == fl.OP_COMP
                                            and item[0] >= start]) >= len(self.lines), 2000,
                               f"{label}: the home's Comps for the Evicts")

        # Fill the same-line store and one skid entry
        for second, line in zip(self.seconds, self.lines):
            second.request(READ_SHARED, line)
        held = set(self.lines)
        await bench.wait_until(lambda: len(die_events(bench, self.socket, "req_in", lambda msg: msg.op == READ_SHARED
                                                      and msg.line in held, after=start)) == len(self.lines), 500,
                               f"{label}: the second ReadShareds")
        for spare in self.spares:
            bench.world.agent(self.socket, spare).operate("read_shared", spare)
        await bench.cycles(8)

    def release(self, stall_again=False):
        self.restall = stall_again
        self.waiting_comps = set(self.evict_txnids)
        self.responses.stall = 0.0

    def done(self):
        world = self.bench.world
        return (not any(owner.busy(line) for owner, line in zip(self.owners, self.lines))
                and not any(second.busy(line) for second, line in zip(self.seconds, self.lines))
                and not any(world.agent(self.socket, spare).busy(spare) for spare in self.spares))


class GivenOnce:
    """The owner's die answers a snoop of line X with its WriteBack's data while the WriteBack waits on die_req_in.

    given picks an answer ahead of the beat (dirty = 0) or after it (dirty = 1), and queued keeps the WriteBack in the
    die behind a request offered on die_req_in instead of offering it. The snoop is a SnpUnique from the home for its
    core, or a forwarding SnpUnique for the ReadUnique of writer when writer is another socket. second places a later
    SnpShared of X: "held" with the home's Comp for the WriteBack held at the PHY, "passed" after the die took its
    Comp, and "stalled" after the home's Comp with die_rsp_out stalled. The writer stores a new value in between, so
    the later snoop must be answered SnpResp I, and the WriteBack's data must reach the home die once, or never when
    it was forwarded.

    lines are lines of the home: X, then the HELD_LINES of the Blocker and its spares. The owner must hold X in M
    and the probe must be started before run.
    """

    def __init__(self, bench, kicker, owner, home, writer, lines, given, second, queued):
        self.bench = bench
        self.kicker = kicker
        self.owner = owner
        self.home = home
        self.writer = writer
        self.given = given
        self.second = second
        self.queued = queued
        self.line = lines[0]
        self.held_lines = lines[1:HELD_LINES + 1]
        self.spares = lines[HELD_LINES + 1:HELD_LINES + (3 if queued else 2)]
        self.forward = writer != home
        self.place = "queued in the die" if queued else "offered"
        self.snoop = "forwarding SnpUnique" if self.forward else "SnpUnique"
        self.label = (f"line {self.line:#x}, {self.snoop}, WriteBack {self.place}, answer "
                      f"{'before' if given else 'after'} the beat, second snoop {second}")

    async def run(self):
        bench = self.bench
        world = bench.world
        owner, home, writer, line, label = self.owner, self.home, self.writer, self.line, self.label
        agent = world.agent(owner, line)
        value = agent.data[line]

        # Queue the WriteBack behind a request the bridge cannot take
        blocker = Blocker(bench, owner, home, self.held_lines, self.spares)
        await blocker.hold(label)
        agent.snoop_delay = 0 if self.given else LATE_ANSWER
        bench.info(f"{label}: socket {owner} writes the line back behind the waiting ReadShared")
        agent.operate("write_back", line)
        issued = bench.edge_now()
        writeback_txnid = next(txnid for txnid, pending in agent.by_txnid.items() if pending == line)
        await bench.cycles(8)
        if die_events(bench, owner, "req_in", lambda msg: msg.op == WRITE_BACK and msg.line == line):
            bench.fail(f"{label}: setup could not hold the WriteBack on die_req_in")
        driver = world.env.drivers[(owner, "req_in")]
        offered = driver.current is not None and driver.current[0].op == WRITE_BACK
        if offered == self.queued:
            bench.fail(f"{label}: setup has the WriteBack {'offered' if offered else 'queued'} on die_req_in")
        bench.info(f"{label}: WriteBack {self.place}")

        # Snoop the line for the writer
        taker = world.agent(writer, line)
        taker.operate("read_unique", line)
        await bench.wait_until(lambda: die_events(bench, owner, "snp_out", lambda msg: msg.line == line), 2000,
                               f"{label}: {self.snoop} at the owner's die")
        if self.given:
            await bench.wait_until(lambda: die_events(bench, owner, "dat_in", lambda msg: msg.op == SNP_RESP_DATA),
                                   500, f"{label}: the die's answer")

        # Hold the home's Comp at the PHY
        comp_hold = None
        if self.second == "held":
            comp_hold = FlitEditor(bench, home, owner)
            comp_rule = comp_hold.remove(lambda header: header.opcode == fl.OP_COMP, after=bench.edge_now())
        blocker.release(stall_again=self.second == "stalled")
        await bench.wait_until(lambda: not taker.busy(line), 2000, f"{label}: grant to socket {writer}")
        await bench.operate(writer, "store", line)
        await bench.wait_until(lambda: die_events(bench, owner, "dat_in", lambda msg: msg.op == WRITE_DATA), 2000,
                               f"{label}: the WriteData beat")
        beat = die_events(bench, owner, "dat_in", lambda msg: msg.op == WRITE_DATA)[0]

        # Wait for the home's Comp, or for the die's own Comp
        arrivals = bench.watch[(home, owner)].rx_headers
        if self.second == "held":
            await bench.wait_until(lambda: not comp_hold.waiting(comp_rule) or not agent.busy(line)
                                   or bench.edge_now() > beat[0] + COMP_WINDOW, COMP_WINDOW + 10,
                                   f"{label}: the home's Comp held at the PHY")
        elif self.second == "passed":
            await bench.wait_until(lambda: not agent.busy(line), 2000, f"{label}: the die's Comp")
        else:
            await bench.wait_until(lambda: any(stamp > beat[0] for stamp, header in arrivals
                                               if header.opcode == fl.OP_COMP)
                                   or bench.edge_now() > beat[0] + COMP_WINDOW, COMP_WINDOW + 10,
                                   f"{label}: the home's Comp")
            await bench.cycles(4 * bench.half_delay)

        # Drop the Comp hold when no WriteBack went on the link
        if comp_hold is not None and comp_hold.waiting(comp_rule):
            comp_hold.cancel(comp_rule)
            comp_hold = None
            bench.info(f"{label}: no home Comp to hold, because the WriteBack did not go on the link")

        # Send the later SnpShared
        bench.info(f"{label}: socket {writer} wrote the line, so a later SnpShared goes to socket {owner}")
        extra = ExtraSnoop(bench, line, FlitEditor(bench, home, owner), FlitEditor(bench, owner, home))
        arrived = await extra.exchange(self.kicker, label)

        # Let the held Comp or the die's Comp go
        if comp_hold is not None:
            comp_hold.inject(comp_hold.watch.removed[-1].encode(), after=bench.edge_now())
            await self.kicker.until_done(comp_hold, f"{label}: held Comp")
        blocker.release()
        await extra.close(self.kicker, label, lambda: not agent.busy(line) and blocker.done(), 3000, "the die's Comp")

        # Check the setup
        answers = die_events(bench, owner, "dat_in", lambda msg: msg.op == SNP_RESP_DATA)
        answer_event = answers[0] if answers else None
        snoops = die_events(bench, owner, "snp_out", lambda msg: msg.line == line)
        # Pick the WriteBack's Comp by txnid, because Evict Comps of the held lines can still follow the beat
        comp = next((event for event in die_events(bench, owner, "rsp_out", lambda msg: msg.op == COMP
                                                   and msg.txnid == writeback_txnid) if event[0] > beat[0]), None)
        answer = extra.answer()
        bench.info(f"{label}: WriteBack issued at edge {issued}, die answer at {answer_event and answer_event[0]}, "
                   f"beat dirty {beat[3].dirty} at {beat[0]}, later snoop at {arrived}, answered "
                   f"{answer and answer[1]}, die Comp {comp and comp[0]}")
        if answer_event is None or answer_event[3].data != value:
            bench.fail(f"{label}: setup did not have the die answer with its WriteBack's data ({answer_event})")
        elif self.given != (answer_event[0] < beat[0]) or beat[3].dirty != (0 if self.given else 1):
            bench.fail(f"{label}: setup put the answer at edge {answer_event[0]} and the beat, dirty {beat[3].dirty}, "
                       f"at edge {beat[0]}")
        if self.forward and not any(header.opcode == fl.OP_COMP_DATA
                                    for _, header in bench.watch[(owner, writer)].rx_headers):
            bench.fail(f"{label}: setup forwarded no CompData from socket {owner} to socket {writer}")

        # Check the later snoop's answer and the die's Comp
        extra.check_answer(label, "the die gave its data away")
        if comp is None or comp[3].err:
            bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
        for event in snoops[1:]:
            if comp is None or event[0] <= comp[0]:
                bench.fail(f"{label}: the die was snooped again at edge {event[0]} before its WriteBack's Comp")

        # Check where the WriteBack's data went
        deliveries = die_events(bench, home, "dat_out", lambda msg: msg.op in (SNP_RESP_DATA, WRITE_DATA)
                                and msg.data == value)
        expected = 0 if self.forward else 1
        if len(deliveries) != expected:
            bench.fail(f"{label}: the WriteBack's data reached the home die {len(deliveries)} times, at edges "
                       f"{[event[0] for event in deliveries]}; expected {expected}")
        if self.given:
            address = line << LINE_SHIFT
            early = [stamp for stamp, header in bench.watch[(owner, home)].tx_headers
                     if header.opcode == fl.OP_WRITE_BACK and header.addr == address and stamp >= issued]
            if early:
                bench.fail(f"{label}: the WriteBack went on the link at edge {early[0]} after the die gave its data; "
                           f"expected Comp at the requesting bridge")
