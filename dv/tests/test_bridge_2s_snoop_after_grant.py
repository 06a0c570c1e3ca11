# Two-socket local snoop after a granted read, crossing the requester's WriteBack

import sys
from collections import namedtuple
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import cab_writebacks_of, die_snoops_of, finish, first, new_bench, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import (COMP, COMP_ACK, COMP_DATA, LINE_SHIFT, SNP_BACK_INV, SNP_RESP, SNP_RESP_DATA,  # noqa: E402
                          SNP_SHARED, SNP_UNIQUE, WRITE_BACK, E, I, M)

HOME = 0
REQUESTER = 1
# A short link brings the requester's CompAck back within a few cycles of its grant
HALF_DELAY = 2
LINE_BASE = 0x340
SET_WAYS = 16
BURST_BASE = 0x800
BURST = 48

# offset: cycles from the CA-B CompAck at the local home to its snoop of the line, 0 for the next cycle
# hold: cycles the requester's die holds its CompAck after its CompData
# held: the WriteData beat waits at the die until the snoop has reached the requesting bridge
# crowded: the line's filter set is full, so its allocation reserves a way and the read ends with a RELEASE
# burst: Evicts from the requester whose filter operations meet the read's RELEASE
# trigger: None to send the Evicts when the victim's SnpBackInv reaches the die, or cycles after the CA-B read
# stalled: the home's die_rsp_out_ready stays low until the requester's CompAck is at the home, so that the
#   CA-B CompAck and the local snoop come after the grant has retired
Point = namedtuple("Point", "offset hold held crowded burst trigger stalled")

SNOOP_OFFSETS = (0, 1, 4, 12, 40)
ACK_HOLDS = (0, 60)
BURST_TRIGGERS = (20, 26, 32)
POINTS = ([Point(offset, hold, held, False, 0, None, False)
           for offset in SNOOP_OFFSETS for hold in ACK_HOLDS for held in (False, True)]
          + [Point(offset, hold, True, True, burst, None, False)
             for burst in (0, BURST) for offset in SNOOP_OFFSETS for hold in ACK_HOLDS]
          + [Point(offset, 0, True, True, BURST, trigger, False) for trigger in BURST_TRIGGERS for offset in (0, 1, 4)]
          + [Point(offset, hold, True, crowded, burst, None, True)
             for crowded, burst in ((False, 0), (True, 0), (True, BURST))
             for offset in SNOOP_OFFSETS for hold in ACK_HOLDS])

SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)
CORE_READS = {SNP_UNIQUE: "read_unique", SNP_SHARED: "read_shared"}
SNOOP_NAMES = {SNP_UNIQUE: "SnpUnique", SNP_SHARED: "SnpShared"}
ANSWER_NAMES = {fl.OP_SNP_RESP: "SnpResp", fl.OP_SNP_RESP_DATA: "SnpRespData"}


def point_line(index):
    return home_line(HOME, LINE_BASE + index)


def set_mates(index):
    return [home_line(HOME, LINE_BASE + index + FILTER_SETS * k) for k in range(1, SET_WAYS + 1)]


def burst_lines():
    return [home_line(HOME, BURST_BASE + k) for k in range(BURST)]


def world_lines():
    lines = [point_line(index) for index in range(len(POINTS))]
    lines += [line for index in range(len(POINTS)) for line in set_mates(index)]
    return {HOME: lines + burst_lines(), REQUESTER: []}


def describe(point, snoop):
    text = (f"{SNOOP_NAMES[snoop]} {point.offset} cycles after the CA-B CompAck, die CompAck held {point.hold}, "
            f"WriteData {'held to the snoop' if point.held else 'at once'}")
    if point.crowded:
        text += ", set full"
    if point.burst:
        when = "the SnpBackInv" if point.trigger is None else f"{point.trigger} cycles after the CA-B read"
        text += f", {point.burst} Evicts on {when}"
    if point.stalled:
        text += ", CA-B CompAck held to the grant's retire"
    return text


def received(bench, receiver, opcodes, address):
    """(edge, header) of every header of opcodes with address that socket receiver took from its link."""
    return [(stamp, header) for stamp, header in bench.watches[1 - receiver].rx_headers
            if header.opcode in opcodes and header.addr == address]


def events_of(bench, socket, channel, op, line=None, txnid=None):
    return [event for event in bench.events if event[1] == socket and event[2] == channel and event[3].op == op
            and (line is None or event[3].line == line) and (txnid is None or event[3].txnid == txnid)]


def link_ack_at_home(bench):
    """(edge, header) of the first CompAck that the home took from the requester's link since the probe started."""
    return first([(stamp, header) for stamp, header in bench.watches[REQUESTER].rx_headers
                  if header.opcode == fl.OP_COMP_ACK], lambda item: True)


