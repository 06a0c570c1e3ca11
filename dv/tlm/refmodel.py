# Maunder-CCB reference model

import re
from collections import Counter
from dataclasses import dataclass, field
from pathlib import Path

INCLUDE_DIR = Path(__file__).resolve().parents[2] / "rtl" / "include"


def load_localparams(name):
    """Read the localparams of one include file into a dict, without the MCB_ prefix."""
    values = {}
    pattern = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for match in pattern.finditer((INCLUDE_DIR / name).read_text()):
        key, text = match.group(1), match.group(2).strip()
        sized = re.fullmatch(r"\d+'([dhb])([0-9a-fA-F_]+)", text)
        if sized:
            value = int(sized.group(2).replace("_", ""), {"d": 10, "h": 16, "b": 2}[sized.group(1)])
        else:
            value = eval(text, {}, values)
        values[key] = value
    return {key.removeprefix("MCB_"): value for key, value in values.items()}


DEFS = load_localparams("mcb_defs.vh")
I, S, E, M = (DEFS["STATE_" + name] for name in "ISEM")
STATE_NAMES = {I: "I", S: "S", E: "E", M: "M"}

READ_SHARED = DEFS["DREQ_READ_SHARED"]
READ_UNIQUE = DEFS["DREQ_READ_UNIQUE"]
CLEAN_UNIQUE = DEFS["DREQ_CLEAN_UNIQUE"]
WRITE_BACK = DEFS["DREQ_WRITE_BACK"]
EVICT = DEFS["DREQ_EVICT"]
READS = (READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE)
REQ_NAMES = {READ_SHARED: "ReadShared", READ_UNIQUE: "ReadUnique", CLEAN_UNIQUE: "CleanUnique",
             WRITE_BACK: "WriteBack", EVICT: "Evict"}

SNP_SHARED = DEFS["DSNP_SNP_SHARED"]
SNP_UNIQUE = DEFS["DSNP_SNP_UNIQUE"]
SNP_BACK_INV = DEFS["DSNP_SNP_BACK_INV"]
SNP_NAMES = {SNP_SHARED: "SnpShared", SNP_UNIQUE: "SnpUnique", SNP_BACK_INV: "SnpBackInv"}

COMP = DEFS["DRSP_COMP"]
SNP_RESP = DEFS["DRSP_SNP_RESP"]
COMP_ACK = DEFS["DRSP_COMP_ACK"]
COMP_DATA = DEFS["DDAT_COMP_DATA"]
SNP_RESP_DATA = DEFS["DDAT_SNP_RESP_DATA"]
WRITE_DATA = DEFS["DDAT_WRITE_DATA"]

ERR_DBID = (1 << DEFS["TXNID_W"]) - 1
LINE_SHIFT = DEFS["LINE_OFFSET_W"]


class CoherenceError(AssertionError):
    def __init__(self, kind, text):
        super().__init__(f"{kind}: {text}")
        self.kind = kind


@dataclass
class Msg:
    op: int
    addr: int = 0
    txnid: int = 0
    dbid: int = 0
    state: int = 0
    dirty: int = 0
    err: int = 0
    data: int = 0

    @property
    def line(self):
        return self.addr >> LINE_SHIFT


@dataclass
class Request:
    socket: int
    kind: int
    line: int
    txnid: int
    home: object
    decode_error: bool
    others_unique: bool = False
    data_seen: bool = False
    wb_value: object = None
    done: bool = False
    # Sockets that may be asked to forward the line to this read (4S)
    sources: set = field(default_factory=set)


class RangeMap:
    """First matching range wins; a line outside every range has no home."""

    def __init__(self, ranges):
        self.ranges = [(base >> LINE_SHIFT, limit >> LINE_SHIFT, home) for base, limit, home in ranges]

    def __call__(self, line):
        for base, limit, home in self.ranges:
            if base <= line <= limit:
                return home
        return None


