# Maunder-CCB die-side agents

from collections import defaultdict, deque
from dataclasses import dataclass

from .refmodel import (CLEAN_UNIQUE, COMP, COMP_ACK, COMP_DATA, EVICT, READ_SHARED, READ_UNIQUE, REQ_NAMES,
                       SNP_RESP, SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, WRITE_BACK, WRITE_DATA,
                       LINE_SHIFT, CoherenceError, E, I, M, S, Msg)

FIELDS = {
    "req": ("opcode", "addr", "txnid"),
    "snp": ("opcode", "addr", "txnid"),
    "rsp": ("opcode", "txnid", "dbid", "state", "err"),
    "dat": ("opcode", "txnid", "dbid", "state", "dirty", "err", "data"),
}
CHANNELS = [f"{kind}_{way}" for kind in FIELDS for way in ("in", "out")]
TXNIDS = 1 << 10


def new_id(used, start, low=0, high=TXNIDS - 1):
    """Return a free ID in [low, high) at or after start, skipping the decode-error dbid by default."""
    span = high - low
    for offset in range(span):
        candidate = low + (start - low + offset) % span
        if candidate not in used:
            return candidate
    raise RuntimeError("no free transaction ID")


class CachingAgent:
    """One die's caching agent: a MESI cache per line, one request per line at a time."""

    def __init__(self, env, socket, model, rng, home_of, home, lines, txnids=(0, TXNIDS - 1)):
        self.env = env
        self.socket = socket
        self.model = model
        self.rng = rng
        self.home_of = home_of
        self.home = home
        self.lines = list(lines)
        self.state = {}
        self.data = {}
        self.pending = {}
        self.by_txnid = {}
        self.snooping = set()
        self.writebacks = {}
        self.given = set()
        self.given_first = set()
        self.txnids = txnids
        self.offsets = False
        self.snoop_delay = 0
        self.clean_without_data = False
        self.next_txnid = txnids[0]
        self.completed = 0

    # Issue side
    def busy(self, line):
        return line in self.pending or line in self.snooping

    def idle(self):
        return not self.pending and not self.snooping

    def random_step(self):
        """Issue one random legal operation on a random idle line, if one is free."""
        line = self.rng.choice(self.lines)
        if self.busy(line):
            return
        state = self.state.get(line, I)
        choices = {I: ["read_shared", "read_unique"],
                   S: ["clean_unique", "evict", "read_unique"],
                   E: ["store", "evict", "store"],
                   M: ["store", "write_back", "store"]}[state]
        self.operate(self.rng.choice(choices), line)

    def operate(self, name, line):
        if name == "store":
            return self.store(line)
        op = {"read_shared": READ_SHARED, "read_unique": READ_UNIQUE, "clean_unique": CLEAN_UNIQUE,
              "write_back": WRITE_BACK, "evict": EVICT}[name]
        return self.request(op, line)

    def store(self, line):
        if self.busy(line) or self.state.get(line, I) not in (E, M):
            return False
        value = self.rng.getrandbits(512)
        self.model.store(self.socket, line, value)
        self.state[line] = M
        self.data[line] = value
        return True

    def request(self, op, line, to_bridge=False):
        """Issue a request; to_bridge sends it to the bridge even for a line this socket homes."""
        if self.busy(line):
            return False
        if self.home_of(line) == self.socket and not to_bridge:
            self.pending[line] = op
            data = self.data.get(line, 0)
            if op in (WRITE_BACK, EVICT):
                self._set_local(line, I)
            self.home.core_request(op, line, data, self)
            return True
        txnid = new_id(self.by_txnid, self.next_txnid, *self.txnids)
        self.next_txnid = txnid + 1
        self.pending[line] = op
        self.by_txnid[txnid] = line
        # Random offset bits test that the bridge ignores address bits [5:0]
        offset = self.rng.getrandbits(LINE_SHIFT) if self.offsets else 0
        msg = Msg(op, addr=(line << LINE_SHIFT) | offset, txnid=txnid)
        if op == WRITE_BACK:
            data = self.data.get(line, 0)
            self.state[line] = I
            self.writebacks[line] = data
            self.env.send(self.socket, "req_in", msg, lambda: self._write_data(line, txnid, data))
        else:
            if op == EVICT:
                self.state[line] = I
            self.env.send(self.socket, "req_in", msg)
        return True

    # Bridge responses and snoops
    def receive(self, channel, msg):
        if channel == "snp_out":
            return self._remote_snoop(msg)
        line = self.by_txnid.pop(msg.txnid)
        op = self.pending.pop(line)
        self.completed += 1
        if channel == "dat_out":
            self.state[line] = I if msg.err else msg.state
            self.data[line] = msg.data
            self.env.send(self.socket, "rsp_in", Msg(COMP_ACK, txnid=msg.dbid))
        elif op in (WRITE_BACK, EVICT):
            self.writebacks.pop(line, None)
            self.given.discard(line)
            self.given_first.discard(line)
        else:
            raise AssertionError(f"socket {self.socket} read of line {line:#x} answered with Comp")

    def _write_data(self, line, txnid, data):
        # Clear dirty when a snoop answer already carried the data (mesh rule 6)
        dirty = 0 if line in self.given_first else 1
        self.env.send(self.socket, "dat_in", Msg(WRITE_DATA, txnid=txnid, dirty=dirty, data=data))

    def _remote_snoop(self, msg):
        line = msg.line
        held = self.state.get(line, I)
        kept = S if msg.op == SNP_SHARED and held != I else I
        self.state[line] = kept
        # Until its Comp arrives a WriteBack's data answers the first snoop that reaches the die,
        # whether or not the WriteBack has been offered on die_req_in
        if line in self.writebacks and line not in self.given:
            answer = Msg(SNP_RESP_DATA, txnid=msg.txnid, state=I, dirty=1, data=self.writebacks[line])
            channel = "dat_in"
            self.given.add(line)
        elif line in self.writebacks:
            answer = Msg(SNP_RESP, txnid=msg.txnid, state=I)
            channel = "rsp_in"
        elif held == I or (held in (S, E) and self.clean_without_data):
            answer = Msg(SNP_RESP, txnid=msg.txnid, state=kept)
            channel = "rsp_in"
        else:
            answer = Msg(SNP_RESP_DATA, txnid=msg.txnid, state=kept, dirty=int(held == M), data=self.data[line])
            channel = "dat_in"
        self.snooping.add(line)
        gives = line in self.writebacks and channel == "dat_in"

        def send():
            # A beat queued after this answer is transferred after it on die_dat_in
            if gives:
                self.given_first.add(line)
            self.env.send(self.socket, channel, answer, lambda: self.snooping.discard(line))
        # Hold the answer back by snoop_delay cycles when a test asks for a slow die
        if self.snoop_delay:
            self.env.after(self.snoop_delay, send)
        else:
            send()

    # Local home side
    def core_grant(self, line, state, data):
        self.pending.pop(line)
        self.completed += 1
        if state != I:
            self.data[line] = data
            self._set_local(line, state)

    def local_snoop(self, op, line):
        held = self.state.get(line, I)
        kept = S if op == SNP_SHARED and held != I else I
        self._set_local(line, kept)
        return held, self.data.get(line, 0)

    def _set_local(self, line, state):
        self.state[line] = state
        self.model.local_state(self.socket, line, state)