def on_first(bench, predicate, action):
    """Call action(edge) at the first die handshake for which predicate(socket, channel, msg) holds.

    The listener stays in the bench's list, which the bench walks while calling it, and the sweep
    drops it after the point.
    """
    fired = []

    def listener(edge, socket, channel, msg):
        if not fired and predicate(socket, channel, msg):
            fired.append(edge)
            action(edge)

    bench.listeners.append(listener)


def store_on_grant(core, line, newer):
    """Let the home core store into line in the cycle its read is granted E or M, and record the value."""
    plain = core.core_grant

    def grant(granted_line, state, data):
        plain(granted_line, state, data)
        if granted_line != line:
            return
        core.core_grant = plain
        if state in (E, M) and core.store(line):
            newer["value"] = core.data[line]

    core.core_grant = grant


def queue_core_read(bench, line, offset, snoop):
    """Queue the home core's read behind the CA-B read of line, to be served offset cycles after the CA-B CompAck.

    The local home serializes requests per line, so the core's read starts when the CA-B CompAck
    releases the line and snoops CA-B once its latency has passed. The home's latency is offset from
    then until the point ends. With offset 0 the local home sends the snoop in the cycle after the
    CA-B CompAck, which its latency cannot give, and the core reads the line once the snoop is
    answered.
    """
    world = bench.world
    local_home = world.homes[HOME]
    core = world.agent(HOME, line)

    def snoop_now(edge):
        local_home._snoop_cab(line, snoop, lambda: core.operate(CORE_READS[snoop], line))

    if offset == 0:
        on_first(bench, lambda socket, channel, msg: socket == HOME and channel == "rsp_out" and msg.op == COMP_ACK
                 and local_home.grants.get(msg.txnid) == line, snoop_now)
        return

    def queue():
        local_home.latency = offset
        if not core.operate(CORE_READS[snoop], line):
            bench.fail(f"line {line:#x}: the home core could not issue its {CORE_READS[snoop]}")

    # Queue after the local home has taken the CA-B read, so that the offset applies to the core's read alone
    on_first(bench, lambda socket, channel, msg: socket == HOME and channel == "req_out" and msg.line == line
             and msg.op != WRITE_BACK, lambda edge: world.env.after(1, queue))


def evict_burst(bench, line, point, log):
    """Let the requester evict the burst lines on the victim's SnpBackInv or some cycles after the CA-B read."""
    world = bench.world

    def evict():
        log["burst"] = bench.edge_now()
        for other in burst_lines()[:point.burst]:
            world.agent(REQUESTER, other).operate("evict", other)

    if point.trigger is None:
        on_first(bench, lambda socket, channel, msg: socket == REQUESTER and channel == "snp_out"
                 and msg.op == SNP_BACK_INV, lambda edge: evict())
    else:
        on_first(bench, lambda socket, channel, msg: socket == HOME and channel == "req_out" and msg.line == line
                 and msg.op != WRITE_BACK, lambda edge: world.env.after(point.trigger, evict))


async def snoop_after_grant(bench, index, snoop, point):
    world = bench.world
    line = point_line(index)
    address = line << LINE_SHIFT
    agent = world.agent(REQUESTER, line)
    core = world.agent(HOME, line)
    local_home = world.homes[HOME]
    acks = world.env.drivers[(REQUESTER, "rsp_in")]
    beats = world.env.drivers[(REQUESTER, "dat_in")]
    responses = world.env.monitors[(HOME, "rsp_out")]
    label = f"line {line:#x}, {describe(point, snoop)}"

    # Fill the line's set and take the burst lines shared
    if point.crowded:
        mates = set_mates(index)
        bench.info(f"{label}: socket {REQUESTER} reads {len(mates)} lines of set {line % FILTER_SETS:#x} and "
                   f"{point.burst} burst lines shared")
        for other in mates + burst_lines()[:point.burst]:
            world.agent(REQUESTER, other).operate("read_shared", other)
        await bench.wait_until(lambda: world.idle(), 5000, f"{label}: the shared reads")
        await bench.cycles(4 * bench.half_delay + 20)
    start_probe(bench)
    latency = local_home.latency
    log = {}
    newer = {}

    # Read the line unique with the die CompAck held
    bench.info(f"{label}: socket {REQUESTER} reads the line unique with its die CompAck held")
    acks.gap = 1.0
    if point.stalled:
        responses.stall = 1.0
    store_on_grant(core, line, newer)
    if point.burst:
        evict_burst(bench, line, point, log)
    queue_core_read(bench, line, point.offset, snoop)
    await bench.operate(REQUESTER, "read_unique", line)
    if agent.state.get(line, I) not in (E, M):
        bench.fail(f"{label}: socket {REQUESTER} was granted {'ISEM'[agent.state.get(line, I)]} for its ReadUnique")
        bench.check(label)

    # Store and write back while the CompAck waits at the die
    if point.held:
        beats.gap = 1.0
    if not agent.store(line) or not agent.operate("write_back", line):
        bench.fail(f"{label}: socket {REQUESTER} could not store and write the line back")
        bench.check(label)
    value = agent.writebacks[line]
    await bench.cycles(point.hold)
    log["ack_released"] = bench.edge_now()
    acks.gap = 0.0

    # Let the CA-B CompAck go once the requester's CompAck is at the home
    if point.stalled:
        await bench.wait_until(lambda: link_ack_at_home(bench), 3000, f"{label}: the link CompAck at the home")
        await bench.cycles(10)
        log["stall_released"] = bench.edge_now()
        responses.stall = 0.0

    # Let the WriteData beat go once the snoop is at the requesting bridge or answered
    if point.held:
        await bench.wait_until(lambda: received(bench, REQUESTER, SNOOP_OPCODES, address)
                               or (events_of(bench, HOME, "snp_in", snoop, line) and not local_home.snoops), 3000,
                               f"{label}: the snoop at socket {REQUESTER} or its answer")
        await bench.cycles(20)
        beats.gap = 0.0

    # Wait for both sides to finish
    await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line) and not local_home.snoops, 4000,
                           f"{label}: the WriteBack's Comp, the snoop's answer and the core's grant")
    await bench.cycles(4 * bench.half_delay + 40)
    local_home.latency = latency
    return judge_point(bench, label, line, snoop, value, newer, log)


