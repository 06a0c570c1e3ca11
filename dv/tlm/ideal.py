# Maunder-CCB ideal transaction-level system

import heapq
import random
from collections import defaultdict, deque
from dataclasses import dataclass, field

from .agents import CachingAgent, DieSide, LocalHome
from .refmodel import (CLEAN_UNIQUE, COMP, COMP_ACK, COMP_DATA, DEFS, ERR_DBID, EVICT, READ_SHARED,
                       READS, SNP_BACK_INV, SNP_RESP, SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, WRITE_BACK,
                       WRITE_DATA, LINE_SHIFT, E, I, M, S, Msg, RangeMap, RefModel)

LINK_CLASS = {"ReadShared": "req", "ReadUnique": "req", "CleanUnique": "req", "WriteBack": "req",
              "Evict": "req", "SnpShared": "snp", "SnpUnique": "snp", "SnpBackInv": "snp",
              "Comp": "rsp", "SnpResp": "rsp", "CompAck": "rsp", "CompData": "dat", "SnpRespData": "dat"}
DIE_REQUEST = {READ_SHARED: "ReadShared", DEFS["DREQ_READ_UNIQUE"]: "ReadUnique",
               CLEAN_UNIQUE: "CleanUnique", WRITE_BACK: "WriteBack", EVICT: "Evict"}
DIE_SNOOP = {"SnpShared": SNP_SHARED, "SnpUnique": SNP_UNIQUE, "SnpBackInv": SNP_BACK_INV}


@dataclass
class LinkMsg:
    op: str
    line: int = 0
    txnid: int = 0
    dbid: int = 0
    state: int = I
    dirty: int = 0
    fwd: int = 0
    src: int = 0
    fwd_socket: int = 0
    err: int = 0
    data: object = None


class Scheduler:
    def __init__(self):
        self.now = 0
        self.events = []
        self.count = 0

    def at(self, when, action):
        self.count += 1
        heapq.heappush(self.events, (when, self.count, action))

    def after(self, delay, action):
        self.at(self.now + max(1, delay), action)

    def run(self, until=None, limit=5_000_000):
        steps = 0
        while self.events and (until is None or self.events[0][0] <= until):
            self.now, _, action = heapq.heappop(self.events)
            action()
            steps += 1
            if steps > limit:
                raise RuntimeError(f"no quiescence after {limit} events at cycle {self.now}")
        if until is not None:
            self.now = max(self.now, until)


class Channel:
    """In-order channel; every message takes a random delay and none overtakes another."""

    def __init__(self, sim, rng, low, high, deliver):
        self.sim = sim
        self.rng = rng
        self.low = low
        self.high = high
        self.deliver = deliver
        self.last = 0
        self.hold_until = 0

    def send(self, payload, on_accept=None):
        when = max(self.sim.now + self.rng.randint(self.low, self.high), self.last, self.hold_until)
        self.last = when
        self.sim.at(when, lambda: self.deliver(payload, on_accept))


@dataclass
class TrackerEntry:
    kind: int
    line: int
    txnid: int
    home: int
    data: object = None
    state: object = None
    home_dbid: int = 0
    got_data: bool = False
    got_comp: bool = False
    acked: bool = False
    forwarder: object = None
    forwarder_lost: bool = False
    failed: bool = False
    held: list = field(default_factory=list)


@dataclass
class ProxyTxn:
    src: int
    op: str
    line: int
    txnid: int
    entry: int
    data: object = None
    phase: str = "wait"
    offered: bool = False
    presented: bool = False
    victim: object = None
    on_comp: object = None


@dataclass
class LineState:
    active: object = None
    waiting: deque = field(default_factory=deque)
    snoop: object = None
    victim_of: object = None
    held_snoops: list = field(default_factory=list)