@dataclass
class CabUse:
    """One CA-B transaction ID in use at the local home, from its request on die_req_out.

    A read's ID is free again once its CompAck has been transferred on die_rsp_out, and a
    WriteBack's once the home's Comp has been transferred on die_rsp_in.
    """

    txnid: int
    op: int
    line: int
    edge: int
    dbid: object = None
    answered: object = None

    def describe(self):
        text = f"{REQ_NAMES[self.op]} of line {self.line:#x} (txnid {self.txnid}, on die_req_out at edge {self.edge}"
        if self.dbid is None:
            return text + ", not yet answered)"
        answer = "Comp" if self.op == WRITE_BACK else "CompData"
        sent = "not yet transferred" if self.answered is None else f"transferred at edge {self.answered}"
        return text + f", {answer} with dbid {self.dbid} {sent})"


class LocalHome:
    """Home node of one socket's lines, with a fixed latency and the specification's local-home rules.

    It checks the IDs that CA-B uses: every CompAck names a grant outstanding at that moment and
    acknowledges it once, and no CA-B request reuses a txnid still in use (see CabUse). Grant and snoop
    IDs are taken in rotation, so a second CompAck for a grant finds its ID free, not reused.
    """

    def __init__(self, env, socket, model, rng, latency=40, pass_dirty=False, memory=None):
        self.env = env
        self.socket = socket
        self.model = model
        self.rng = rng
        self.latency = latency
        # Answer times of single lines that differ from latency
        self.line_latency = {}
        self.pass_dirty = pass_dirty
        self.dirty_shared = None
        self.memory = dict(memory or {})
        self.core_record = {}
        self.cab_record = {}
        self.active = set()
        self.queue = defaultdict(deque)
        self.snoops = {}
        self.grants = {}
        self.cab_writebacks = {}
        self.cab_writeback_lines = defaultdict(int)
        self.next_id = 0
        # CA-B IDs in use, grants by dbid, and acknowledged grants with the edge of their CompAck
        self.cab_ids = {}
        self.grant_uses = {}
        self.acknowledged = {}
        # CA-B reads whose turn has come while grants are held, oldest first
        self.withheld = None

    def idle(self):
        return not (self.active or self.snoops or self.grants or self.cab_writebacks or any(self.queue.values()))

    def _id(self):
        used = set(self.snoops) | set(self.grants)
        self.next_id = new_id(used, self.next_id + 1)
        return self.next_id

    def _edge(self):
        bench = getattr(self.env, "bench", None)
        return bench.edge_now() if bench is not None else self.env.now

    def _fail(self, text):
        raise CoherenceError("cab_id", f"local home {self.socket}: {text}")

    def _write(self, line, value):
        self.memory[line] = value
        self.model.home_write(self.socket, line, value)

    # Held grants
    def hold_grants(self):
        """Keep every CA-B read ungranted from its turn on, until release_grants."""
        if self.withheld is None:
            self.withheld = []

    def held_reads(self):
        """(line, op, txnid) of each held CA-B read, oldest first."""
        return [(line, op, use.txnid) for line, op, use in self.withheld or ()]

    def release_grants(self, txnids=None):
        """Grant the held reads with these txnids, or every held read and stop holding when None."""
        if self.withheld is None:
            return []
        chosen = [work for work in self.withheld if txnids is None or work[2].txnid in txnids]
        self.withheld = None if txnids is None else [work for work in self.withheld if work not in chosen]
        for line, op, use in chosen:
            self._grant_cab(line, op, use)
        return [(line, op, use.txnid) for line, op, use in chosen]

    # Local core requests
    def core_request(self, op, line, data, core):
        if op in (WRITE_BACK, EVICT):
            if op == WRITE_BACK:
                self._write(line, data)
            self.core_record[line] = I
            self.env.after(self.latency, lambda: core.core_grant(line, I, 0))
            return
        self._enqueue(line, ("core", op, core))

    # Bridge traffic to the home
    def receive(self, channel, msg):
        if channel == "req_out":
            use, problem = self._take_id(msg)
            if msg.op == WRITE_BACK:
                self.cab_writebacks[msg.txnid] = msg.line
                self.cab_writeback_lines[msg.line] += 1
            else:
                self._enqueue(msg.line, ("cab", msg.op, use))
            if problem:
                self._fail(problem)
        elif channel == "dat_out" and msg.op == WRITE_DATA:
            line = self.cab_writebacks.pop(msg.txnid, None)
            if line is None:
                self._fail(f"CA-B WriteData at edge {self._edge()} carries txnid {msg.txnid}, which names no "
                           f"WriteBack waiting for its data")
            self._write(line, msg.data)
            self.cab_record[line] = I
            self.env.after(self.latency, lambda: self._finish_cab_writeback(line, msg.txnid))
        elif channel == "rsp_out" and msg.op == COMP_ACK:
            self._comp_ack(msg.txnid)
        else:
            found = self.snoops.pop(msg.txnid, None)
            if found is None:
                self._fail(f"snoop answer opcode {msg.op} at edge {self._edge()} carries txnid {msg.txnid}, which "
                           f"names no snoop of this home")
            line, resume = found
            if channel == "dat_out" and msg.dirty:
                self._write(line, msg.data)
            self.cab_record[line] = S if msg.state == S else I
            self._after_writebacks(line, resume)

    def _take_id(self, msg):
        """Record a CA-B request's txnid; return its use and the problem when the ID is still in use."""
        edge = self._edge()
        use = CabUse(msg.txnid, msg.op, msg.line, edge)
        previous = self.cab_ids.get(msg.txnid)
        self.cab_ids[msg.txnid] = use
        if previous is None:
            return use, None
        if previous.op != WRITE_BACK and previous.dbid is not None:
            owed = "whose CompAck has not been transferred on die_rsp_out"
        elif previous.op == WRITE_BACK and previous.dbid is not None:
            owed = "whose Comp has not been transferred on die_rsp_in"
        else:
            owed = "still open"
        return use, (f"CA-B {REQ_NAMES[msg.op]} of line {msg.line:#x} on die_req_out at edge {edge} carries txnid "
                     f"{msg.txnid}, still in use by the {previous.describe()}, {owed}")

    def _free_id(self, use):
        if self.cab_ids.get(use.txnid) is use:
            del self.cab_ids[use.txnid]

    def _comp_ack(self, dbid):
        edge = self._edge()
        use = self.grant_uses.pop(dbid, None)
        if use is None:
            earlier = self.acknowledged.get(dbid)
            if earlier is not None:
                self._fail(f"CA-B CompAck on die_rsp_out at edge {edge} names dbid {dbid}, whose grant, the "
                           f"{earlier[0].describe()}, was already acknowledged at edge {earlier[1]}")
            self._fail(f"CA-B CompAck on die_rsp_out at edge {edge} names dbid {dbid}, which is no grant of this "
                       f"home")
        line = self.grants.pop(dbid)
        self.acknowledged[dbid] = (use, edge)
        self._free_id(use)
        self._release(line)
        if use.answered is None:
            self._fail(f"CA-B CompAck on die_rsp_out at edge {edge} names dbid {dbid} of the {use.describe()}, "
                       f"before that CompData was transferred on die_dat_in")

    def _finish_cab_writeback(self, line, txnid):
        self.cab_writeback_lines[line] -= 1
        dbid = self._id()
        use = self.cab_ids.get(txnid)
        if use is not None:
            use.dbid = dbid

        def taken():
            if use is not None:
                use.answered = self._edge()
                self._free_id(use)
        self.env.send(self.socket, "rsp_in", Msg(COMP, txnid=txnid, dbid=dbid, state=I), taken)

    def _after_writebacks(self, line, resume):
        # A CA-B WriteBack accepted but without its data yet holds the data this snoop should have returned
        if any(pending == line for pending in self.cab_writebacks.values()):
            self.env.after(1, lambda: self._after_writebacks(line, resume))
        else:
            resume()

    # Per-line serialization
    def _enqueue(self, line, work):
        self.queue[line].append(work)
        if line not in self.active:
            self._start(line)

    def _start(self, line):
        if not self.queue[line]:
            del self.queue[line]
            return
        self.active.add(line)
        work = self.queue[line].popleft()
        self.env.after(self.line_latency.get(line, self.latency), lambda: self._serve(line, *work))

    def _release(self, line):
        self.active.discard(line)
        self._start(line)

    def _serve(self, line, source, op, who):
        if source == "core":
            unique = op != READ_SHARED
            needs_snoop = self.cab_record.get(line, I) != I if unique else self.cab_record.get(line, I) == E
            grant = lambda: self._grant_core(line, unique, who)
            if needs_snoop:
                self._snoop_cab(line, SNP_UNIQUE if unique else SNP_SHARED, grant)
            else:
                grant()
        elif self.withheld is not None:
            self.withheld.append((line, op, who))
        else:
            self._grant_cab(line, op, who)

    def _snoop_cab(self, line, op, resume):
        txnid = self._id()
        self.snoops[txnid] = (line, resume)
        self.env.send(self.socket, "snp_in", Msg(op, addr=line << LINE_SHIFT, txnid=txnid))

    def _grant_core(self, line, unique, core):
        state = E if unique or self.cab_record.get(line, I) == I else S
        self.core_record[line] = state
        core.core_grant(line, state, self.memory.get(line, 0))
        self._release(line)

    def _grant_cab(self, line, op, use):
        txnid = use.txnid
        core = self.env.agents[self.socket]
        value = self.memory.get(line, 0)
        state = S if op == READ_SHARED else E
        dirty = 0
        if self.core_record.get(line, I) != I:
            held, data = core.local_snoop(SNP_SHARED if op == READ_SHARED else SNP_UNIQUE, line)
            # A faulty home for tests: "flag" marks clean data dirty, "data" passes dirty data unwritten
            if held == M and op == READ_SHARED and self.dirty_shared:
                if self.dirty_shared == "flag":
                    self._write(line, data)
                value, dirty = data, 1
            elif held == M and (op == READ_SHARED or not self.pass_dirty):
                self._write(line, data)
                value = data
            elif held == M:
                value, state = data, M
            self.core_record[line] = S if op == READ_SHARED and held != I else I
        self.cab_record[line] = E if state != S or self.cab_record.get(line, I) == E else S
        dbid = self._id()
        self.grants[dbid] = line
        use.dbid = dbid
        self.grant_uses[dbid] = use

        def taken():
            use.answered = self._edge()
        self.env.send(self.socket, "dat_in", Msg(COMP_DATA, txnid=txnid, dbid=dbid, state=state, dirty=dirty, data=value),
                      taken)


