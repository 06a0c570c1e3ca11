# Link pair tests

import heapq
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

import simbuild  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.phy import PhyChannel  # noqa: E402
from tlm.replay import AskRule  # noqa: E402

PERIOD_NS = 10
SAMPLE_NS = 4
CLASSES = fl.CLASSES
NAMES = fl.CLASS_NAMES
CLASS_PORTS = ("req", "snp", "rsp", "dat")
WINDOW = 128
ADVERTISED = {fl.SNP: 64, fl.RSP: 128, fl.DAT: 128}

DISABLED_FLIT = fl.idle_flit(0)

# Status word bits
ST_LINK_UP = 0
ST_LINK_DOWN = 1
ST_REPLAY_REQ = 2
ST_LIMIT_HIT = 3
ST_CRC_ERROR = 4
ST_SEQ_ERROR = 5
ST_PEER_RESET = 6
ST_REPLAY = 7
ST_REPLAY_TIMEOUT = 8
ST_CREDIT_ERROR = 9
ST_PROTO_ERROR = 10
STAT_NAMES = {
    ST_CRC_ERROR: "crc_error",
    ST_SEQ_ERROR: "seq_error",
    ST_PEER_RESET: "peer_reset",
    ST_REPLAY: "replay",
    ST_REPLAY_TIMEOUT: "replay_timeout",
    ST_CREDIT_ERROR: "credit_error",
    ST_PROTO_ERROR: "proto_error",
}

# Cycles from a class handshake to its flit at the PHY, idle link
TX_LATENCY = 3

# Lag allowed between the reference receiver and the design's own view
STATE_LAG = 12

# Cycles a side may take to leave DISABLED after its enable is driven
ENABLE_LAG = 6


class LinkCheckError(Exception):
    pass


class Entry:
    """One message on its way from a transmitter to the far receiver."""

    __slots__ = ("message", "handshake", "wire", "accepted", "first_valid", "lossy", "delivered")

    def __init__(self, message, handshake):
        self.message = message
        self.handshake = handshake
        self.wire = None
        self.delivered = None
        self.accepted = None
        self.first_valid = None
        self.lossy = False


class Port:
    """Cached handle with write-on-change."""

    def __init__(self, handle):
        self.handle = handle
        self.last = None

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value

    def get(self):
        return int(self.handle.value)


class Source:
    def __init__(self, rng, message_class, socket):
        self.rng = rng
        self.cls = message_class
        self.socket = socket
        self.rate = 0.0
        self.budget = None
        self.queue = deque()
        self.current = None

    def make(self):
        header = fl.random_header(self.rng, self.cls, self.socket)
        data = self.rng.getrandbits(512) if fl.has_data(header & 0x1F) else None
        return fl.Message(self.cls, header, data)

    def step(self):
        if self.current is None:
            if self.queue:
                self.current = self.queue.popleft()
            elif self.rate and (self.budget is None or self.budget > 0) and self.rng.random() < self.rate:
                self.current = self.make()
                if self.budget is not None:
                    self.budget -= 1
        return self.current

    @property
    def busy(self):
        return self.current is not None or bool(self.queue) or (self.rate > 0 and self.budget != 0)


class Consumer:
    def __init__(self, rng, message_class):
        self.rng = rng
        self.cls = message_class
        self.ready_rate = 1.0
        self.hold = False
        self.lifetime = (1, 20)
        self.free_due = []
        self.release = 0
        self.allow = 0

    def ready(self):
        if self.hold and self.cls in (fl.RSP, fl.DAT):
            return int(self.allow > 0)
        if self.cls in (fl.REQ, fl.SNP):
            return 1
        return int(self.ready_rate >= 1.0 or self.rng.random() < self.ready_rate)


class Side:
    def __init__(self, dut, name, rng, socket):
        self.name = name
        self.upper = name.upper()

        def port(suffix):
            return Port(getattr(dut, f"{name}_{suffix}"))

        self.rst_n = port("rst_n")
        self.cfg_link_enable = port("cfg_link_enable")
        self.link_enabled_port = port("link_enabled")
        self.init_seen_port = port("init_seen")
        self.cfg_req_credits = port("cfg_req_credits")
        self.cfg_replay_timer = port("cfg_replay_timer")
        self.cfg_replay_limit = port("cfg_replay_limit")
        self.tx_valid = [port(f"tx_{c}_valid") for c in CLASS_PORTS]
        self.tx_ready = [port(f"tx_{c}_ready") for c in CLASS_PORTS]
        self.tx_hdr = [port(f"tx_{c}_hdr") for c in CLASS_PORTS]
        self.tx_data = {fl.REQ: port("tx_req_data"), fl.DAT: port("tx_dat_data")}
        self.rx_valid = [port(f"rx_{c}_valid") for c in CLASS_PORTS]
        self.rx_ready = [port(f"rx_{c}_ready") for c in CLASS_PORTS]
        self.rx_hdr = [port(f"rx_{c}_hdr") for c in CLASS_PORTS]
        self.rx_data = {fl.REQ: port("rx_req_data"), fl.DAT: port("rx_dat_data")}
        self.credit_free = {fl.REQ: port("req_credit_free"), fl.SNP: port("snp_credit_free")}
        self.phy_tx_valid = port("phy_tx_valid")
        self.phy_tx_flit = port("phy_tx_flit")
        self.phy_rx_valid = port("phy_rx_valid")
        self.phy_rx_flit = port("phy_rx_flit")
        self.status_port = port("status")

        self.sources = [Source(rng, c, socket) for c in CLASSES]
        self.consumers = [Consumer(rng, c) for c in CLASSES]
        self.offered = [None] * 4
        self.rx_pending = [None] * 4

        self.in_reset = True
        self.reset_release = None
        self.enable_cycle = None
        self.enabled_seen = False
        self.stale = False
        self.req_credits = 128
        self.status = 0
        self.link_up_cycle = None
        self.link_down_cycle = None
        self.stats = {name: 0 for name in STAT_NAMES.values()}
        self.discarded = [0] * 4

    def bit(self, index):
        return (self.status >> index) & 1

    @property
    def link_up(self):
        return self.bit(ST_LINK_UP)

    def disabled(self, cycle):
        """True while the design cannot yet have seen the enable."""
        return self.enable_cycle is None or cycle <= self.enable_cycle

    @property
    def link_down(self):
        return self.bit(ST_LINK_DOWN)

    def advertised(self, message_class):
        if message_class == fl.REQ:
            return self.req_credits
        return ADVERTISED[message_class]