class IdealBridge:
    """A bridge built from the specification's rules at message level, with no timing of its own."""

    def __init__(self, system, socket):
        self.system = system
        self.socket = socket
        self.faults = system.faults
        self.entries = {}
        self.by_line = {}
        self.request_waiters = defaultdict(deque)
        self.writeback_entry = {}
        self.early_data = {}
        self.remote_snoops = {}
        self.filter = {}
        self.lru = defaultdict(list)
        self.reserved = defaultdict(int)
        self.set_waiters = defaultdict(list)
        self.lines = defaultdict(LineState)
        self.grants = {}
        self.granted = set()
        self.grant_waiters = defaultdict(list)
        self.gathers = {}
        self.proxy = {}
        # Proxy entries whose CompAck to the local home is not yet transferred keep their ID
        self.acking = set()
        self.next_snoop = 0
        self.next_grant = 0

    # Shared helpers
    def link_to(self, socket):
        return socket if socket < self.socket else socket - 1

    def send_link(self, dest, msg):
        self.system.link_send(self.socket, dest, msg)

    def send_die(self, channel, msg, on_accept=None):
        self.system.die_send(self.socket, channel, msg, on_accept)

    def die_in(self, channel, msg):
        handlers = {
            "req_in": {None: self.die_request},
            "snp_in": {None: self.local_snoop},
            "rsp_in": {COMP_ACK: self.die_comp_ack, SNP_RESP: lambda msg: self.die_snoop_answer(msg, False),
                       COMP: self.home_comp},
            "dat_in": {WRITE_DATA: self.die_write_data, SNP_RESP_DATA: lambda msg: self.die_snoop_answer(msg, True),
                       COMP_DATA: self.home_comp_data},
        }[channel]
        (handlers.get(None) or handlers[msg.op])(msg)

    def link_in(self, src, msg):
        if msg.op in ("ReadShared", "ReadUnique", "CleanUnique", "WriteBack", "Evict"):
            self.remote_request(src, msg)
        elif msg.op in DIE_SNOOP:
            self.remote_snoop(src, msg)
        elif msg.op == "CompAck":
            self.grant_ack(msg)
        elif msg.op in ("SnpResp", "SnpRespData"):
            self.gather_answer(src, msg)
        else:
            self.tracker_response(msg)

    # Outbound tracker
    def die_request(self, msg):
        line = msg.line
        home = self.system.home_of(line)
        if home is None or home == self.socket:
            return self.decode_error(msg)
        if line in self.by_line:
            self.request_waiters[line].append(msg)
            return
        entry_id = min(set(range(DEFS["TRACKER_ENTRIES"])) - set(self.entries))
        entry = TrackerEntry(msg.op, line, msg.txnid, home)
        self.entries[entry_id] = entry
        self.by_line[line] = entry_id
        if msg.op == WRITE_BACK:
            self.writeback_entry[msg.txnid] = entry_id
            if msg.txnid in self.early_data:
                self.die_write_data(self.early_data.pop(msg.txnid))
        else:
            self.send_link(home, LinkMsg(DIE_REQUEST[msg.op], line, entry_id, src=self.socket))

    def decode_error(self, msg):
        if msg.op in READS:
            self.send_die("dat_out", Msg(COMP_DATA, txnid=msg.txnid, dbid=ERR_DBID, err=1))
        elif msg.op == EVICT:
            self.send_die("rsp_out", Msg(COMP, txnid=msg.txnid, dbid=ERR_DBID, err=1))
        else:
            self.writeback_entry[msg.txnid] = None

    def die_write_data(self, msg):
        # The beat of a WriteBack still waiting behind a same-line entry is kept until it allocates
        if msg.txnid not in self.writeback_entry:
            self.early_data[msg.txnid] = msg
            return
        entry_id = self.writeback_entry.pop(msg.txnid)
        if entry_id is None:
            return self.send_die("rsp_out", Msg(COMP, txnid=msg.txnid, dbid=ERR_DBID, err=1))
        entry = self.entries[entry_id]
        entry.data = msg.data
        if entry.failed:
            self.send_die("rsp_out", Msg(COMP, txnid=entry.txnid, dbid=entry_id, state=I, err=1))
            return self.retire(entry_id)
        # A beat with dirty clear follows a snoop answer that gave the data, so the WriteBack ends here
        if not msg.dirty:
            self.send_die("rsp_out", Msg(COMP, txnid=entry.txnid, dbid=entry_id, state=I))
            return self.retire(entry_id)
        self.send_link(entry.home, LinkMsg("WriteBack", entry.line, entry_id, src=self.socket, data=msg.data))
        held, entry.held = entry.held, []
        for src, snoop in held:
            self.remote_snoop(src, snoop)

    def tracker_response(self, msg):
        entry_id = msg.txnid
        entry = self.entries.get(entry_id)
        # A forward for a read already ended with err is discarded
        if msg.op == "CompData" and msg.fwd and (entry is None or entry.failed):
            return
        if entry.kind in (WRITE_BACK, EVICT):
            self.send_die("rsp_out", Msg(COMP, txnid=entry.txnid, dbid=entry_id, state=I))
            return self.retire(entry_id)
        if msg.op == "CompData":
            entry.got_data = True
            state = E if "grant_e" in self.faults and entry.kind == READ_SHARED else msg.state
            self.send_die("dat_out", Msg(COMP_DATA, txnid=entry.txnid, dbid=entry_id, state=state, data=msg.data))
        if msg.op == "Comp" or not msg.fwd:
            entry.got_comp, entry.home_dbid = True, msg.dbid
        if msg.op == "Comp" and msg.fwd:
            entry.forwarder, entry.forwarder_lost = msg.fwd_socket, bool(msg.err)
        # A Comp that marks its forwarder lost ends a read still without data at once
        if entry.got_comp and not entry.got_data and (entry.forwarder_lost or entry.forwarder in self.system.lost):
            return self.fail_entry(entry_id)
        self.try_retire(entry_id)

    def fail_entry(self, entry_id):
        """Complete an entry whose link is DOWN with err = 1."""
        entry = self.entries[entry_id]
        entry.failed = True
        if entry.kind in READS:
            self.send_die("dat_out", Msg(COMP_DATA, txnid=entry.txnid, dbid=entry_id, state=I, err=1))
        elif entry.kind == EVICT or entry.data is not None:
            self.send_die("rsp_out", Msg(COMP, txnid=entry.txnid, dbid=entry_id, state=I, err=1))
            self.retire(entry_id)

    def die_comp_ack(self, msg):
        entry = self.entries[msg.txnid]
        # A read ended by its lost forwarder still owes the home its CompAck, which frees the grant
        if entry.failed:
            if entry.got_comp and entry.home not in self.system.lost:
                self.send_link(entry.home, LinkMsg("CompAck", entry.line, entry.home_dbid, src=self.socket))
            return self.retire(msg.txnid)
        entry.acked = True
        self.try_retire(msg.txnid)

    def try_retire(self, entry_id):
        entry = self.entries[entry_id]
        if entry.acked and entry.got_comp:
            self.send_link(entry.home, LinkMsg("CompAck", entry.line, entry.home_dbid, src=self.socket))
            self.retire(entry_id)

    def retire(self, entry_id):
        entry = self.entries.pop(entry_id)
        del self.by_line[entry.line]
        for src, snoop in entry.held:
            self.remote_snoop(src, snoop)
        if self.request_waiters[entry.line]:
            self.die_request(self.request_waiters[entry.line].popleft())

    def remote_snoop(self, src, msg):
        entry_id = self.by_line.get(msg.line)
        entry = self.entries.get(entry_id)
        if entry is not None and entry.kind == WRITE_BACK:
            if entry.data is None:
                return entry.held.append((src, msg))
            return self.answer_remote(src, msg, I, entry.data, True)
        if entry is not None and entry.kind == EVICT:
            return self.answer_remote(src, msg, I, None, False)
        partly_answered = entry is not None and (entry.got_data or entry.got_comp)
        if partly_answered and "no_snoop_hold" not in self.faults:
            return entry.held.append((src, msg))
        link = self.link_to(src)
        used = set(self.remote_snoops)
        index = min(set(range(link * 64, link * 64 + 64)) - used)
        self.remote_snoops[index] = (src, msg)
        self.send_die("snp_out", Msg(DIE_SNOOP[msg.op], addr=msg.line << LINE_SHIFT, txnid=index))

    def die_snoop_answer(self, msg, has_data):
        src, snoop = self.remote_snoops.pop(msg.txnid)
        self.answer_remote(src, snoop, msg.state, msg.data if has_data else None, bool(has_data and msg.dirty))

    def answer_remote(self, home, snoop, kept, data, dirty):
        if snoop.fwd and data is not None:
            state = S if snoop.op == "SnpShared" else M if dirty and "forward_e" not in self.faults else E
            self.send_link(snoop.fwd_socket, LinkMsg("CompData", snoop.line, snoop.dbid, state=state, fwd=1, data=data))
            self.send_link(home, LinkMsg("SnpResp", snoop.line, snoop.txnid, state=kept, dirty=int(dirty), fwd=1))
        elif dirty:
            self.send_link(home, LinkMsg("SnpRespData", snoop.line, snoop.txnid, state=kept, dirty=1, data=data))
        else:
            self.send_link(home, LinkMsg("SnpResp", snoop.line, snoop.txnid, state=kept))

    # Inbound proxy
    def remote_request(self, src, msg):
        used = {txn.entry for state in self.lines.values() for txn in [state.active, *state.waiting] if txn}
        used |= self.acking
        entry = min(set(range(DEFS["PROXY_ENTRIES"])) - used)
        txn = ProxyTxn(src, msg.op, msg.line, msg.txnid, entry, msg.data)
        self.lines[msg.line].waiting.append(txn)
        self.try_start(msg.line)

    def present(self, line):
        return self.filter[line]["present"] if line in self.filter else set()

    def try_start(self, line):
        state = self.lines[line]
        if state.active or state.snoop or state.victim_of or not state.waiting:
            return
        txn = state.waiting.popleft()
        state.active = txn
        if txn.op in ("WriteBack", "Evict"):
            return self.start_release(txn)
        self.allocate(txn)

    def finish(self, txn):
        state = self.lines[txn.line]
        state.active = None
        self.wake_set(txn.line)
        self.retry_local_snoops(txn.line)
        self.try_start(txn.line)

    def wake_set(self, line):
        index = line % self.system.filter_sets
        waiters, self.set_waiters[index] = self.set_waiters[index], []
        for waiter in waiters:
            self.allocate(waiter)

    def start_release(self, txn):
        present = self.present(txn.line)
        stale = txn.src not in present and "present_stale" not in self.faults
        stale = stale or "drop_writeback" in self.faults and txn.op == "WriteBack"
        if stale or txn.op == "Evict":
            present.discard(txn.src)
            self.send_link(txn.src, LinkMsg("Comp", txn.line, txn.txnid, state=I))
            return self.finish(txn)
        present.discard(txn.src)
        txn.phase = "home"
        self.present_writeback(txn, txn.line, txn.data, lambda: self.writeback_done(txn))

    def writeback_done(self, txn):
        self.send_link(txn.src, LinkMsg("Comp", txn.line, txn.txnid, state=I))
        self.finish(txn)

    def present_writeback(self, txn, line, data, done):
        txn.offered, txn.presented, txn.on_comp = True, False, done

        def accepted():
            txn.presented = True
            self.send_die("dat_out", Msg(WRITE_DATA, txnid=txnid, dirty=1, data=data))
            self.retry_local_snoops(line)
        txnid = txn.entry if line == txn.line else DEFS["PROXY_ENTRIES"] + txn.entry
        self.proxy[txnid] = txn
        self.send_die("req_out", Msg(WRITE_BACK, addr=line << LINE_SHIFT, txnid=txnid), accepted)

    def home_comp(self, msg):
        txn = self.proxy.pop(msg.txnid)
        txn.offered = False
        txn.on_comp()

    # Filter allocation and back-invalidation
    def allocate(self, txn):
        line = txn.line
        index = line % self.system.filter_sets
        if line in self.filter:
            return self.decide(txn)
        members = self.lru[index]
        if len(members) + self.reserved[index] < self.system.filter_ways or "no_backinv" in self.faults:
            return self.install(txn)
        # A line with a local-home snoop in the snoop table is not taken as a victim, so that the
        # snoop's answer and a back-invalidation WriteBack never race to the local home
        eligible = [victim for victim in members if not (self.lines[victim].active or self.lines[victim].snoop
                                                         or self.lines[victim].victim_of)]
        if not eligible:
            txn.phase = "alloc"
            return self.set_waiters[index].append(txn)
        victim = eligible[0]
        txn.phase, txn.victim = "backinv", victim
        self.reserved[index] += 1
        self.lines[victim].victim_of = txn
        targets = sorted(self.present(victim))
        self.gather(victim, targets, "SnpBackInv", None, txn, lambda answers: self.backinv_answered(txn, answers))

    def backinv_answered(self, txn, answers):
        dirty = [answer for answer in answers.values() if answer.dirty and answer.data is not None]
        if dirty:
            self.present_writeback(txn, txn.victim, dirty[0].data, lambda: self.backinv_done(txn))
        else:
            self.backinv_done(txn)

    def backinv_done(self, txn):
        victim = txn.victim
        index = victim % self.system.filter_sets
        self.filter.pop(victim)
        self.lru[index].remove(victim)
        self.reserved[index] -= 1
        self.lines[victim].victim_of = None
        txn.victim = None
        self.install(txn)
        self.retry_local_snoops(victim)
        self.try_start(victim)

    def install(self, txn):
        index = txn.line % self.system.filter_sets
        self.filter[txn.line] = {"present": set(), "unique": False}
        self.lru[index].append(txn.line)
        self.decide(txn)

    def touch(self, line):
        members = self.lru[line % self.system.filter_sets]
        members.remove(line)
        members.append(line)

    # Decision table
    def decide(self, txn):
        line, requester = txn.line, txn.src
        self.touch(line)
        entry = self.filter[line]
        entry["present"].add(requester)
        others = sorted(entry["present"] - {requester})
        if "ignore_presence" in self.faults:
            others = []
        if not others:
            return self.home_phase(txn)
        txn.phase = "remote"
        if not entry["unique"] and txn.op == "ReadShared":
            self.gather(line, others[:1], "SnpShared", txn, txn,
                        lambda answers: self.shared_answered(txn, answers))
        elif not entry["unique"]:
            self.gather(line, others, "SnpUnique", None, txn, lambda answers: self.unique_answered(txn, answers))
        else:
            self.gather(line, others, "SnpUnique", txn, txn, lambda answers: self.unique_answered(txn, answers))

    def drop_absent(self, line, answers):
        for socket, answer in answers.items():
            if answer.state == I:
                self.present(line).discard(socket)

    def shared_answered(self, txn, answers):
        self.drop_absent(txn.line, answers)
        forwarders = [socket for socket, answer in answers.items() if answer.fwd]
        if forwarders:
            return self.grant(txn, S, None, forwarders[0])
        self.decide(txn)

    def unique_answered(self, txn, answers):
        self.drop_absent(txn.line, answers)
        forwarders = [socket for socket, answer in answers.items() if answer.fwd]
        dirty = any(answer.dirty for answer in answers.values())
        home_data = [answer.data for answer in answers.values() if answer.op == "SnpRespData"]
        if forwarders:
            self.grant(txn, M if dirty else E, None, forwarders[0])
        elif home_data:
            self.grant(txn, M, home_data[0])
        else:
            self.home_phase(txn)

    def home_phase(self, txn):
        txn.phase = "home"
        self.proxy[txn.entry] = txn
        op = READ_SHARED if txn.op == "ReadShared" else DEFS["DREQ_READ_UNIQUE"]
        self.send_die("req_out", Msg(op, addr=txn.line << LINE_SHIFT, txnid=txn.entry))
        self.retry_local_snoops(txn.line)

    def home_comp_data(self, msg):
        txn = self.proxy.pop(msg.txnid)
        self.acking.add(txn.entry)
        self.send_die("rsp_out", Msg(COMP_ACK, txnid=msg.dbid), lambda: self.acking.discard(txn.entry))
        self.grant(txn, S if txn.op == "ReadShared" else msg.state, msg.data)

    def grant(self, txn, state, data, forwarder=None):
        grant_id = self.next_grant
        self.next_grant = (self.next_grant + 1) % DEFS["GRANT_ENTRIES"]
        self.grants[grant_id] = (txn.line, txn.src)
        self.granted.add((txn.line, txn.src))
        self.filter[txn.line]["unique"] = state in (E, M)
        if data is None:
            # The Comp carries err when the home has lost the forwarder
            self.send_link(txn.src, LinkMsg("Comp", txn.line, txn.txnid, grant_id, state=state, fwd=1,
                                            fwd_socket=forwarder, err=int(forwarder in self.system.lost)))
        else:
            self.send_link(txn.src, LinkMsg("CompData", txn.line, txn.txnid, grant_id, state=state, data=data))
        self.finish(txn)
        # A lost requester never acknowledges its grant
        if txn.src in self.system.lost:
            self.grant_ack(LinkMsg("CompAck", txn.line, grant_id))

    def grant_ack(self, msg):
        line, socket = self.grants.pop(msg.txnid)
        self.granted.discard((line, socket))
        waiters, self.grant_waiters[(line, socket)] = self.grant_waiters[(line, socket)], []
        for waiter in waiters:
            waiter()

    # Snoops to remote sockets, gathered
    def gather(self, line, targets, op, forward_to, owner, done):
        snoop_id = self.next_snoop
        self.next_snoop += 1
        context = {"targets": set(targets), "answers": {}, "done": done, "line": line, "op": op,
                   "forward": sorted(targets)[0] if forward_to is not None and targets else None}
        self.gathers[snoop_id] = context
        if not targets:
            return self.complete_gather(snoop_id)
        for position, target in enumerate(sorted(targets)):
            forward = forward_to is not None and position == 0
            msg = LinkMsg(op, line, snoop_id, src=self.socket, fwd=int(forward),
                          fwd_socket=forward_to.src if forward else 0,
                          dbid=forward_to.txnid if forward else 0)
            self.send_snoop(target, msg)

    def send_snoop(self, target, msg):
        key = (msg.line, target)
        if target in self.system.lost:
            return self.gather_answer(target, self.lost_answer(msg.txnid, target))
        if key in self.granted and "no_grant_hold" not in self.faults:
            self.grant_waiters[key].append(lambda: self.send_snoop(target, msg))
        else:
            self.send_link(target, msg)

    def gather_answer(self, src, msg):
        context = self.gathers[msg.txnid]
        context["answers"][src] = msg
        if set(context["answers"]) == context["targets"]:
            self.complete_gather(msg.txnid)

    def complete_gather(self, snoop_id):
        context = self.gathers.pop(snoop_id)
        context["done"](context["answers"])

    def lost_answer(self, snoop_id, socket):
        """The answer a lost socket counts as having given: forwarded if it was asked to forward, else I."""
        context = self.gathers[snoop_id]
        if context["forward"] == socket and "lost_forwarder_answers_i" not in self.faults:
            return LinkMsg("SnpResp", context["line"], snoop_id, state=I, fwd=1,
                           dirty=int(context["op"] == "SnpUnique"), src=socket)
        return LinkMsg("SnpResp", context["line"], snoop_id, state=I, src=socket)

    # Link-down
    def peer_lost(self, peer):
        """Take the link to peer DOWN: end what needs it, drop the peer's presence and count its answers."""
        for entry_id, entry in list(self.entries.items()):
            if entry.failed:
                continue
            if entry.home == peer or (entry.got_comp and not entry.got_data and entry.forwarder == peer):
                self.fail_entry(entry_id)
        for record in self.filter.values():
            record["present"].discard(peer)
        for grant_id, (line, socket) in list(self.grants.items()):
            if socket == peer:
                self.grant_ack(LinkMsg("CompAck", line, grant_id))
        for snoop_id, context in list(self.gathers.items()):
            if peer in context["targets"] and peer not in context["answers"]:
                self.gather_answer(peer, self.lost_answer(snoop_id, peer))

    # Snoop engine for local-home snoops
    def local_snoop(self, msg):
        self.lines[msg.line].held_snoops.append(msg)
        self.retry_local_snoops(msg.line)

    def retry_local_snoops(self, line):
        state = self.lines[line]
        while state.held_snoops and state.snoop is None:
            active = state.active
            if state.victim_of or (active and (active.phase in ("remote", "backinv")
                                               or active.offered and not active.presented)):
                return
            self.serve_local_snoop(state.held_snoops.pop(0))

    def serve_local_snoop(self, msg):
        line = msg.line
        state = self.lines[line]
        present = self.present(line)
        for txn in list(state.waiting):
            if txn.op == "WriteBack" and txn.src in present:
                state.waiting.remove(txn)
                present.discard(txn.src)
                self.send_link(txn.src, LinkMsg("Comp", line, txn.txnid, state=I))
                self.send_die("dat_out", Msg(SNP_RESP_DATA, txnid=msg.txnid, state=I, dirty=1, data=txn.data))
                return
        targets = [] if "skip_local_snoop" in self.faults else sorted(present)
        if not targets:
            self.send_die("rsp_out", Msg(SNP_RESP, txnid=msg.txnid, state=I))
            return
        state.snoop = msg
        op = "SnpShared" if msg.op == SNP_SHARED else "SnpUnique"
        self.gather(line, targets, op, None, None, lambda answers: self.local_snoop_answered(msg, answers))

    def local_snoop_answered(self, msg, answers):
        line = msg.line
        state = self.lines[line]
        active = state.active.src if state.active else None
        for socket, answer in answers.items():
            if answer.state == I and socket != active:
                self.present(line).discard(socket)
        if line in self.filter:
            self.filter[line]["unique"] = False
        kept = S if any(answer.state == S for answer in answers.values()) else I
        dirty = [answer.data for answer in answers.values() if answer.op == "SnpRespData"]
        if dirty:
            self.send_die("dat_out", Msg(SNP_RESP_DATA, txnid=msg.txnid, state=kept, dirty=1, data=dirty[0]))
        else:
            self.send_die("rsp_out", Msg(SNP_RESP, txnid=msg.txnid, state=kept))
        state.snoop = None
        self.wake_set(line)
        self.retry_local_snoops(line)
        self.try_start(line)