class RefModel:
    def __init__(self, sockets, home_of, filter_sets=4096, filter_ways=16, log=None):
        self.sockets = sockets
        self.home_of = home_of
        self.filter_sets = filter_sets
        self.filter_ways = filter_ways
        self.log = log or (lambda text: None)
        self.golden = {}
        self.memory = {}
        self.view = {}
        self.local = {}
        self.requests = {}
        self.acks = {}
        self.die_snoops = {}
        self.cab_requests = {}
        self.cab_acks = {}
        self.home_snoops = {}
        # (home, line) of CA-B's ownership at the local home: the handshake number of its last unique grant, or
        # None once a local-home snoop taken after that grant was answered
        self.cab_unique = {}
        self.handshakes = 0
        self.lost = set()
        # Reads of a reset die that were open at its reset. Its peer home finishes any that reached it.
        self.orphan_reads = []
        self.granted_lines = {}
        # (socket, line) of die snoop answers with data since the socket's last grant of the line
        self.answered_data = set()
        self.stats = Counter()
        # Set by tests whose die has several requesters ask for one line (mesh rule 2)
        self.several_requesters = False
        self.handlers = {
            ("req_in", None): self._request,
            ("dat_in", WRITE_DATA): self._write_data,
            ("dat_out", COMP_DATA): self._comp_data,
            ("rsp_out", COMP): self._comp,
            ("rsp_in", COMP_ACK): self._comp_ack,
            ("snp_out", None): self._remote_snoop,
            ("rsp_in", SNP_RESP): lambda socket, msg: self._remote_snoop_answer(socket, msg, False),
            ("dat_in", SNP_RESP_DATA): lambda socket, msg: self._remote_snoop_answer(socket, msg, True),
            ("req_out", None): self._cab_request,
            ("dat_out", WRITE_DATA): self._cab_write_data,
            ("dat_in", COMP_DATA): self._cab_comp_data,
            ("rsp_in", COMP): self._cab_comp,
            ("rsp_out", COMP_ACK): self._cab_comp_ack,
            ("snp_in", None): self._home_snoop,
            ("rsp_out", SNP_RESP): lambda home, msg: self._home_snoop_answer(home, msg, False),
            ("dat_out", SNP_RESP_DATA): lambda home, msg: self._home_snoop_answer(home, msg, True),
        }

    # Entry points
    def observe(self, socket, channel, msg):
        """Feed one die-port handshake of bridge `socket`; channel is named as the port (req_in, ...)."""
        handler = self.handlers.get((channel, None)) or self.handlers.get((channel, msg.op))
        if handler is None:
            self._fail("opcode", f"socket {socket} {channel} carries opcode {msg.op}")
        self.stats[f"{channel}.{msg.op}"] += 1
        self.handshakes += 1
        handler(socket, msg)

    def preload(self, line, value):
        self.golden[line] = value
        self.memory[line] = value

    def store(self, socket, line, value):
        if self.home_of(line) == socket:
            if self.local.get(line, I) not in (E, M):
                self._fail("store", f"local core of socket {socket} writes line {line:#x} in {self._name(self.local.get(line, I))}")
            self.local[line] = M
        else:
            if self.view.get((socket, line), I) not in (E, M):
                self._fail("store", f"socket {socket} writes line {line:#x} holding {self._name(self.view.get((socket, line), I))}")
            self.view[(socket, line)] = M
        self.golden[line] = value
        self.stats["store"] += 1

    def local_state(self, home, line, state):
        if state in (S, E, M) and state != self.local.get(line, I):
            self._single_writer(line, None, state)
        self.local[line] = state

    def home_write(self, home, line, value):
        self.memory[line] = value
        self.stats["home_write"] += 1

    def link_down(self, first, second):
        self.lost.add(frozenset((first, second)))

    def reset_socket(self, socket):
        """Forget what a die reset with its bridge held, and take every link of that socket DOWN.

        The die's open reads move to the orphan reads, so that a peer home can still present each
        of them once to its local home. Returns the lines whose only up-to-date copy was in that die.
        """
        lost = set()
        for key, request in list(self.requests.items()):
            if request.socket == socket:
                if request.wb_value is not None:
                    lost.add(request.line)
                # Keep open reads for the peer home, which finishes those sent before the reset
                if request.kind in READS and not request.decode_error:
                    self.orphan_reads.append(request)
                del self.requests[key]
        for table in (self.acks, self.die_snoops, self.cab_requests, self.cab_acks, self.home_snoops):
            for key in [key for key in table if key[0] == socket]:
                del table[key]
        for (holder, line), state in list(self.view.items()):
            if holder == socket:
                if state == M:
                    lost.add(line)
                self.view[(holder, line)] = I
        for line in list(self.local):
            if self.home_of(line) == socket:
                self.local[line] = I
        for other in range(self.sockets):
            if other != socket:
                self.link_down(socket, other)
        return lost

    def check_quiescent(self):
        tables = {"requests": self.requests, "acks": self.acks, "die snoops": self.die_snoops,
                  "CA-B requests": self.cab_requests, "CA-B acks": self.cab_acks,
                  "home snoops": self.home_snoops}
        for name, table in tables.items():
            if table:
                self._fail("quiescent", f"{len(table)} {name} still open, first {next(iter(table.items()))}")
        modified = {key[1] for key, state in self.view.items() if state == M}
        for line, value in self.golden.items():
            if self.local.get(line, I) == M or line in modified:
                continue
            if self.memory.get(line, 0) != value:
                self._fail("lost_write", f"line {line:#x}: no modified copy and memory {self.memory.get(line, 0):#x} != {value:#x}")

    # Requester side
    def _request(self, socket, msg):
        line = msg.line
        home = self.home_of(line)
        if (socket, msg.txnid) in self.requests:
            self._fail("mesh", f"socket {socket} reuses txnid {msg.txnid}")
        if not self.several_requesters and any(r.socket == socket and r.line == line for r in self.requests.values()):
            self._fail("mesh", f"socket {socket} has two requests for line {line:#x}")
        request = Request(socket, msg.op, line, msg.txnid, home, home is None or home == socket)
        if not request.decode_error:
            state = self.view.get((socket, line), I)
            # A snoop may have taken the line between the die's decision and this handshake
            allowed = {READ_SHARED: (I,), READ_UNIQUE: (I, S), CLEAN_UNIQUE: (S, I), WRITE_BACK: (M, I), EVICT: (S, E, I)}
            # Another requester of the die may have been granted S since this one asked
            if self.several_requesters:
                allowed[READ_SHARED] = (I, S)
            if state not in allowed[msg.op]:
                self._fail("mesh", f"socket {socket} sends {REQ_NAMES[msg.op]} for line {line:#x} held in {self._name(state)}")
            if msg.op in (WRITE_BACK, EVICT):
                self.view[(socket, line)] = I
            if msg.op == WRITE_BACK and state == M:
                request.wb_value = self.golden.get(line, 0)
                self._mark_unique(line, socket)
            # Count an open WriteBack from M as a unique holder, because its writeback buffer answers a forwarding
            # SnpUnique with the dirty line until the die takes its Comp
            request.others_unique = any(self.view.get((t, line), I) in (E, M) for t in range(self.sockets) if t != socket) \
                or any(other.kind == WRITE_BACK and other.wb_value is not None and other.line == line
                       and other.socket != socket for other in self.requests.values())
            if msg.op in READS:
                request.sources = {t for t in range(self.sockets) if t != socket and self.view.get((t, line), I) != I}
                request.sources |= {other.socket for other in self.requests.values()
                                    if other.line == line and other.socket != socket}
            for other in self.requests.values():
                if other.line == line and other.socket != socket and other.kind in READS:
                    other.sources.add(socket)
        self.requests[(socket, msg.txnid)] = request
        self.log(f"socket {socket} {REQ_NAMES[msg.op]} line {line:#x} txnid {msg.txnid}")

    def _write_data(self, socket, msg):
        request = self.requests.get((socket, msg.txnid))
        if request is None or request.kind != WRITE_BACK or request.data_seen:
            self._fail("protocol", f"socket {socket} WriteData txnid {msg.txnid} matches no WriteBack")
        request.data_seen = True
        # Mesh rule 6: dirty is clear exactly when a snoop answer carried the data first
        given = (socket, request.line) in self.answered_data
        self.answered_data.discard((socket, request.line))
        if msg.dirty != (0 if given else 1):
            self._fail("mesh", f"socket {socket} WriteData for line {request.line:#x} has dirty "
                               f"{msg.dirty}, expected {0 if given else 1}")
        # A beat with dirty clear carries no data for the home
        if given:
            return
        if request.wb_value is not None and msg.data != request.wb_value:
            self._fail("data", f"socket {socket} WriteData for line {request.line:#x} is not the modified line")

    def _comp_data(self, socket, msg):
        request = self.requests.get((socket, msg.txnid))
        if request is None or request.done:
            self._fail("response", f"socket {socket} CompData txnid {msg.txnid} for no outstanding request")
        if request.kind not in READS:
            self._fail("response", f"socket {socket} {REQ_NAMES[request.kind]} answered with CompData")
        request.done = True
        del self.requests[(socket, msg.txnid)]
        self.answered_data.discard((socket, request.line))
        if self._error_response(request, msg):
            # The requester installs I from an error CompData, whatever it held before its request
            self.view[(socket, request.line)] = I
            self.acks[(socket, msg.dbid, id(request))] = request
            return
        line, grant = request.line, msg.state
        allowed = (S,) if request.kind == READ_SHARED else (E, M)
        if request.kind == READ_SHARED and request.others_unique and self.sockets > 2:
            allowed = (S, E, M)
        if grant not in allowed:
            self._fail("grant", f"socket {socket} {REQ_NAMES[request.kind]} line {line:#x} granted {self._name(grant)}")
        if msg.data != self.golden.get(line, 0):
            self._fail("data", f"socket {socket} reads line {line:#x} as {msg.data:#x}, memory holds {self.golden.get(line, 0):#x}")
        dirty = self.golden.get(line, 0) != self.memory.get(line, 0)
        if dirty and grant != M:
            self._fail("grant", f"socket {socket} granted {self._name(grant)} for line {line:#x} whose only up-to-date copy is the one it receives")
        if grant == M and not dirty:
            self._fail("grant", f"socket {socket} granted M for clean line {line:#x}")
        self._single_writer(line, socket, grant)
        self.view[(socket, line)] = grant
        self._filter_capacity(line)
        if msg.dbid >= DEFS["TRACKER_ENTRIES"] or any(key[:2] == (socket, msg.dbid) for key in self.acks):
            self._fail("response", f"socket {socket} CompData dbid {msg.dbid} is out of range or still in use")
        self.acks[(socket, msg.dbid, 0)] = request
        if grant in (E, M):
            self._mark_unique(line, socket)
        self.stats[f"grant.{REQ_NAMES[request.kind]}.{self._name(grant)}"] += 1
        self.log(f"socket {socket} granted {self._name(grant)} line {line:#x}")

    def _comp(self, socket, msg):
        request = self.requests.get((socket, msg.txnid))
        if request is None:
            self._fail("response", f"socket {socket} Comp txnid {msg.txnid} for no outstanding request")
        if request.kind in READS:
            self._fail("response", f"socket {socket} {REQ_NAMES[request.kind]} answered with a dataless Comp")
        if request.kind == WRITE_BACK and not request.data_seen:
            self._fail("response", f"socket {socket} WriteBack completed before its WriteData")
        if msg.state != I:
            self._fail("response", f"socket {socket} Comp for {REQ_NAMES[request.kind]} carries state {self._name(msg.state)}")
        self._error_response(request, msg)
        del self.requests[(socket, msg.txnid)]
        self.stats[f"comp.{REQ_NAMES[request.kind]}"] += 1

    def _comp_ack(self, socket, msg):
        for key in self.acks:
            if key[:2] == (socket, msg.txnid):
                del self.acks[key]
                return
        self._fail("protocol", f"socket {socket} CompAck txnid {msg.txnid} matches no completion")

    def _error_response(self, request, msg):
        if not msg.err:
            if request.decode_error:
                self._fail("response", f"socket {request.socket} line {request.line:#x} decodes to no remote home but completed without error")
            return False
        lost = request.home is not None and frozenset((request.socket, request.home)) in self.lost
        # A read whose forwarder is lost completes with err once its own link or its home's link to that socket
        # is DOWN
        if self.sockets > 2 and request.kind in READS:
            lost = lost or any(frozenset((request.socket, source)) in self.lost
                               or frozenset((request.home, source)) in self.lost for source in request.sources)
        if not (request.decode_error or lost):
            self._fail("response", f"socket {request.socket} {REQ_NAMES[request.kind]} line {request.line:#x} completed with error")
        if msg.data or msg.state != I or (request.decode_error and msg.dbid != ERR_DBID):
            self._fail("response", f"socket {request.socket} error completion must carry zeros, state I and dbid {ERR_DBID}")
        self.stats["error_completion"] += 1
        return True

    # Remote snoops at the requester's die
    def _remote_snoop(self, socket, msg):
        line = msg.line
        home = self.home_of(line)
        if home is None or home == socket:
            self._fail("snoop", f"socket {socket} snooped by its bridge for line {line:#x} that is not remote-homed")
        if (socket, msg.txnid) in self.die_snoops:
            self._fail("snoop", f"socket {socket} snoop txnid {msg.txnid} reused")
        self.die_snoops[(socket, msg.txnid)] = (msg.op, line)
        self.stats[f"remote_snoop.{SNP_NAMES[msg.op]}"] += 1

    def _remote_snoop_answer(self, socket, msg, has_data):
        entry = self.die_snoops.pop((socket, msg.txnid), None)
        if entry is None:
            self._fail("snoop", f"socket {socket} snoop answer txnid {msg.txnid} matches no snoop")
        op, line = entry
        held = self.view.get((socket, line), I)
        kept = msg.state
        if kept not in (I, S) or (op != SNP_SHARED and kept != I) or (held == I and kept != I):
            self._fail("snoop", f"socket {socket} answers {SNP_NAMES[op]} keeping {self._name(kept)} from {self._name(held)}")
        if held == M and not (has_data and msg.dirty):
            self._fail("snoop", f"socket {socket} drops modified line {line:#x} answering {SNP_NAMES[op]}")
        if has_data and msg.data != self.golden.get(line, 0):
            self._fail("data", f"socket {socket} snoop data for line {line:#x} is stale")
        if has_data:
            self.answered_data.add((socket, line))
        self.view[(socket, line)] = kept

    # Local home side (the bridge as CA-B)
    def _cab_request(self, home, msg):
        line = msg.line
        if self.home_of(line) != home:
            self._fail("cab", f"bridge {home} sends a CA-B request for line {line:#x} homed elsewhere")
        if msg.op not in (READ_SHARED, READ_UNIQUE, WRITE_BACK):
            self._fail("cab", f"bridge {home} presents {REQ_NAMES.get(msg.op, msg.op)} to its local home")
        # A back-invalidation WriteBack uses 128 plus its proxy entry
        limit = DEFS["PROXY_ENTRIES"] * (2 if msg.op == WRITE_BACK else 1)
        if (home, msg.txnid) in self.cab_requests or msg.txnid >= limit:
            self._fail("cab", f"bridge {home} CA-B txnid {msg.txnid} reused or out of range")
        if msg.op != WRITE_BACK and not any(r.line == line and r.kind in READS for r in self.requests.values()):
            self._orphan_read(home, msg.op, line)
        self.cab_requests[(home, msg.txnid)] = [msg.op, line, False]
        self.stats[f"cab.{REQ_NAMES[msg.op]}"] += 1
        if msg.op == WRITE_BACK:
            self._cab_writeback_owned(home, line)

    def _cab_writeback_owned(self, home, line):
        # A local-home snoop taken after CA-B's last unique grant leaves no remote socket in M once answered,
        # because a waiting WriteBack then either answered it from the proxy or is stale. Lost links are exempt.
        if self.cab_unique.get((home, line), 0) is not None or any(home in pair for pair in self.lost):
            return
        self._fail("cab", f"bridge {home} presents a WriteBack of line {line:#x} after a local-home snoop of the "
                          f"line was answered, with no unique grant to CA-B since")

    def _orphan_read(self, home, op, line):
        # Match each read of a reset die once, as the home presents it
        kinds = (READ_SHARED,) if op == READ_SHARED else (READ_UNIQUE, CLEAN_UNIQUE)
        for request in self.orphan_reads:
            if request.home == home and request.line == line and request.kind in kinds:
                self.orphan_reads.remove(request)
                self.stats["orphan_read.presented"] += 1
                return
        self._fail("cab", f"bridge {home} reads line {line:#x} with no remote read outstanding")

    def _cab_write_data(self, home, msg):
        entry = self.cab_requests.get((home, msg.txnid))
        if entry is None or entry[0] != WRITE_BACK or entry[2]:
            self._fail("cab", f"bridge {home} WriteData txnid {msg.txnid} matches no CA-B WriteBack")
        entry[2] = True
        line = entry[1]
        if msg.data != self.golden.get(line, 0) or not msg.dirty:
            self._fail("data", f"bridge {home} writes back stale data for line {line:#x}")
        owners = [t for t in range(self.sockets) if self.view.get((t, line), I) in (E, M)]
        if owners:
            self._fail("cab", f"bridge {home} writes back line {line:#x} while socket {owners[0]} owns it")

    def _cab_comp_data(self, home, msg):
        entry = self.cab_requests.pop((home, msg.txnid), None)
        if entry is None or entry[0] == WRITE_BACK:
            self._fail("home", f"local home of {home} sends CompData txnid {msg.txnid} for no CA-B read")
        if msg.data != self.golden.get(entry[1], 0):
            self._fail("home", f"local home of {home} returns stale data for line {entry[1]:#x}")
        self.cab_acks[(home, msg.dbid)] = entry[1]
        if msg.state in (E, M):
            self.cab_unique[(home, entry[1])] = self.handshakes
        else:
            self.cab_unique.pop((home, entry[1]), None)

    def _cab_comp(self, home, msg):
        entry = self.cab_requests.pop((home, msg.txnid), None)
        if entry is None or entry[0] != WRITE_BACK or not entry[2]:
            self._fail("home", f"local home of {home} sends Comp txnid {msg.txnid} for no CA-B WriteBack")

    def _cab_comp_ack(self, home, msg):
        if self.cab_acks.pop((home, msg.txnid), None) is None:
            self._fail("cab", f"bridge {home} CompAck txnid {msg.txnid} matches no home grant")

    def _home_snoop(self, home, msg):
        if (home, msg.txnid) in self.home_snoops:
            self._fail("home", f"local home of {home} reuses snoop txnid {msg.txnid}")
        self.home_snoops[(home, msg.txnid)] = (msg.op, msg.line, self.handshakes)

    def _home_snoop_answer(self, home, msg, has_data):
        entry = self.home_snoops.pop((home, msg.txnid), None)
        if entry is None:
            self._fail("snoop", f"bridge {home} snoop response txnid {msg.txnid} matches no local-home snoop")
        op, line, taken = entry
        holders = {t: state for t in range(self.sockets)
                   if (state := self.view.get((t, line), I)) != I and frozenset((t, home)) not in self.lost}
        granted = self.cab_unique.get((home, line))
        if not msg.err and granted is not None and taken > granted:
            self.cab_unique[(home, line)] = None
        if op in (SNP_UNIQUE, SNP_BACK_INV) and (holders or msg.state != I):
            self._fail("inclusion", f"bridge {home} answers {SNP_NAMES[op]} line {line:#x} while remote holders are "
                                    f"{self._names(holders)}")
        if op == SNP_SHARED and any(state in (E, M) for state in holders.values()):
            self._fail("inclusion", f"bridge {home} answers SnpShared line {line:#x} while remote holders are {self._names(holders)}")
        if op == SNP_SHARED and holders and msg.state == I:
            self._fail("inclusion", f"bridge {home} answers SnpShared line {line:#x} with I while remote holders are {self._names(holders)}")
        if has_data and msg.data != self.golden.get(line, 0):
            self._fail("data", f"bridge {home} snoop data for line {line:#x} is stale")
        if msg.err and not any(frozenset((t, home)) in self.lost for t in range(self.sockets)):
            self._fail("snoop", f"bridge {home} answers a snoop with error while every link is up")
        self.stats[f"home_snoop.{SNP_NAMES[op]}.{'hit' if holders or has_data else 'miss'}"] += 1

    # Invariants
    def _single_writer(self, line, socket, grant):
        home = self.home_of(line)
        holders = {t: state for t in range(self.sockets)
                   if t != socket and (state := self.view.get((t, line), I)) != I
                   and frozenset((t, home)) not in self.lost}
        if socket is not None and self.local.get(line, I) != I:
            holders["home core"] = self.local[line]
        if grant in (E, M) and holders:
            self._fail("single_writer", f"line {line:#x} granted {self._name(grant)} to {self._who(socket)} while held by {self._names(holders)}")
        if grant == S and any(state in (E, M) for state in holders.values()):
            self._fail("single_writer", f"line {line:#x} granted S to {self._who(socket)} while held by {self._names(holders)}")

    def _filter_capacity(self, line):
        # Lines enter a remote cache only through a grant, so the lines granted per set are the candidates
        home = self.home_of(line)
        index = line % self.filter_sets
        members = self.granted_lines.setdefault((home, index), set())
        members.add(line)
        # A socket behind a lost link no longer counts, because the filter drops its presence
        held = {member for member in members
                if any(self.view.get((socket, member), I) != I and frozenset((socket, home)) not in self.lost
                       for socket in range(self.sockets))}
        if len(held) > self.filter_ways:
            self._fail("filter", f"home {home} set {index} has {len(held)} lines held remotely, {self.filter_ways} ways")

    def _mark_unique(self, line, socket):
        for request in self.requests.values():
            if request.line == line and request.socket != socket:
                request.others_unique = True

    def _fail(self, kind, text):
        self.stats[f"violation.{kind}"] += 1
        raise CoherenceError(kind, text)

    @staticmethod
    def _name(state):
        return STATE_NAMES.get(state, str(state))

    def _names(self, holders):
        return ", ".join(f"{self._who(t)}={self._name(state)}" for t, state in holders.items())

    @staticmethod
    def _who(socket):
        if socket is None:
            return "the home core"
        return socket if isinstance(socket, str) else f"socket {socket}"
