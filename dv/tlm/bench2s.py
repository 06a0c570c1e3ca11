# Two-socket bridge bench

import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from . import flit as fl
from .agents import FIELDS, TXNIDS, CachingAgent, CocotbEnv, LocalHome
from .phy import PhyChannel
from .refmodel import (COMP, COMP_ACK, COMP_DATA, DEFS, ERR_DBID, LINE_SHIFT, READ_SHARED, SNP_RESP, SNP_RESP_DATA,
                       SNP_SHARED, WRITE_DATA, CoherenceError, I, Msg, RangeMap, RefModel, load_localparams)

CSR = load_localparams("mcb_csr_map.vh")
PERIOD_PS = 2500
SOCKETS = (0, 1)

# Address map: one range per home socket and an unmapped hole between them
# Each range spans 64 lines of every filter set, so a test can fill one set from one home.
HOME_RANGES = ((0x100_0000, 0x1FF_FFC0, 0), (0x300_0000, 0x3FF_FFC0, 1))
HOLE_BASE = 0x200_0000
# A second range of home 0 that a test can add, so that one filter set can hold 128 lines of one home
SECOND_RANGE_0 = (0x400_0000, 0x4FF_FFC0, 0)
# Sizes of a reduced build, NAME=VALUE pairs in MCB_2S_PARAMS as given to the testbench top
SIZES = {name: int(value) for name, value in (item.split("=", 1) for item in os.environ.get("MCB_2S_PARAMS", "").split())}
FILTER_SETS = SIZES.get("FILTER_SETS", DEFS["FILTER_SETS_FULL"])
FILTER_CLEAR_EDGES = FILTER_SETS // 4
# apb_pready is high from the third rising edge after rst_n rises
APB_RESET_EDGES = 3

ADVERTISED = (SIZES.get("PROXY_ENTRIES", DEFS["REQ_CREDITS_2S"]), SIZES.get("SNP_CREDITS", DEFS["SNP_CREDITS"]),
              SIZES.get("RSP_CREDITS", DEFS["RSP_CREDITS"]), SIZES.get("DAT_CREDITS", DEFS["DAT_CREDITS"]))
LARGEST = (SIZES.get("REQ_CREDITS_MAX", 128), SIZES.get("SNP_CREDITS", 64), SIZES.get("RSP_DEPTH", 128),
           SIZES.get("DAT_DEPTH", 128))
DIE_READY = ("req_in", "snp_in", "rsp_in", "dat_in")
DIE_VALID = ("req_out", "snp_out", "rsp_out", "dat_out")


class BenchError(AssertionError):
    pass


def home_line(home, index):
    return (HOME_RANGES[home][0] >> LINE_SHIFT) + index


def set_lines(home, index, count, ranges=HOME_RANGES):
    """count lines of one home in filter set index, FILTER_SETS lines apart, from the home's ranges in order."""
    found = []
    for base, limit, owner in ranges:
        if owner != home:
            continue
        first, last = base >> LINE_SHIFT, limit >> LINE_SHIFT
        line = first + (index - first) % FILTER_SETS
        while line <= last and len(found) < count:
            found.append(line)
            line += FILTER_SETS
    if len(found) < count:
        raise ValueError(f"the ranges of home {home} hold {len(found)} lines of set {index:#x}, {count} asked for")
    return found


def hole_line(index):
    return (HOLE_BASE >> LINE_SHIFT) + index


def header_slots(slots, data_left):
    """Header slots that start in one sequenced flit, given the data slots still owed by the stream."""
    found = []
    index = min(data_left, fl.SLOTS)
    while index < fl.SLOTS:
        slot = slots[index]
        if slot == 0 or (slot & 0x1F) not in fl.VALID_OPCODES:
            break
        found.append(fl.Header.decode(slot))
        index += 1 + (fl.DATA_SLOTS if fl.has_data(slot & 0x1F) else 0)
    return found