class IdealSystem:
    """N sockets, each a die (caching agent and local home) joined to an ideal bridge."""

    def __init__(self, sockets=2, seed=1, lines_per_home=6, filter_sets=2, filter_ways=2,
                 link_delay=(50, 60), die_delay=(1, 6), home_latency=40, pass_dirty=None,
                 faults=()):
        self.rng = random.Random(seed)
        self.sim = Scheduler()
        self.sockets = sockets
        self.filter_sets = filter_sets
        self.filter_ways = filter_ways
        self.faults = set(faults)
        self.lost = set()
        self.lost_lines = set()
        span = 1 << 20
        self.home_of = RangeMap([(home * span, (home + 1) * span - 1, home) for home in range(sockets)])
        self.model = RefModel(sockets, self.home_of, filter_sets, filter_ways)
        self.lines = {home: [home * (span >> LINE_SHIFT) + k for k in range(lines_per_home)]
                      for home in range(sockets)}
        every_line = [line for lines in self.lines.values() for line in lines]
        self.bridges = [IdealBridge(self, socket) for socket in range(sockets)]
        self.agents, self.homes, self.sides = {}, {}, {}
        for socket in range(sockets):
            memory = {line: self.rng.getrandbits(512) for line in self.lines[socket]}
            for line, value in memory.items():
                self.model.preload(line, value)
            dirty_pass = self.rng.random() < 0.5 if pass_dirty is None else pass_dirty
            home = LocalHome(self, socket, self.model, self.rng, home_latency, dirty_pass, memory)
            if "stale_home" in self.faults:
                home._write = lambda line, value: None
            agent = CachingAgent(self, socket, self.model, self.rng, self.home_of, home, every_line)
            self.homes[socket], self.agents[socket] = home, agent
            self.sides[socket] = DieSide(agent, home)
        self.die_channels = {}
        for socket in range(sockets):
            for name in ("req", "snp", "rsp", "dat"):
                for way in ("in", "out"):
                    channel = f"{name}_{way}"
                    self.die_channels[(socket, channel)] = Channel(
                        self.sim, self.rng, *die_delay, self._die_deliver(socket, channel))
        self.link_channels = {}
        for src in range(sockets):
            for dest in range(sockets):
                if src != dest:
                    for name in ("req", "snp", "rsp", "dat"):
                        self.link_channels[(src, dest, name)] = Channel(
                            self.sim, self.rng, *link_delay, self._link_deliver(src, dest))

    # Environment used by the agents
    @property
    def now(self):
        return self.sim.now

    def after(self, delay, action):
        self.sim.after(delay, action)

    def send(self, socket, channel, msg, on_accept=None):
        self.die_channels[(socket, channel)].send(msg, on_accept)

    die_send = send

    def link_send(self, src, dest, msg):
        if not {src, dest} & self.lost:
            self.link_channels[(src, dest, LINK_CLASS[msg.op])].send(msg)

    def _die_deliver(self, socket, channel):
        def deliver(msg, on_accept):
            if socket in self.lost:
                return
            self.model.observe(socket, channel, msg)
            if on_accept:
                on_accept()
            if channel.endswith("_in"):
                self.bridges[socket].die_in(channel, msg)
            else:
                self.sides[socket].receive(channel, msg)
        return deliver

    def _link_deliver(self, src, dest):
        def deliver(msg, on_accept):
            # Flits still on the wire when a socket is lost never arrive
            if not {src, dest} & self.lost:
                self.bridges[dest].link_in(src, msg)
        return deliver

    def lose(self, socket):
        """Reset one socket's bridge and die alone, so that every peer takes its link to it DOWN."""
        self.lost.add(socket)
        self.lost_lines |= self.model.reset_socket(socket)
        for bridge in self.bridges:
            if bridge.socket != socket:
                bridge.peer_lost(socket)

    # Running
    def run_random(self, operations, rate=0.2):
        issued = 0
        while issued < operations:
            for socket, agent in self.agents.items():
                if socket not in self.lost and self.rng.random() < rate:
                    agent.random_step()
                    issued += 1
            self.sim.run(until=self.sim.now + 1)
        self.drain()

    def drain(self):
        self.sim.run()
        # A line whose only up-to-date copy was in a lost die keeps the value at its home
        model = self.model
        for line in self.lost_lines:
            if not any(state == M for (socket, held), state in model.view.items() if held == line):
                model.golden[line] = model.memory.get(line, 0)
        model.check_quiescent()

    def stall(self, src, dest, name, cycles):
        channel = self.link_channels[(src, dest, name)]
        channel.hold_until = self.sim.now + cycles

    def dump(self):
        """Describe every open table entry, for a hang report."""
        lines = []
        for bridge in self.bridges:
            for entry_id, entry in bridge.entries.items():
                lines.append(f"bridge {bridge.socket} tracker {entry_id}: {entry}")
            for line, state in bridge.lines.items():
                if state.active or state.waiting or state.snoop or state.victim_of or state.held_snoops:
                    lines.append(f"bridge {bridge.socket} line {line:#x}: {state}")
            for index, waiters in bridge.set_waiters.items():
                if waiters:
                    lines.append(f"bridge {bridge.socket} set {index} waiters {waiters}")
            for snoop_id, context in bridge.gathers.items():
                lines.append(f"bridge {bridge.socket} gather {snoop_id}: {context}")
            if bridge.granted:
                lines.append(f"bridge {bridge.socket} granted {bridge.granted}")
            if bridge.remote_snoops:
                lines.append(f"bridge {bridge.socket} die snoops {bridge.remote_snoops}")
        for socket, home in self.homes.items():
            if not home.idle():
                lines.append(f"home {socket}: active {home.active} queue {dict(home.queue)} snoops {home.snoops} "
                             f"grants {home.grants} writebacks {home.cab_writebacks}")
        for socket, agent in self.agents.items():
            if not agent.idle():
                lines.append(f"agent {socket}: pending {agent.pending} snooping {agent.snooping}")
        return "\n".join(lines)
