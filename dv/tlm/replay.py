# Replay timing at the receiving PHY port

import random
from collections import deque

from . import flit as fl


class ReplayLoop:
    """The replay loop that a receiver counts: the least ack round trip of its own transmitter, plus 5.

    Times are PHY port edges. A measurement runs from the edge a new sequenced flit is sampled at
    phy_tx_flit to the edge the first good flit whose ack covers it is sampled at phy_rx_flit. A
    finished measurement reaches the receiver's wait decision 3 edges later, and the next one can
    start 5 edges later. A measurement that spans a replay start of the own transmitter is dropped,
    and the next one can start 5 edges after the flit with the request.
    """

    # Edges beyond the loop that a waiting receiver lets pass before it asks again, for lost
    # carriers and, for a flit ahead, for the lead of the peer's last flit before a replay
    LOSS_SLACK = 3
    SEQ_SLACK = 2

    def __init__(self):
        self.probe = None
        self.free = 0
        self.value = None
        self.updates = deque()

    def sent_new(self, seq, stamp):
        if self.probe is None and stamp >= self.free:
            self.probe = (seq, stamp)

    def ack_seen(self, ack, stamp):
        if self.probe is not None and (ack - self.probe[0]) & fl.SEQ_MASK < 128:
            self.updates.append((stamp + 3, stamp - self.probe[1] + 5))
            self.probe = None
            self.free = stamp + 5

    def replay_started(self, stamp):
        """The own transmitter started a replay on the request in the flit sampled at edge stamp."""
        self.probe = None
        self.free = max(self.free, stamp + 5)

    def at(self, stamp):
        while self.updates and self.updates[0][0] <= stamp:
            _, value = self.updates.popleft()
            self.value = value if self.value is None else min(self.value, value)
        return self.value

    def due(self, toggled, stamp, slack=0):
        """True when a replay loop, plus slack, has passed from the request made at edge toggled to edge stamp."""
        loop = self.at(stamp)
        return loop is not None and stamp - toggled >= loop + slack


class AskRule:
    """When a receiver toggles its epoch, by the rules of the interface specification.

    Call begin at every edge before the flit, fault for a bad CRC or a good flit ahead while the
    link is UP, and end after the flit with the waiting state that the flit leaves.
    """

    CARRIED_ENOUGH = ReplayLoop.LOSS_SLACK + 1

    def __init__(self):
        self.loop = ReplayLoop()
        self.epoch = 0
        self.requests = 0
        self.toggled = None
        self.good_since = False
        self.pending = False
        self.carried = self.CARRIED_ENOUGH
        self.served = 0
        self.was_waiting = False
        self.fault_now = False
        self.cause_now = False
        self.ahead_now = False

    def begin(self, waiting):
        self.was_waiting = waiting
        self.fault_now = False
        self.cause_now = False
        self.ahead_now = False

    def fault(self, bad_crc):
        self.fault_now = True
        self.cause_now = self.cause_now or not bad_crc or self.good_since
        self.ahead_now = self.ahead_now or not bad_crc

    def end(self, stamp, waiting, accepted):
        """Return True when the epoch toggles at this edge."""
        near = self.toggled is not None and self.loop.due(self.toggled, stamp)
        due = self.toggled is not None and self.loop.due(self.toggled, stamp, ReplayLoop.LOSS_SLACK)
        due_seq = self.toggled is not None and self.loop.due(self.toggled, stamp, ReplayLoop.SEQ_SLACK)
        if self.was_waiting:
            ask = (due_seq and self.ahead_now) or (due and (self.cause_now or (self.pending and not accepted)))
            renew = ask
        else:
            ask = self.fault_now and self.carried >= self.CARRIED_ENOUGH
            renew = self.fault_now
        self.pending = waiting and not renew and (self.pending or (self.was_waiting and near and self.cause_now))
        if ask:
            self.carried = 1
        elif self.carried < self.CARRIED_ENOUGH:
            self.carried += 1
        if renew:
            self.toggled = stamp
            self.good_since = False
        if ask:
            self.epoch ^= 1
            self.requests += 1
        return ask

    def flag(self, waiting):
        """The request flag after this edge: set while waiting and until a toggled epoch has been carried enough."""
        return int(waiting or self.carried < self.CARRIED_ENOUGH)

    def replay_seen(self, stamp, flag, epoch):
        """A good flit of the peer at edge stamp: a request with a new epoch starts a replay of the own transmitter."""
        if flag and epoch != self.served:
            self.loop.replay_started(stamp)
        self.served = epoch


