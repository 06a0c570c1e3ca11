# Four-socket local-home snoop of a line with a live and a stale WriteBack waiting

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import (HOME, SNOOP_OPCODES, arrived, die_events, modify, name,  # noqa: E402
                                     protocol_bench, sent)
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import home_line  # noqa: E402
from tlm.refmodel import (COMP, COMP_DATA, DEFS, LINE_SHIFT, READ_SHARED, READ_UNIQUE, SNP_BACK_INV,  # noqa: E402
                          SNP_NAMES, SNP_RESP, SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, WRITE_DATA, I, M)

# Sockets of the case: the first owner, whose WriteBack ends stale, the socket that steers the proxy entries and
# holds the die REQ output, and the writer, whose WriteBack is live when the local home snoops
OWNER, FILLER, WRITER = 1, 2, 3
PROXY_ENTRIES = DEFS["PROXY_ENTRIES"]
HOME_LATENCY = 20
KICK_LINES = 40
SETTLE = 40
ANSWERS = {SNP_RESP: "SnpResp", SNP_RESP_DATA: "SnpRespData"}
LINK_SNOOPS = {fl.OP_SNP_SHARED: "SnpShared", fl.OP_SNP_UNIQUE: "SnpUnique", fl.OP_SNP_BACK_INV: "SnpBackInv"}

# Local-home snoop and the proxy entry of the writer's ReadUnique. From 125 the stale WriteBack wraps to entry 0,
# below the live one (127). From 8 and from 124 it takes the entry above the live one (11 and 10, 127 and 126).
SHAPES = {
    "test_backinv_stale_entry_wrapped": (SNP_BACK_INV, 125),
    "test_unique_stale_entry_wrapped": (SNP_UNIQUE, 125),
    "test_backinv_stale_entry_higher": (SNP_BACK_INV, 8),
    "test_unique_stale_entry_higher": (SNP_UNIQUE, 8),
    "test_backinv_stale_entry_top": (SNP_BACK_INV, 124),
    "test_unique_stale_entry_top": (SNP_UNIQUE, 124),
}


class EntryLog:
    """CA-B requests of the home bridge as its die takes them; txnid is the proxy entry."""

    def __init__(self, bench):
        self.requests = []
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket == HOME and channel == "req_out":
            self.requests.append((edge, msg.op, msg.line, msg.txnid))

    def entry_of(self, op, line):
        return next((txnid for _, seen, at, txnid in reversed(self.requests) if seen == op and at == line), None)


async def run_for(bench, count):
    """Let count edges pass without raising on earlier failures."""
    for _ in range(count):
        await RisingEdge(bench.clk)


async def wait_for(bench, predicate, limit, what, stop_on_error=False):
    """Wait for predicate without raising, and report a time-out as a failure."""
    errors = len(bench.errors)
    start = bench.edge_now()
    while not predicate():
        if stop_on_error and len(bench.errors) > errors:
            return False
        if bench.edge_now() - start > limit:
            bench.fail(f"timed out after {limit} edges waiting for {what}. Open: {bench.world.describe()}")
            return False
        await RisingEdge(bench.clk)
    return True


def offered(bench, channel, predicate, after=0):
    """Probe samples (edge, fields) of a home die output whose valid was high."""
    return [(event[0], event[3]) for event in bench.events if event[1] == HOME and event[2] == f"{channel}_valid"
            and event[0] >= after and predicate(event[3])]


def one_request(bench, socket, op, line):
    return first(die_events(bench, socket, "req_in", lambda msg: msg.op == op and msg.line == line), lambda e: True)


async def steer(bench, log, fills, entry, target, label):
    """Read fill lines from the filler one at a time until the home proxy's next entry is target.

    Each read runs a home phase, so its CA-B ReadShared shows the entry it took. Every entry must follow the one
    before it.
    """
    count = 0
    for line in fills:
        if (entry + 1) % PROXY_ENTRIES == target:
            bench.info(f"{label}: {count} fill reads; the home proxy's next entry is {target}")
            return
        await bench.operate(FILLER, "read_shared", line)
        seen = log.entry_of(READ_SHARED, line)
        if seen != (entry + 1) % PROXY_ENTRIES:
            bench.fail(f"{label}: setup: fill read of line {line:#x} took proxy entry {seen}, expected "
                       f"{(entry + 1) % PROXY_ENTRIES} after entry {entry}")
            bench.check(label)
        entry = seen
        count += 1
    bench.fail(f"{label}: setup: {len(fills)} fill lines did not reach proxy entry {target}")
    bench.check(label)