class Ports:
    """The ports of one socket's bridge instance, named without their testbench prefix."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        return getattr(self._dut, self._prefix + name)


class AddressMap(RangeMap):
    """Range table as the bridges hold it: empty from reset until both sockets are programmed."""

    def __init__(self, ranges):
        super().__init__([])
        self.programmed = [(base, limit, home) for base, limit, home in ranges]

    def load(self):
        self.ranges = [(base >> LINE_SHIFT, limit >> LINE_SHIFT, home) for base, limit, home in self.programmed]

    def clear(self):
        self.ranges = []


class Apb:
    """APB3 requester for one socket; every call starts right after a rising edge."""

    def __init__(self, bench, socket):
        self.bench = bench
        self.socket = socket
        self.ports = bench.ports[socket]
        self.busy = False
        self.idle()

    def idle(self):
        ports = self.ports
        ports.apb_psel.value = 0
        ports.apb_penable.value = 0
        ports.apb_pwrite.value = 0
        ports.apb_paddr.value = 0
        ports.apb_pwdata.value = 0

    async def transfer(self, address, write, data=0):
        while self.busy:
            await RisingEdge(self.bench.clk)
        self.busy = True
        ports = self.ports
        ports.apb_psel.value = 1
        ports.apb_penable.value = 0
        ports.apb_pwrite.value = int(write)
        ports.apb_paddr.value = address
        ports.apb_pwdata.value = data
        await RisingEdge(self.bench.clk)
        ports.apb_penable.value = 1

        # Extend the access cycle while the bridge is in reset, which ends two edges after rst_n rises
        released = 0
        while True:
            await ReadOnly()
            ready = int(ports.apb_pready.value)
            if ready or released > APB_RESET_EDGES:
                break
            released = released + 1 if int(ports.rst_n.value) else 0
            await RisingEdge(self.bench.clk)
        rdata = int(ports.apb_prdata.value)
        slverr = int(ports.apb_pslverr.value)
        await RisingEdge(self.bench.clk)
        self.idle()
        self.busy = False
        if not ready:
            self.bench.fail(f"socket {self.socket} APB {'write' if write else 'read'} {address:#05x}: apb_pready still low "
                            f"{released} edges after rst_n rose")
        return rdata, slverr

    async def write(self, address, data, expect_error=False):
        _, slverr = await self.transfer(address, True, data)
        if slverr != int(expect_error):
            self.bench.fail(f"socket {self.socket} APB write {address:#05x} = {data:#x}: pslverr {slverr}, {int(expect_error)} expected")

    async def read(self, address):
        rdata, slverr = await self.transfer(address, False)
        if slverr:
            self.bench.fail(f"socket {self.socket} APB read {address:#05x}: pslverr set")
        return rdata


class LinkWatch:
    """One link direction: flit checks at the sender, a reference receiver at the far end, credits."""

    def __init__(self, bench, sender, receiver, delay):
        self.bench = bench
        self.sender = sender
        self.receiver = receiver
        self.name = f"{sender}->{receiver}"
        self.channel = PhyChannel(self.name, delay, seed=17 + sender)
        self.channel.keep_log = False
        self.opposite = None
        self.total = Counter()
        self.reset()

    def reset(self):
        self.tx_state = "reset"
        self.next_new = 0
        self.history = {}
        self.tx_unpacker = fl.SlotUnpacker()
        self.sent = [deque() for _ in fl.CLASSES]
        self.used = [0] * 4
        self.credit_in = [0] * 4
        self.rx_armed = False
        self.expected = 0
        self.rx_unpacker = fl.SlotUnpacker()
        self.tx_headers = []
        self.rx_headers = []
        self.rx_messages = []
        self.last_was_new = False
        self.last_seq = None
        self.last_data_left = 0
        # Edits made by a FlitEditor at the PHY
        self.injected = []
        # Credit returns above the class size that the receiver must drop, per class
        self.over_returns = [0] * len(fl.CLASSES)
        self.removed = []
        self.malformed = {}
        self.dropped = []
        self.drop_next_line = False
        # Set when the far bridge was reset or the link failed: only the form of the flits is checked
        self.lost = False
        self.live_edge = None

    def outstanding(self):
        return sum(len(queue) for queue in self.sent)

    def fail(self, text):
        self.bench.fail(f"link {self.name}: {text}")

    # Sender side
    def transmit(self, stamp, valid, value):
        self.last_was_new = False
        if self.lost:
            return self.transmit_lost(stamp, valid, value)
        if not valid:
            return
        if not fl.crc_ok(value):
            return self.fail(f"flit at edge {stamp} has a bad CRC (zlib.crc32 {fl.crc32(value):#010x}, field {value >> fl.CRC_LSB:#010x})")
        flit = fl.Flit.decode(value)
        self.total[fl.KIND_NAMES.get(flit.kind, "reserved")] += 1
        if flit.kind == fl.KIND_INIT:
            if self.tx_state == "up":
                self.fail(f"init flit at edge {stamp} after the link came up, with no reset")
            if flit.control() & ~(1 << 30) & ~(3 << 28) or any(flit.slots):
                self.fail(f"init flit at edge {stamp} has fields other than init-seen set")
            self.tx_state = "init"
            return
        if flit.kind == fl.KIND_IDLE:
            if flit.seq or any(flit.credits) or any(flit.slots):
                self.fail(f"idle flit at edge {stamp} carries seq, credits or slots")
            if self.tx_state == "reset" and (flit.ack or flit.flag or flit.epoch):
                self.fail(f"disabled link sends an idle flit with ack {flit.ack}, flag {flit.flag}, epoch {flit.epoch} at edge {stamp}")
            if self.tx_state == "init":
                self.tx_state = "up"
            return
        if flit.kind != fl.KIND_SEQ:
            return self.fail(f"flit of reserved kind 3 at edge {stamp}")
        if self.tx_state == "reset":
            self.fail(f"sequenced flit at edge {stamp} before any init flit")
        self.tx_state = "up"
        payload = (flit.credits, tuple(flit.slots))
        if flit.seq == self.next_new & fl.SEQ_MASK:
            self.new_flit(stamp, flit, payload)
            return
        age = (self.next_new - 1 - flit.seq) & fl.SEQ_MASK
        if age >= 128 or age >= self.next_new:
            self.fail(f"sequenced flit seq {flit.seq} at edge {stamp} is neither the next new flit ({self.next_new & 0xFF}) nor in the replay window")
        elif self.history.get(flit.seq) != payload:
            self.fail(f"replayed flit seq {flit.seq} at edge {stamp} differs from its first copy")
        else:
            self.total["replayed"] += 1

    def transmit_lost(self, stamp, valid, value):
        """Check a flit of a bridge whose peer is gone, and note the last one that a DOWN link would not send."""
        if not valid:
            return
        if not fl.crc_ok(value):
            return self.fail(f"flit at edge {stamp} has a bad CRC")
        flit = fl.Flit.decode(value)
        if flit.kind == fl.KIND_INIT:
            return self.fail(f"init flit at edge {stamp} from a bridge that was not reset")
        if flit.kind == fl.KIND_IDLE and (flit.seq or any(flit.credits) or any(flit.slots)):
            return self.fail(f"idle flit at edge {stamp} carries seq, credits or slots")
        if flit.kind != fl.KIND_IDLE or flit.ack or flit.flag:
            self.live_edge = stamp

    def new_flit(self, stamp, flit, payload):
        self.last_was_new = True
        self.last_seq = flit.seq
        self.last_data_left = self.tx_unpacker.data_left
        self.history[flit.seq] = payload
        self.next_new += 1
        self.total["new"] += 1
        # Data slots of a line that started in the previous flit may all be zero
        if not any(flit.slots) and not any(flit.credits) and not self.tx_unpacker.data_left:
            self.fail(f"sequenced flit seq {flit.seq} at edge {stamp} carries no slot and no credit")
        headers = header_slots(flit.slots, self.tx_unpacker.data_left)
        self.total["slots"] += min(fl.SLOTS, min(self.tx_unpacker.data_left, fl.SLOTS)
                                   + sum(1 + (fl.DATA_SLOTS if fl.has_data(header.opcode) else 0) for header in headers))
        messages, _, problems = self.tx_unpacker.feed(flit.slots)
        for problem in problems:
            self.fail(f"flit seq {flit.seq} at edge {stamp}: {problem}")
        for header in headers:
            c = header.cls
            self.used[c] += 1
            self.total[fl.CLASS_NAMES[c]] += 1
            if self.used[c] > self.credit_in[c]:
                self.fail(f"{fl.CLASS_NAMES[c]} message op {header.opcode} sent at edge {stamp} without a credit "
                          f"({self.used[c]} sent, {self.credit_in[c]} returned)")
            self.check_header(stamp, header)
            if self.bench.probing:
                self.tx_headers.append((stamp, header))
        for message in messages:
            self.sent[message.cls].append((stamp, message))

    def check_header(self, stamp, header):
        c = header.cls
        if c in (fl.REQ, fl.SNP) and header.src != self.sender:
            self.fail(f"{fl.CLASS_NAMES[c]} header at edge {stamp} names src socket {header.src}, sent by socket {self.sender}")
        if c in (fl.REQ, fl.SNP) and header.addr & ((1 << LINE_SHIFT) - 1):
            self.fail(f"{fl.CLASS_NAMES[c]} header at edge {stamp} carries address {header.addr:#x} with offset bits")
        if c == fl.REQ and header.addr >> LINE_SHIFT and self.bench.address_map(header.addr >> LINE_SHIFT) not in (self.receiver, None):
            self.fail(f"REQ for address {header.addr:#x} at edge {stamp} goes to socket {self.receiver}, not its home")

    # Receiver side
    def receive(self, stamp, valid, value):
        if self.lost or not valid or not fl.crc_ok(value):
            return
        flit = fl.Flit.decode(value)
        if flit.kind == fl.KIND_INIT:
            self.rx_armed = True
            return
        if not self.rx_armed or flit.kind != fl.KIND_SEQ or flit.seq != self.expected & fl.SEQ_MASK:
            return
        self.expected += 1
        continuing = self.rx_unpacker.data_left > 0
        headers = header_slots(flit.slots, self.rx_unpacker.data_left)
        messages, _, _ = self.rx_unpacker.feed(flit.slots)
        messages = self.apply_edits(stamp, flit, messages, continuing)
        back = self.opposite
        for c in fl.CLASSES:
            back.credit_in[c] += flit.credits[c]
            if back.credit_in[c] - back.used[c] > LARGEST[c] and back.over_returns[c]:
                back.over_returns[c] -= 1
                back.credit_in[c] = back.used[c] + LARGEST[c]
            if back.credit_in[c] - back.used[c] > LARGEST[c]:
                back.fail(f"{fl.CLASS_NAMES[c]} credits returned to socket {back.sender} exceed {LARGEST[c]} "
                          f"({back.credit_in[c]} returned, {back.used[c]} used) at edge {stamp}")
        if self.bench.probing:
            self.rx_headers.extend((stamp, header) for header in headers)
            self.rx_messages.extend((stamp, message) for message in messages)
        for message in messages:
            queue = self.sent[message.cls]
            if not queue:
                self.fail(f"{message.describe()} accepted at edge {stamp} was never sent")
                continue
            _, first = queue.popleft()
            if not first.same_as(message):
                self.fail(f"{fl.CLASS_NAMES[message.cls]} order broken at edge {stamp}: accepted {message.describe()}, "
                          f"next sent was {first.describe()}")

    def apply_edits(self, stamp, flit, messages, continuing):
        """Drop the messages of a malformed flit and skip injected ones, as the receiver must."""
        kept = []
        originals = self.malformed.pop(flit.seq, None)
        for cls, hdr in originals or ():
            queue = self.sent[cls]
            if queue and queue[0][1].hdr == hdr:
                self.dropped.append((stamp, queue.popleft()[1]))
            else:
                self.fail(f"malformed flit seq {flit.seq}: header {hdr:#x} is not the next {fl.CLASS_NAMES[cls]} message sent")
        for position, message in enumerate(messages):
            carried_over = continuing and position == 0
            if carried_over and self.drop_next_line or not carried_over and originals is not None and fl.has_data(message.opcode):
                queue = self.sent[message.cls]
                if queue and queue[0][1].same_as(message):
                    self.dropped.append((stamp, queue.popleft()[1]))
                continue
            if not carried_over and originals is not None:
                continue
            if (message.cls, message.hdr) in self.injected:
                self.injected.remove((message.cls, message.hdr))
                continue
            kept.append(message)
        self.drop_next_line = originals is not None and self.rx_unpacker.data_left > 0
        return kept

    def check_drained(self):
        for c in fl.CLASSES:
            if self.sent[c]:
                stamp, message = self.sent[c][0]
                self.fail(f"{len(self.sent[c])} {fl.CLASS_NAMES[c]} messages never accepted, first {message.describe()} sent at edge {stamp}")
            held = self.credit_in[c] - self.used[c]
            if held != ADVERTISED[c]:
                self.fail(f"socket {self.sender} holds {held} {fl.CLASS_NAMES[c]} credits at quiescence, {ADVERTISED[c]} advertised")


class DieAgents:
    """Several caching agents of one die, each owning a share of the lines and of the transaction IDs."""

    def __init__(self, agents):
        self.agents = agents

    def owner(self, line):
        return self.agents[line % len(self.agents)]

    def receive(self, channel, msg):
        if channel == "snp_out":
            return self.owner(msg.line).receive(channel, msg)
        for agent in self.agents:
            if msg.txnid in agent.by_txnid:
                return agent.receive(channel, msg)
        raise BenchError(f"{channel} opcode {msg.op} txnid {msg.txnid} matches no outstanding request of the die")

    def local_snoop(self, op, line):
        return self.owner(line).local_snoop(op, line)

    def idle(self):
        return all(agent.idle() for agent in self.agents)

    @property
    def completed(self):
        return sum(agent.completed for agent in self.agents)


class BenchEnv(CocotbEnv):
    """Die-side environment whose handshakes also count as progress and whose failures reach the bench."""

    def __init__(self, bench, model, rng):
        super().__init__(bench.ports, bench.clk, model, rng)
        self.bench = bench
        self.tasks = []
        self.handshakes = Counter()
        self.unit_tasks = {}
        self.stopped = set()

    def _observer(self, socket, channel):
        def observe(msg):
            self.bench.progress = self.bench.edge_now()
            self.handshakes[(socket, channel, msg.op)] += 1
            for listener in self.bench.listeners:
                listener(self.bench.edge_now(), socket, channel, msg)
            if self.bench.probing:
                self.bench.events.append((self.bench.edge_now(), socket, channel, msg))
            if channel.endswith("_out"):
                self.check_fields(socket, channel, msg)
            # Give the beat to the die models even when the reference model objects, so both report
            self.guarded(socket, channel, msg, lambda: self.model.observe(socket, channel, msg))
            if channel.endswith("_out"):
                self.guarded(socket, channel, msg, lambda: self.sides[socket].receive(channel, msg))
        return observe

    def guarded(self, socket, channel, msg, action):
        try:
            action()
        except Exception as error:  # noqa: BLE001
            kind = error.kind if isinstance(error, CoherenceError) else type(error).__name__
            self.bench.fail(f"socket {socket} {channel} opcode {msg.op} txnid {msg.txnid} at edge "
                            f"{self.bench.edge_now()}: [{kind}] {error}")

    def check_fields(self, socket, channel, msg):
        unused = []
        if channel in ("req_out", "snp_out") and msg.addr & ((1 << LINE_SHIFT) - 1):
            unused.append(f"addr {msg.addr:#x} has offset bits set")
        if (channel, msg.op) in (("rsp_out", COMP_ACK), ("dat_out", WRITE_DATA)) and (msg.dbid or msg.state):
            unused.append(f"dbid {msg.dbid} and state {msg.state} must be 0")
        if (channel, msg.op) == ("dat_out", WRITE_DATA) and not msg.dirty:
            unused.append("dirty must be 1")
        if (channel, msg.op) in (("rsp_out", SNP_RESP), ("dat_out", SNP_RESP_DATA)) and msg.dbid:
            unused.append(f"dbid {msg.dbid} must be 0")
        if (channel, msg.op) == ("dat_out", COMP_DATA) and msg.dirty:
            unused.append("dirty must be 0 in CompData to a requester")
        for text in unused:
            self.bench.fail(f"socket {socket} {channel} opcode {msg.op} txnid {msg.txnid} at edge {self.bench.edge_now()}: {text}")

    def start(self):
        # Start monitors ahead of drivers so that an answer queued at a handshake goes out in the next cycle
        self.tasks.append(cocotb.start_soon(self._clock()))
        for key, unit in list(self.monitors.items()) + list(self.drivers.items()):
            self.unit_tasks[key] = cocotb.start_soon(unit.run())
            self.tasks.append(self.unit_tasks[key])

    def send(self, socket, channel, msg, on_accept=None):
        # A die in reset sends nothing
        if socket not in self.stopped:
            super().send(socket, channel, msg, on_accept)

    def stop_socket(self, socket):
        """Stop the drivers and monitors of one die, which is reset with its bridge."""
        self.stopped.add(socket)
        for key, task in self.unit_tasks.items():
            if key[0] == socket:
                task.cancel()
        for key, driver in self.drivers.items():
            if key[0] == socket:
                driver.queue.clear()
                driver.current = None
                driver.signal("valid").value = 0
        for key, monitor in self.monitors.items():
            if key[0] == socket:
                monitor.signal("ready").value = 0

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        for driver in self.drivers.values():
            driver.signal("valid").value = 0
        for monitor in self.monitors.values():
            monitor.signal("ready").value = 0


def reaches(action, targets, depth=4):
    """True when a timer's action captures, directly or through nested closures, an object in targets (by id)."""
    if depth == 0:
        return False
    if id(action) in targets or id(getattr(action, "__self__", None)) in targets:
        return True
    for cell in getattr(action, "__closure__", None) or ():
        try:
            value = cell.cell_contents
        except ValueError:
            continue
        if id(value) in targets or (callable(value) and reaches(value, targets, depth - 1)):
            return True
    return False