class DieSide:
    """Routes bridge outputs on one die to its caching agent and local home."""

    def __init__(self, agent, home):
        self.agent = agent
        self.home = home

    def receive(self, channel, msg):
        to_agent = channel == "snp_out" or (channel == "rsp_out" and msg.op == COMP) or (
            channel == "dat_out" and msg.op == COMP_DATA)
        (self.agent if to_agent else self.home).receive(channel, msg)


# Cocotb side
try:
    import cocotb
    from cocotb.triggers import ReadOnly, RisingEdge
except ImportError:
    cocotb = None


class ChannelDriver:
    """Drives one die input channel of a bridge from a queue, with random valid gaps."""

    def __init__(self, dut, name, clk, rng, on_handshake, gap=0.3):
        self.dut = dut
        self.prefix = f"die_{name}"
        self.kind = name.split("_")[0]
        self.clk = clk
        self.rng = rng
        self.on_handshake = on_handshake
        self.gap = gap
        self.queue = deque()
        self.current = None
        self.signal("valid").value = 0

    def signal(self, field):
        return getattr(self.dut, f"{self.prefix}_{field}")

    def send(self, msg, on_accept=None):
        self.queue.append((msg, on_accept))

    @property
    def busy(self):
        return self.current is not None or bool(self.queue)

    async def run(self):
        while True:
            if self.current is None and self.queue and self.rng.random() >= self.gap:
                self.current = self.queue.popleft()
                for field in FIELDS[self.kind]:
                    self.signal(field).value = self.current[0].op if field == "opcode" else getattr(self.current[0], field)
                self.signal("valid").value = 1
            await ReadOnly()
            fired = self.current is not None and int(self.signal("ready").value)
            await RisingEdge(self.clk)
            if fired:
                msg, on_accept = self.current
                self.current = None
                self.signal("valid").value = 0
                self.on_handshake(msg)
                if on_accept:
                    on_accept()


