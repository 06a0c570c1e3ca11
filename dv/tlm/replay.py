# Replay timing at the receiving PHY port

import random
from collections import deque

from . import flit as fl


class ReplayMeter:
    """Random corruption of one bench link direction, with the replay time of every corrupted flit.

    The flit is corrupted in the PHY model, after the sender has kept its copy, so the sender's
    replay buffer holds the good flit. A replay is timed from the edge the corrupted sequenced flit
    is sampled at the receiver's phy_rx_flit to the edge its good copy with the same seq is sampled
    there. Episodes follow the receiver's waiting state: one starts at a bad CRC while not waiting
    and ends when the expected seq arrives good.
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
        self.episode_faults = 0
        self.compound = 0
        self.last_fault = None
        self._push = self.channel.push
        self._receive = watch.receive
        self.channel.push = self.push
        watch.receive = self.receive

    def stop(self):
        """Stop corrupting; flits already on the wire are still measured."""
        self.channel.probability = 0.0

    def push(self, cycle, valid, value):
        record = self._push(cycle, valid, value)
        if record is not None:
            self.flight.append(record)
        return record

    def receive(self, stamp, valid, value):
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
                if self.waiting:
                    self.episode_faults += 1
                else:
                    self.waiting = True
                    self.episodes += 1
                    self.episode_faults = 1
                if original.kind == fl.KIND_SEQ and (original.seq - expected) & fl.SEQ_MASK < 128:
                    self.pending.setdefault(original.seq, (stamp, fault))
        elif valid and fl.crc_ok(value):
            flit = fl.Flit.decode(value)
            if flit.kind == fl.KIND_SEQ and watch.rx_armed and flit.seq == expected:
                if self.waiting:
                    if self.episode_faults > 1:
                        self.compound += 1
                    self.waiting = False
                if flit.seq in self.pending:
                    start, fault = self.pending.pop(flit.seq)
                    self.replays.append({"seq": flit.seq, "start": start, "end": stamp, "took": stamp - start,
                                         "fault": fault, "isolated": None})
        self._receive(stamp, valid, value)


def isolate(meters):
    """Mark each replay isolated when no other fault, in either direction, falls inside its recovery."""
    faults = [fault["edge"] for meter in meters for fault in meter.corrupted]
    for meter in meters:
        for replay in meter.replays:
            inside = [edge for edge in faults if replay["start"] <= edge <= replay["end"]]
            replay["isolated"] = len(inside) == 1


def summary(values):
    if not values:
        return "none"
    return f"n={len(values)} min={min(values)} mean={sum(values) / len(values):.1f} max={max(values)}"