class ReceiverModel:
    """What a receiver must do with the flits presented at its PHY input."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.state = "disabled"
        self.had_init = False
        self.peer_noninit = False
        self.expected = 0
        self.last_accepted = 0xFF
        self.waiting = False
        self.accepted_now = False
        self.rule = AskRule()
        self.up_cycle = None
        self.down_cycle = None
        self.down_reason = None
        self.credits = [0] * 4
        self.accepted_messages = [0] * 4
        self.peer_ack = None
        self.peer_ack_cycle = None
        self.peer_ack_history = deque(maxlen=STATE_LAG + 4)
        self.view_history = deque(maxlen=STATE_LAG + 4)
        self.init_seen_history = deque(maxlen=STATE_LAG + 4)
        self.accept_times = {}
        self.bad_arrivals = {}
        self.errors = 0

    @property
    def epoch(self):
        return self.rule.epoch

    @property
    def requests(self):
        return self.rule.requests

    @property
    def loop(self):
        return self.rule.loop

    def begin_edge(self):
        self.accepted_now = False
        self.rule.begin(self.waiting)

    def end_edge(self, cycle):
        self.rule.end(cycle, self.waiting, self.accepted_now)

    def record(self):
        flag = self.rule.flag(self.waiting) if self.state == "up" else int(self.waiting)
        self.view_history.append((self.last_accepted, flag, self.epoch))
        self.init_seen_history.append(int(self.had_init))
        self.peer_ack_history.append(self.peer_ack)

    def fault(self, cycle, bad_crc):
        """A bad CRC or a flit ahead: the wait starts, and the ask rule decides at the end of the edge whether the
        epoch toggles."""
        self.errors += 1
        self.waiting = True
        self.rule.fault(bad_crc)

    def sent_new(self, seq, cycle):
        """The own transmitter sent seq for the first time."""
        if self.state == "up":
            self.loop.sent_new(seq, cycle)

    def ack_seen(self, ack, cycle):
        self.loop.ack_seen(ack, cycle)


class Direction:
    """Flits from side `sender` to side `receiver`."""

    def __init__(self, env, sender, receiver, channel):
        self.env = env
        self.sender = sender
        self.receiver = receiver
        self.channel = channel
        self.name = f"{sender.upper}->{receiver.upper}"
        self.rx = ReceiverModel()
        self.offered = [deque() for _ in CLASSES]
        self.onwire = [deque() for _ in CLASSES]
        self.messages_in = {}
        self.presented = (0, 0)
        self.crc_count = 0
        self.seq_error_count = 0
        self.reset_sender()

    def reset_sender(self):
        self.disabled_phase = True
        self.sent_noninit = False
        self.init_seen_sent = False
        self.next_new = 0
        self.last_seq = None
        self.store = {}
        self.unpacker = fl.SlotUnpacker()
        self.sent = [0] * 4
        self.returned = [0] * 4
        self.new_flits = 0
        self.replays = []
        self.dat_lines = 0
        self.valid_gap = 0
        self.line_start = None
        self.max_unacked = 0

    def mark_lossy(self, offered=True):
        for queues in (self.offered, self.onwire) if offered else (self.onwire,):
            for queue in queues:
                for entry in queue:
                    entry.lossy = True

    def pending(self):
        return any(not entry.lossy for queues in (self.offered, self.onwire) for queue in queues for entry in queue)


class Env:
    def __init__(self, dut, seed, half_delay=2, req_credits=(128, 128), replay_timer=1024, replay_limit=8):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.seed = seed
        self.cycle = 0
        self.errors = []
        self.sides = {
            "a": Side(dut, "a", random.Random(seed * 7 + 1), 0),
            "b": Side(dut, "b", random.Random(seed * 7 + 2), 1),
        }
        self.a = self.sides["a"]
        self.b = self.sides["b"]
        self.a.req_credits, self.b.req_credits = req_credits
        self.replay_timer = replay_timer
        self.replay_limit = replay_limit
        self.half_delay = half_delay
        self.ab = Direction(self, self.a, self.b, PhyChannel("A->B", half_delay, seed=seed * 11 + 3))
        self.ba = Direction(self, self.b, self.a, PhyChannel("B->A", half_delay, seed=seed * 11 + 4))
        self.outgoing = {"a": self.ab, "b": self.ba}
        self.incoming = {"a": self.ba, "b": self.ab}
        self.lat_tx = {}
        self.lat_tx_data = {}
        self.lat_rx = {}
        self.progress_cycle = 0
        self.watchdog = max(4000, 3 * replay_timer + 8 * half_delay + 500)
        self.loop_task = None
        self.delivered = {(side, c): 0 for side in "ab" for c in CLASSES}
        self.delivered_ids = set()
        self.expected_credit_errors = {"a": 0, "b": 0}
        self.expected_proto_errors = {"a": 0, "b": 0}

    # Report
    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        if len(self.errors) < 40:
            self.log.error(message)
        self.errors.append(message)

    def info(self, text):
        self.log.info(f"[cycle {self.cycle}] {text}")

    def check(self, what):
        self.counters_match()
        for name, side in self.sides.items():
            if side.stats["credit_error"] != self.expected_credit_errors[name]:
                self.error(f"{side.upper} gave {side.stats['credit_error']} stat_credit_error pulses, {self.expected_credit_errors[name]} expected")
            if side.stats["proto_error"] != self.expected_proto_errors[name]:
                self.error(f"{side.upper} gave {side.stats['proto_error']} stat_proto_error pulses, {self.expected_proto_errors[name]} expected")
        if self.errors:
            raise LinkCheckError(f"{what}: {len(self.errors)} check failures, first: {self.errors[0]}")
        self.info(f"{what}: no check failures")

    # Start and reset
    async def start(self, stagger=0, first=("a", "b"), prepare=None, enable=True):
        for side in self.sides.values():
            side.rst_n.set(0)
            side.cfg_link_enable.set(0)
            side.cfg_req_credits.set(side.req_credits)
            side.cfg_replay_timer.set(self.replay_timer)
            side.cfg_replay_limit.set(self.replay_limit)
            side.phy_rx_valid.set(0)
            side.phy_rx_flit.set(0)
            for c in CLASSES:
                side.tx_valid[c].set(0)
                side.tx_hdr[c].set(0)
                side.rx_ready[c].set(0)
            for port in side.tx_data.values():
                port.set(0)
            for port in side.credit_free.values():
                port.set(0)
        self.loop_task = cocotb.start_soon(self.loop())
        await self.cycles(4)
        if prepare is not None:
            prepare(self)
        early, late = first
        self.release(early, enable)
        if stagger:
            await self.cycles(stagger)
        self.release(late, enable)

    def assert_reset(self, name):
        side = self.sides[name]
        side.rst_n.set(0)
        side.cfg_link_enable.set(0)
        side.enable_cycle = None
        side.enabled_seen = False
        side.stale = False
        side.in_reset = True
        side.link_up_cycle = None
        side.link_down_cycle = None
        for consumer in side.consumers:
            consumer.free_due.clear()
        for source in side.sources:
            if source.current is not None:
                source.queue.appendleft(source.current)
                source.current = None
        side.offered = [None] * 4
        side.rx_pending = [None] * 4
        self.outgoing[name].reset_sender()
        self.incoming[name].rx.reset()
        self.outgoing[name].mark_lossy()
        peer = self.incoming[name].sender
        self.incoming[name].mark_lossy(offered=peer.link_up_cycle is not None)
        # Whatever the peer still sends over the broken link can never arrive
        if peer.link_up_cycle is not None:
            peer.stale = True
        self.info(f"side {side.upper} reset asserted")

    def release(self, name, enable=True):
        side = self.sides[name]
        side.rst_n.set(1)
        side.in_reset = False
        side.reset_release = self.cycle + 1
        self.info(f"side {side.upper} reset released{'' if enable else ', link left disabled'}")
        if enable:
            self.enable(name)

    def enable(self, name, value=1):
        """Drive cfg_link_enable of one side; call it after a rising edge."""
        side = self.sides[name]
        side.cfg_link_enable.set(value)
        if value and side.enable_cycle is None:
            side.enable_cycle = self.cycle
        self.info(f"side {side.upper} cfg_link_enable {value}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, predicate, limit, what):
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                self.error(f"timed out after {limit} cycles waiting for {what}")
                raise LinkCheckError(f"timed out waiting for {what}")
            await RisingEdge(self.dut.clk)
        return self.cycle - start

    async def link_up(self, limit):
        return await self.wait_until(lambda: self.a.link_up and self.b.link_up, limit, "link_up on both sides")

    async def quiesce(self, limit=20000, settle=None):
        """Wait until every offered message is delivered and every credit is back."""
        def idle():
            for side in self.sides.values():
                if any(source.busy for source in side.sources):
                    return False
                if any(consumer.free_due for consumer in side.consumers):
                    return False
            return not self.ab.pending() and not self.ba.pending()

        await self.wait_until(idle, limit, "all traffic delivered")
        await self.cycles(settle if settle is not None else 4 * self.half_delay + 100)

    def stop_traffic(self):
        for side in self.sides.values():
            for source in side.sources:
                source.rate = 0.0

    # Run one cycle
    async def loop(self):
        clk = self.dut.clk
        while True:
            await FallingEdge(clk)
            self.cycle += 1
            self.drive()
            await Timer(SAMPLE_NS, unit="ns")
            self.sample()
            if self.cycle - self.progress_cycle > self.watchdog and (self.ab.pending() or self.ba.pending()):
                self.error(f"watchdog: no delivery for {self.watchdog} cycles with messages outstanding")
                self.progress_cycle = self.cycle
                raise LinkCheckError("watchdog expired")

    def drive(self):
        for direction in (self.ab, self.ba):
            valid, value = direction.channel.pop(self.cycle)
            port_side = direction.receiver
            port_side.phy_rx_valid.set(valid)
            if valid:
                port_side.phy_rx_flit.set(value)
            direction.presented = (valid, value)
        for side in self.sides.values():
            for c in CLASSES:
                message = None if side.in_reset else side.sources[c].step()
                if message is not None and side.offered[c] is not message:
                    side.tx_hdr[c].set(message.hdr)
                    if c in side.tx_data:
                        side.tx_data[c].set(message.data if message.data is not None else 0)
                side.offered[c] = message
                side.tx_valid[c].set(int(message is not None))
                consumer = side.consumers[c]
                side.rx_ready[c].set(consumer.ready())
            for c in (fl.REQ, fl.SNP):
                consumer = side.consumers[c]
                pulse = 0
                if not consumer.hold and consumer.free_due and consumer.free_due[0] <= self.cycle:
                    heapq.heappop(consumer.free_due)
                    pulse = 1
                elif consumer.hold and consumer.release and consumer.free_due:
                    heapq.heappop(consumer.free_due)
                    consumer.release -= 1
                    pulse = 1
                side.credit_free[c].set(pulse)

    def sample(self):
        for side in self.sides.values():
            side.status = side.status_port.get()
            for bit, name in STAT_NAMES.items():
                side.stats[name] += side.bit(bit)
            if side.bit(ST_REPLAY_TIMEOUT):
                self.info(f"{side.upper} replay timeout")
            if not side.in_reset:
                self.check_enable(side)
        for direction in (self.ab, self.ba):
            self.receive(direction)
        for direction in (self.ab, self.ba):
            self.monitor_wire(direction)
        for side in self.sides.values():
            self.sample_side(side)

    def check_enable(self, side):
        cycle = self.cycle
        enabled = side.link_enabled_port.get()
        if side.disabled(cycle):
            pulses = [name for bit, name in STAT_NAMES.items() if side.bit(bit)]
            if enabled:
                self.error(f"{side.upper} link_enabled set before cfg_link_enable")
            if side.link_up or side.link_down or side.bit(ST_REPLAY_REQ):
                self.error(f"{side.upper} link state {side.status & 0x7:#x} while DISABLED")
            if side.init_seen_port.get():
                self.error(f"{side.upper} init_seen set while DISABLED")
            if pulses:
                self.error(f"{side.upper} event pulses {pulses} while DISABLED")
        elif enabled:
            side.enabled_seen = True
        elif side.enabled_seen:
            self.error(f"{side.upper} link_enabled cleared without a reset")
            side.enabled_seen = False
        elif cycle - side.enable_cycle == ENABLE_LAG + 1:
            self.error(f"{side.upper} link_enabled not set {ENABLE_LAG} cycles after cfg_link_enable")

    # Sample the class ports
    def sample_side(self, side):
        cycle = self.cycle
        outgoing = self.outgoing[side.name]
        disabled = not side.in_reset and side.disabled(cycle)
        for c in CLASSES:
            message = side.offered[c]
            if disabled and side.tx_ready[c].get():
                self.error(f"{side.upper} tx {NAMES[c]} ready while DISABLED")
            if message is not None and side.tx_ready[c].get():
                if side.in_reset:
                    self.error(f"{side.upper} tx accepted a {NAMES[c]} message in reset")
                side.sources[c].current = None
                self.progress_cycle = cycle
                if side.link_down:
                    side.discarded[c] += 1
                else:
                    entry = Entry(message, cycle)
                    entry.lossy = side.stale
                    outgoing.offered[c].append(entry)
        incoming = self.incoming[side.name]
        for c in CLASSES:
            valid = side.rx_valid[c].get()
            pending = side.rx_pending[c]
            if side.in_reset:
                if valid:
                    self.error(f"{side.upper} rx {NAMES[c]} valid in reset")
                side.rx_pending[c] = None
                continue
            if not valid:
                if pending is not None:
                    self.error(f"{side.upper} rx {NAMES[c]} valid dropped before ready")
                side.rx_pending[c] = None
                continue
            if disabled:
                self.error(f"{side.upper} rx {NAMES[c]} valid while DISABLED")
            header = side.rx_hdr[c].get()
            data = side.rx_data[c].get() if c in side.rx_data and fl.has_data(header & 0x1F) else None
            seen = fl.Message(c, header, data)
            if pending is not None and not pending.same_as(seen):
                self.error(f"{side.upper} rx {NAMES[c]} changed while waiting for ready")
            queue = incoming.onwire[c]
            if queue and queue[0].first_valid is None:
                queue[0].first_valid = cycle
            if not side.rx_ready[c].last:
                side.rx_pending[c] = seen
                continue
            side.rx_pending[c] = None
            self.deliver(incoming, side, c, seen)

    def deliver(self, direction, side, c, seen):
        cycle = self.cycle
        self.progress_cycle = cycle
        self.delivered[(side.name, c)] += 1
        queue = direction.onwire[c]
        if queue and queue[0].lossy and not queue[0].message.same_as(seen):
            group = []
            while queue and queue[0].lossy:
                group.append(queue.popleft())
            if any(entry.message.same_as(seen) for entry in group):
                self.error(f"{direction.name} {NAMES[c]} skipped a message before {seen.describe()}")
                return
        if not queue:
            self.error(f"{direction.name} {NAMES[c]} delivered a message never sent: {seen.describe()}")
            return
        entry = queue.popleft()
        entry.delivered = cycle
        self.delivered_ids.add(id(entry.message))
        if not entry.message.same_as(seen):
            self.error(
                f"{direction.name} {NAMES[c]} mismatch: expected {entry.message.describe()}, seen {seen.describe()}"
            )
            return
        if entry.accepted is None:
            self.error(f"{direction.name} {NAMES[c]} delivered with no accepted flit carrying it: {seen.describe()}")
        elif entry.first_valid is not None:
            self.lat_rx.setdefault((side.name, c), []).append(entry.first_valid - entry.accepted)
        consumer = side.consumers[c]
        if consumer.allow:
            consumer.allow -= 1
        if c in (fl.REQ, fl.SNP):
            low, high = consumer.lifetime
            heapq.heappush(consumer.free_due, cycle + self.rng.randint(low, high))

    # Model the far receiver
    def receive(self, direction):
        rx = direction.rx
        receiver = direction.receiver
        valid, value = direction.presented
        cycle = self.cycle
        if receiver.in_reset:
            rx.record()
            return
        # Flits reach an enabled receiver from the second cycle after the enable is driven
        if rx.state == "disabled" and receiver.enable_cycle is not None and cycle >= receiver.enable_cycle + 2:
            rx.state = "init"
        rx.begin_edge()
        if valid and rx.state not in ("down", "disabled"):
            if rx.state == "up" and not fl.crc_ok(value):
                rx.bad_arrivals[cycle] = rx.expected
            self.receive_flit(direction, value, cycle)
        rx.end_edge(cycle)
        rx.record()

        # Compare link state with the design
        if receiver.link_up and receiver.link_up_cycle is None:
            receiver.link_up_cycle = cycle
            self.info(f"{receiver.upper} link_up")
            if rx.up_cycle is None:
                self.error(f"{receiver.upper} link_up without a valid init exchange")
        if rx.up_cycle is not None and receiver.link_up_cycle is None and not receiver.link_down:
            if cycle - rx.up_cycle == STATE_LAG + 1:
                self.error(f"{receiver.upper} link_up not raised {STATE_LAG} cycles after the link formed")
        if receiver.link_down and receiver.link_down_cycle is None:
            receiver.link_down_cycle = cycle
            limit = receiver.bit(ST_LIMIT_HIT) or receiver.stats["replay_timeout"] or receiver.stats["replay"]
            if rx.down_reason is None and not limit:
                self.error(f"{receiver.upper} link_down without a peer reset or replay limit")
            self.info(f"{receiver.upper} link_down (model reason {rx.down_reason})")
            rx.state = "down"
            for other in (self.ab, self.ba):
                other.mark_lossy()
        if rx.down_reason == "peer_reset" and not receiver.link_down and cycle - rx.down_cycle == STATE_LAG + 1:
            self.error(f"{receiver.upper} did not go down {STATE_LAG} cycles after a peer init flit")

    def receive_flit(self, direction, value, cycle):
        rx = direction.rx
        if not fl.crc_ok(value):
            direction.crc_count += 1
            if rx.state == "up":
                rx.fault(cycle, True)
            return
        rx.rule.good_since = True
        flit = fl.Flit.decode(value)
        if flit.kind == fl.KIND_INIT:
            if rx.state == "init":
                if flit.flag:
                    self.link_formed(direction, cycle)
                rx.had_init = True
            elif rx.state == "up" and rx.peer_noninit:
                rx.state = "down"
                rx.down_cycle = cycle
                rx.down_reason = "peer_reset"
                self.info(f"{direction.receiver.upper} saw an init flit after traffic: peer reset")
            return
        # Any good non-init flit after an init takes the link up, the undefined kind included
        if rx.state == "init":
            if not rx.had_init:
                return
            self.link_formed(direction, cycle)
        rx.peer_noninit = True
        if flit.kind not in fl.KIND_NAMES:
            return
        if flit.ack != rx.peer_ack:
            rx.peer_ack_cycle = cycle
        rx.peer_ack = flit.ack
        rx.rule.replay_seen(cycle, flit.flag, flit.epoch)
        rx.ack_seen(flit.ack, cycle)
        if flit.kind != fl.KIND_SEQ:
            return
        if flit.seq == rx.expected:
            self.accept(direction, flit, cycle)
        elif 1 <= fl.seq_distance(rx.expected, flit.seq) <= WINDOW:
            pass
        else:
            if not rx.waiting:
                direction.seq_error_count += 1
            rx.fault(cycle, False)

    def link_formed(self, direction, cycle):
        rx = direction.rx
        rx.state = "up"
        rx.up_cycle = cycle
        self.info(f"{direction.receiver.upper} receiver link formed")

    def accept(self, direction, flit, cycle):
        rx = direction.rx
        rx.expected = (rx.expected + 1) & 0xFF
        rx.last_accepted = flit.seq
        rx.waiting = False
        rx.accepted_now = True
        rx.accept_times.setdefault(flit.seq, []).append(cycle)
        for c in CLASSES:
            rx.credits[c] += flit.credits[c]
        for message, entry in direction.messages_in.get(flit.seq, ()):
            rx.accepted_messages[message.cls] += 1
            if entry is not None and entry.accepted is None:
                entry.accepted = cycle
        self.progress_cycle = cycle

    # Check every transmitted flit
    def monitor_wire(self, direction):
        sender = direction.sender
        cycle = self.cycle
        valid = sender.phy_tx_valid.get()
        value = sender.phy_tx_flit.get() if valid else 0
        record = direction.channel.push(cycle, valid, value)
        if sender.in_reset:
            if valid:
                self.error(f"{sender.upper} phy_tx_valid in reset")
            return
        if not valid:
            if cycle - sender.reset_release > 3:
                direction.valid_gap += 1
                if direction.valid_gap == 1:
                    self.error(f"{sender.upper} phy_tx_valid low out of reset")
            return
        if not fl.crc_ok(value):
            self.error(f"{direction.name} flit CRC {value >> fl.CRC_LSB:#010x} != zlib {fl.crc32(value):#010x}")
            return
        flit = fl.Flit.decode(value)
        back = self.incoming[sender.name].rx
        if direction.disabled_phase:
            if flit.kind != fl.KIND_INIT:
                if value != DISABLED_FLIT:
                    self.error(f"{direction.name} flit while DISABLED is not idle with ack 0 and no flags: {value & 0xFFFFFFFF:#010x}")
                elif not sender.disabled(cycle) and cycle - sender.enable_cycle == ENABLE_LAG + 1:
                    self.error(f"{direction.name} still sends DISABLED flits {ENABLE_LAG} cycles after cfg_link_enable")
                return
            direction.disabled_phase = False
            if sender.disabled(cycle):
                self.error(f"{direction.name} init flit before cfg_link_enable")
        zero_slots = not any(flit.slots)
        if flit.kind == fl.KIND_INIT:
            if flit.seq or flit.ack or any(flit.credits) or flit.epoch or not zero_slots:
                self.error(f"{direction.name} init flit has non-zero fields: {value & 0xFFFFFFFF:#010x}")
            if direction.sent_noninit:
                self.error(f"{direction.name} init flit after non-init flits with no reset")
            if flit.flag and not any(back.init_seen_history):
                self.error(f"{direction.name} init-seen set before an init flit reached {sender.upper}")
            if direction.init_seen_sent and not flit.flag:
                self.error(f"{direction.name} init-seen cleared")
            direction.init_seen_sent |= bool(flit.flag)
            return
        if flit.kind not in (fl.KIND_IDLE, fl.KIND_SEQ):
            self.error(f"{direction.name} flit kind {flit.kind} is undefined")
            return
        direction.sent_noninit = True
        # Allow the transmitter a few cycles to follow its receiver into DOWN
        if sender.link_down:
            plain = flit.kind == fl.KIND_IDLE and not flit.ack and not flit.flag and zero_slots and not any(flit.credits)
            if plain:
                return
            if cycle - sender.link_down_cycle > 3:
                self.error(f"{direction.name} flit in DOWN is not a plain idle flit: {value & 0xFFFFFFFF:#010x}")
                return
        if sender.link_up_cycle is None and back.up_cycle is None:
            self.error(f"{direction.name} {fl.KIND_NAMES[flit.kind]} flit before the link formed")
        # Check ack, replay request and epoch together against the receiver's recent states
        view = (flit.ack, flit.flag, flit.epoch)
        if view not in back.view_history:
            self.error(
                f"{direction.name} ack/replay/epoch {view} not among the receiver's recent states "
                f"{sorted(set(back.view_history))}"
            )
        if flit.kind == fl.KIND_IDLE:
            if flit.seq or any(flit.credits) or not zero_slots:
                self.error(f"{direction.name} idle flit carries seq, credits or slots: {value & 0xFFFFFFFF:#010x}")
            return
        self.monitor_sequenced(direction, flit, record, cycle)

    def monitor_sequenced(self, direction, flit, record, cycle):
        sender = direction.sender
        back = self.incoming[sender.name].rx
        continuing = 0 if direction.last_seq is None else (direction.last_seq + 1) & 0xFF
        if flit.seq != continuing:
            restart_ok = False
            if direction.last_seq is not None:
                distance = fl.seq_distance(direction.next_new, flit.seq)
                acked = {(value + 1) & 0xFF for value in back.peer_ack_history if value is not None}
                restart_ok = flit.seq in acked and distance <= WINDOW
                # A reset peer sends ack 0, so a replay need not follow an ack seen lately
                restart_ok |= sender.stale and flit.seq in direction.store
            if not restart_ok:
                self.error(
                    f"{direction.name} seq {flit.seq} breaks the order (previous {direction.last_seq}, "
                    f"next new {direction.next_new}, recent peer acks {sorted(set(back.peer_ack_history) - {None})})"
                )
            direction.replays.append((cycle, flit.seq))
        direction.last_seq = flit.seq
        if flit.seq != direction.next_new:
            original = direction.store.get(flit.seq)
            if original is None:
                self.error(f"{direction.name} replayed seq {flit.seq} was never sent")
            elif original != flit.payload:
                self.error(f"{direction.name} replayed seq {flit.seq} differs from its first copy")
            return

        # Record a new sequenced flit
        back.sent_new(flit.seq, cycle)
        direction.store[flit.seq] = flit.payload
        direction.next_new = (direction.next_new + 1) & 0xFF
        direction.new_flits += 1
        if back.peer_ack is not None:
            unacked = fl.seq_distance(direction.next_new, (back.peer_ack + 1) & 0xFF)
        else:
            unacked = direction.new_flits
        direction.max_unacked = max(direction.max_unacked, unacked)
        if unacked > WINDOW and not sender.stale:
            self.error(f"{direction.name} {unacked} sequenced flits unacknowledged, window is {WINDOW}")
        line_open = direction.unpacker.line_open
        messages, started, problems = direction.unpacker.feed(flit.slots)
        for problem in problems:
            self.error(f"{direction.name} seq {flit.seq}: {problem}")
        if not line_open and not any(flit.slots) and not any(flit.credits):
            self.error(f"{direction.name} sequenced flit {flit.seq} carries nothing")

        # Bound the credits returned
        receiver_view = self.incoming[sender.name].rx
        for c in CLASSES:
            direction.returned[c] += flit.credits[c]
            bound = sender.advertised(c) + receiver_view.accepted_messages[c]
            if direction.returned[c] > bound:
                self.error(
                    f"{direction.name} returned {direction.returned[c]} {NAMES[c]} credits, "
                    f"above advertised {sender.advertised(c)} plus {receiver_view.accepted_messages[c]} received"
                )

        # Charge the credits spent
        for c in started:
            direction.sent[c] += 1
            if direction.sent[c] > back.credits[c]:
                self.error(
                    f"{direction.name} sent {NAMES[c]} message {direction.sent[c]} with only "
                    f"{back.credits[c]} credits received"
                )
        # A line finished here started in the previous sequenced flit; latency counts from its header
        starts = [cycle] * len(messages)
        if line_open and messages:
            starts[0] = direction.line_start
        if direction.unpacker.line_open:
            direction.line_start = cycle
        direction.messages_in[flit.seq] = [
            (message, self.on_wire(direction, message, start)) for message, start in zip(messages, starts)
        ]

    def on_wire(self, direction, message, cycle):
        c = message.cls
        queue = direction.offered[c]
        if message.cls == fl.DAT:
            direction.dat_lines += 1
        while queue and queue[0].lossy and not queue[0].message.same_as(message):
            queue.popleft()
        if not queue:
            self.error(f"{direction.name} {NAMES[c]} on the wire was never offered: {message.describe()}")
            return None
        entry = queue.popleft()
        if not entry.message.same_as(message):
            self.error(
                f"{direction.name} {NAMES[c]} on the wire out of order: expected {entry.message.describe()}, "
                f"seen {message.describe()}"
            )
            return None
        entry.wire = cycle
        self.lat_tx.setdefault((direction.sender.name, c), []).append((cycle - entry.handshake, entry.handshake))
        self.lat_tx_data.setdefault((direction.sender.name, c), []).append(fl.has_data(message.opcode))
        direction.onwire[c].append(entry)
        return entry

    # Measure
    def replay_times(self, direction):
        """Cycles from each corrupted flit that the receiver was expecting to its accepted copy."""
        rx = direction.rx
        results = []
        for record in direction.channel.log:
            if not (record.corrupted or record.dropped):
                continue
            flit = fl.Flit.decode(record.flit)
            if flit.kind != fl.KIND_SEQ:
                continue
            if record.corrupted and rx.bad_arrivals.get(record.cycle_out) != flit.seq:
                continue
            times = rx.accept_times.get(flit.seq, [])
            earlier = [t for t in times if record.cycle_out - 300 < t < record.cycle_out]
            later = [t for t in times if record.cycle_out < t < record.cycle_out + 5000]
            if earlier:
                continue
            results.append((record.cycle_out, flit.seq, later[0] - record.cycle_out if later else None))
        return results

    def copy_times(self, direction):
        """Cycles from each corrupted copy of a sequenced flit that the receiver still needed to the next copy
        of that flit on the wire, good or corrupted again."""
        rx = direction.rx
        log = [record for record in direction.channel.log if not record.dropped]
        results = []
        for position, record in enumerate(log):
            if not record.corrupted or record.cycle_out not in rx.bad_arrivals:
                continue
            flit = fl.Flit.decode(record.flit)
            if flit.kind != fl.KIND_SEQ or fl.seq_distance(flit.seq, rx.bad_arrivals[record.cycle_out]) >= WINDOW:
                continue
            following = (later for later in log[position + 1:] if later.cycle_out < record.cycle_out + 5000)
            copy = next((later for later in following
                         if fl.Flit.decode(later.flit).kind == fl.KIND_SEQ and fl.Flit.decode(later.flit).seq == flit.seq),
                        None)
            took = copy.cycle_out - record.cycle_out if copy is not None else None
            results.append((record.cycle_out, flit.seq, took, copy is not None and copy.corrupted))
        return results

    def faults_between(self, start, end):
        return [
            record
            for direction in (self.ab, self.ba)
            for record in direction.channel.log
            if start <= record.cycle_out <= end and (record.corrupted or record.dropped)
        ]

    def counters_match(self):
        """CRC and sequence error pulses against the reference receivers."""
        for name, side in self.sides.items():
            incoming = self.incoming[name]
            if side.link_down_cycle is not None:
                continue
            for stat, expected in (("crc_error", incoming.crc_count), ("seq_error", incoming.seq_error_count)):
                if side.stats[stat] != expected:
                    self.error(f"{side.upper} counted {side.stats[stat]} {stat} pulses, {expected} expected")
        self.info(
            f"error counters: A crc {self.a.stats['crc_error']} seq {self.a.stats['seq_error']}, "
            f"B crc {self.b.stats['crc_error']} seq {self.b.stats['seq_error']}"
        )

    def credits_conserved(self):
        for direction in (self.ab, self.ba):
            sender = direction.sender
            back = self.incoming[sender.name].rx
            for c in CLASSES:
                held = back.credits[c] - direction.sent[c]
                advertised = direction.receiver.advertised(c)
                if held != advertised:
                    self.error(
                        f"{sender.upper} holds {held} {NAMES[c]} credits after quiescence, "
                        f"{direction.receiver.upper} advertised {advertised}"
                    )
        self.info("credit conservation checked")




# Scenario helpers
_active = {}


async def start_clock(dut):
    # Pulse both resets before the first clock edge so that every flop, checker flops included, leaves its random state
    _active.clear()
    dut.clk.value = 0
    dut.a_rst_n.value = 1
    dut.b_rst_n.value = 1
    dut.a_cfg_link_enable.value = 0
    dut.b_cfg_link_enable.value = 0
    await Timer(1, unit="ns")
    dut.a_rst_n.value = 0
    dut.b_rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False))


async def new_env(dut, seed, stagger=0, first=("a", "b"), prepare=None, enable=True, order_check=True, **options):
    # Drive the order check input, which would otherwise start at a random value
    dut.order_unchecked.value = 0 if order_check else 1
    previous = _active.get("env")
    if previous is not None and previous.loop_task is not None:
        previous.loop_task.cancel()
    env = Env(dut, seed, **options)
    _active["env"] = env
    await env.start(stagger, first, prepare, enable)
    return env


def set_traffic(env, rates, sides="ab", budget=None):
    for name in sides:
        for c in CLASSES:
            source = env.sides[name].sources[c]
            source.rate = rates.get(c, 0.0)
            source.budget = budget


def set_consumers(env, ready=1.0, lifetime=(1, 20)):
    for side in env.sides.values():
        for consumer in side.consumers:
            consumer.ready_rate = ready
            consumer.lifetime = lifetime
            consumer.hold = False


async def traffic_then_check_offered(env, rates, groups, when):
    """Run traffic, drain it, and require every message of `groups` to have been delivered."""
    set_traffic(env, rates)
    await env.cycles(1500)
    env.stop_traffic()
    await env.quiesce()
    for side, messages in groups:
        missing = [message for message in messages if id(message) not in env.delivered_ids]
        env.info(f"{len(messages) - len(missing)} of {len(messages)} messages offered by {side.upper} {when} delivered")
        if missing:
            env.error(f"{side.upper} messages offered {when} were lost: {[message.describe() for message in missing]}")


def summary(values):
    if not values:
        return "none"
    return f"n={len(values)} min={min(values)} mean={sum(values) / len(values):.2f} max={max(values)}"


def explain_replay(env, direction, start, end):
    """Log the faults and replay starts around a slow recovery."""
    for channel_direction in (direction, env.incoming[direction.sender.name]):
        for record in channel_direction.channel.log:
            if start - 5 <= record.cycle_out <= end and (record.corrupted or record.dropped):
                flit = fl.Flit.decode(record.flit)
                env.info(
                    f"  {channel_direction.name} fault at cycle {record.cycle_out}: {fl.KIND_NAMES.get(flit.kind, flit.kind)} "
                    f"seq {flit.seq} ack {flit.ack} flag {flit.flag} epoch {flit.epoch}"
                )
    for cycle, seq in direction.replays:
        if start - direction.channel.delay <= cycle <= end:
            env.info(f"  {direction.sender.upper} restarts at seq {seq} in cycle {cycle}")


def replay_report(env, direction, since, bound, what, enforce=True):
    rows = [row for row in env.replay_times(direction) if row[0] >= since]
    for cycle_out, seq, took in rows:
        env.info(f"{what}: corrupted seq {seq} at {direction.receiver.upper} cycle {cycle_out}, good copy after {took} cycles")
        if took is not None and took > 2 * direction.channel.delay + 12:
            explain_replay(env, direction, cycle_out, cycle_out + took)
        if took is None:
            env.error(f"{what}: seq {seq} corrupted at cycle {cycle_out} never arrived good")
            continue
        isolated = len(env.faults_between(cycle_out, cycle_out + took)) == 1
        if enforce == "isolated" and not isolated:
            env.info(f"{what}: seq {seq} recovery overlapped further faults, bound not applied")
        elif enforce and took > bound:
            env.error(f"{what}: seq {seq} replay took {took} cycles, bound {bound}")
    return [row[2] for row in rows if row[2] is not None]


def copy_report(env, direction, since, bound, what):
    """Check every corrupted copy since `since` against the bound, measured to the next copy of its flit."""
    rows = [row for row in env.copy_times(direction) if row[0] >= since]
    if not rows:
        env.error(f"{what}: no corrupted copy of a needed sequenced flit was seen")
    for cycle_out, seq, took, again in rows:
        env.info(f"{what}: seq {seq} corrupted at {direction.receiver.upper} cycle {cycle_out}, next copy after {took} "
                 f"cycles{' (corrupted again)' if again else ''}")
        if took is None:
            env.error(f"{what}: seq {seq} corrupted at cycle {cycle_out} was never sent again")
        elif took > bound:
            explain_replay(env, direction, cycle_out, cycle_out + took)
            env.error(f"{what}: seq {seq} next copy after {took} cycles, bound {bound}")
    return [row[2] for row in rows if row[2] is not None]


def first_cycle_message(env, name, c):
    """Queue a message so that it is offered in the first cycle out of reset."""
    source = env.sides[name].sources[c]
    message = source.make()
    source.queue.append(message)
    return message


# Tests
@cocotb.test()
async def test_bringup(dut):
    await start_clock(dut)
    seed = 101
    figures = []
    for half in (50, 2):
        loop = 2 * half
        for stagger, first in ((0, ("a", "b")), (1, ("a", "b")), (loop // 2, ("b", "a")), (loop, ("a", "b"))):
            firsts = {}

            def prepare(env):
                for name in "ab":
                    firsts[name] = [first_cycle_message(env, name, c) for c in CLASSES]

            env = await new_env(dut, seed, stagger=stagger, first=first, prepare=prepare, half_delay=half)
            env.info(f"bring-up L={loop}: {first[1].upper()} released {stagger} cycles after {first[0].upper()}")
            bound = stagger + 3 * loop + 60
            await env.link_up(bound)
            up = max(env.a.link_up_cycle, env.b.link_up_cycle) - env.sides[first[1]].reset_release
            figures.append((loop, stagger, up))
            env.info(f"link up on both sides {up} cycles after the later reset release")
            set_consumers(env, ready=0.8, lifetime=(1, 30))
            set_traffic(env, {c: 0.3 for c in CLASSES}, budget=40)
            await env.quiesce()
            for name in "ab":
                for c in CLASSES:
                    if env.delivered[("b" if name == "a" else "a", c)] < 1:
                        env.error(f"nothing of {NAMES[c]} from {name.upper()} was delivered")
            for name in "ab":
                missing = [message for message in firsts[name] if id(message) not in env.delivered_ids]
                if missing:
                    env.error(f"{len(missing)} messages offered by {name.upper()} in its first cycle out of reset were not delivered")
            env.credits_conserved()
            env.check(f"bring-up L={loop} stagger={stagger}")
            seed += 1
    for loop, stagger, up in figures:
        dut._log.info(f"figure: bring-up L={loop} stagger={stagger}: link up after {up} cycles")


@cocotb.test()
async def test_traffic(dut):
    await start_clock(dut)
    env = await new_env(dut, 202, half_delay=8)
    await env.link_up(200)
    for c in CLASSES:
        env.info(f"{NAMES[c]} alone, both directions")
        set_consumers(env, ready=0.6, lifetime=(1, 60))
        set_traffic(env, {c: 0.7}, budget=300)
        await env.quiesce()
        env.info(f"{NAMES[c]} delivered A->B {env.delivered[('b', c)]}, B->A {env.delivered[('a', c)]}")
    env.credits_conserved()
    env.check("each class alone")

    env = await new_env(dut, 203, half_delay=50)
    await env.link_up(400)
    env.info("mixed random traffic with backpressure, L=100")
    set_consumers(env, ready=0.5, lifetime=(1, 200))
    set_traffic(env, {fl.REQ: 0.4, fl.SNP: 0.2, fl.RSP: 0.3, fl.DAT: 0.3})
    for step in range(6):
        await env.cycles(1000)
        env.info(f"mixed: {step + 1}000 cycles, new flits A->B {env.ab.new_flits} B->A {env.ba.new_flits}")
    env.stop_traffic()
    await env.quiesce()
    env.info(f"delivered per class A->B {[env.delivered[('b', c)] for c in CLASSES]} B->A {[env.delivered[('a', c)] for c in CLASSES]}")
    env.credits_conserved()
    env.check("mixed random traffic")


async def credit_limit(env, c, advertised):
    """Send advertised + 1 messages of class c from A with B holding every credit."""
    consumer = env.b.consumers[c]
    consumer.hold = True
    source = env.a.sources[c]
    start = env.ab.sent[c]
    source.rate = 1.0
    source.budget = advertised + 1
    await env.wait_until(lambda: env.ab.sent[c] - start >= advertised, 20 * advertised + 500, f"{advertised} {NAMES[c]} messages")
    await env.cycles(4 * env.half_delay + 200)
    sent = env.ab.sent[c] - start
    env.info(f"{NAMES[c]}: {sent} messages sent with no credit returned (advertised {advertised})")
    if sent != advertised:
        env.error(f"{NAMES[c]}: {sent} messages sent on {advertised} credits")
    release = env.cycle
    if c in (fl.REQ, fl.SNP):
        consumer.release = 1
    else:
        consumer.allow = 1
    await env.wait_until(lambda: env.ab.sent[c] - start > advertised, 2 * (2 * env.half_delay) + 40, "the waiting message")
    env.info(f"{NAMES[c]}: message {advertised + 1} sent {env.cycle - release} cycles after one credit was freed")
    consumer.hold = False
    await env.quiesce()


@cocotb.test()
async def test_credits(dut):
    await start_clock(dut)
    for req_credits, half in ((128, 8), (5, 8), (3, 50)):
        env = await new_env(dut, 300 + req_credits, half_delay=half, req_credits=(req_credits, req_credits))
        await env.link_up(400)
        await env.cycles(200)
        env.credits_conserved()
        if req_credits == 5:
            env.info("cfg_req_credits changed to 100 after link-up; the advertisement must stay at 5")
            for side in env.sides.values():
                side.cfg_req_credits.set(100)
            await env.cycles(50)
        for c, advertised in ((fl.REQ, req_credits), (fl.SNP, 64), (fl.RSP, 128), (fl.DAT, 128)):
            if req_credits != 128 and c != fl.REQ:
                continue
            env.info(f"credit limit {NAMES[c]} = {advertised}, L={2 * half}")
            await credit_limit(env, c, advertised)
        env.credits_conserved()
        env.check(f"credits REQ={req_credits}")


@cocotb.test()
async def test_latency(dut):
    await start_clock(dut)
    env = await new_env(dut, 404, half_delay=8)
    await env.link_up(200)
    await env.cycles(100)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    for c in (fl.REQ, fl.DAT, fl.SNP, fl.RSP):
        env.lat_tx.clear()
        env.lat_tx_data.clear()
        env.lat_rx.clear()
        for _ in range(8):
            for name in "ab":
                env.sides[name].sources[c].queue.append(env.sides[name].sources[c].make())
            await env.quiesce(settle=30)
        tx = [value for name in "ab" for value, _ in env.lat_tx.get((name, c), [])]
        rx = [value for name in "ab" for value in env.lat_rx.get((name, c), [])]
        env.info(f"figure: idle {NAMES[c]} tx handshake to PHY flit: {summary(tx)}")
        if c == fl.REQ:
            for label, wanted in (("WriteBack", True), ("no data", False)):
                part = [value for name in "ab" for (value, _), entry_data in zip(env.lat_tx.get((name, c), []), env.lat_tx_data.get((name, c), [])) if entry_data == wanted]
                env.info(f"figure: idle REQ ({label}) tx handshake to PHY flit: {summary(part)}")
        env.info(f"figure: idle {NAMES[c]} PHY flit to rx valid: {summary(rx)}")
        if len(tx) != 16 or len(rx) != 16:
            env.error(f"{NAMES[c]}: {len(tx)} tx and {len(rx)} rx latency samples, 16 expected")
        if c in (fl.REQ, fl.DAT):
            if tx and max(tx) > 3:
                env.error(f"{NAMES[c]}: tx handshake to PHY flit took {max(tx)} cycles, budget 3")
            if rx and max(rx) > 3:
                env.error(f"{NAMES[c]}: PHY flit to rx valid took {max(rx)} cycles, budget 3")
    env.check("idle latency")


@cocotb.test()
async def test_full_rate(dut):
    await start_clock(dut)
    env = await new_env(dut, 505, half_delay=50)
    await env.link_up(400)
    await env.cycles(200)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    env.lat_tx.clear()
    set_traffic(env, {fl.REQ: 1.0, fl.DAT: 1.0, fl.SNP: 0.1, fl.RSP: 0.1})
    start = {name: env.outgoing[name].dat_lines for name in "ab"}
    begin = env.cycle
    for step in range(4):
        await env.cycles(1000)
        env.info(f"full rate: {step + 1}000 cycles")
    env.stop_traffic()
    span = env.cycle - begin
    for name in "ab":
        lines = env.outgoing[name].dat_lines - start[name]
        env.info(f"figure: {name.upper()} DAT lines per flit with REQ alongside: {lines / span:.3f}")
        for c in (fl.SNP, fl.RSP):
            waits = [value for value, cycle in env.lat_tx.get((name, c), []) if cycle >= begin]
            env.info(f"figure: {name.upper()} {NAMES[c]} handshake to flit under full load: {summary(waits)}")
            if not waits:
                env.error(f"{name.upper()} sent no {NAMES[c]} under full load")
            elif max(waits) > 16:
                env.error(f"{name.upper()} {NAMES[c]} waited {max(waits)} cycles from handshake to its flit, bound 16")
    await env.quiesce()
    env.credits_conserved()

    env.info("DAT alone from A")
    set_traffic(env, {fl.DAT: 1.0}, sides="a")
    await env.cycles(600)
    lines = env.ab.dat_lines
    begin = env.cycle
    await env.cycles(2000)
    rate = (env.ab.dat_lines - lines) / (env.cycle - begin)
    env.info(f"figure: DAT alone, lines per flit {rate:.3f}")
    if rate < 0.8 - 0.002:
        env.error(f"DAT stream alone reached {rate:.3f} lines per flit, 0.8 expected")
    env.stop_traffic()
    await env.quiesce()
    env.credits_conserved()
    env.check("full rate")


def seq_rule(direction, predicate=None):
    """Rule matching the next new sequenced flit of a direction."""
    def rule(flit, index, cycle):
        if flit.kind != fl.KIND_SEQ or flit.seq != direction.next_new:
            return False
        return predicate is None or predicate(flit)
    return rule


async def wait_rule_used(env, channel, limit, what):
    await env.wait_until(lambda: not channel.rules, limit, what)


@cocotb.test()
async def test_corruption(dut):
    await start_clock(dut)
    half = 50
    loop = 2 * half
    bound = loop + 12
    env = await new_env(dut, 606, half_delay=half, replay_timer=400)
    await env.link_up(400)
    set_consumers(env, ready=0.7, lifetime=(1, 80))
    set_traffic(env, {fl.REQ: 0.3, fl.SNP: 0.1, fl.RSP: 0.2, fl.DAT: 0.25})
    await env.cycles(300)
    times = {}

    env.info("single corrupted sequenced flit A->B")
    since = env.cycle
    env.ab.channel.add_rule(seq_rule(env.ab, lambda f: any(f.slots)))
    await wait_rule_used(env, env.ab.channel, 500, "a sequenced flit")
    await env.cycles(loop + 200)
    times["single"] = replay_report(env, env.ab, since, bound, "single")

    env.info("corrupted flit in the middle of a line spanning two flits")
    since = env.cycle
    for direction in (env.ab, env.ba):
        direction.channel.add_rule(lambda f, i, c, d=direction: f.kind == fl.KIND_SEQ and f.seq == d.next_new and d.unpacker.line_open)
    await wait_rule_used(env, env.ab.channel, 2000, "a line continuation flit A->B")
    await wait_rule_used(env, env.ba.channel, 2000, "a line continuation flit B->A")
    await env.cycles(loop + 200)
    times["mid-line"] = replay_report(env, env.ab, since, bound, "mid-line A->B") + replay_report(env, env.ba, since, bound, "mid-line B->A")

    env.info("corrupted flit carrying a replay request")
    since = env.cycle
    env.ab.channel.add_rule(seq_rule(env.ab, lambda f: any(f.slots)))
    env.ba.channel.add_rule(lambda f, i, c: f.kind != fl.KIND_INIT and f.flag == 1)
    await wait_rule_used(env, env.ab.channel, 500, "a sequenced flit")
    await wait_rule_used(env, env.ba.channel, 500, "a flit with a replay request")
    await env.cycles(loop + 200)
    times["request lost"] = replay_report(env, env.ab, since, bound + 2, "replay request lost")

    async def replay_case(what, rules, expected_requests, prepare=None):
        """Corrupt the copies the rules pick, then check every next copy against the bound and count the replays."""
        since = env.cycle
        replays, timeouts, requests = env.a.stats["replay"], env.a.stats["replay_timeout"], env.ab.rx.requests
        if prepare:
            prepare()
        for rule in rules:
            env.ab.channel.add_rule(rule)
        await wait_rule_used(env, env.ab.channel, 3000, f"{what}: the flits to corrupt")
        await env.cycles(loop + 200)
        values = copy_report(env, env.ab, since, bound, what)
        started = env.a.stats["replay"] - replays
        asked = env.ab.rx.requests - requests
        env.info(f"{what}: B asked {asked} times, A started {started} replays")
        if env.a.stats["replay_timeout"] != timeouts:
            env.error(f"{what}: A replayed by timer, every replay must come from a request")
        if asked != expected_requests or started != expected_requests:
            env.error(f"{what}: B asked {asked} times and A started {started} replays, {expected_requests} expected")
        return values

    def first_copy(target, key):
        def rule(flit, index, cycle):
            if flit.kind == fl.KIND_SEQ and flit.seq == env.ab.next_new and any(flit.slots) and key not in target:
                target[key] = flit.seq
                return True
            return False
        return rule

    def replayed_copy(target, key):
        return lambda f, i, c: (f.kind == fl.KIND_SEQ and key in target and f.seq == target[key]
                                and f.seq != env.ab.next_new)

    env.info("corrupted replayed copy; the receiver asks again")
    target = {}
    times["replayed copy"] = await replay_case(
        "replayed copy", [first_copy(target, "seq"), replayed_copy(target, "seq")], 2)

    env.info("flit corrupted while the receiver waits; the replay already asked for resends it")
    target = {}
    later = lambda f, i, c: (f.kind == fl.KIND_SEQ and "seq" in target and f.seq == env.ab.next_new
                             and f.seq == (target["seq"] + 6) & 0xFF)
    times["while waiting"] = await replay_case("while waiting", [first_copy(target, "seq"), later], 1)

    env.info("corrupted replayed copy of the last flit of a burst")
    env.stop_traffic()
    await env.quiesce()
    target = {}
    source = env.a.sources[fl.REQ]
    times["burst end"] = await replay_case(
        "burst end", [first_copy(target, "seq"), replayed_copy(target, "seq")], 2,
        prepare=lambda: source.queue.append(source.make()))
    set_traffic(env, {fl.REQ: 0.3, fl.SNP: 0.1, fl.RSP: 0.2, fl.DAT: 0.25})
    await env.cycles(300)

    env.info("bursts of corrupted flits in both directions")
    since = env.cycle
    for direction in (env.ab, env.ba):
        first = direction.channel.count + 5
        direction.channel.corrupt_indices.update(range(first, first + 6))
    await env.cycles(loop + 300)
    times["burst"] = replay_report(env, env.ab, since, bound + 6, "burst A->B") + replay_report(env, env.ba, since, bound + 6, "burst B->A")

    env.info("random corruption, one flit in 300 each way, past sequence wrap")
    since = env.cycle
    start_flits = (env.ab.new_flits, env.ba.new_flits)
    for direction in (env.ab, env.ba):
        direction.channel.probability = 1 / 300
        direction.channel.flip_count = 3
    for step in range(6):
        await env.cycles(1000)
        env.info(f"random corruption: {step + 1}000 cycles, crc errors A {env.a.stats['crc_error']} B {env.b.stats['crc_error']}")
    for direction in (env.ab, env.ba):
        direction.channel.clear_faults()
    env.stop_traffic()
    await env.quiesce()
    new_flits = (env.ab.new_flits - start_flits[0], env.ba.new_flits - start_flits[1])
    env.info(f"new sequenced flits during random corruption: A->B {new_flits[0]}, B->A {new_flits[1]}")
    if min(new_flits) <= 256:
        env.error(f"sequence numbers did not wrap: {new_flits}")
    times["random"] = replay_report(env, env.ab, since, bound, "random A->B", enforce="isolated") + replay_report(
        env, env.ba, since, bound, "random B->A", enforce="isolated"
    )
    env.credits_conserved()
    for name, values in times.items():
        env.info(f"figure: replay time ({name}): {summary(values)} cycles, L={loop}")
    single = [value for name in ("single", "mid-line", "random") for value in times[name]]
    every = [value for values in times.values() for value in values]
    env.info(f"figure: worst replay time of a single corrupted flit: {max(single)} cycles over {len(single)} replays, "
             f"target L + 12 = {bound}")
    env.info(f"figure: worst replay time of every replay: {max(every)} cycles over {len(every)} replays")
    env.info(f"stats A {env.a.stats} B {env.b.stats}")
    env.check("corruption")


def copy_rule(env, target, offset, number):
    """Corrupt copy `number` (0 is the original, 1 the first replayed copy) of the flit `offset` places after the
    target seq."""
    seen = {"replays": 0}

    def rule(flit, index, cycle):
        if flit.kind != fl.KIND_SEQ or "seq" not in target or flit.seq != (target["seq"] + offset) & fl.SEQ_MASK:
            return False
        if flit.seq == env.ab.next_new:
            return number == 0
        seen["replays"] += 1
        return seen["replays"] == number
    return rule


def original_rule(env, target, needs_slots=True):
    """Corrupt the next new sequenced flit, with slots unless told otherwise, and note its seq as the target."""
    def rule(flit, index, cycle):
        if (flit.kind == fl.KIND_SEQ and flit.seq == env.ab.next_new and (any(flit.slots) or not needs_slots)
                and "seq" not in target):
            target["seq"] = flit.seq
            return True
        return False
    return rule


async def counted_case(env, what, rules, expected_requests, bound, settle, reverse_rules=()):
    """Corrupt the flits the rules pick in A->B (and in B->A), check every next copy against the bound and count
    the replays."""
    since = env.cycle
    replays, timeouts, requests = env.a.stats["replay"], env.a.stats["replay_timeout"], env.ab.rx.requests
    env.info(f"{what}: corrupting {len(rules)} flits A->B and {len(reverse_rules)} B->A")
    for rule in rules:
        env.ab.channel.add_rule(rule)
    for rule in reverse_rules:
        env.ba.channel.add_rule(rule)
    await wait_rule_used(env, env.ab.channel, 3000, f"{what}: the flits to corrupt")
    await wait_rule_used(env, env.ba.channel, 3000, f"{what}: the reverse flits to corrupt")
    await env.cycles(settle)
    values = copy_report(env, env.ab, since, bound, what)
    started = env.a.stats["replay"] - replays
    asked = env.ab.rx.requests - requests
    env.info(f"{what}: next copies after {values} cycles, B asked {asked} times, A started {started} replays")
    if env.a.stats["replay_timeout"] != timeouts:
        env.error(f"{what}: A replayed by timer, every replay must come from a request")
    if asked != expected_requests or started != expected_requests:
        env.error(f"{what}: B asked {asked} times and A started {started} replays, {expected_requests} expected")
    return values


@cocotb.test()
async def test_replay_compound(dut):
    await start_clock(dut)
    half = 50
    loop = 2 * half
    bound = loop + 12
    env = await new_env(dut, 616, half_delay=half, replay_timer=1024)
    await env.link_up(400)
    set_consumers(env, ready=1.0, lifetime=(1, 20))
    set_traffic(env, {fl.REQ: 0.5, fl.DAT: 0.4})
    await env.cycles(300)
    settle = loop + 300

    # Time the loop of one corrupted flit
    target = {}
    single = await counted_case(env, "single", [original_rule(env, target)], 1, loop + 9, settle)

    # Corrupt the first replayed copies of n and n+1
    target = {}
    await counted_case(env, "two replayed copies", [original_rule(env, target), copy_rule(env, target, 0, 1),
                                                     copy_rule(env, target, 1, 1)], 2, bound, settle)

    # Corrupt the originals of n and n+1; the second comes before the replay loop and asks nothing
    target = {}
    await counted_case(env, "two originals", [original_rule(env, target), copy_rule(env, target, 1, 0)], 1, bound,
                       settle)

    # Corrupt the replayed copies of n and n+2 around a good copy of n+1
    target = {}
    await counted_case(env, "copies around a toggle", [original_rule(env, target), copy_rule(env, target, 0, 1),
                                                        copy_rule(env, target, 2, 1)], 2, bound, settle)

    env.stop_traffic()
    await env.quiesce()
    env.info(f"figure: loop of one corrupted flit {max(single)} cycles, target L + 9 = {loop + 9}")
    env.credits_conserved()
    env.check("replay compound")


@cocotb.test()
async def test_replay_quiet_wait(dut):
    await start_clock(dut)
    half = 50
    loop = 2 * half
    bound = loop + 12
    env = await new_env(dut, 626, half_delay=half, replay_timer=1024)
    await env.link_up(400)
    set_consumers(env, ready=1.0, lifetime=(1, 20))
    await env.quiesce()

    # Corrupt two idle flits on the quiet link, more than a replay loop apart
    rx = env.ab.rx
    requests = rx.requests
    for step in range(2):
        env.info(f"quiet link: corrupting idle flit {step + 1}")
        env.ab.channel.add_rule(lambda f, i, c: f.kind == fl.KIND_IDLE)
        await wait_rule_used(env, env.ab.channel, 100, "an idle flit")
        await env.cycles(3000)
    env.info(f"B waiting {rx.waiting}, replay loop {rx.loop.at(env.cycle)}, requests {rx.requests - requests}")
    if not (rx.waiting and rx.requests - requests == 2):
        env.error("B is not waiting after asking on both corrupted idle flits, so the case was not set up")

    # Corrupt the first flit of the next burst
    target = {}
    set_traffic(env, {fl.REQ: 0.5, fl.DAT: 0.4})
    await counted_case(env, "first flit after a quiet wait", [original_rule(env, target, needs_slots=False)], 1, bound,
                       1500)
    env.stop_traffic()
    await env.quiesce()
    env.credits_conserved()
    env.check("replay quiet wait")


@cocotb.test()
async def test_replay_request_single_carrier(dut):
    await start_clock(dut)
    half = 50
    loop = 2 * half
    bound = loop + 12
    env = await new_env(dut, 636, half_delay=half, replay_timer=1024)
    await env.link_up(400)
    set_consumers(env, ready=1.0, lifetime=(1, 20))
    set_traffic(env, {fl.REQ: 0.5, fl.DAT: 0.4})
    await env.cycles(300)

    # Corrupt the originals of n and n+1 and the first flit of B that carries the request
    target = {}
    await counted_case(env, "first request flit lost", [original_rule(env, target), copy_rule(env, target, 1, 0)],
                       1, bound, loop + 1500, reverse_rules=[lambda f, i, c: f.kind != fl.KIND_INIT and f.flag == 1])
    env.stop_traffic()
    await env.quiesce()
    env.credits_conserved()
    env.check("replay request single carrier")


@cocotb.test()
async def test_idle_ack_lost(dut):
    await start_clock(dut)
    half = 20
    env = await new_env(dut, 707, half_delay=half, req_credits=(8, 8), replay_timer=200)
    await env.link_up(300)
    await env.cycles(100)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    hold = env.b.consumers[fl.REQ]
    hold.hold = True
    source = env.a.sources[fl.REQ]

    env.info("A spends every REQ credit while B holds its entries")
    source.rate = 1.0
    source.budget = 8
    await env.wait_until(lambda: env.ab.sent[fl.REQ] == 8, 300, "8 REQ messages on the wire")
    last = (env.ab.next_new - 1) & 0xFF
    env.info(f"corrupting the first idle flit from B that acknowledges seq {last}")
    env.ba.channel.add_rule(lambda f, i, c: f.kind == fl.KIND_IDLE and f.ack == last, count=1)
    await wait_rule_used(env, env.ba.channel, 200, "the idle flit with the ack")
    await env.cycles(4 * half + 100)
    if env.ab.sent[fl.REQ] != 8:
        env.error(f"A sent {env.ab.sent[fl.REQ]} REQ messages on 8 credits")

    env.info("B frees one entry; every flit acknowledging A's next flit is lost for longer than the replay timer")
    target = env.ab.next_new
    env.ba.channel.add_rule(lambda f, i, c: f.kind != fl.KIND_INIT and f.ack == target, count=env.replay_timer + 150)
    timeouts = env.a.stats["replay_timeout"]
    seq_errors = env.b.stats["seq_error"]
    source.budget = 1
    hold.release = 1
    await env.wait_until(lambda: env.ab.sent[fl.REQ] == 9, 4 * half + 50, "the ninth REQ")
    await env.wait_until(lambda: env.a.stats["replay_timeout"] > timeouts, env.replay_timer + 4 * half + 100, "A replay timeout")
    await wait_rule_used(env, env.ba.channel, env.replay_timer + 400, "the end of the lost acks")
    await env.cycles(4 * half + 50)
    if env.b.stats["seq_error"] != seq_errors:
        env.error("B counted a sequence error for a replayed duplicate")
    if env.ab.sent[fl.REQ] != 9:
        env.error(f"A sent {env.ab.sent[fl.REQ]} REQ messages on 9 credits")
    hold.hold = False
    await env.quiesce()
    env.credits_conserved()
    env.info(f"stats A {env.a.stats} B {env.b.stats}")
    env.check("idle ack lost")


@cocotb.test()
async def test_replay_timer(dut):
    await start_clock(dut)
    half = 20
    timer = 300
    env = await new_env(dut, 808, half_delay=half, replay_timer=timer)
    await env.link_up(300)
    set_consumers(env, ready=1.0, lifetime=(1, 10))
    await env.cycles(100)

    for variant in ("drop", "corrupt"):
        env.info(f"burst from A with its last flits lost ({variant})")
        timeouts = env.a.stats["replay_timeout"]
        source = env.a.sources[fl.REQ]
        source.rate = 1.0
        source.budget = 24
        await env.wait_until(lambda: source.budget <= 4, 200, "burst nearly offered")
        since = env.cycle
        env.ab.channel.add_rule(seq_rule(env.ab), action=variant, count=10 ** 6)
        if variant == "corrupt":
            env.ba.channel.add_rule(lambda f, i, c: f.kind != fl.KIND_INIT and f.flag == 1, count=10 ** 6)
        await env.wait_until(lambda: source.budget == 0 and source.current is None, 200, "burst offered")
        await env.cycles(30)
        lost = env.ab.channel.log[-60:]
        lost = sorted({fl.Flit.decode(record.flit).seq for record in lost if record.corrupted or record.dropped})
        env.info(f"new flits lost at the end of the burst: seq {lost}")
        env.ab.channel.clear_faults()
        await env.wait_until(lambda: env.a.stats["replay_timeout"] > timeouts, timer + 4 * half + 200, "A replay timeout")
        env.info(f"A replay timeout {env.cycle - since} cycles after the burst")
        await env.quiesce(settle=50)
        env.ba.channel.clear_faults()
        values = replay_report(env, env.ab, since, timer + 2 * half + 12 + 40, f"timer {variant}")
        env.info(f"figure: replay by timer ({variant}): {summary(values)} cycles, timer {timer}")

    # Give credit returns lost with the replay requests time to be replayed
    await env.cycles(timer + 4 * half + 100)
    env.credits_conserved()
    env.check("replay timer")


@cocotb.test()
async def test_request_keeps_timer(dut):
    await start_clock(dut)
    half = 20
    timer = 300
    env = await new_env(dut, 818, half_delay=half, replay_timer=timer, replay_limit=20)
    await env.link_up(300)
    set_consumers(env, ready=1.0, lifetime=(1, 10))
    await env.cycles(100)
    # A snoop takes one slot, so the lost flit is the only one sent
    source = env.a.sources[fl.SNP]

    env.info("A sends one SNP whose flit is dropped, so its ack never comes")
    await env.quiesce(settle=50)
    lost = env.ab.next_new
    env.ab.channel.add_rule(seq_rule(env.ab), action="drop", count=1)
    timeouts = env.a.stats["replay_timeout"]
    source.rate = 1.0
    source.budget = 1
    await wait_rule_used(env, env.ab.channel, 200, "the dropped flit")
    sent = env.cycle
    env.info(f"seq {lost} dropped on its way to B in cycle {sent}")

    env.info("100 cycles later A sends a second SNP, corrupted; B requests a replay, which is corrupted too")
    await env.cycles(100)
    env.ab.channel.add_rule(lambda f, i, c: f.kind == fl.KIND_SEQ, count=10 ** 6)
    source.budget = 1
    await env.wait_until(lambda: any(cycle > sent + 100 for cycle, _ in env.ab.replays), 4 * half + 100, "A replay by request")
    requested = min(cycle for cycle, _ in env.ab.replays if cycle > sent + 100)
    env.info(f"A replays by request from seq {lost} in cycle {requested}, {requested - sent} cycles after the lost flit")
    await env.wait_until(lambda: env.a.stats["replay_timeout"] > timeouts, timer + 2 * half + 100, "A replay timeout")
    expired = env.cycle
    env.ab.channel.clear_faults()
    ack_cycle = env.ba.rx.peer_ack_cycle
    env.info(f"A replay timeout in cycle {expired}: {expired - sent} cycles after the lost flit was sent, "
             f"{expired - requested} after the replay by request, last ack change at A in cycle {ack_cycle}")
    if ack_cycle is not None and ack_cycle > sent:
        env.error(f"the ack at A moved in cycle {ack_cycle}, after the lost flit")
    # The timer counts from the allocation of the lost flit, the oldest unacknowledged one, which precedes
    # the wire by the transmit latency. A restart by the request would push the expiry past requested + timer.
    if expired - sent > timer + 12:
        env.error(f"replay timeout {expired - sent} cycles after the lost flit was sent, timer {timer}")
    if expired - sent < timer - TX_LATENCY:
        env.error(f"replay timeout only {expired - sent} cycles after the lost flit was sent, timer {timer}")
    if expired >= requested + timer:
        env.error(f"the replay by request restarted the timer: timeout {expired - requested} cycles after it")
    env.info(f"figure: timeout {expired - sent} cycles after the oldest unacknowledged flit, timer {timer}; "
             f"replay by request {requested - sent} cycles after it")

    env.info("the next timer expiry recovers both flits")
    await env.quiesce(limit=3 * timer + 500)
    env.credits_conserved()
    env.info(f"stats A {env.a.stats} B {env.b.stats}")
    env.check("request keeps timer")


@cocotb.test()
async def test_replay_limit(dut):
    await start_clock(dut)
    half = 10
    timer = 64
    limit = 8
    env = await new_env(dut, 909, half_delay=half, replay_timer=timer, replay_limit=limit)
    await env.link_up(200)
    set_consumers(env, ready=1.0, lifetime=(1, 10))
    set_traffic(env, {fl.REQ: 0.5, fl.SNP: 0.1, fl.RSP: 0.3, fl.DAT: 0.3})
    await env.cycles(300)
    env.info("corrupting every flit in both directions")
    start = env.cycle
    for direction in (env.ab, env.ba):
        direction.channel.probability = 1.0
    bound = (limit + 3) * (timer + WINDOW + 2 * half + 20)
    await env.wait_until(lambda: env.a.link_down and env.b.link_down, bound, "link_down on both sides")
    for side in env.sides.values():
        env.info(f"figure: {side.upper} link_down {side.link_down_cycle - start} cycles after corruption began, "
                 f"replay timeouts {side.stats['replay_timeout']}, replays {side.stats['replay']}")
        if side.stats["replay_timeout"] < limit:
            env.error(f"{side.upper} went down after {side.stats['replay_timeout']} timeouts, limit {limit}")
    for direction in (env.ab, env.ba):
        direction.channel.clear_faults()
    env.info("link down: offered messages must be discarded and nothing delivered")
    delivered = dict(env.delivered)
    discarded = [sum(side.discarded) for side in env.sides.values()]
    await env.cycles(1000)
    for side in env.sides.values():
        if side.link_up and not side.link_down:
            env.error(f"{side.upper} link came back after the replay limit")
    late = {key: env.delivered[key] - delivered[key] for key in delivered if env.delivered[key] != delivered[key]}
    env.info(f"deliveries after link_down settled: {late}")
    now = [sum(side.discarded) for side in env.sides.values()]
    env.info(f"messages accepted and discarded in DOWN: A {now[0] - discarded[0]}, B {now[1] - discarded[1]}")
    if now[0] == discarded[0] or now[1] == discarded[1]:
        env.error("a transmitter in DOWN stopped accepting offered messages")
    env.stop_traffic()
    env.check("replay limit")


@cocotb.test()
async def test_peer_reset(dut):
    await start_clock(dut)
    half = 50
    loop = 2 * half
    rates = {fl.REQ: 0.3, fl.SNP: 0.1, fl.RSP: 0.2, fl.DAT: 0.2}
    env = await new_env(dut, 1001, half_delay=half)
    await env.link_up(400)
    set_consumers(env, ready=0.8, lifetime=(1, 40))

    for alone, other in (("b", "a"), ("a", "b")):
        first, second = env.sides[alone], env.sides[other]
        set_traffic(env, rates)
        await env.cycles(500)

        env.info(f"reset {first.upper} alone in mid-traffic")
        env.assert_reset(alone)
        await env.cycles(4)
        first_messages = [first_cycle_message(env, alone, c) for c in CLASSES]
        env.release(alone)
        peer = second.stats["peer_reset"]
        await env.wait_until(lambda: second.link_down, half + 60, f"{second.upper} link_down after the peer reset")
        env.info(f"figure: {second.upper} link_down {second.link_down_cycle - first.reset_release} cycles after {first.upper} left reset")
        if second.stats["peer_reset"] != peer + 1:
            env.error(f"{second.upper} gave {second.stats['peer_reset'] - peer} stat_peer_reset pulses, 1 expected")
        delivered = dict(env.delivered)
        discarded = sum(second.discarded)
        await env.cycles(3 * loop)
        if first.link_up:
            env.error(f"{first.upper} formed a link with a peer that is down")
        if not second.link_down:
            env.error(f"{second.upper} left DOWN without a reset")
        if any(env.delivered[key] != delivered[key] for key in delivered if key[0] == other):
            env.error(f"{second.upper} delivered messages while down")
        env.info(f"{second.upper} accepted and discarded {sum(second.discarded) - discarded} messages while down")
        if sum(second.discarded) == discarded:
            env.error(f"{second.upper} in DOWN did not accept offered messages")

        env.info(f"reset {second.upper}; the link must form again")
        env.stop_traffic()
        env.assert_reset(other)
        await env.cycles(4)
        second_messages = [first_cycle_message(env, other, c) for c in CLASSES]
        env.release(other)
        await env.link_up(3 * loop + 100)
        env.info(f"figure: link up {max(env.a.link_up_cycle, env.b.link_up_cycle) - second.reset_release} cycles after {second.upper} left reset")
        await traffic_then_check_offered(
            env, rates, ((first, first_messages), (second, second_messages)), "in its first cycle out of reset"
        )
        env.credits_conserved()
    env.check("peer reset")


@cocotb.test()
async def test_credit_overflow(dut):
    await start_clock(dut)
    half = 8
    env = await new_env(dut, 1616, half_delay=half)
    await env.link_up(200)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    await env.cycles(100)
    env.credits_conserved()

    def extra_rsp_credit(value):
        flit = fl.Flit.decode(value)
        credits = list(flit.credits)
        credits[fl.RSP] += 1
        flit.credits = tuple(credits)
        return flit.encode()

    env.info("one RSP credit too many added to a B flit, with its CRC rewritten")
    env.ba.channel.add_rule(seq_rule(env.ba, lambda f: f.credits[fl.RSP] < 7), action=extra_rsp_credit)
    env.b.sources[fl.SNP].queue.append(env.b.sources[fl.SNP].make())
    errors = env.a.stats["credit_error"]
    await wait_rule_used(env, env.ba.channel, 200, "a sequenced flit from B")
    await env.cycles(2 * half + 20)
    if env.a.stats["credit_error"] != errors + 1:
        env.error(f"A gave {env.a.stats['credit_error'] - errors} stat_credit_error pulses, 1 expected")
    env.expected_credit_errors["a"] += 1
    env.ba.rx.credits[fl.RSP] -= 1
    await env.quiesce()
    env.credits_conserved()

    env.info("A must still be limited to the 128 RSP credits B advertised")
    await credit_limit(env, fl.RSP, 128)
    env.credits_conserved()
    env.check("credit overflow")


# Opcodes that no message has, one per class of single-slot messages
UNKNOWN_OPCODE = {fl.REQ: 7, fl.SNP: 11, fl.RSP: 19}


def header_positions(slots, data_left):
    """(slot, opcode) of every header position of a flit, after the data of a line in progress."""
    positions = []
    index = data_left
    while index < fl.SLOTS:
        opcode = slots[index] & 0x1F
        if opcode == fl.OP_NOP:
            break
        positions.append((index, opcode))
        if fl.has_data(opcode):
            break
        index += 1
    return positions


async def forge_malformed(env, what, predicate, change):
    """Rewrite the next A flit that `predicate` accepts with `change`, and expect its messages dropped.

    Both take the decoded flit and its header positions. Every message that starts in the
    forged flit leaves the expectations: a line that it completes is still expected, and a
    line that starts in it is found in the next flit's record.
    """
    forged = {}
    direction = env.ab

    def rule(flit):
        data_left = direction.unpacker.data_left
        positions = header_positions(flit.slots, data_left)
        if not predicate(flit, positions, data_left):
            return False
        forged.update(seq=flit.seq, completes=data_left > 0,
                      starts_line=any(fl.has_data(opcode) for _, opcode in positions))
        return True

    def action(value):
        flit = fl.Flit.decode(value)
        change(flit, header_positions(flit.slots, direction.unpacker.data_left))
        return flit.encode()

    direction.channel.add_rule(seq_rule(direction, rule), action=action)
    await wait_rule_used(env, direction.channel, 3000, f"an A flit for {what}")
    seq = forged["seq"]
    records = [entry for _, entry in direction.messages_in[seq]]
    if forged["completes"]:
        kept = records.pop(0)
        env.info(f"{what}: seq {seq} completes {kept.message.describe() if kept else 'a line'}, which must arrive")
    if forged["starts_line"]:
        await env.wait_until(lambda: direction.next_new == (seq + 2) & 0xFF, 2000, "the flit after the forged one")
        records.append(direction.messages_in[(seq + 1) & 0xFF][0][1])
    victims = [entry for entry in records if entry is not None]
    for entry in victims:
        direction.onwire[entry.message.cls].remove(entry)
    env.expected_proto_errors["b"] += 1
    env.info(f"{what}: seq {seq} forged, {len(victims)} messages dropped: {[entry.message.describe() for entry in victims]}")
    return seq


async def adjust_credit(env, c, delta, what):
    """Add `delta` (1 or -1) to the class-c credit return of the next B flit that can take it."""
    def change(value):
        flit = fl.Flit.decode(value)
        credits = list(flit.credits)
        credits[c] += delta
        flit.credits = tuple(credits)
        return flit.encode()

    def suitable(flit):
        return 0 <= flit.credits[c] + delta <= fl.CREDIT_MAX and (delta > 0 or flit.credits[c] > 0)

    env.ba.channel.add_rule(seq_rule(env.ba, suitable), action=change)
    await wait_rule_used(env, env.ba.channel, 2000, f"a B flit to carry {delta:+d} {NAMES[c]} credit")
    env.info(f"{delta:+d} {NAMES[c]} credit in a B flit: {what}")


@cocotb.test()
async def test_malformed(dut):
    await start_clock(dut)
    half = 8
    # Forged flits drop messages on purpose, so the testbench order assertions stand aside
    env = await new_env(dut, 1717, half_delay=half, order_check=False)
    await env.link_up(200)
    set_consumers(env, ready=1.0, lifetime=(1, 10))
    set_traffic(env, {fl.REQ: 0.5, fl.SNP: 0.3, fl.RSP: 0.5, fl.DAT: 0.3})
    await env.cycles(200)

    def single(opcode):
        return not fl.has_data(opcode)

    def make_unknown(index):
        def change(flit, positions):
            slot, opcode = positions[index]
            flit.slots[slot] = (flit.slots[slot] & ~0x1F) | UNKNOWN_OPCODE[fl.opcode_class(opcode)]
        return change

    def two_classes(flit, positions, data_left):
        classes = [fl.opcode_class(opcode) for _, opcode in positions]
        return (data_left == 0 and all(single(opcode) for _, opcode in positions)
                and fl.REQ in classes and fl.RSP in classes)

    def rsp_to_req(flit, positions):
        slot = next(slot for slot, opcode in positions if fl.opcode_class(opcode) == fl.RSP)
        flit.slots[slot] = (flit.slots[slot] & ~0x1F) | fl.OP_READ_SHARED

    for round_index in range(2):
        env.info(f"round {round_index + 1}: unknown opcode in a flit of headers only")
        await forge_malformed(
            env, "unknown opcode",
            lambda flit, positions, data_left: data_left == 0 and len(positions) >= 2
            and all(single(opcode) for _, opcode in positions),
            make_unknown(0),
        )

        # B returns a REQ credit for the RSP that A paid for. Take one REQ credit from A before
        # and give one RSP credit back after, so that no counter passes its advertised size.
        env.info(f"round {round_index + 1}: an RSP header turned into a second REQ")
        await adjust_credit(env, fl.REQ, -1, "taken from A before the second REQ")
        await forge_malformed(env, "second REQ", two_classes, rsp_to_req)
        env.ab.rx.accepted_messages[fl.REQ] += 1
        await adjust_credit(env, fl.RSP, 1, "given back to A for the RSP turned into a REQ")

        env.info(f"round {round_index + 1}: a line starts in the malformed flit")
        await forge_malformed(
            env, "line start",
            lambda flit, positions, data_left: data_left == 0 and len(positions) >= 2
            and single(positions[0][1]) and fl.has_data(positions[-1][1]),
            make_unknown(0),
        )

        env.info(f"round {round_index + 1}: the malformed flit completes a line")
        await forge_malformed(
            env, "line end",
            lambda flit, positions, data_left: data_left > 0 and positions and single(positions[0][1]),
            make_unknown(0),
        )
        await env.cycles(100)

    env.stop_traffic()
    await env.quiesce()
    for side in env.sides.values():
        if side.link_down or not side.link_up:
            env.error(f"{side.upper} link not UP after malformed flits")
    env.credits_conserved()
    env.check("malformed flits")


@cocotb.test()
async def test_drops(dut):
    await start_clock(dut)
    half = 30
    env = await new_env(dut, 1212, half_delay=half, replay_timer=300)
    await env.link_up(300)
    set_consumers(env, ready=0.7, lifetime=(1, 60))
    set_traffic(env, {fl.REQ: 0.5, fl.SNP: 0.2, fl.RSP: 0.4, fl.DAT: 0.3})
    await env.cycles(200)

    env.info("one flit lost inside a burst from A (valid low at B)")
    since = env.cycle
    env.ab.channel.add_rule(seq_rule(env.ab, lambda f: any(f.slots)), action="drop")
    await wait_rule_used(env, env.ab.channel, 300, "a sequenced flit")
    await env.cycles(4 * half + 100)
    values = replay_report(env, env.ab, since, 0, "single drop", enforce=False)
    env.info(f"figure: replay after a lost flit: {summary(values)} cycles, L={2 * half}")

    env.info("random losses, one flit in 200 each way")
    for direction in (env.ab, env.ba):
        direction.channel.drop_probability = 1 / 200
    for step in range(4):
        await env.cycles(1000)
        env.info(f"random losses: {step + 1}000 cycles, seq errors A {env.a.stats['seq_error']} B {env.b.stats['seq_error']}")
    for direction in (env.ab, env.ba):
        direction.channel.clear_faults()
    env.stop_traffic()
    await env.quiesce()
    if env.a.stats["seq_error"] + env.b.stats["seq_error"] == 0:
        env.error("no sequence error was provoked")
    env.credits_conserved()
    env.check("drops")


@cocotb.test()
async def test_window(dut):
    await start_clock(dut)
    half = 150
    env = await new_env(dut, 1313, half_delay=half)
    await env.link_up(4 * half + 100)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    env.info(f"DAT at full rate from A and REQ from B over L={2 * half}, more than 128 flits in flight")
    set_traffic(env, {fl.DAT: 1.0}, sides="a")
    set_traffic(env, {fl.REQ: 0.5, fl.RSP: 0.2}, sides="b")
    lines = env.ab.dat_lines
    begin = env.cycle
    for step in range(3):
        await env.cycles(1000)
        env.info(f"window: {step + 1}000 cycles, most unacknowledged A->B {env.ab.max_unacked}")
    rate = (env.ab.dat_lines - lines) / (env.cycle - begin)
    env.info(f"figure: DAT lines per flit with L={2 * half}: {rate:.3f}; most unacknowledged flits {env.ab.max_unacked}")
    env.stop_traffic()
    await env.quiesce(limit=30000)
    if env.ab.max_unacked < WINDOW - 8:
        env.error(f"the window was never near full (most {env.ab.max_unacked} unacknowledged)")
    env.credits_conserved()
    env.check("window")


@cocotb.test()
async def test_bringup_faults(dut):
    await start_clock(dut)
    seed = 1414
    for half, stagger in ((2, 0), (2, 3), (50, 30), (50, 100)):
        def prepare(env):
            for direction in (env.ab, env.ba):
                direction.channel.probability = 0.3
        env = await new_env(dut, seed, stagger=stagger, half_delay=half, prepare=prepare)
        env.info(f"bring-up with 30% of flits corrupted, L={2 * half}, stagger {stagger}")
        await env.link_up(stagger + 20 * (2 * half) + 400)
        env.info(f"figure: link up with init faults after {max(env.a.link_up_cycle, env.b.link_up_cycle) - env.b.reset_release} cycles")
        await env.cycles(50)
        for direction in (env.ab, env.ba):
            direction.channel.clear_faults()
        set_consumers(env, ready=0.8, lifetime=(1, 30))
        set_traffic(env, {c: 0.3 for c in CLASSES}, budget=30)
        await env.quiesce()
        env.credits_conserved()
        env.check(f"bring-up with faults L={2 * half} stagger={stagger}")
        seed += 1


@cocotb.test()
async def test_replay_limit_low(dut):
    await start_clock(dut)
    half = 10
    env = await new_env(dut, 1515, half_delay=half, replay_timer=100, replay_limit=1)
    await env.link_up(200)
    set_consumers(env, ready=1.0, lifetime=(1, 10))
    set_traffic(env, {fl.REQ: 0.5, fl.RSP: 0.3, fl.DAT: 0.2})
    await env.cycles(100)
    env.info("replay limit 1: isolated errors recover and the link stays up")
    for _ in range(5):
        env.ab.channel.add_rule(seq_rule(env.ab, lambda f: any(f.slots)))
        env.ba.channel.add_rule(seq_rule(env.ba, lambda f: any(f.slots)))
        await env.cycles(200)
    if env.a.link_down or env.b.link_down:
        env.error("link went down on isolated errors with replay limit 1")
    env.info("replay limit 1: two replays with no ack progress take the link down")
    env.ab.channel.add_rule(seq_rule(env.ab, lambda f: any(f.slots)))
    await wait_rule_used(env, env.ab.channel, 200, "a sequenced flit")
    env.ab.channel.add_rule(lambda f, i, c: f.kind == fl.KIND_SEQ, count=10 ** 6)
    await env.wait_until(lambda: env.a.link_down, 3 * (100 + 2 * half + 150), "A link_down")
    env.info(f"A replays {env.a.stats['replay']}, timeouts {env.a.stats['replay_timeout']} at link_down")
    env.ab.channel.clear_faults()
    env.stop_traffic()
    await env.cycles(2 * half + 20)
    env.check("replay limit 1")


@cocotb.test()
async def test_random_soak(dut):
    await start_clock(dut)
    for seed in (21, 22, 23, 24):
        rng = random.Random(seed)
        half = rng.choice((1, 3, 12, 50))
        credits = rng.choice((128, 43, 42, 8))
        timer = rng.choice((200, 1024))
        env = await new_env(dut, seed, half_delay=half, req_credits=(credits, credits), replay_timer=timer)
        env.info(f"soak seed {seed}: L={2 * half}, REQ credits {credits}, replay timer {timer}")
        await env.link_up(4 * half + 100)
        set_consumers(env, ready=rng.choice((0.2, 0.6, 1.0)), lifetime=(1, rng.choice((10, 100, 300))))
        set_traffic(env, {c: rng.choice((0.05, 0.3, 0.8)) for c in CLASSES})
        for direction in (env.ab, env.ba):
            direction.channel.probability = rng.choice((0.0, 1 / 500))
            direction.channel.drop_probability = rng.choice((0.0, 1 / 700))
        for step in range(4):
            await env.cycles(1000)
            env.info(f"soak seed {seed}: {step + 1}000 cycles, new flits A->B {env.ab.new_flits} B->A {env.ba.new_flits}")
        for direction in (env.ab, env.ba):
            direction.channel.clear_faults()
        env.stop_traffic()
        await env.quiesce(limit=40000)
        env.info(f"soak seed {seed}: delivered {sum(env.delivered.values())}, stats A {env.a.stats} B {env.b.stats}")
        env.credits_conserved()
        env.check(f"soak seed {seed}")


@cocotb.test()
async def test_checker_sensitivity(dut):
    """A flit altered in the PHY with its CRC rewritten must be caught by the scoreboard."""
    await start_clock(dut)
    # The altered message would stop the run at the testbench order assertion before the scoreboard sees it
    env = await new_env(dut, 1111, half_delay=4, order_check=False)
    await env.link_up(100)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    await env.cycles(50)

    def forge(value):
        value ^= 1 << (fl.CTRL_W + 14)
        body = value & ((1 << fl.CRC_LSB) - 1)
        return body | (fl.crc32(body) << fl.CRC_LSB)

    env.info("altering the txnid of one REQ header on the wire and rewriting the CRC")
    env.ab.channel.add_rule(
        seq_rule(env.ab, lambda f: not env.ab.unpacker.line_open and fl.opcode_class(f.slots[0] & 0x1F) == fl.REQ and f.slots[0] & 0x1F),
        action=forge,
    )
    set_traffic(env, {fl.REQ: 0.5}, sides="a", budget=40)
    await wait_rule_used(env, env.ab.channel, 500, "a REQ header flit")
    await env.quiesce(limit=2000)
    caught = [text for text in env.errors if "mismatch" in text]
    env.info(f"scoreboard reports: {len(caught)} mismatch, {len(env.errors)} failures in all")
    if len(caught) != 1 or len(env.errors) != 1:
        raise LinkCheckError(f"scoreboard did not report exactly the altered message: {env.errors}")
    env.info("altered message caught as expected")


def find_entry(direction, message):
    """The transmit entry of a message offered on a direction, before or after it went on the wire."""
    for queue in (direction.offered[message.cls], direction.onwire[message.cls]):
        for entry in queue:
            if entry.message is message:
                return entry
    return None


async def offer_one(env, side, message, limit=40):
    """Offer one message and return its entry once the transmitter has taken it."""
    direction = env.outgoing[side.name]
    side.sources[message.cls].queue.append(message)
    await env.wait_until(lambda: find_entry(direction, message) is not None, limit, f"{NAMES[message.cls]} handshake")
    return find_entry(direction, message)


@cocotb.test()
async def test_snoop_behind_rsp(dut):
    """Snoops offered after RSP messages that wait for RSP credit."""
    await start_clock(dut)
    half = 8
    env = await new_env(dut, 2626, half_delay=half)
    await env.link_up(400)
    await env.cycles(200)
    set_consumers(env, ready=1.0, lifetime=(1, 4))
    rsp_consumer = env.b.consumers[fl.RSP]
    rsp_consumer.hold = True
    rsp_consumer.allow = 0

    # Spend every RSP credit of A while B takes no RSP message
    source = env.a.sources[fl.RSP]
    start = env.ab.sent[fl.RSP]
    source.rate = 1.0
    source.budget = ADVERTISED[fl.RSP]
    await env.wait_until(lambda: env.ab.sent[fl.RSP] - start >= ADVERTISED[fl.RSP], 20 * ADVERTISED[fl.RSP] + 500,
                         "every RSP credit spent")
    source.rate = 0.0
    await env.cycles(4 * half + 100)
    env.info(f"A has sent {env.ab.sent[fl.RSP] - start} RSP messages and holds no RSP credit")

    # Offer RSP messages, then a snoop after a gap, and free one RSP credit at a time
    # A gap of None offers the snoop in the cycle of the last RSP message.
    rounds = ((1, None), (1, 0), (1, 1), (1, 5), (2, 0), (3, 2), (2, None))
    for rsps, gap in rounds:
        what = f"{rsps} RSP then SNP " + ("in the same cycle" if gap is None else f"after {gap} cycles")
        env.info(f"{what}: offering")
        rsp_entries = []
        for _ in range(rsps - 1):
            rsp_entries.append(await offer_one(env, env.a, env.a.sources[fl.RSP].make()))
        last_rsp = env.a.sources[fl.RSP].make()
        snoop_message = env.a.sources[fl.SNP].make()
        if gap is None:
            env.a.sources[fl.SNP].queue.append(snoop_message)
        rsp_entries.append(await offer_one(env, env.a, last_rsp))
        if gap is not None:
            await env.cycles(gap)
            env.a.sources[fl.SNP].queue.append(snoop_message)
        await env.wait_until(lambda: find_entry(env.ab, snoop_message) is not None, 40, "SNP handshake")
        snoop = find_entry(env.ab, snoop_message)
        if gap is None and snoop.handshake != rsp_entries[-1].handshake:
            env.error(f"{what}: handshakes at cycles {rsp_entries[-1].handshake} and {snoop.handshake}")
        for index, rsp_entry in enumerate(rsp_entries):
            await env.cycles(4 * half + 60)
            if rsp_entry.wire is not None:
                env.error(f"{what}: RSP {index} went on the wire with no RSP credit")
            if snoop.wire is not None:
                env.error(f"{what}: SNP went on the wire at cycle {snoop.wire} before RSP {index}")
            env.info(f"{what}: RSP {index} and the SNP still wait, freeing one RSP credit at B")
            rsp_consumer.allow += 1
            await env.wait_until(lambda: rsp_entry.wire is not None, 4 * half + 60, f"RSP {index} on the wire")
            env.info(f"{what}: RSP {index} on the wire at cycle {rsp_entry.wire}")
        await env.wait_until(lambda: snoop.wire is not None, 40, "the SNP on the wire")
        last = rsp_entries[-1].wire
        env.info(f"{what}: SNP on the wire at cycle {snoop.wire}, last earlier RSP at cycle {last}")
        if snoop.wire != last:
            env.error(f"{what}: SNP went at cycle {snoop.wire}, not in the flit of its last earlier RSP (cycle {last})")

    # Let B take everything and compare the delivery order
    snoops = [entry for entry in env.ab.onwire[fl.SNP]]
    rsps = [entry for entry in env.ab.onwire[fl.RSP]]
    rsp_consumer.hold = False
    await env.quiesce()
    for snoop in snoops:
        earlier = [entry for entry in rsps if entry.handshake <= snoop.handshake]
        late = [entry for entry in earlier if entry.delivered is None or entry.delivered > snoop.delivered]
        if snoop.delivered is None:
            env.error(f"SNP offered at cycle {snoop.handshake} was not delivered")
        elif late:
            env.error(f"SNP offered at cycle {snoop.handshake} delivered at {snoop.delivered}, before an earlier RSP")
    env.info(f"{len(snoops)} snoops delivered behind {len(rsps)} RSP messages")
    env.credits_conserved()
    env.check("snoop behind RSP")


@cocotb.test()
async def test_disabled(dut):
    await start_clock(dut)
    seed = 1818
    figures = []
    cases = (
        (50, 0, ("a", "b")),
        (50, 1, ("b", "a")),
        (50, 50, ("a", "b")),
        (50, 100, ("b", "a")),
        (50, 200, ("a", "b")),
        (2, 0, ("b", "a")),
        (2, 3, ("a", "b")),
        (2, 8, ("b", "a")),
    )
    for half, stagger, order in cases:
        loop = 2 * half
        early, late = order
        firsts = {}

        def prepare(env):
            for name in "ab":
                firsts[name] = [first_cycle_message(env, name, c) for c in CLASSES]

        env = await new_env(dut, seed, prepare=prepare, half_delay=half, enable=False)
        seed += 1
        env.info(f"DISABLED L={loop}: both sides out of reset with the link disabled, every class offered")
        set_consumers(env, ready=0.8, lifetime=(1, 30))
        set_traffic(env, {c: 0.3 for c in CLASSES}, budget=20)

        # Corrupt flits while both sides are disabled
        for direction in (env.ab, env.ba):
            direction.channel.probability = 0.2
        await env.cycles(2 * loop + 40)
        for direction in (env.ab, env.ba):
            direction.channel.clear_faults()
        await env.cycles(half + 8)
        corrupted = {direction.receiver.upper: len(direction.channel.corrupted_records()) for direction in (env.ab, env.ba)}
        env.info(f"corrupted flits that reached each disabled side: {corrupted}")
        if sum(env.delivered.values()):
            env.error(f"{sum(env.delivered.values())} messages delivered while both sides were disabled")
        taken = [name for name in "ab" for c in CLASSES if env.outgoing[name].offered[c]]
        if taken:
            env.error(f"class messages accepted while disabled by {sorted(set(taken))}")

        # Enable one side, then the other
        env.enable(early)
        if stagger >= loop:
            await env.cycles(stagger // 2)
            env.info(f"clearing {early.upper()}'s enable in INIT; it must keep sending init flits")
            env.enable(early, 0)
            await env.cycles(stagger - stagger // 2)
        elif stagger:
            await env.cycles(stagger)
        env.enable(late)
        env.info(f"{late.upper()} enabled {stagger} cycles after {early.upper()}")
        await env.link_up(3 * loop + 60)
        up = max(env.a.link_up_cycle, env.b.link_up_cycle) - env.sides[late].enable_cycle
        figures.append((loop, stagger, up))
        env.info(f"link up on both sides {up} cycles after the later enable")

        # Clear both enables once up, which must not affect the link
        env.enable("a", 0)
        env.enable("b", 0)
        await env.quiesce()
        for name in "ab":
            other = "b" if name == "a" else "a"
            for c in CLASSES:
                if env.delivered[(other, c)] < 1:
                    env.error(f"nothing of {NAMES[c]} from {name.upper()} was delivered")
            missing = [message for message in firsts[name] if id(message) not in env.delivered_ids]
            if missing:
                env.error(f"{len(missing)} messages {name.upper()} offered while disabled were not delivered")
        if env.a.link_down or env.b.link_down:
            env.error("link went down after the enables were cleared")
        env.credits_conserved()
        env.check(f"DISABLED L={loop} stagger={stagger}")
    for loop, stagger, up in figures:
        dut._log.info(f"figure: enable L={loop} stagger={stagger}: link up after {up} cycles")


@cocotb.test()
async def test_epoch_resync(dut):
    await start_clock(dut)
    half = 20
    loop = 2 * half
    timer = 300
    bound = loop + 12
    env = await new_env(dut, 1919, half_delay=half, replay_timer=timer)
    await env.link_up(300)
    set_consumers(env, ready=1.0, lifetime=(1, 10))
    await env.cycles(100)
    hold = env.b.consumers[fl.REQ]
    source = env.a.sources[fl.REQ]
    figures = []

    async def corrupt_one(label):
        env.ab.channel.add_rule(seq_rule(env.ab, lambda f: any(f.slots)))
        source.queue.append(source.make())
        source.queue.append(source.make())
        await env.wait_until(lambda: not env.ab.channel.rules, 300, f"{label}: an A flit to corrupt")
        await env.cycles(half + 4)
        env.info(f"{label}: B receiver epoch now {env.ab.rx.epoch}")

    async def lost_episode(label):
        env.info(f"{label}: one corrupted A flit, every flit from B carrying the replay request dropped")
        timeouts = env.a.stats["replay_timeout"]
        since = env.cycle
        # Hold B's REQ entries so that B sends only idle flits, whose loss A cannot detect
        hold.hold = True
        env.ba.channel.add_rule(lambda f, i, c: f.kind != fl.KIND_INIT and f.flag == 1, action="drop", count=10 ** 6)
        await corrupt_one(label)
        await env.wait_until(lambda: env.a.stats["replay_timeout"] > timeouts, timer + 4 * half + 100, f"{label}: A replay timeout")
        await env.wait_until(lambda: not env.ab.rx.waiting and not env.b.bit(ST_REPLAY_REQ), 4 * half + 50, f"{label}: B out of waiting")
        await env.cycles(2 * half + 20)
        dropped = sum(1 for record in env.ba.channel.log if record.dropped and record.cycle_in >= since)
        env.ba.channel.clear_faults()
        env.info(f"{label}: recovered by the replay timer, {dropped} flits from B with the request dropped")
        if not dropped:
            env.error(f"{label}: no replay request from B was dropped")
        hold.hold = False
        await env.quiesce(settle=2 * half + 20)

    async def served_episode(label):
        env.info(f"{label}: one corrupted A flit; the replay request must recover it")
        timeouts = env.a.stats["replay_timeout"]
        replays = env.a.stats["replay"]
        since = env.cycle
        await corrupt_one(label)
        await env.cycles(loop + 100)
        values = replay_report(env, env.ab, since, bound, label)
        figures.append((label, values))
        if not values:
            env.error(f"{label}: no recovery of the corrupted flit was seen")
        if env.a.stats["replay_timeout"] != timeouts:
            env.error(f"{label}: recovered by the replay timer, not by the replay request")
        if env.a.stats["replay"] == replays:
            env.error(f"{label}: A started no replay")
        await env.quiesce(settle=2 * half + 20)

    await lost_episode("episode 1 (epoch 1, requests lost)")
    await served_episode("episode 2 (epoch 0)")
    await served_episode("episode 3 (epoch 1)")
    await lost_episode("episode 4 (epoch 0, requests lost)")
    await served_episode("episode 5 (epoch 1)")
    for label, values in figures:
        env.info(f"figure: {label}: replay time {summary(values)} cycles, L + 12 = {bound}")
    env.credits_conserved()
    env.info(f"stats A {env.a.stats} B {env.b.stats}")
    env.check("epoch resync")


@cocotb.test()
async def test_reset_reenable(dut):
    await start_clock(dut)
    half = 50
    loop = 2 * half
    rates = {fl.REQ: 0.3, fl.SNP: 0.1, fl.RSP: 0.2, fl.DAT: 0.2}
    timer = 200
    limit = 8
    env = await new_env(dut, 2020, half_delay=half, replay_timer=timer, replay_limit=limit)
    await env.link_up(400)
    set_consumers(env, ready=0.8, lifetime=(1, 40))

    for alone, other, gap, until_down in (("b", "a", loop, True), ("a", "b", 0, False)):
        first, second = env.sides[alone], env.sides[other]
        set_traffic(env, rates)
        await env.cycles(500)

        env.info(f"reset {first.upper} alone in mid-traffic and leave its link disabled")
        env.assert_reset(alone)
        await env.cycles(4)
        first_messages = [first_cycle_message(env, alone, c) for c in CLASSES]
        env.release(alone, enable=False)
        if until_down:
            # The survivor's flits are never acknowledged, so its replays must reach the limit
            await env.wait_until(lambda: second.link_down, (limit + 3) * timer + 4 * loop, f"{second.upper} link_down by the replay limit")
        else:
            await env.cycles(2 * loop + 300)
        if second.stats["peer_reset"]:
            env.error(f"{second.upper} saw a peer reset from a disabled peer")
        state = "DOWN" if second.link_down else "UP" if second.link_up else "neither UP nor DOWN"
        env.info(f"{second.upper} is {state} while {first.upper} stays disabled (replays {second.stats['replay']})")
        if not second.link_up and not second.link_down:
            env.error(f"{second.upper} left UP without going DOWN")

        env.info(f"reset {second.upper} too, then enable {first.upper} {gap} cycles after {second.upper}")
        env.stop_traffic()
        env.assert_reset(other)
        await env.cycles(4)
        second_messages = [first_cycle_message(env, other, c) for c in CLASSES]
        env.release(other)
        if gap:
            await env.cycles(gap)
        env.enable(alone)
        await env.link_up(3 * loop + 100)
        env.info(f"figure: link up {max(env.a.link_up_cycle, env.b.link_up_cycle) - first.enable_cycle} cycles after {first.upper} was enabled")
        await traffic_then_check_offered(
            env, rates, ((first, first_messages), (second, second_messages)), "before the link formed"
        )
        for side in env.sides.values():
            if side.stats["peer_reset"]:
                env.error(f"{side.upper} gave {side.stats['peer_reset']} stat_peer_reset pulses, none expected")
        env.credits_conserved()
    env.check("reset and re-enable")


def test_flit_codec():
    """Flit coding against the CRC examples of the interface specification, and a packing round trip."""
    assert fl.Flit().encode() >> fl.CRC_LSB == 0x10D76EAD
    assert fl.idle_flit(0xFF) >> fl.CRC_LSB == 0xE59FABAF
    assert fl.init_flit(0) >> fl.CRC_LSB == 0xD7E768F7
    assert fl.init_flit(1) >> fl.CRC_LSB == 0x82F66202
    header = fl.Header(opcode=fl.OP_READ_SHARED, txnid=5, src=1, addr=0x1234_5678_9A40).encode()
    example = fl.Flit(kind=fl.KIND_SEQ, ack=0xFF, credits=(7, 7, 7, 7), slots=[header, 0, 0, 0]).encode()
    assert example >> fl.CRC_LSB == 0x53EA385E
    assert example.to_bytes(72, "little")[:20] == bytes.fromhex("00ffff1f" "0144010000409a785634120000000000")
    assert fl.crc_ok(example) and not fl.crc_ok(example ^ (1 << 300))

    rng = random.Random(5)
    messages = []
    for _ in range(500):
        c = rng.choice(CLASSES)
        header = fl.random_header(rng, c)
        messages.append(fl.Message(c, header, rng.getrandbits(512) if fl.has_data(header & 0x1F) else None))
    unpacker = fl.SlotUnpacker()
    received = []
    for slots in fl.SlotPacker().pack(messages):
        decoded = fl.Flit.decode(fl.Flit(kind=fl.KIND_SEQ, slots=slots).encode())
        found, _, problems = unpacker.feed(decoded.slots)
        assert not problems, problems
        received += found
    assert len(received) == len(messages)
    assert all(a.same_as(b) for a, b in zip(received, messages))

    bad = [fl.Header(opcode=fl.OP_COMP).encode(), fl.Header(opcode=fl.OP_COMP_ACK).encode(), 0, 0]
    assert any("second RSP" in text for text in fl.SlotUnpacker().feed(bad)[2])
    assert any("NOP" in text for text in fl.SlotUnpacker().feed([0, 5, 0, 0])[2])
    print("flit codec: CRC examples and packing round trip match")


# Runner entry
TEST_NAMES = [
    "test_bringup",
    "test_traffic",
    "test_credits",
    "test_latency",
    "test_full_rate",
    "test_corruption",
    "test_replay_compound",
    "test_replay_quiet_wait",
    "test_replay_request_single_carrier",
    "test_idle_ack_lost",
    "test_replay_timer",
    "test_request_keeps_timer",
    "test_replay_limit",
    "test_peer_reset",
    "test_credit_overflow",
    "test_malformed",
    "test_drops",
    "test_window",
    "test_bringup_faults",
    "test_replay_limit_low",
    "test_random_soak",
    "test_checker_sensitivity",
    "test_snoop_behind_rsp",
    "test_disabled",
    "test_epoch_resync",
    "test_reset_reenable",
]

ROOT = DV_DIR.parent


def link_pair_build():
    """The link pair, built once for every worker."""
    sources = sorted((ROOT / "rtl" / "common").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "link").glob("*.v"))
    for name in ("mcb_sva_start.sv", "mcb_fifo_sva.sv", "mcb_skid_sva.sv"):
        sources.append(ROOT / "dv" / "sva" / name)
    sources += sorted((ROOT / "dv" / "sva").glob("mcb_link_*_sva.sv"))
    sources.append(ROOT / "dv" / "tb" / "mcb_link_pair_tb.sv")
    return simbuild.build("link_pair", "mcb_link_pair_tb", sources)


def test_names_complete():
    """Every cocotb test of the module has its own pytest case."""
    defined = [name for name in globals() if name.startswith("test_") and name not in PYTEST_ONLY]
    assert sorted(defined) == sorted(TEST_NAMES), set(defined) ^ set(TEST_NAMES)


# Cases that fail on the design today, each with the failure it must end in
KNOWN_FAILURES = {}


# Run each test in its own simulator so that an assertion stop fails only that test
@pytest.mark.parametrize("name,known_failure", [pytest.param(name, simbuild.known_failure_of(name, 1, KNOWN_FAILURES),
                                                             id=name) for name in TEST_NAMES])
def test_link_pair(name, known_failure):
    simbuild.run(link_pair_build(), "test_link_pair", name, known_failure=known_failure)


PYTEST_ONLY = ("test_flit_codec", "test_names_complete", "test_link_pair")