class ChannelMonitor:
    """Samples one die output channel of a bridge, driving ready with random backpressure."""

    def __init__(self, dut, name, clk, rng, on_handshake, stall=0.3):
        self.dut = dut
        self.prefix = f"die_{name}"
        self.kind = name.split("_")[0]
        self.clk = clk
        self.rng = rng
        self.on_handshake = on_handshake
        self.stall = stall

    def signal(self, field):
        return getattr(self.dut, f"{self.prefix}_{field}")

    async def run(self):
        while True:
            ready = int(self.rng.random() >= self.stall)
            self.signal("ready").value = ready
            await ReadOnly()
            msg = None
            if ready and int(self.signal("valid").value):
                values = {field: int(self.signal(field).value) for field in FIELDS[self.kind]}
                msg = Msg(values.pop("opcode"), **values)
            await RisingEdge(self.clk)
            if msg is not None:
                self.on_handshake(msg)


class CocotbEnv:
    """Runs the agents and the reference model on the die ports of one or more bridge instances."""

    def __init__(self, bridges, clk, model, rng):
        self.bridges = bridges
        self.clk = clk
        self.model = model
        self.rng = rng
        self.now = 0
        self.timers = []
        self.agents = {}
        self.sides = {}
        self.drivers = {}
        self.monitors = {}

    def attach(self, socket, agent, home):
        self.agents[socket] = agent
        self.sides[socket] = DieSide(agent, home)
        dut = self.bridges[socket]
        for channel in CHANNELS:
            observe = self._observer(socket, channel)
            if channel.endswith("_in"):
                self.drivers[(socket, channel)] = ChannelDriver(dut, channel, self.clk, self.rng, observe)
            else:
                self.monitors[(socket, channel)] = ChannelMonitor(dut, channel, self.clk, self.rng, observe)

    def _observer(self, socket, channel):
        def observe(msg):
            self.model.observe(socket, channel, msg)
            if channel.endswith("_out"):
                self.sides[socket].receive(channel, msg)
        return observe

    def send(self, socket, channel, msg, on_accept=None):
        self.drivers[(socket, channel)].send(msg, on_accept)

    def after(self, delay, action):
        self.timers.append((self.now + max(1, delay), action))

    async def _clock(self):
        while True:
            await RisingEdge(self.clk)
            self.now += 1
            due = [timer for timer in self.timers if timer[0] <= self.now]
            self.timers = [timer for timer in self.timers if timer[0] > self.now]
            for _, action in due:
                action()

    def start(self):
        cocotb.start_soon(self._clock())
        for unit in list(self.drivers.values()) + list(self.monitors.values()):
            cocotb.start_soon(unit.run())