def judge_point(bench, label, line, snoop, value, newer, log):
    """Print the point's order of events, check its outcome and return whether it reached the crossing."""
    address = line << LINE_SHIFT
    grant = first(events_of(bench, HOME, "dat_in", COMP_DATA), lambda event: True)
    cab_ack = first(events_of(bench, HOME, "rsp_out", COMP_ACK), lambda event: True)
    home_snoop = first(events_of(bench, HOME, "snp_in", snoop, line), lambda event: True)
    answers = []
    if home_snoop is not None:
        answers = [event for channel, op in (("rsp_out", SNP_RESP), ("dat_out", SNP_RESP_DATA))
                   for event in events_of(bench, HOME, channel, op, txnid=home_snoop[3].txnid)]
    link_ack = link_ack_at_home(bench)
    remote = received(bench, REQUESTER, SNOOP_OPCODES, address)
    reply = None
    if remote:
        reply = first([(stamp, header) for stamp, header in bench.watches[REQUESTER].tx_headers
                       if header.opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA) and header.txnid == remote[0][1].txnid
                       and stamp >= remote[0][0]], lambda item: True)
    write_back = first(received(bench, HOME, (fl.OP_WRITE_BACK,), address), lambda item: True)
    presented = cab_writebacks_of(bench, HOME, line)
    request = first(events_of(bench, REQUESTER, "req_in", WRITE_BACK, line), lambda event: True)
    comp = request and first(events_of(bench, REQUESTER, "rsp_out", COMP, txnid=request[3].txnid), lambda event: True)
    die_snoops = die_snoops_of(bench, REQUESTER, line)
    # The bridge took the WriteBack before the snoop arrived, and its writeback buffer gave the data
    taken_first = request is not None and remote and request[0] < remote[0][0]
    reached = bool(taken_first and reply is not None and reply[1].opcode == fl.OP_SNP_RESP_DATA and reply[1].dirty)

    def edge(item):
        return item[0] if item else None

    answer = f"{ANSWER_NAMES.get(reply[1].opcode)}{' dirty' if reply[1].dirty else ''}" if reply else None
    bench.info(f"{label}: CA-B CompData edge {edge(grant)}, CA-B CompAck edge {edge(cab_ack)}, local snoop edge "
               f"{edge(home_snoop)}, die CompAck let go edge {log.get('ack_released')}, link CompAck at the home edge "
               f"{edge(link_ack)}, die_rsp_out_ready high again edge {log.get('stall_released')}, Evicts edge "
               f"{log.get('burst')}, WriteBack taken at socket {REQUESTER} edge {edge(request)}, snoop there edges "
               f"{[stamp for stamp, _ in remote]}, answered {answer} at edge {edge(reply)}, die snooped at edges "
               f"{[event[0] for event in die_snoops]}, WriteBack at the home edge {edge(write_back)}, CA-B WriteBacks "
               f"at edges {[event[0] for event in presented]}, die Comp edge {edge(comp)}")
    bench.info(f"{label}: {'reached' if reached else 'did not reach'} the crossing")

    # Give the written-back value to the local home once
    given = [event for event in answers if event[3].op == SNP_RESP_DATA]
    if home_snoop is not None and len(answers) != 1:
        bench.fail(f"{label}: the local snoop got {len(answers)} answers, expected one")
    for event in given:
        seen = event[3]
        if seen.state != I or not seen.dirty or seen.data != value:
            bench.fail(f"{label}: expected SnpRespData I dirty with the value socket {REQUESTER} wrote back, saw state "
                       f"{seen.state} dirty {seen.dirty}")
    if given and presented and presented[0][0] > given[0][0]:
        bench.fail(f"{label}: the WriteBack of socket {REQUESTER} was presented to the local home at edge "
                   f"{presented[0][0]} after the local snoop's answer at edge {given[0][0]} had given its data, so its "
                   f"sender was still present")
    elif len(given) + len(presented) != 1:
        bench.fail(f"{label}: the written-back value reached the local home {len(given)} times in a snoop answer and "
                   f"{len(presented)} times in a CA-B WriteBack, expected once")

    # Answer from the bridge once it holds the WriteBack
    if len(remote) > 1:
        bench.fail(f"{label}: socket {REQUESTER} was snooped {len(remote)} times on the link, expected at most once")
    if taken_first and die_snoops:
        bench.fail(f"{label}: the die of socket {REQUESTER} was snooped at edge {die_snoops[0][0]} although the bridge "
                   f"had taken its WriteBack at edge {request[0]}")
    if comp is None or comp[3].err or comp[3].state != I:
        bench.fail(f"{label}: the WriteBack expected Comp I without err, saw {comp and comp[3]}")
    if "value" not in newer:
        bench.fail(f"{label}: the home core was not granted a unique copy of the line")
    return reached