class ReplayMeter:
    """Random corruption of one bench link direction, with the replay time of every corrupted copy.

    The flit is corrupted in the PHY model, after the sender has kept its copy, so the sender's
    replay buffer holds the good flit. A replay is timed from the edge a corrupted copy of a
    sequenced flit that the receiver still needs is sampled at the receiver's phy_rx_flit to the
    edge the next copy with the same seq is sampled there, good or corrupted again. Episodes follow
    the receiver's waiting state: one starts at a bad CRC while not waiting and ends when the
    expected seq arrives good. Requests follow the receiver's epoch, which toggles when an episode
    starts and again while waiting by the rules of the interface specification, timed by the replay
    loop of the receiver, which the meter takes from the opposite direction's new flits and this
    direction's acks.
    """

    def __init__(self, watch, seed, probability):
        self.watch = watch
        self.channel = watch.channel
        self.seed = seed
        self.channel.rng = random.Random(seed)
        self.channel.probability = probability
        self.flight = deque()
        self.pending = {}
        self.replays = []
        self.corrupted = []
        self.episodes = 0
        self.waiting = False
        self.rule = AskRule()
        self.episode_faults = 0
        self.compound = 0
        self.last_fault = None
        self._push = self.channel.push
        self._receive = watch.receive
        self.channel.push = self.push
        watch.receive = self.receive
        opposite = watch.opposite
        self._new_flit = opposite.new_flit
        opposite.new_flit = self.opposite_new_flit

    @property
    def requests(self):
        return self.rule.requests

    def opposite_new_flit(self, stamp, flit, payload):
        self.rule.loop.sent_new(flit.seq, stamp)
        self._new_flit(stamp, flit, payload)

    def stop(self):
        """Stop corrupting; flits already on the wire are still measured."""
        self.channel.probability = 0.0

    def push(self, cycle, valid, value):
        record = self._push(cycle, valid, value)
        if record is not None:
            self.flight.append(record)
        return record

    def copy_seen(self, seq, stamp, corrupted):
        """Close the measurement of the last corrupted copy of seq, if one is open."""
        if seq in self.pending:
            start, fault = self.pending.pop(seq)
            self.replays.append({"seq": seq, "start": start, "end": stamp, "took": stamp - start, "fault": fault,
                                 "again": corrupted, "isolated": None})

    def fault(self, stamp, bad_crc):
        """A bad CRC or a good flit ahead: the wait starts, and the ask rule decides at the end of the edge whether
        the epoch toggles."""
        if not self.waiting:
            self.waiting = True
            self.episodes += 1
            self.episode_faults = 1
        elif bad_crc:
            self.episode_faults += 1
        self.rule.fault(bad_crc)

    def receive(self, stamp, valid, value):
        self.rule.begin(self.waiting)
        accepted = self.take(stamp, valid, value)
        self.rule.end(stamp, self.waiting, accepted)
        self._receive(stamp, valid, value)

    def take(self, stamp, valid, value):
        """Follow one edge of the receiver; True when it accepts the expected flit."""
        accepted = False
        record = None
        while self.flight and self.flight[0].cycle_out < stamp:
            self.flight.popleft()
        if valid and self.flight and self.flight[0].cycle_out == stamp:
            record = self.flight.popleft()
        watch = self.watch
        expected = watch.expected & fl.SEQ_MASK
        if self.last_fault is not None and record is not None and not record.corrupted:
            # Note what the sender put on the wire right after the fault
            self.last_fault["next_kind"] = fl.Flit.decode(record.flit).kind
            self.last_fault = None
        if record is not None and record.corrupted:
            original = fl.Flit.decode(record.flit)
            fault = {"edge": stamp, "kind": original.kind, "seq": original.seq, "expected": expected,
                     "waiting": self.waiting, "next_kind": None}
            self.corrupted.append(fault)
            self.last_fault = fault
            if watch.rx_armed:
                self.fault(stamp, True)
                if original.kind == fl.KIND_SEQ:
                    self.copy_seen(original.seq, stamp, True)
                    if (original.seq - expected) & fl.SEQ_MASK < 128:
                        self.pending[original.seq] = (stamp, fault)
        elif valid and fl.crc_ok(value):
            self.rule.good_since = True
            flit = fl.Flit.decode(value)
            if flit.kind in (fl.KIND_IDLE, fl.KIND_SEQ) and watch.rx_armed:
                self.rule.replay_seen(stamp, flit.flag, flit.epoch)
                self.rule.loop.ack_seen(flit.ack, stamp)
            if flit.kind == fl.KIND_SEQ and watch.rx_armed:
                self.copy_seen(flit.seq, stamp, False)
                distance = (flit.seq - expected) & fl.SEQ_MASK
                if distance == 0 and self.waiting:
                    if self.episode_faults > 1:
                        self.compound += 1
                    self.waiting = False
                    accepted = True
                elif 0 < distance < 128:
                    self.fault(stamp, False)
        return accepted


def isolate(meters):
    """Mark each replay isolated when the bound of the specification applies to it: no fault in another
    direction falls inside its recovery, where it could take the request, and its corrupted copy is not part
    of a run of more than two corrupted flits in a row."""
    for meter in meters:
        edges = {fault["edge"] for fault in meter.corrupted}
        others = [fault["edge"] for other in meters if other is not meter for fault in other.corrupted]
        for replay in meter.replays:
            first = last = replay["start"]
            while first - 1 in edges:
                first -= 1
            while last + 1 in edges:
                last += 1
            run = last - first + 1
            crossed = any(replay["start"] <= edge <= replay["end"] for edge in others)
            replay["isolated"] = not crossed and run <= 2


def summary(values):
    if not values:
        return "none"
    return f"n={len(values)} min={min(values)} mean={sum(values) / len(values):.1f} max={max(values)}"
