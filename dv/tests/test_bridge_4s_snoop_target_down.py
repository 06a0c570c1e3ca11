# Four-socket remote phase whose only target goes DOWN at the snoop send

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import first, start_probe  # noqa: E402
from test_bridge_4s_lost_forwarder import BOUND, bounded, down_bit, up_bit  # noqa: E402
from test_bridge_4s_protocol import arrived, cab_reads, die_events, name, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import header_slots  # noqa: E402
from tlm.bench4s import CSR, LINKS, SOCKETS, Bench4, home_line, peer_of  # noqa: E402
from tlm.refmodel import COMP_DATA, LINE_SHIFT, READ_SHARED, READ_UNIQUE, SNP_SHARED, E, I, M, S  # noqa: E402

HALF_DELAY = 4
HOME_LATENCY = 20
RESET_HOLD = 8
PEER_RESET = 1 << CSR["ERR_PEER_RESET"]
PROTOCOL = 1 << CSR["ERR_PROTOCOL"]
REQUEST_OPCODES = (fl.OP_READ_UNIQUE, fl.OP_READ_SHARED)

# Edges from the requester's die request to the home's phy_rx sample of it
REQUEST_LATENCY = 10

# Reset edges of the holder, counted from the edge the home samples the request on phy_rx. The
# holder's first init flit reaches the home 18 edges after its reset, so the link goes DOWN from
# 2 edges before the request to 27 edges after it, which covers the phase's decision and the
# snoop leaving the home (21 edges after the request on an idle home).
OFFSETS = range(-20, 10)


class Phase:
    """One remote phase of the sweep: the requester's read of a line that the holders were given first.

    holders lists (socket, operation) in order, the first being the holder that is reset; snoop is the
    forwarding snoop that the decision table sends it; granted lists the states the requester may be
    given; lost_grant is the Comp's state once the holder, asked to forward, is lost.
    """

    def __init__(self, home, requester, holders, request, snoop, granted, lost_grant):
        self.home = home
        self.requester = requester
        self.holders = holders
        self.holder = holders[0][0]
        self.request = request
        self.snoop = snoop
        self.granted = granted
        self.lost_grant = lost_grant
        self.line = home_line(home, 0)
        self.label = f"home {home} line {self.line:#x}"
        self.offset = None

    @property
    def cab_op(self):
        return READ_SHARED if self.request == "read_shared" else READ_UNIQUE


def exclusive_phase(home, requester, holder):
    """The holder keeps the line in E with U = 1, so the requester's ReadUnique sends it a forwarding SnpUnique."""
    return Phase(home, requester, [(holder, "read_unique")], "read_unique", fl.OP_SNP_UNIQUE, (E, M), M)


def shared_phase(home, requester, holder, sharer):
    """The holder and a higher socket share the line with U = 0, so the requester's ReadShared sends a
    forwarding SnpShared to the holder alone."""
    return Phase(home, requester, [(holder, "read_shared"), (sharer, "read_shared")], "read_shared",
                 fl.OP_SNP_SHARED, (S,), S)