class World:
    """The dies of both sockets: caching agents, local homes and the reference model."""

    def __init__(self, bench, seed, agents_per_socket=1, lines_per_home=8, stall=0.3, gap=0.3,
                 home_latency=40, pass_dirty=(False, False), lines=None, filter_sets=FILTER_SETS):
        self.bench = bench
        self.rng = random.Random(seed)
        self.model = RefModel(2, bench.address_map, filter_sets)
        self.env = BenchEnv(bench, self.model, self.rng)
        self.lines = lines or {home: [home_line(home, k) for k in range(lines_per_home)] for home in SOCKETS}
        every_line = [line for home in SOCKETS for line in self.lines[home]]
        self.homes = {}
        self.dies = {}
        share = (TXNIDS - 1) // agents_per_socket
        for socket in SOCKETS:
            memory = {line: self.rng.getrandbits(512) for line in self.lines[socket]}
            for line, value in memory.items():
                self.model.preload(line, value)
            home = LocalHome(self.env, socket, self.model, self.rng, home_latency, pass_dirty[socket], memory)
            agents = []
            for index in range(agents_per_socket):
                owned = [line for line in every_line if line % agents_per_socket == index]
                agents.append(CachingAgent(self.env, socket, self.model, self.rng, bench.address_map, home, owned,
                                           txnids=(index * share, (index + 1) * share)))
            self.homes[socket] = home
            self.dies[socket] = DieAgents(agents)
            self.env.attach(socket, self.dies[socket], home)
        self.set_pressure(stall, gap)
        self.env.start()

    def set_pressure(self, stall, gap):
        for monitor in self.env.monitors.values():
            monitor.stall = stall
        for driver in self.env.drivers.values():
            driver.gap = gap

    def agent(self, socket, line):
        return self.dies[socket].owner(line)

    def idle(self):
        stopped = self.env.stopped
        return (all(die.idle() for socket, die in self.dies.items() if socket not in stopped)
                and all(home.idle() for socket, home in self.homes.items() if socket not in stopped)
                and not self.env.timers
                and not any(driver.busy for key, driver in self.env.drivers.items() if key[0] not in stopped))

    def reset_die(self, socket):
        """Reset one die with its bridge: its agents and home stop, and the model forgets what they held.

        The die's open reads move to the model's orphan reads, so that a peer home can still present
        each of them once to its local home. Returns the lines whose only up-to-date copy was in that
        die, which the reset loses.
        """
        self.env.stop_socket(socket)
        gone = {id(agent) for agent in self.dies[socket].agents} | {id(self.homes[socket])}
        self.env.timers = [timer for timer in self.env.timers if not reaches(timer[1], gone)]
        return self.model.reset_socket(socket)

    def settle_lost(self, lost_lines=(), homes=None):
        """Take memory as the golden value of every line that a lost link or a reset die may have lost.

        Lines homed in `homes` (by default every socket with a lost link), and lines whose only copy
        was in a reset die, have no defined value after the loss, so quiescence then checks only the
        other lines.
        """
        model = self.model
        lost_homes = {socket for pair in model.lost for socket in pair} if homes is None else set(homes)
        for line in model.golden:
            if line in lost_lines or model.home_of(line) in lost_homes:
                model.golden[line] = model.memory.get(line, 0)

    def completed(self):
        return sum(die.completed for die in self.dies.values())

    def describe(self):
        lines = []
        for socket in SOCKETS:
            for agent in self.dies[socket].agents:
                if not agent.idle():
                    pending = {f"{line:#x}": op for line, op in agent.pending.items()}
                    lines.append(f"socket {socket} agent pending {pending} snooping {[hex(x) for x in agent.snooping]}")
            home = self.homes[socket]
            if not home.idle():
                lines.append(f"home {socket}: active {[hex(x) for x in home.active]} snoops {list(home.snoops)} "
                             f"grants {home.grants} writebacks {home.cab_writebacks}")
        model = self.model
        for name in ("requests", "acks", "die_snoops", "cab_requests", "cab_acks", "home_snoops"):
            table = getattr(model, name)
            if table:
                lines.append(f"model {name}: {len(table)} open, first {next(iter(table.items()))}")
        for (socket, channel), driver in self.env.drivers.items():
            if driver.busy:
                lines.append(f"socket {socket} {channel} driver holds {len(driver.queue) + (driver.current is not None)} beats")
        return "; ".join(lines) or "nothing open"

    def stop(self):
        self.env.stop()