async def settle_point(bench, line, label):
    """Write the home core's line back (mesh rule 4) and check that memory ends with the golden value."""
    world = bench.world
    core = world.agent(HOME, line)
    if core.state.get(line, I) in (E, M):
        await bench.operate(HOME, "write_back", line)
    memory = world.homes[HOME].memory.get(line)
    golden = world.model.golden.get(line)
    if memory != golden:
        bench.fail(f"{label}: memory holds {memory:#x} for the line, the golden memory {golden:#x}")


async def sweep(dut, snoop, name):
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=world_lines())
    await bench.wait_filter_cleared()
    bench.probing = True
    world = bench.world
    latency = world.homes[HOME].latency
    reached = []
    failed = []
    failures = []
    for index, point in enumerate(POINTS):
        line = point_line(index)
        listeners = list(bench.listeners)
        try:
            if await snoop_after_grant(bench, index, snoop, point):
                reached.append(index)
            await settle_point(bench, line, f"line {line:#x}")
        except AssertionError:
            pass

        # Restore the die and home settings of the point
        bench.listeners[:] = listeners
        world.homes[HOME].latency = latency
        world.env.drivers[(REQUESTER, "rsp_in")].gap = 0.0
        world.env.drivers[(REQUESTER, "dat_in")].gap = 0.0
        world.env.monitors[(HOME, "rsp_out")].stall = 0.0

        # Keep a failed point's errors for the end, and let its traffic finish so the next point starts clean
        if bench.errors:
            failed.append(index)
            bench.info(f"{name}: point {index} failed, its errors are kept for the end of the sweep")
            failures.extend(bench.errors)
            bench.errors.clear()
            try:
                await bench.wait_until(lambda: world.idle(), 5000, f"{name}: traffic of point {index}")
            except AssertionError:
                pass
            failures.extend(bench.errors)
            bench.errors.clear()
    bench.info(f"{name}: {len(reached)} of {len(POINTS)} points reached the crossing: "
               f"{[f'{index} ({describe(POINTS[index], snoop)})' for index in reached]}")
    bench.info(f"{name}: {len(failed)} points failed: {failed}")
    bench.errors[:0] = failures
    if not reached:
        bench.fail(f"{name}: no point had the snoop answered from the writeback buffer of socket {REQUESTER}")
    bench.check(name)
    await finish(bench, name)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_snoop_unique_after_grant(dut):
    """A local SnpUnique ordered after a granted ReadUnique crosses the requester's WriteBack.

    Once the requester's writeback buffer has given the line in its answer, the WriteBack must end
    stale, and memory must end with the home core's newer value.
    """
    await sweep(dut, SNP_UNIQUE, "test_snoop_unique_after_grant")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_snoop_shared_after_grant(dut):
    """A local SnpShared ordered after a granted ReadUnique crosses the requester's WriteBack."""
    await sweep(dut, SNP_SHARED, "test_snoop_shared_after_grant")


TEST_NAMES = ["test_snoop_unique_after_grant", "test_snoop_shared_after_grant"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_snoop_after_grant = bridge_2s_cases(__name__, TEST_NAMES)