class SnoopTap:
    """Every SNP header that the survivors put on the PHY, decoded from their phy_tx_flit.

    The link watches stop recording headers towards a reset socket, so the tap follows the new
    sequenced flits of each link itself, from the watch's sequence and slot state at its start.
    quiet holds, per survivor, the first idle flit with ack 0 and no flags towards the reset socket
    once reset_edge is set, which a DOWN link sends from 4 edges after the init flit that took it DOWN.
    """

    def __init__(self, bench, senders, holder):
        self.bench = bench
        self.holder = holder
        self.snoops = []
        self.quiet = {}
        self.reset_edge = None
        self.links = {}
        for sender in senders:
            for link in range(LINKS):
                watch = bench.watch[(sender, peer_of(sender, link))]
                unpacker = fl.SlotUnpacker()
                unpacker.data_left = watch.tx_unpacker.data_left
                unpacker.pending = watch.tx_unpacker.pending
                unpacker.data = watch.tx_unpacker.data
                self.links[(sender, link)] = [watch.next_new, unpacker]
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        width = fl.FLIT_W
        mask = (1 << width) - 1
        while True:
            await RisingEdge(self.bench.clk)
            stamp = self.bench.edge_now() + 1
            await ReadOnly()
            for (sender, link), state in self.links.items():
                ports = self.bench.ports[sender]
                if not (int(ports.phy_tx_valid.value) >> link) & 1:
                    continue
                value = (int(ports.phy_tx_flit.value) >> (width * link)) & mask
                if not fl.crc_ok(value):
                    continue
                flit = fl.Flit.decode(value)
                if (self.reset_edge is not None and peer_of(sender, link) == self.holder and sender not in self.quiet
                        and flit.kind == fl.KIND_IDLE and not flit.ack and not flit.flag):
                    self.quiet[sender] = stamp
                if flit.kind != fl.KIND_SEQ or flit.seq != state[0] & fl.SEQ_MASK:
                    continue
                state[0] += 1
                for header in header_slots(flit.slots, state[1].data_left):
                    if header.cls == fl.SNP:
                        self.snoops.append((stamp, sender, peer_of(sender, link), header))
                state[1].feed(flit.slots)

    def stop(self):
        self.task.cancel()


def die_request(bench, phase, after):
    return first(die_events(bench, phase.requester, "req_in", lambda m: m.line == phase.line, after), lambda e: True)


async def give_lines(bench, phase):
    for socket, operation in phase.holders:
        await bench.operate(socket, operation, phase.line)


async def point(bench, phases, holder):
    """Bring the system up, give each phase's holders the line, then start the reads and reset the holder."""
    lines = {home: [] for home in SOCKETS}
    for phase in phases:
        lines[phase.home].append(phase.line)
    await bench.bring_up(world_options={"lines": lines, "stall": 0.0, "gap": 0.0, "home_latency": HOME_LATENCY})
    bench.watchdog = 2 * BOUND
    await bench.wait_filter_cleared()
    world = bench.world

    # Give the holders their lines, every home at once
    tasks = [cocotb.start_soon(give_lines(bench, phase)) for phase in phases]
    for task in tasks:
        await task
    await bench.cycles(4 * HALF_DELAY + 40)
    for phase in phases:
        held = {socket: bench.state_of(socket, phase.line) for socket, _ in phase.holders}
        wanted = {socket: E if operation == "read_unique" else S for socket, operation in phase.holders}
        if held != wanted:
            bench.fail(f"{phase.label}: holders {held}, {wanted} expected (setup failed)")
    bench.check("setup")

    # Plan the requests and the reset
    start_probe(bench)
    tap = SnoopTap(bench, [socket for socket in SOCKETS if socket != holder], holder)
    start = bench.edge_now()
    reset = start + 2 + max(0, max(phase.offset + REQUEST_LATENCY for phase in phases))
    actions = [(reset - phase.offset - REQUEST_LATENCY, 0, phase) for phase in phases] + [(reset, 1, None)]
    forwarded = {}
    for edge, kind, phase in sorted(actions, key=lambda action: action[:2]):
        if edge > bench.edge_now():
            await bench.cycles(edge - bench.edge_now())
        if kind == 0:
            world.agent(phase.requester, phase.line).operate(phase.request, phase.line)
            continue

        # Note forwards already on the PHY, as the reset clears the holder's record of sent flits
        for other in phases:
            for _, request in sent(bench, other.requester, other.home, REQUEST_OPCODES, other.line, after=start):
                edges = [stamp for stamp, h in sent(bench, holder, other.requester, (fl.OP_COMP_DATA,), after=start)
                         if h.txnid == request.txnid]
                if edges:
                    forwarded[other.line] = edges
        bench.reset_one(holder)
        tap.reset_edge = bench.edge_now()
        cocotb.start_soon(bench.rejoin(holder, RESET_HOLD))
        bench.info(f"socket {holder} reset at edge {tap.reset_edge}")

    # The home's filter keeps the holder present after the die reset, so it may still be asked to forward
    await bench.cycles(2)
    for phase in phases:
        for request in world.model.requests.values():
            if (request.socket, request.line) == (phase.requester, phase.line):
                request.sources.add(holder)

    # Every read must end within the bound, and so must the home phases
    for phase in phases:
        agent = world.agent(phase.requester, phase.line)
        await bounded(bench, lambda: not agent.busy(phase.line)
                      and sent(bench, phase.requester, phase.home, (fl.OP_COMP_ACK,), after=start), reset,
                      f"{phase.label}: socket {phase.requester}'s {phase.request} and its CompAck")
    await bounded(bench, world.idle, reset, "every die transaction")
    await bench.cycles(4 * HALF_DELAY + 40)
    tap.stop()
    return start, tap.reset_edge, tap, forwarded