class Bench:
    """Two bridge instances joined by the PHY model, with APB, reset and link checks."""

    def __init__(self, dut, half_delay=4, ranges=HOME_RANGES):
        self.dut = dut
        self.clk = dut.clk
        self.log = dut._log
        self.ports = {socket: Ports(dut, f"s{socket}_") for socket in SOCKETS}
        self.ranges = tuple(ranges)
        self.address_map = AddressMap(self.ranges)
        self.errors = []
        self.probing = False
        self.events = []
        # Called as listener(edge, socket, channel, msg) at every die handshake
        self.listeners = []
        self.watches = [LinkWatch(self, 0, 1, half_delay), LinkWatch(self, 1, 0, half_delay)]
        self.watches[0].opposite = self.watches[1]
        self.watches[1].opposite = self.watches[0]
        self.watch = {(watch.sender, watch.receiver): watch for watch in self.watches}
        self.half_delay = half_delay
        self.in_reset = {socket: True for socket in SOCKETS}
        self.release_edge = {socket: None for socket in SOCKETS}
        self.ready_rise = {}
        self.progress = 0
        self.watchdog = 4000
        self.world = None
        self.clock_start = 0
        self.apb = {}

    # Report
    def info(self, text):
        self.log.info(f"[edge {self.edge_now()}] {text}")

    def fail(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def check(self, what):
        if self.errors:
            raise BenchError(f"{what}: {len(self.errors)} failures, first: {self.errors[0]}")

    def edge_now(self):
        return round((get_sim_time(unit="ps") - self.clock_start - PERIOD_PS // 2) / PERIOD_PS) + 1

    # Start
    async def start(self):
        ports = self.ports
        for socket in SOCKETS:
            ports[socket].rst_n.value = 1
            ports[socket].phy_rx_valid.value = 0
            ports[socket].phy_rx_flit.value = 0
            for name in DIE_READY:
                getattr(ports[socket], f"die_{name}_valid").value = 0
            for name in DIE_VALID:
                getattr(ports[socket], f"die_{name}_ready").value = 0
            self.apb[socket] = Apb(self, socket)
        self.clk.value = 0
        # Drop both resets after time 0 and before the first clock edge. Verilator resets an
        # asynchronous flop only on the falling edge, and assertions run from the start.
        await Timer(1, unit="ns")
        for socket in SOCKETS:
            ports[socket].rst_n.value = 0
        await Timer(1, unit="ns")
        self.clock_start = get_sim_time(unit="ps")
        cocotb.start_soon(Clock(self.clk, PERIOD_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(self.loop())
        await RisingEdge(self.clk)

    def set_delay(self, half_delay):
        self.half_delay = half_delay
        for watch in self.watches:
            watch.channel.set_delay(half_delay)

    def assert_reset(self, socket):
        self.ports[socket].rst_n.value = 0
        self.in_reset[socket] = True
        self.release_edge[socket] = None
        for watch in self.watches:
            watch.reset()

    def release(self, socket):
        self.ports[socket].rst_n.value = 1
        self.in_reset[socket] = False
        self.release_edge[socket] = self.edge_now()
        self.ready_rise[socket] = {}

    def reset_alone(self, socket):
        """Reset one bridge and its die while the rest keeps running.

        The flits of that bridge are checked from reset again. Its peers' flits to it are checked
        for form only, because the peers go on as if the link were up until they take it DOWN.
        Returns the lines that the die reset loses.
        """
        self.ports[socket].rst_n.value = 0
        self.in_reset[socket] = True
        self.release_edge[socket] = None
        for watch in self.watches:
            if watch.sender == socket:
                watch.reset()
            elif watch.receiver == socket:
                watch.lost = True
        if self.world is None:
            return set()
        return self.world.reset_die(socket)

    def lose_link(self, first, second):
        """Stop the exact checks of the link between two sockets, which a fault is about to take DOWN."""
        for watch in self.watches:
            if {watch.sender, watch.receiver} == {first, second}:
                watch.lost = True
        if self.world is not None:
            self.world.model.link_down(first, second)

    # Per-cycle work
    async def loop(self):
        while True:
            await RisingEdge(self.clk)
            stamp = self.edge_now() + 1
            presented = []
            for watch in self.watches:
                valid, value = watch.channel.pop(stamp)
                rx = self.ports[watch.receiver]
                rx.phy_rx_valid.value = valid
                if valid:
                    rx.phy_rx_flit.value = value
                presented.append((valid, value))
            await ReadOnly()
            sent = []
            for socket in SOCKETS:
                tx = self.ports[socket]
                valid = int(tx.phy_tx_valid.value)
                sent.append((valid, int(tx.phy_tx_flit.value) if valid else 0))
                self.check_reset(socket, stamp, valid)
                if self.probing:
                    self.probe(socket, stamp)
            for watch in self.watches:
                valid, value = sent[watch.sender]
                watch.transmit(stamp, valid, value)
                watch.channel.push(stamp, valid, value)
            for watch, (valid, value) in zip(self.watches, presented):
                watch.receive(stamp, valid, value)
            self.check_watchdog(stamp)

    def check_reset(self, socket, stamp, tx_valid):
        ports = self.ports[socket]
        release = self.release_edge[socket]
        if self.in_reset[socket] or stamp <= release + 2:
            if tx_valid:
                self.fail(f"socket {socket} phy_tx_valid high at edge {stamp} while in reset (released after edge {release})")
            for name in DIE_READY:
                if int(getattr(ports, f"die_{name}_ready").value):
                    self.fail(f"socket {socket} die_{name}_ready high at edge {stamp} while in reset (released after edge {release})")
            return
        if stamp >= release + 4 and not tx_valid:
            self.fail(f"socket {socket} phy_tx_valid low at edge {stamp}, {stamp - release} edges after reset release")
        rise = self.ready_rise[socket]
        if len(rise) < len(DIE_READY):
            for name in DIE_READY:
                if name not in rise and int(getattr(ports, f"die_{name}_ready").value):
                    rise[name] = stamp - release

    def probe(self, socket, stamp):
        ports = self.ports[socket]
        for name in DIE_VALID:
            if int(getattr(ports, f"die_{name}_valid").value):
                fields = {"opcode": int(getattr(ports, f"die_{name}_opcode").value),
                          "txnid": int(getattr(ports, f"die_{name}_txnid").value)}
                if name in ("req_out", "snp_out"):
                    fields["addr"] = int(getattr(ports, f"die_{name}_addr").value)
                self.events.append((stamp, socket, name + "_valid", fields))

    def check_watchdog(self, stamp):
        world = self.world
        if world is None or self.errors:
            return
        if world.idle():
            self.progress = stamp
            return
        if stamp - self.progress > self.watchdog:
            self.fail(f"watchdog: no die handshake for {self.watchdog} edges with work open: {world.describe()}")

    # Waiting
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clk)
            self.check("checks failed while running")

    async def wait_until(self, predicate, limit, what):
        start = self.edge_now()
        while not predicate():
            if self.edge_now() - start > limit:
                detail = self.world.describe() if self.world else ""
                self.fail(f"timed out after {limit} edges waiting for {what}. Open: {detail}")
            await RisingEdge(self.clk)
            self.check(f"waiting for {what}")
        return self.edge_now() - start

    # Bring-up
    async def program(self, socket, enable=True):
        apb = self.apb[socket]
        await apb.write(CSR["CSR_SOCKET"], socket)
        for index, (base, limit, home) in enumerate(self.ranges):
            offset = CSR["CSR_RANGE_BASE"] + CSR["CSR_RANGE_STRIDE"] * index
            await apb.write(offset + CSR["RANGE_BASE_LO"], base & 0xFFFF_FFC0)
            await apb.write(offset + CSR["RANGE_BASE_HI"], (base >> 32) & 0xFFFF)
            await apb.write(offset + CSR["RANGE_LIMIT_LO"], limit & 0xFFFF_FFC0)
            await apb.write(offset + CSR["RANGE_LIMIT_HI"], ((limit >> 32) & 0xFFFF) | (home << CSR["RANGE_HOME_LSB"])
                            | (1 << CSR["RANGE_VALID_BIT"]))
        seen = await apb.read(CSR["CSR_SOCKET"])
        if seen & 3 != socket:
            self.fail(f"socket {socket} SOCKET reads {seen:#x} after writing {socket}")
        if enable:
            await apb.write(CSR["CSR_LINK_CTRL"], 1)

    async def link_status(self, socket):
        return await self.apb[socket].read(CSR["CSR_LINK_STATUS"])

    async def wait_link_up(self, limit=3000):
        start = self.edge_now()
        while True:
            status = [await self.link_status(socket) for socket in SOCKETS]
            if all(value & 1 for value in status):
                return self.edge_now() - start
            if any(value & 2 for value in status):
                self.fail(f"link went DOWN during bring-up, LINK_STATUS {[hex(value) for value in status]}")
            if self.edge_now() - start > limit:
                self.fail(f"link not up after {limit} edges, LINK_STATUS {[hex(value) for value in status]}")
            self.check("link bring-up")
            await self.cycles(8)

    async def bring_up(self, world_options=None, seed=1, settle=None):
        """Reset both bridges, program them, form the link and attach a fresh die world."""
        await self.system_reset(seed=seed, world_options=world_options)
        for socket in SOCKETS:
            status = await self.link_status(socket)
            if status:
                self.fail(f"socket {socket} LINK_STATUS {status:#x} before LINK_CTRL is set, expected 0")
        self.info("programming SOCKET, range table and LINK_CTRL on both sockets")
        await self.program_both()
        took = await self.wait_link_up()
        self.info(f"link up on both sockets {took} edges after programming")
        # Let the 19 flits of credit advertisement pass before traffic
        await self.cycles(settle if settle is not None else 4 * self.half_delay + 60)

    async def program_both(self):
        tasks = [cocotb.start_soon(self.program(socket)) for socket in SOCKETS]
        for task in tasks:
            await task
        self.address_map.load()
        self.check("programming")

    async def system_reset(self, seed=1, world_options=None, hold=8, stagger=0, first=0):
        """Reset both bridges and both dies together, as one system event."""
        if self.world is not None:
            self.world.stop()
            self.world = None
        for socket in SOCKETS:
            self.apb[socket].idle()
            self.apb[socket].busy = False
            self.assert_reset(socket)
        self.address_map.clear()
        await self.cycles(hold)
        self.world = World(self, seed, **(world_options or {}))
        self.progress = self.edge_now()
        self.release(first)
        if stagger:
            await self.cycles(stagger)
        self.release(1 - first)
        await self.cycles(2)

    # Credit holds at the PHY
    def hold_credits(self, sender, cls):
        """Keep in the PHY model every credit of one class that socket sender returns to its peer."""
        self.watches[sender].channel.hold_credits(cls)

    async def give_credits(self, sender, cls, count=None, kick=None, limit=2000):
        """Pass count banked credits on (all of them, ending the hold, when None).

        Credits ride only on sequenced flits, so kick() is called to make the sender transmit
        whenever none has gone by for a loop time.
        """
        channel = self.watches[sender].channel
        channel.release_credits(cls, count)
        owed = lambda: channel.allowance[cls] if count is not None else channel.bank[cls]  # noqa: E731
        start = last = self.edge_now()
        while owed():
            await self.cycles(1)
            if self.edge_now() - start > limit:
                self.fail(f"banked {fl.CLASS_NAMES[cls]} credits of socket {sender} not passed on after {limit} edges")
                self.check("credit release")
            if owed() and self.edge_now() - last > 2 * self.half_delay + 10 and kick is not None:
                await kick()
                last = self.edge_now()

    async def wait_filter_cleared(self):
        """Wait until both filters have cleared their sets, FILTER_SETS / 4 edges after the internal reset ends."""
        end = max(self.release_edge[socket] for socket in SOCKETS) + 2 + FILTER_CLEAR_EDGES
        if self.edge_now() <= end:
            self.info(f"waiting for the filter clearing window to end at edge {end}")
            await self.cycles(end + 1 - self.edge_now())

    async def error_status(self, socket):
        return await self.apb[socket].read(CSR["CSR_ERR_STATUS"])

    async def expect_no_errors(self):
        for socket in SOCKETS:
            status = await self.error_status(socket)
            if status:
                kind = await self.apb[socket].read(CSR["CSR_ERR_KIND"])
                address = await self.apb[socket].read(CSR["CSR_ERR_ADDR_LO"])
                self.fail(f"socket {socket} ERR_STATUS {status:#x} after clean traffic (ERR_KIND {kind:#x}, ERR_ADDR_LO {address:#x})")
            link = await self.link_status(socket)
            if link & 0xB != 1:
                self.fail(f"socket {socket} LINK_STATUS {link:#x} after clean traffic: expected up, not down, no replay wait")

    # Die operations
    async def operate(self, socket, name, line, limit=3000):
        agent = self.world.agent(socket, line)
        if not agent.operate(name, line):
            self.fail(f"socket {socket} cannot {name} line {line:#x} in state {agent.state.get(line, 0)}")
            self.check(name)
        await self.wait_until(lambda: not agent.busy(line), limit, f"socket {socket} {name} of line {line:#x}")
        return agent

    async def drain(self, limit=20000):
        world = self.world
        await self.wait_until(lambda: world.idle() and not any(watch.outstanding() for watch in self.watches),
                              limit, "traffic to drain")
        # Let the last credit returns and acks cross the link
        await self.cycles(4 * self.half_delay + 80)
        await self.wait_until(world.idle, limit, "traffic to drain")
        try:
            world.model.check_quiescent()
        except CoherenceError as error:
            self.fail(f"quiescence: [{error.kind}] {error}")
        for watch in self.watches:
            watch.check_drained()
        self.check("drained")

    def state_of(self, socket, line):
        return self.world.agent(socket, line).state.get(line, 0)

    def expect_state(self, socket, line, allowed):
        names = "ISEM"
        seen = self.state_of(socket, line)
        if seen not in allowed:
            self.fail(f"socket {socket} holds line {line:#x} in {names[seen]}, expected {'/'.join(names[s] for s in allowed)}")


# First cycles after a reset
READY_BOUND = 4
COUNTER_DECODE = CSR["CSR_CNT_BASE"] + 4 * (4 * CSR["CNT_DECODE"] + 0)
COUNTER_PROTOCOL = CSR["CSR_CNT_BASE"] + 4 * (4 * CSR["CNT_PROTOCOL"] + 0)
ALL_ERRORS = 0x7FE
REPLAY_LIMIT_RESET = 8

# Back-to-back register writes from the reset window on: (register, value written, value read back).
# The first has its access cycle in reset and must complete at the first edge out of reset.
APB_WRITES = (("CSR_REPLAY_LIMIT", 0x33, 0x33), ("CSR_IRQ_ENABLE", 0xFFFF_FFFF, ALL_ERRORS),
              ("CSR_REPLAY_TIMER", 0x777, 0x777))
APB_SETUP_EDGE = -2
APB_FIRST_EDGE = 3


class ResetProbe:
    """Drives one bridge's die ports and APB straight from the testbench across its reset release.

    Each die input offers one beat from inside reset, so the transfer happens in the first cycle
    in which ready is high: a ReadShared (a DECODE_MISS, as the range table is at its reset value),
    a SnpShared from the local home, and a Comp and a CompData that no entry expects. Three APB
    writes follow each other from inside reset, each access cycle held until apb_pready is high.
    """

    def __init__(self, bench, socket, read_line, snoop_line, stray=True):
        self.bench = bench
        self.socket = socket
        self.ports = bench.ports[socket]
        self.read_line = read_line
        self.snoop_line = snoop_line
        self.stray = stray
        self.offers = {
            "req_in": [Msg(READ_SHARED, addr=self.read_line << LINE_SHIFT, txnid=7)],
            "snp_in": [Msg(SNP_SHARED, addr=self.snoop_line << LINE_SHIFT, txnid=9)],
            "rsp_in": [Msg(COMP, txnid=3, dbid=0, state=I)] if stray else [],
            "dat_in": [Msg(COMP_DATA, txnid=4, dbid=5, state=1, data=0x1234)] if stray else [],
        }
        self.accepted = {name: [] for name in self.offers}
        self.ready_first = {}
        self.beats = []
        self.release = None
        self.apb_queue = list(APB_WRITES)
        self.apb_access = False
        self.apb_done = []

    def field(self, channel, name):
        return getattr(self.ports, f"die_{channel}_{name}")

    def present(self, channel):
        queue = self.offers[channel]
        if not queue:
            self.field(channel, "valid").value = 0
            return
        msg = queue[0]
        for name in FIELDS[channel.split("_")[0]]:
            self.field(channel, name).value = msg.op if name == "opcode" else getattr(msg, name)
        self.field(channel, "valid").value = 1

    def start(self):
        for channel in self.offers:
            self.present(channel)
        for channel in ("req_out", "snp_out", "rsp_out", "dat_out"):
            self.field(channel, "ready").value = 1

    def apb_drive(self, offset):
        """APB inputs for the edge `offset` edges after release: the queued writes back to back."""
        ports = self.ports
        if offset is None or offset < APB_SETUP_EDGE or not self.apb_queue:
            self.bench.apb[self.socket].idle()
            return
        register, value, _ = self.apb_queue[0]
        ports.apb_psel.value = 1
        ports.apb_penable.value = int(self.apb_access)
        ports.apb_pwrite.value = 1
        ports.apb_paddr.value = CSR[register]
        ports.apb_pwdata.value = value

    def apb_sample(self, offset, in_reset):
        """Follow the APB phases at one edge and check that nothing completes in reset."""
        ready = int(self.ports.apb_pready.value)
        if ready and in_reset:
            when = "before release" if offset is None else f"{offset} edges after release"
            self.bench.fail(f"socket {self.socket} apb_pready high {when}, while in reset")
        if not self.apb_access:
            self.apb_access = bool(int(self.ports.apb_psel.value))
        elif ready:
            self.apb_done.append((offset, self.apb_queue.pop(0)))
            self.apb_access = False

    def sample(self, stamp):
        """Look at one edge: transfers on the inputs, beats on the outputs, and the reset-window rule."""
        offset = stamp - self.release if self.release is not None else None
        in_reset = offset is None or offset <= 2
        self.apb_sample(offset, in_reset)
        fired = []
        for channel in self.offers:
            ready = int(self.field(channel, "ready").value)
            if ready and channel not in self.ready_first and offset is not None:
                self.ready_first[channel] = offset
            if ready and in_reset:
                self.bench.fail(f"socket {self.socket} die_{channel}_ready high at edge {stamp}, "
                                f"{offset} edges after release, while in reset")
            if ready and int(self.field(channel, "valid").value):
                fired.append(channel)
                self.accepted[channel].append((offset, self.offers[channel][0]))
        for channel in ("req_out", "snp_out", "rsp_out", "dat_out"):
            if int(self.field(channel, "valid").value):
                if in_reset:
                    self.bench.fail(f"socket {self.socket} die_{channel}_valid high at edge {stamp}, "
                                    f"{offset} edges after release, while in reset")
                values = {name: int(self.field(channel, name).value) for name in FIELDS[channel.split("_")[0]]}
                self.beats.append((offset, channel, Msg(values.pop("opcode"), **values)))
        return fired

    def advance(self, fired):
        for channel in fired:
            self.offers[channel].pop(0)
            self.present(channel)
        # Acknowledge the decode-error CompData, as a requester does
        for offset, channel, msg in self.beats:
            if channel == "dat_out" and msg.op == COMP_DATA and not getattr(msg, "acked", False):
                msg.acked = True
                self.offers["rsp_in"].append(Msg(COMP_ACK, txnid=msg.dbid))
                if len(self.offers["rsp_in"]) == 1:
                    self.present("rsp_in")

    def finish(self):
        for channel in self.offers:
            self.field(channel, "valid").value = 0
        for channel in ("req_out", "snp_out", "rsp_out", "dat_out"):
            self.field(channel, "ready").value = 0
        self.bench.apb[self.socket].idle()

    def judge(self):
        """Check the first-cycle transfers and the answers; the APB and error registers follow in check_registers."""
        bench = self.bench
        name = f"socket {self.socket} after reset"
        for channel in self.offers:
            rise = self.ready_first.get(channel)
            if rise is None or rise > READY_BOUND:
                bench.fail(f"{name}: die_{channel}_ready first high {rise} edges after release, bound {READY_BOUND}")
            if channel in ("rsp_in", "dat_in") and not self.stray:
                continue
            first = self.accepted[channel][0][0] if self.accepted[channel] else None
            if first is None or first != rise:
                bench.fail(f"{name}: die_{channel} beat offered from reset taken {first} edges after release, "
                           f"ready first high at {rise}")
        bench.info(f"{name}: ready first high (edges after release) {self.ready_first}")
        completions = [(offset, msg) for offset, channel, msg in self.beats if channel == "dat_out"]
        if len(completions) != 1:
            bench.fail(f"{name}: expected one CompData on dat_out for the ReadShared, saw {completions}")
        else:
            msg = completions[0][1]
            if (msg.op, msg.txnid, msg.err, msg.dbid, msg.state, msg.data) != (COMP_DATA, 7, 1, ERR_DBID, I, 0):
                bench.fail(f"{name}: ReadShared with the range table at reset: expected CompData txnid 7, err 1, "
                           f"dbid {ERR_DBID}, state I, zero data, saw {msg}")
        answers = [(offset, msg) for offset, channel, msg in self.beats if channel == "rsp_out"]
        if len(answers) != 1:
            bench.fail(f"{name}: expected one SnpResp on rsp_out for the snoop, saw {answers}")
        else:
            msg = answers[0][1]
            if (msg.op, msg.txnid, msg.state, msg.err) != (SNP_RESP, 9, I, 0):
                bench.fail(f"{name}: SnpShared during the filter clearing: expected SnpResp I txnid 9 without "
                           f"error, saw {msg}")
        others = [(offset, channel, msg) for offset, channel, msg in self.beats if channel in ("req_out", "snp_out")]
        if others:
            bench.fail(f"{name}: unexpected die beats {others}")
        acks = [msg for _, msg in self.accepted["rsp_in"] if msg.op == COMP_ACK]
        if len(acks) != 1:
            bench.fail(f"{name}: the CompAck with txnid {ERR_DBID} was not taken")

    async def check_registers(self):
        """The writes held in reset completed after it and took effect; the beats were logged."""
        bench = self.bench
        apb = bench.apb[self.socket]
        name = f"socket {self.socket} after reset"
        first = self.apb_done[0][0] if self.apb_done else None
        bench.info(f"{name}: APB writes completed at edges {[offset for offset, _ in self.apb_done]} after release")
        if len(self.apb_done) != len(APB_WRITES):
            bench.fail(f"{name}: {len(self.apb_done)} of {len(APB_WRITES)} APB writes completed")
        if first != APB_FIRST_EDGE:
            bench.fail(f"{name}: APB write held from reset completed {first} edges after release, "
                       f"expected {APB_FIRST_EDGE}")
        for register, _, value in APB_WRITES:
            seen = await apb.read(CSR[register])
            if seen != value:
                bench.fail(f"{name}: {register[4:]} reads {seen:#x}, expected {value:#x}")
        await apb.write(CSR["CSR_IRQ_ENABLE"], 0)
        await apb.write(CSR["CSR_REPLAY_LIMIT"], REPLAY_LIMIT_RESET)
        status = await apb.read(CSR["CSR_ERR_STATUS"])
        wanted = (1 << CSR["ERR_DECODE_MISS"]) | (int(self.stray) << CSR["ERR_PROTOCOL"])
        if status != wanted:
            bench.fail(f"{name}: ERR_STATUS {status:#x} after the first-cycle beats, expected {wanted:#x} "
                       f"(DECODE_MISS for the ReadShared, PROTOCOL for the Comp and CompData)")
        decode = await apb.read(COUNTER_DECODE)
        protocol = await apb.read(COUNTER_PROTOCOL)
        if (decode, protocol) != (1, 2 * int(self.stray)):
            bench.fail(f"{name}: DECODE and PROTOCOL counters {decode}, {protocol}, expected 1 and {2 * int(self.stray)}")
        bench.info(f"{name}: registers checked, ERR_STATUS {status:#x}, counters DECODE {decode} PROTOCOL {protocol}")
        await apb.write(CSR["CSR_ERR_STATUS"], ALL_ERRORS)
        await apb.write(CSR["CSR_IRQ_STATUS"], ALL_ERRORS)
        await apb.write(COUNTER_DECODE, 0)


async def reset_and_probe(bench, sockets, hold=8, home_line=home_line, stray=True, check=True):
    """Hold the sockets in reset for `hold` edges, release them and probe each port from reset on.

    The sockets must already be in reset, with nothing of the testbench driving their die ports.
    home_line(home, index) names the lines that the probes read and snoop. Without stray, the
    RSP and DAT inputs get no beat that no entry expects. Without check, failures stay in
    bench.errors for the caller to raise.
    """
    probes = [ResetProbe(bench, socket, home_line((socket + 1) % len(bench.ports), 5), home_line(socket, 5), stray)
              for socket in sockets]
    for probe in probes:
        probe.start()
    start = bench.edge_now()
    release = start + hold
    while True:
        edge = bench.edge_now()
        if edge == release:
            for probe in probes:
                bench.release(probe.socket)
                probe.release = edge
        for probe in probes:
            probe.apb_drive(edge + 1 - release)
        await ReadOnly()
        stamp = edge + 1
        fired = [probe.sample(stamp) for probe in probes]
        await RisingEdge(bench.clk)
        for probe, channels in zip(probes, fired):
            probe.advance(channels)
        if edge > release + 40 and all(not any(probe.offers.values()) for probe in probes):
            break
        if edge > release + 400:
            bench.fail(f"first-cycle beats of sockets {sockets} not all taken 400 edges after release")
            break
    for probe in probes:
        probe.finish()
        probe.judge()
    for probe in probes:
        await probe.check_registers()
    if check:
        bench.check("first-cycle accesses")


# Completions after a lost link
class LossOutcome:
    """Watches one surviving socket's die while a link is lost: which completions must carry the error flag.

    From strict_from on, every request for which fails(line) holds (every one by default) must
    complete with err = 1. Home snoops of the pinned lines, which the lost socket holds, taken after
    strict_from and before strict_until (the link seen DOWN) must be answered SnpResp I with err = 1.
    Other home snoops of the lines in held after strict_from must be answered I, as the lost socket
    counts as having answered I (2S only, where it is the only remote holder).
    """

    def __init__(self, bench, socket, pinned, fails=None, held=()):
        self.bench = bench
        self.socket = socket
        self.pinned = set(pinned)
        self.fails = fails or (lambda line: True)
        self.held = set(held)
        self.requests = {}
        self.snoops = {}
        self.strict_from = None
        self.strict_until = None
        self.counts = {"requests": 0, "errors": 0, "pinned": 0, "pinned_errors": 0, "other_snoops": 0,
                       "other_snoop_errors": 0}
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket != self.socket:
            return
        strict = self.strict_from is not None and edge > self.strict_from
        if channel == "req_in":
            self.requests[msg.txnid] = (edge, strict and self.fails(msg.line), msg)
        elif (channel, msg.op) in (("dat_out", COMP_DATA), ("rsp_out", COMP)) and msg.txnid in self.requests:
            accepted, must_fail, request = self.requests.pop(msg.txnid)
            if must_fail:
                self.counts["requests"] += 1
                self.counts["errors"] += msg.err
                if not msg.err:
                    self.bench.fail(f"socket {socket} request op {request.op} line {request.line:#x} accepted at edge "
                                    f"{accepted}, after the link was lost, completed at edge {edge} without error")
        elif channel == "snp_in":
            pinned = msg.line in self.pinned and self.strict_from is not None and self.strict_until is None
            self.snoops[msg.txnid] = (edge, pinned, msg)
        elif (channel, msg.op) in (("rsp_out", SNP_RESP), ("dat_out", SNP_RESP_DATA)) and msg.txnid in self.snoops:
            accepted, pinned, snoop = self.snoops.pop(msg.txnid)
            if pinned:
                self.counts["pinned"] += 1
                self.counts["pinned_errors"] += msg.err
                if not msg.err or msg.state != I or msg.op != SNP_RESP:
                    self.bench.fail(f"socket {socket} home snoop op {snoop.op} of line {snoop.line:#x}, which the lost "
                                    f"socket holds, taken at edge {accepted} while the link waited: answered op {msg.op} "
                                    f"state {msg.state} err {msg.err} at edge {edge}, expected SnpResp I with err 1")
            elif self.strict_from is not None and accepted > self.strict_from and snoop.line in self.held:
                self.counts["other_snoops"] += 1
                self.counts["other_snoop_errors"] += msg.err
                if msg.state != I:
                    self.bench.fail(f"socket {socket} home snoop of line {snoop.line:#x} after the link was lost answered "
                                    f"op {msg.op} state {msg.state}: the lost socket counts as having answered I")

    def stop(self):
        self.bench.listeners.remove(self.observe)