async def snoop_meets_two_writebacks(dut, snoop, read_entry):
    """The local home snoops X while the writer's WriteBack waits unpresented and the owner's stale one waits behind.

    The owner's WriteBack waits for REQ credit while the writer's ReadUnique takes X from its writeback buffer.
    The home die then holds die_req_out_ready low behind the filler's ReadShared, so the writer's WriteBack waits
    unpresented with the writer present, and the owner's WriteBack, whose sender is no longer present, arrives
    behind it. The local snoop must be answered from the writer's line buffer with SnpRespData (I, dirty = 1)
    without a snoop on any link, neither WriteBack may reach the local home, and the value the home core writes
    afterwards must be what every later read returns.
    """
    live_entry = (read_entry + 2) % PROXY_ENTRIES
    stale_entry = (read_entry + 3) % PROXY_ENTRIES
    fills = [home_line(HOME, 0x600 + k) for k in range(PROXY_ENTRIES)]
    line, held = home_line(HOME, 0x500), home_line(HOME, 0x501)
    kicks = [home_line(OWNER, 0x500 + k) for k in range(KICK_LINES)]
    bench = await protocol_bench(dut, lines={HOME: [line, held] + fills, OWNER: kicks}, home_latency=HOME_LATENCY,
                                 held=[(HOME, fl.REQ, OWNER)])
    world = bench.world
    label = (f"{SNP_NAMES[snoop]} of line {line:#x}, live WriteBack in entry {live_entry}, stale WriteBack in "
             f"entry {stale_entry}")
    address = line << LINE_SHIFT
    log = EntryLog(bench)
    spare = iter(kicks)

    async def kick():
        kick_line = next(spare)
        world.agent(HOME, kick_line).operate("read_shared", kick_line)

    # Give the owner X in M with one REQ credit
    start_probe(bench)
    bench.info(f"{label}: socket {OWNER} gets one REQ credit and takes the line in M")
    await bench.give_credits(HOME, fl.REQ, count=1, kick=kick, receiver=OWNER)
    owner_value = await modify(bench, OWNER, line)
    first_entry = log.entry_of(READ_UNIQUE, line)
    if first_entry is None:
        bench.fail(f"{label}: setup: socket {OWNER}'s ReadUnique ran no home phase")
        bench.check(label)
    bench.info(f"{label}: socket {OWNER}'s ReadUnique took proxy entry {first_entry}")

    # Steer the proxy entries
    await steer(bench, log, fills, first_entry, read_entry, label)

    # Queue the owner's WriteBack behind the missing REQ credit
    owner = world.agent(OWNER, line)
    owner.operate("write_back", line)
    await bench.wait_until(lambda: die_events(bench, OWNER, "dat_in", lambda msg: msg.op == WRITE_DATA), 500,
                           f"{label}: socket {OWNER}'s WriteData beat")
    await bench.cycles(20)
    if sent(bench, OWNER, HOME, (fl.OP_WRITE_BACK,), line):
        bench.fail(f"{label}: setup: socket {OWNER}'s WriteBack went on the link without a REQ credit")
        bench.check(label)
    bench.info(f"{label}: socket {OWNER}'s WriteBack waits for REQ credit")

    # Take X for the writer from the owner's writeback buffer
    begin = bench.edge_now()
    await bench.operate(WRITER, "read_unique", line)
    await bench.cycles(4 * bench.half_delay + 20)
    forward = first(sent(bench, HOME, OWNER, (fl.OP_SNP_UNIQUE,), line, begin), lambda item: True)
    answer = forward and first(sent(bench, OWNER, HOME, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA), after=forward[0]),
                               lambda item: item[1].txnid == forward[1].txnid)
    grant = first(die_events(bench, WRITER, "dat_out", lambda msg: msg.op == COMP_DATA, begin), lambda e: True)
    if forward is None or forward[1].fwd != 1 or forward[1].fwd_socket != WRITER:
        bench.fail(f"{label}: setup: the home sent socket {OWNER} {forward and forward[1]}, a forwarding SnpUnique "
                   f"for socket {WRITER} expected")
    elif answer is None or answer[1].opcode != fl.OP_SNP_RESP or not answer[1].fwd or not answer[1].dirty:
        bench.fail(f"{label}: setup: socket {OWNER} answered {answer and answer[1]}, SnpResp with fwd and dirty "
                   f"from its writeback buffer expected")
    if grant is None or grant[3].state != M or grant[3].data != owner_value:
        bench.fail(f"{label}: setup: socket {WRITER} got {grant and grant[3]}, CompData M with socket {OWNER}'s "
                   f"value expected")
    if die_events(bench, OWNER, "snp_out", lambda msg: msg.line == line):
        bench.fail(f"{label}: setup: the die of socket {OWNER} was snooped while its WriteBack waited")
    bench.check(label)
    bench.info(f"{label}: socket {WRITER} holds the line in M, forwarded by socket {OWNER}")

    # Hold the home die's REQ output behind the filler's ReadShared
    world.env.monitors[(HOME, "req_out")].stall = 1.0
    world.agent(FILLER, held).operate("read_shared", held)
    await bench.wait_until(lambda: offered(bench, "req_out", lambda fields: fields["addr"] == held << LINE_SHIFT),
                           500, f"{label}: the filler's ReadShared on die_req_out")
    stuck = offered(bench, "req_out", lambda fields: fields["addr"] == held << LINE_SHIFT)[0]
    if stuck[1]["txnid"] != (read_entry + 1) % PROXY_ENTRIES:
        bench.fail(f"{label}: setup: the filler's ReadShared is offered as proxy entry {stuck[1]['txnid']}, "
                   f"expected {(read_entry + 1) % PROXY_ENTRIES}")
        bench.check(label)
    bench.info(f"{label}: proxy entry {stuck[1]['txnid']} offered on die_req_out with die_req_out_ready low")

    # Write X at the writer and send its WriteBack
    writer = world.agent(WRITER, line)
    if not writer.store(line):
        bench.fail(f"{label}: setup: socket {WRITER} cannot write the line")
        bench.check(label)
    writer_value = writer.data[line]
    writer.operate("write_back", line)
    await bench.wait_until(lambda: arrived(bench, WRITER, HOME, (fl.OP_WRITE_BACK,), begin), 1000,
                           f"{label}: socket {WRITER}'s WriteBack at the home")
    await bench.cycles(SETTLE)

    # Let the owner's stale WriteBack reach the home
    bench.info(f"{label}: socket {WRITER}'s WriteBack waits unpresented; socket {OWNER} gets a REQ credit")
    await bench.give_credits(HOME, fl.REQ, count=1, kick=kick, receiver=OWNER)
    await bench.wait_until(lambda: arrived(bench, OWNER, HOME, (fl.OP_WRITE_BACK,), begin), 1000,
                           f"{label}: socket {OWNER}'s WriteBack at the home")
    await bench.cycles(SETTLE)
    writebacks = offered(bench, "req_out", lambda fields: fields["opcode"] == WRITE_BACK and fields["addr"] == address)
    if writebacks or not owner.busy(line) or not writer.busy(line):
        bench.fail(f"{label}: setup: a WriteBack of the line was offered to the local home at "
                   f"{[edge for edge, _ in writebacks]} or completed before the local snoop")
        bench.check(label)

    # Snoop X from the local home
    bench.info(f"{label}: both WriteBacks wait at the home; the local home sends {SNP_NAMES[snoop]}")
    answered = []
    before = bench.edge_now()
    world.homes[HOME]._snoop_cab(line, snoop, lambda: answered.append(bench.edge_now()))
    await wait_for(bench, lambda: answered, 2000, f"{label}: the local snoop's answer")
    taken = first(die_events(bench, HOME, "snp_in", lambda msg: msg.line == line and msg.op == snoop, before),
                  lambda e: True)
    replies = [] if taken is None else (
        die_events(bench, HOME, "rsp_out", lambda msg: msg.op == SNP_RESP and msg.txnid == taken[3].txnid, taken[0])
        + die_events(bench, HOME, "dat_out", lambda msg: msg.op == SNP_RESP_DATA and msg.txnid == taken[3].txnid,
                     taken[0]))
    reply = min(replies, key=lambda event: event[0]) if replies else None
    links = {target: sent(bench, HOME, target, SNOOP_OPCODES, line, before) for target in (OWNER, FILLER, WRITER)}
    bench.info(f"{label}: local snoop taken at edge {taken and taken[0]}, answered "
               f"{reply and (ANSWERS[reply[3].op], name(reply[3].state), reply[3].dirty)} at edge {reply and reply[0]}; "
               f"snoops on the links {({t: [(e, LINK_SNOOPS[h.opcode]) for e, h in s] for t, s in links.items()})}")

    # Check the answer from the writer's line buffer
    if reply is None:
        bench.fail(f"{label}: the local {SNP_NAMES[snoop]} got no answer")
    elif (reply[3].op, reply[3].state, reply[3].dirty, reply[3].data) != (SNP_RESP_DATA, I, 1, writer_value):
        bench.fail(f"{label}: the local {SNP_NAMES[snoop]} was answered {ANSWERS[reply[3].op]} state "
                   f"{name(reply[3].state)} dirty {reply[3].dirty}; SnpRespData I dirty 1 with socket {WRITER}'s "
                   f"written value from proxy entry {live_entry}'s line buffer expected")
    for target, snoops in links.items():
        for edge, header in snoops:
            bench.fail(f"{label}: the home sent socket {target} {LINK_SNOOPS[header.opcode]} of the line at edge "
                       f"{edge}; the local snoop must be answered from proxy entry {live_entry}'s line buffer, because "
                       f"socket {WRITER}'s WriteBack waits unpresented with its sender present")

    # Write X at the home core and let the die take REQ again
    core = world.agent(HOME, line)
    core.operate("read_unique", line)
    await wait_for(bench, lambda: not core.busy(line), 1000, f"{label}: the home core's ReadUnique")
    if not core.store(line):
        bench.fail(f"{label}: the home core cannot write the line after its ReadUnique")
    local_value = core.data[line]
    core.operate("write_back", line)
    await wait_for(bench, lambda: not core.busy(line), 1000, f"{label}: the home core's WriteBack")
    bench.info(f"{label}: the home core wrote the line and wrote it back; die_req_out_ready goes high")
    released = bench.edge_now()
    world.env.monitors[(HOME, "req_out")].stall = 0.0
    drained = await wait_for(bench, world.idle, 3000, f"{label}: every request to complete", stop_on_error=True)
    await run_for(bench, 4 * bench.half_delay + 100)

    # Check that neither WriteBack reached the local home
    writebacks = offered(bench, "req_out", lambda fields: fields["opcode"] == WRITE_BACK and fields["addr"] == address,
                         before)
    for edge, fields in writebacks[:1]:
        bench.fail(f"{label}: proxy entry {fields['txnid']} offered a CA-B WriteBack of the line at edge {edge} "
                   f"({edge - released} edges after die_req_out_ready rose), after the local snoop had its data and "
                   f"over the home core's write")

    # Check both WriteBacks' Comps, unless a failure above stopped the bench's local home
    if not drained:
        bench.info(f"{label}: requests still open after a failure, so the WriteBacks' Comps are not checked")
        bench.check(label)
    for socket, role in ((WRITER, "live"), (OWNER, "stale")):
        request = one_request(bench, socket, WRITE_BACK, line)
        comp = request and first(die_events(bench, socket, "rsp_out", lambda msg: msg.op == COMP
                                            and msg.txnid == request[3].txnid, request[0]), lambda e: True)
        if comp is None or comp[3].err or comp[3].state != I:
            bench.fail(f"{label}: socket {socket}'s {role} WriteBack expected Comp I without err, saw "
                       f"{comp and comp[3]}")
        else:
            bench.info(f"{label}: socket {socket}'s {role} WriteBack got Comp at edge {comp[0]}")
    bench.check(label)

    # Return the held REQ credits to the owner
    await bench.give_credits(HOME, fl.REQ, None, kick, receiver=OWNER)

    # Read X at the filler, which must find neither WriteBack sender present
    reread = bench.edge_now()
    await bench.operate(FILLER, "read_shared", line)
    home_phase = offered(bench, "req_out", lambda fields: fields["addr"] == address, reread)
    snooped = [(target, edge, LINK_SNOOPS[header.opcode]) for target in (OWNER, WRITER)
               for edge, header in sent(bench, HOME, target, SNOOP_OPCODES, line, reread)]
    if not home_phase or home_phase[0][1]["opcode"] != READ_SHARED or snooped:
        bench.fail(f"{label}: socket {FILLER}'s later ReadShared expected a home phase and no snoop, because neither "
                   f"WriteBack sender is present; saw CA-B {home_phase[:1]} and snoops {snooped}")

    # Read X everywhere else and check the home core's value
    for socket in (WRITER, OWNER, HOME):
        await bench.operate(socket, "read_shared", line)
    for socket in (FILLER, WRITER, OWNER, HOME):
        seen = world.agent(socket, line).data.get(line, 0)
        if seen != local_value:
            bench.fail(f"{label}: socket {socket} reads {seen:#x} after the home core wrote {local_value:#x}")
    bench.info(f"{label}: every socket and the home core read the home core's value")
    bench.check(label)

    await finish(bench, label)


def shape_test(name_of_case):
    snoop, read_entry = SHAPES[name_of_case]

    async def case(dut):
        await snoop_meets_two_writebacks(dut, snoop, read_entry)

    case.__name__ = case.__qualname__ = name_of_case
    case.__doc__ = (f"Local {SNP_NAMES[snoop]} with the live WriteBack in proxy entry "
                    f"{(read_entry + 2) % PROXY_ENTRIES} and the stale one in entry {(read_entry + 3) % PROXY_ENTRIES}.")
    return cocotb.test(timeout_time=20, timeout_unit="ms")(case)


for _name in SHAPES:
    globals()[_name] = shape_test(_name)

TEST_NAMES = list(SHAPES)

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_wb_snoop_order = bridge_4s_cases(__name__, TEST_NAMES)