def judge(bench, phase, start, reset, tap, forwarded):
    """Check one phase against the decision table and the link-down rules; returns its outcome."""
    label = f"{phase.label} offset {phase.offset}"
    requester, home, line, holder = phase.requester, phase.home, phase.line, phase.holder
    request = first(sent(bench, requester, home, REQUEST_OPCODES, line, after=start), lambda e: True)
    taken = first(arrived(bench, requester, home, REQUEST_OPCODES, after=start),
                  lambda e: e[1].addr == line << LINE_SHIFT)
    issued = die_request(bench, phase, start)
    if request is None or taken is None or issued is None:
        bench.fail(f"{label}: socket {requester}'s {phase.request} of line {line:#x} never reached home {home}")
        return None
    txnid = request[1].txnid
    outcome = {"offset": reset - taken[0], "issued": reset - issued[0]}
    down = tap.quiet[home] - 4 if home in tap.quiet else None
    if down is not None:
        outcome["init"] = down - taken[0]

    # Snoops: one at most, forwarding to the requester. It goes to the holder, or to the other S
    # holder as the lowest present socket once the holder's link is DOWN and its presence dropped.
    mine = [(stamp, receiver, h) for stamp, sender, receiver, h in tap.snoops
            if sender == home and h.addr == line << LINE_SHIFT]
    sharers = [socket for socket, _ in phase.holders[1:]]
    targets = []
    for stamp, receiver, h in mine:
        if receiver == holder or receiver in sharers and down is not None and down < stamp:
            targets.append((stamp, receiver, h))
            continue
        bench.fail(f"{label}: home {home} sent socket {receiver} opcode {h.opcode} fwd {h.fwd} txnid {h.txnid} "
                   f"for line {line:#x} at edge {stamp} ({stamp - taken[0]} edges after taking the request), only "
                   f"socket {holder} may be snooped{f', or {sharers} once that link is DOWN' if sharers else ''}")
    if len(targets) > 1:
        bench.fail(f"{label}: home {home} snooped (edge, socket) {[(stamp, receiver) for stamp, receiver, _ in targets]}, "
                   f"one snoop at most expected")
    for stamp, receiver, h in targets[:1]:
        if (h.opcode, h.fwd, h.fwd_socket, h.dbid) != (phase.snoop, 1, requester, txnid):
            bench.fail(f"{label}: snoop to socket {receiver} as (opcode, fwd, fwd socket, dbid) "
                       f"{(h.opcode, h.fwd, h.fwd_socket, h.dbid)}, {(phase.snoop, 1, requester, txnid)} expected")
    snooped = targets[0][1] if targets else None
    outcome["snoop"] = (targets[0][0] - taken[0], snooped) if targets else None

    # The requester's completion. A holder snooped on the PHY was lost before its answer, so the home
    # names it in a Comp with err and runs no home phase. Without a snoop on the PHY the home either
    # counted the holder as having answered I and ran the home phase, or had handed the snoop to the
    # link transmitter before the link went DOWN and dropped it there, which counts as sent.
    data = die_events(bench, requester, "dat_out", lambda m: m.op == COMP_DATA and m.txnid == issued[3].txnid, start)
    given = forwarded.get(line)
    comps = [h for _, h in sent(bench, home, requester, (fl.OP_COMP,), after=start) if h.txnid == txnid]
    home_data = [h for _, h in sent(bench, home, requester, (fl.OP_COMP_DATA,), after=start) if h.txnid == txnid]
    reads = cab_reads(bench, home, line, after=start)
    fields = [(h.state, h.fwd, h.fwd_socket, h.err) for h in comps]
    if len(data) != 1:
        bench.fail(f"{label}: socket {requester}'s die received {len(data)} CompData, one expected")
        return outcome
    completion = data[0][3]
    outcome["grant"] = f"{name(completion.state)} err {completion.err}"
    golden = bench.world.model.golden.get(line)
    if snooped is not None and snooped != holder:
        outcome["phase"] = f"forward from socket {snooped}"
        wanted = (phase.lost_grant, 1, snooped, 0)
        if fields != [wanted] or home_data or reads:
            bench.fail(f"{label}: socket {snooped} was asked to forward, so home {home} must send one Comp (state, fwd, "
                       f"fwd socket, err) {wanted} and run no home phase; got Comp {fields}, {len(home_data)} "
                       f"CompData and {len(reads)} CA-B reads")
        passed = [h for _, h in sent(bench, snooped, requester, (fl.OP_COMP_DATA,), after=start) if h.txnid == txnid]
        if len(passed) != 1 or (completion.state, completion.err, completion.data) != (S, 0, golden):
            bench.fail(f"{label}: socket {requester} completed {name(completion.state)} err {completion.err} after "
                       f"{len(passed)} forwards from socket {snooped}, one forward of the line in S with err 0 expected")
        acked = comps[0].dbid if comps else None
    elif snooped is None and not comps:
        outcome["phase"] = "home"
        if completion.err or completion.state not in phase.granted or completion.data != golden:
            bench.fail(f"{label}: socket {holder} was never snooped, so the home phase must grant "
                       f"{'/'.join(name(state) for state in phase.granted)} with err 0 and the line; got "
                       f"{name(completion.state)} err {completion.err}")
        if [(h.fwd, h.err) for h in home_data] != [(0, 0)]:
            bench.fail(f"{label}: home {home} sent CompData {[(h.fwd, h.err) for h in home_data]} as (fwd, err), one "
                       f"with fwd 0 and err 0 expected")
        if [event[3].op for event in reads] != [phase.cab_op]:
            bench.fail(f"{label}: home {home} presented CA-B {[event[3].op for event in reads]}, one "
                       f"{'ReadShared' if phase.cab_op == READ_SHARED else 'ReadUnique'} expected")
        acked = home_data[0].dbid if home_data else None
    else:
        outcome["phase"] = "lost forwarder" if snooped is not None else "lost forwarder, no snoop on the PHY"
        wanted = (phase.lost_grant, 1, holder, 1)
        if fields != [wanted] or home_data or reads:
            bench.fail(f"{label}: socket {holder} was lost after its forwarding snoop, so home {home} must send one "
                       f"Comp (state, fwd, fwd socket, err) {wanted} and run no home phase; got Comp {fields}, "
                       f"{len(home_data)} CompData and {len(reads)} CA-B reads")
        expected = (phase.granted[0], 0) if given else (I, 1)
        if (completion.state, completion.err) != expected:
            bench.fail(f"{label}: socket {requester} completed {name(completion.state)} err {completion.err}, "
                       f"{name(expected[0])} err {expected[1]} expected (forwarded data sent at {given})")
        acked = comps[0].dbid if comps else None
    acks = [h.txnid for _, h in sent(bench, requester, home, (fl.OP_COMP_ACK,), after=start)]
    if acked is not None and acks != [acked]:
        bench.fail(f"{label}: socket {requester} sent CompAck with txnid {acks}, one with {acked} expected")

    # The other S holder keeps its copy, and its die is snooped only when it forwards
    for socket in sharers:
        touched = [event[3].op for event in die_events(bench, socket, "snp_out", lambda m: m.line == line, start)]
        allowed = [SNP_SHARED] if socket == snooped else []
        if touched != allowed or bench.state_of(socket, line) != S:
            bench.fail(f"{label}: socket {socket} holds line {line:#x} in {name(bench.state_of(socket, line))} after "
                       f"die snoops {touched}, S after {allowed} expected")
    return outcome


async def check_registers(bench, label, holder):
    """Survivors log PEER_RESET alone, and only their links to the reset socket are DOWN."""
    survivors = [socket for socket in SOCKETS if socket != holder]
    for socket in survivors:
        status = await bench.error_status(socket)
        if status != PEER_RESET:
            kind = await bench.apb[socket].read(CSR["CSR_ERR_KIND"])
            bench.fail(f"{label}: socket {socket} ERR_STATUS {status:#x} (ERR_KIND {kind:#x}), {PEER_RESET:#x} "
                       f"(PEER_RESET only) expected{'; PROTOCOL set' if status & PROTOCOL else ''}")
        link = await bench.link_status(socket)
        expected = down_bit(socket, holder) | sum(up_bit(socket, other) for other in survivors if other != socket)
        if link & 0x333 != expected:
            bench.fail(f"{label}: socket {socket} LINK_STATUS {link:#x}, {expected:#x} expected")


async def sweep(dut, make_phases):
    """Run every offset of OFFSETS once, each bring-up giving the next offsets to the phases of make_phases()."""
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    outcomes = []
    offsets = list(OFFSETS)
    for index in range(0, len(offsets), len(make_phases())):
        phases = make_phases()[:len(offsets) - index]
        for phase, offset in zip(phases, offsets[index:]):
            phase.offset = offset
        holder = phases[0].holder
        label = f"offsets {[phase.offset for phase in phases]}"
        bench.info(f"{label}: bring-up")
        start, reset, tap, forwarded = await point(bench, phases, holder)
        for phase in phases:
            outcome = judge(bench, phase, start, reset, tap, forwarded)
            bench.info(f"{phase.label}: planned offset {phase.offset}, seen {outcome}")
            outcomes.append((phase.label, outcome))

        # Every snoop on the PHY is of a phase's line
        lines = [phase.line for phase in phases]
        strays = [(stamp, sender, receiver, h.opcode, h.txnid) for stamp, sender, receiver, h in tap.snoops
                  if h.addr >> LINE_SHIFT not in lines]
        if strays:
            bench.fail(f"{label}: snoops outside every phase as (edge, sender, receiver, opcode, txnid): {strays}")
        await check_registers(bench, label, holder)
        bench.check(label)
    bench.info("sweep outcomes: " + "; ".join(f"{label} {outcome}" for label, outcome in outcomes))

    # See the home phase and the snooped lost forwarder, at exactly the planned offsets
    kinds = {outcome.get("phase") for _, outcome in outcomes if outcome}
    if not {"home", "lost forwarder"} <= kinds:
        bench.fail(f"the sweep met only the outcomes {sorted(kinds)}, both a home phase and a snooped lost forwarder "
                   f"expected")
    seen = sorted(outcome["offset"] for _, outcome in outcomes if outcome)
    if seen != list(OFFSETS):
        bench.fail(f"the sweep reset the holder at offsets {seen}, {list(OFFSETS)} planned")
    bench.check("sweep")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_exclusive_holder_sweep(dut):
    """The E holder (socket 2) is reset around the send of its forwarding SnpUnique, at homes 0, 1 and 3."""
    await sweep(dut, lambda: [exclusive_phase(0, 1, 2), exclusive_phase(1, 0, 2), exclusive_phase(3, 0, 2)])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_shared_holders_sweep(dut):
    """The lower S holder (socket 1) is reset around the send of its forwarding SnpShared, and the other keeps S."""
    await sweep(dut, lambda: [shared_phase(2, 0, 1, 3), shared_phase(3, 0, 1, 2), shared_phase(0, 2, 1, 3)])


TEST_NAMES = ["test_exclusive_holder_sweep", "test_shared_holders_sweep"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_snoop_target_down = bridge_4s_cases(__name__, TEST_NAMES)
