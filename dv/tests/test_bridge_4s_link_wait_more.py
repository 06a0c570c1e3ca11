# Four-socket traffic beside a link that cannot take it

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_link_wait import COMPLETION_BOUND, HALF_DELAY, HOME_LATENCY, OBSERVE, SEND_BOUND  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR  # noqa: E402
from tlm.bench4s import LINKS, SOCKETS, Bench4, home_line, link_of, peer_of  # noqa: E402
from tlm.refmodel import COMP, COMP_DATA, LINE_SHIFT, E, I, M, S  # noqa: E402

REQUESTER = 0
LATE_HOME = 3
FAST_HOME = 1
EVERY_LINK = (1 << LINKS) - 1

# Home answer time that keeps a full REQ credit window outstanding through the observation
SLOW_HOME_LATENCY = 1500
WRITEBACK_OBSERVE = 1000
# Reads beyond that window, which fill whatever queues the link has ahead of its credit check
EXTRA_READS = (0, 4, 8)
SLOW_WRITEBACKS = 4
FAST_WRITEBACKS = 4

# Forwarding sockets: home, holder, requester and a third socket
HOME, HOLDER, READER, THIRD = 0, 1, 2, 3
# A read with a remote phase ahead of its home phase, and one that waits for such a read first
FORWARD_BOUND = 2 * COMPLETION_BOUND
BEHIND_BOUND = 2 * FORWARD_BOUND


def options(**more):
    return {"stall": 0.0, "gap": 0.0, "home_latency": HOME_LATENCY, **more}


def link_up_mask(socket, quiet, waiting):
    return sum(1 << (4 * link) for link in range(LINKS) if {socket, peer_of(socket, link)} != {quiet, waiting})


async def bring_up_without(bench, world_options, quiet, waiting, seed=1):
    """Form every link except the one between quiet and waiting.

    quiet leaves its LINK_CTRL bit for that link clear, so its side stays DISABLED and the side of
    waiting stays in INIT.
    """
    await bench.system_reset(seed=seed, world_options=world_options)
    bench.info(f"programming every socket, socket {quiet} leaving its link {link_of(quiet, waiting)} to socket "
               f"{waiting} disabled")
    tasks = [cocotb.start_soon(bench.program(socket, enable=False)) for socket in SOCKETS]
    for task in tasks:
        await task
    bench.address_map.load()
    for socket in SOCKETS:
        mask = EVERY_LINK & ~(1 << link_of(quiet, waiting)) if socket == quiet else EVERY_LINK
        await bench.apb[socket].write(CSR["CSR_LINK_CTRL"], mask)
    start = bench.edge_now()
    while True:
        status = {socket: await bench.link_status(socket) for socket in SOCKETS}
        if all(status[socket] & 0x111 == link_up_mask(socket, quiet, waiting) for socket in SOCKETS):
            break
        if bench.edge_now() - start > 3000:
            bench.fail(f"links not up as planned after 3000 edges, LINK_STATUS {[hex(v) for v in status.values()]}")
        bench.check("bring-up without one link")
        await bench.cycles(8)
    bench.info(f"five links up {bench.edge_now() - start} edges after LINK_CTRL, socket {quiet} link "
               f"{link_of(quiet, waiting)} disabled and socket {waiting} link {link_of(waiting, quiet)} in INIT")
    await bench.cycles(4 * bench.half_delay + 60)
    await bench.wait_filter_cleared()


async def link_is_up(bench, socket, other):
    return bool(await bench.link_status(socket) & (1 << (4 * link_of(socket, other))))


async def enable_late_link(bench, quiet, waiting):
    """Set the missing LINK_CTRL bit of quiet and return the edge by which both sides are UP."""
    bench.info(f"enabling socket {quiet} link {link_of(quiet, waiting)} to socket {waiting}")
    await bench.apb[quiet].write(CSR["CSR_LINK_CTRL"], EVERY_LINK)
    start = bench.edge_now()
    while not (await link_is_up(bench, quiet, waiting) and await link_is_up(bench, waiting, quiet)):
        if bench.edge_now() - start > 3000:
            bench.fail(f"link between sockets {quiet} and {waiting} not up 3000 edges after it was enabled")
        bench.check("late link bring-up")
        await bench.cycles(4)
    bench.info(f"link between sockets {quiet} and {waiting} up {bench.edge_now() - start} edges after it was enabled")
    return bench.edge_now()


def taken_events(bench, socket, line, opcode=None):
    address = line << LINE_SHIFT
    return [e for e in bench.events if e[1] == socket and e[2] == "req_in" and e[3].addr == address
            and (opcode is None or e[3].op == opcode)]


def sent_headers(bench, sender, receiver, line, opcode):
    address = line << LINE_SHIFT
    return [h for h in bench.watch[(sender, receiver)].tx_headers if h[1].opcode == opcode and h[1].addr == address]


def answer_of(bench, socket, taken, channel, opcode):
    """The die completion of one taken request, or None."""
    if taken is None:
        return None
    return first(bench.events, lambda e: e[1] == socket and e[2] == channel and e[3].op == opcode
                 and e[3].txnid == taken[3].txnid, after=taken[0])


def describe_edge(edge):
    return "never" if edge is None else f"at edge {edge}"


def check_up_reads(bench, lines, issued, problems, untaken):
    """Check that each ReadShared for an UP link was taken, sent and completed within the bounds."""
    for line in lines:
        home = bench.address_map(line)
        taken = next(iter(taken_events(bench, REQUESTER, line)), None)
        sent = next(iter(sent_headers(bench, REQUESTER, home, line, fl.OP_READ_SHARED)), None)
        done = answer_of(bench, REQUESTER, taken, "dat_out", COMP_DATA)
        bench.info(f"line {line:#x} (home {home}): issued at edge {issued}, taken {describe_edge(taken and taken[0])}, "
                   f"on the link {describe_edge(sent and sent[0])}, CompData {describe_edge(done and done[0])}")
        if taken is None:
            problems.append(f"ReadShared of line {line:#x} {untaken(home)} issued at edge {issued} was not taken "
                            f"on die_req_in within {OBSERVE} edges")
            continue
        if sent is None or sent[0] - taken[0] > SEND_BOUND:
            problems.append(f"ReadShared of line {line:#x} taken at edge {taken[0]} was sent on its UP link "
                            f"{describe_edge(sent and sent[0])}, bound {SEND_BOUND} edges")
        if done is None or done[0] - issued > COMPLETION_BOUND:
            problems.append(f"ReadShared of line {line:#x} issued at edge {issued} completed "
                            f"{describe_edge(done and done[0])}, bound {COMPLETION_BOUND} edges")


async def wait_or_observe(bench, pending, limit):
    began = bench.edge_now()
    while pending() and bench.edge_now() - began < limit:
        await bench.cycles(1)
    return bench.edge_now() - began


# Case 1: a second request for a line whose link is disabled
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_second_request_beside_disabled_link(dut):
    """A second die request for a line that waits for a DISABLED link holds no traffic for other links.

    The tracker keeps one entry per line, and the second request waits in its same-line store, so the
    requests behind it go on (the specification's meetings table). Two requesters of socket 0 read a line of socket 3 while socket 0's link 2 is disabled (mesh rule 2 allows it), then
    four lines of sockets 1 and 2 are read. The four must be sent and complete within COMPLETION_BOUND of
    their issue while the two wait, and the two must complete, one after the other, once link 2 is UP.
    """
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    lines = {home: [home_line(home, 0x40 + k) for k in range(4)] for home in SOCKETS}
    await bring_up_without(bench, options(agents_per_socket=2, lines=lines), REQUESTER, LATE_HOME)
    world = bench.world
    world.model.several_requesters = True
    blocked = lines[LATE_HOME][0]
    owner = world.agent(REQUESTER, blocked)
    second = next(agent for agent in world.dies[REQUESTER].agents if agent is not owner)
    others = [lines[home][k] for home in (1, 2) for k in range(2)]
    problems = []

    # Issue the blocked read, a second read of its line, then four reads to UP links
    start_probe(bench)
    bench.info(f"socket {REQUESTER} ReadShared of line {blocked:#x}, homed on socket {LATE_HOME} behind its disabled "
               f"link {link_of(REQUESTER, LATE_HOME)}")
    owner.operate("read_shared", blocked)
    await bench.cycles(20)
    issued = bench.edge_now()
    bench.info(f"a second requester of socket {REQUESTER} reads line {blocked:#x}, then ReadShared of "
               f"{[hex(line) for line in others]}, homed on sockets 1 and 2")
    second.operate("read_shared", blocked)
    for line in others:
        world.agent(REQUESTER, line).operate("read_shared", line)

    # Wait for the four reads, within the bound or until the observation ends
    waited = await wait_or_observe(bench, lambda: any(world.agent(REQUESTER, line).busy(line) for line in others),
                                   OBSERVE)
    check_up_reads(bench, others, issued, problems, lambda home: f"for UP link {link_of(REQUESTER, home)}")
    early = sent_headers(bench, REQUESTER, LATE_HOME, blocked, fl.OP_READ_SHARED)
    if early or any(answer_of(bench, REQUESTER, taken, "dat_out", COMP_DATA) for taken in
                    taken_events(bench, REQUESTER, blocked)):
        problems.append(f"a read of line {blocked:#x} left on the disabled link or completed before it was enabled")
    bench.info(f"after {waited} edges: {len(problems)} problems with the reads beside the disabled link")

    # Enable the late link and let both reads of the blocked line complete
    enabled = bench.edge_now()
    up = await enable_late_link(bench, REQUESTER, LATE_HOME)
    await bench.wait_until(world.idle, 2000, "every read to complete")
    taken = taken_events(bench, REQUESTER, blocked)
    sent = sent_headers(bench, REQUESTER, LATE_HOME, blocked, fl.OP_READ_SHARED)
    done = [answer_of(bench, REQUESTER, event, "dat_out", COMP_DATA) for event in taken]
    bench.info(f"line {blocked:#x}: taken at edges {[e[0] for e in taken]}, on the link at edges {[h[0] for h in sent]}, "
               f"CompData at edges {[e and e[0] for e in done]}")
    if len(taken) != 2 or len(sent) != 2 or None in done:
        problems.append(f"line {blocked:#x}: {len(taken)} reads taken, {len(sent)} sent and "
                        f"{sum(e is not None for e in done)} completed, expected 2 of each")
    else:
        bounds = (COMPLETION_BOUND, 2 * COMPLETION_BOUND)
        for header, answer, bound in zip(sent, sorted(done, key=lambda event: event[0]), bounds):
            if header[0] < enabled or answer[0] - up > bound:
                problems.append(f"read of line {blocked:#x} sent at edge {header[0]} and completed at edge {answer[0]}, "
                                f"expected after the link was enabled at edge {enabled} and within {bound} edges of "
                                f"it coming up at edge {up}")
    for agent in (owner, second):
        if agent.state.get(blocked, I) != S or agent.data.get(blocked) != world.model.golden[blocked]:
            problems.append(f"a requester of socket {REQUESTER} holds line {blocked:#x} in state "
                            f"{'ISEM'[agent.state.get(blocked, I)]}, or with data that differs from the golden memory")
    for line in others:
        bench.expect_state(REQUESTER, line, (S,))
        if world.agent(REQUESTER, line).data.get(line) != world.model.golden[line]:
            problems.append(f"line {line:#x}: data differs from the golden memory")
    await finish(bench, "test_second_request_beside_disabled_link")
    for problem in problems:
        bench.fail(problem)
    bench.check("test_second_request_beside_disabled_link")


# Case 2: WriteBacks for an UP link behind WriteBacks for a link without REQ credit
async def writeback_round(bench, extra, slow_lines, fast_lines, reads, problems):
    """One round of case 2 with extra reads waiting for the slow link's credit ahead of the WriteBacks."""
    world = bench.world
    agent = world.agent(REQUESTER, fast_lines[0])
    credits = len(reads) - extra
    label = f"round with {extra} reads waiting"

    # Take the lines to write back in M
    bench.info(f"{label}: socket {REQUESTER} takes {[hex(line) for line in slow_lines + fast_lines]} unique and "
               f"stores to them")
    for line in slow_lines + fast_lines:
        agent.operate("read_unique", line)
    await bench.wait_until(world.idle, 2000, "the ReadUniques to complete")
    for line in slow_lines + fast_lines:
        if not agent.store(line):
            bench.fail(f"socket {REQUESTER} cannot store to line {line:#x}")
    values = {line: agent.data[line] for line in slow_lines + fast_lines}

    # Use up socket 0's REQ credit on its link to the slowed home
    watch = bench.watch[(REQUESTER, LATE_HOME)]
    world.homes[LATE_HOME].latency = SLOW_HOME_LATENCY
    bench.info(f"{label}: home {LATE_HOME} now answers after {SLOW_HOME_LATENCY} edges; socket {REQUESTER} sends "
               f"{credits} ReadShared to it, its whole REQ credit on link {link_of(REQUESTER, LATE_HOME)}, and "
               f"{extra} more that wait for credit")
    before = watch.used[fl.REQ]
    for line in reads:
        agent.operate("read_shared", line)
    await bench.wait_until(lambda: watch.used[fl.REQ] - before == credits, 500, f"{credits} reads on the link")
    await bench.wait_until(lambda: not world.env.drivers[(REQUESTER, "req_in")].busy, 500, "every read to be taken")
    await bench.cycles(4 * bench.half_delay + 20)
    if watch.used[fl.REQ] - before != credits:
        bench.fail(f"socket {REQUESTER} sent {watch.used[fl.REQ] - before} reads to socket {LATE_HOME}, {credits} "
                   f"REQ credits advertised")
    held = watch.credit_in[fl.REQ] - watch.used[fl.REQ]
    if held:
        bench.fail(f"socket {REQUESTER} still holds {held} REQ credits on its link to socket {LATE_HOME}")
    bench.check("REQ credit of the slow link used up")

    # Write back the slow home's lines, then the fast home's
    start_probe(bench)
    issued = bench.edge_now()
    bench.info(f"{label}: socket {REQUESTER} writes back {[hex(line) for line in slow_lines]} (home {LATE_HOME}, no "
               f"REQ credit), then {[hex(line) for line in fast_lines]} (home {FAST_HOME})")
    for line in slow_lines + fast_lines:
        agent.operate("write_back", line)
    waited = await wait_or_observe(bench, lambda: any(agent.busy(line) for line in fast_lines), WRITEBACK_OBSERVE)
    before = len(problems)
    for line in fast_lines:
        taken = next(iter(taken_events(bench, REQUESTER, line)), None)
        sent = next(iter(sent_headers(bench, REQUESTER, FAST_HOME, line, fl.OP_WRITE_BACK)), None)
        done = answer_of(bench, REQUESTER, taken, "rsp_out", COMP)
        if done is None or done[0] - issued > COMPLETION_BOUND:
            problems.append(f"{label}: WriteBack of line {line:#x} to home {FAST_HOME} issued at edge {issued} was "
                            f"taken {describe_edge(taken and taken[0])}, sent {describe_edge(sent and sent[0])} and "
                            f"completed {describe_edge(done and done[0])}, bound {COMPLETION_BOUND} edges")
    if any(sent_headers(bench, REQUESTER, LATE_HOME, line, fl.OP_WRITE_BACK) for line in slow_lines):
        bench.fail(f"a WriteBack left on socket {REQUESTER}'s link to socket {LATE_HOME} without REQ credit, so the "
                   f"case was not set up")
    bench.info(f"{label}: after {waited} edges, {len(problems) - before} problems with the WriteBacks to home "
               f"{FAST_HOME}")

    # Let the slow home answer and the remaining WriteBacks complete
    world.homes[LATE_HOME].latency = HOME_LATENCY
    await bench.wait_until(world.idle, 2 * SLOW_HOME_LATENCY, "the slow home's reads and WriteBacks")
    for line in slow_lines + fast_lines:
        home = bench.address_map(line)
        taken = next(iter(taken_events(bench, REQUESTER, line)), None)
        sent = next(iter(sent_headers(bench, REQUESTER, home, line, fl.OP_WRITE_BACK)), None)
        done = answer_of(bench, REQUESTER, taken, "rsp_out", COMP)
        bench.info(f"{label}: WriteBack of line {line:#x} (home {home}) issued at edge {issued}: taken "
                   f"{describe_edge(taken and taken[0])}, on the link {describe_edge(sent and sent[0])}, Comp "
                   f"{describe_edge(done and done[0])}")
        if done is None:
            problems.append(f"{label}: WriteBack of line {line:#x} to home {home} did not complete")
        bench.expect_state(REQUESTER, line, (I,))
        if world.homes[home].memory.get(line) != values[line]:
            problems.append(f"{label}: home {home} memory lacks the written-back value of line {line:#x}")
    bench.check(label)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_writebacks_beside_link_without_credit(dut):
    """WriteBacks for a link with REQ credit do not wait for another link's credit.

    The rule checked is the specification's "They hold no other link's traffic, so requests, WriteBacks
    and CompAcks for the links that are UP are taken and sent as usual", applied to a link that is UP
    but has no REQ credit. Note that the specification's meeting table still lets a WriteBack for a
    link without REQ credit hold the tracker's two-entry WriteBack send queue, so that WriteBacks for
    other links wait for that link's next credit. A link that was never UP cannot be used here,
    because a socket can only hold a remote line in M through its home's link, and clearing a
    LINK_CTRL bit has no effect until reset. In each round socket 0 holds lines of sockets 3 and 1 in
    M. Socket 3's home is slowed so that a full window of socket 0's reads stays outstanding there,
    leaving socket 0 no REQ credit on its link to socket 3, and EXTRA_READS more reads wait for that
    credit. The die then writes back the lines of socket 3 and then those of socket 1. The WriteBacks
    to socket 1 must complete within COMPLETION_BOUND of their issue, and the others once socket 3's
    home answers, with the written data in both homes' memories.
    """
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    credits = bench.split[LATE_HOME][link_of(LATE_HOME, REQUESTER)]
    slow_count = [SLOW_WRITEBACKS + credits + extra for extra in EXTRA_READS]
    lines = {LATE_HOME: [home_line(LATE_HOME, 0x40 + k) for k in range(sum(slow_count))],
             FAST_HOME: [home_line(FAST_HOME, 0x40 + k) for k in range(FAST_WRITEBACKS * len(EXTRA_READS))]}
    await bench.bring_up(world_options=options(lines=lines))
    await bench.wait_filter_cleared()
    bench.watchdog = SLOW_HOME_LATENCY + 2000
    problems = []

    # Sweep the reads that wait for the slow link's credit ahead of the WriteBacks
    for index, extra in enumerate(EXTRA_READS):
        slow = lines[LATE_HOME][sum(slow_count[:index]):sum(slow_count[:index + 1])]
        fast = lines[FAST_HOME][FAST_WRITEBACKS * index:FAST_WRITEBACKS * (index + 1)]
        await writeback_round(bench, extra, slow[:SLOW_WRITEBACKS], fast, slow[SLOW_WRITEBACKS:], problems)
    await finish(bench, "test_writebacks_beside_link_without_credit")
    for problem in problems:
        bench.fail(problem)
    bench.check("test_writebacks_beside_link_without_credit")


# Case 3: a forwarding snoop whose forward link is not UP
async def forward_beside_late_link(dut, quiet, waiting, name):
    """Reads of lines held in M and E by HOLDER, from READER and then THIRD, with the HOLDER-READER link not UP."""
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    lines = {HOME: [home_line(HOME, 0x40 + k) for k in range(2)]}
    await bring_up_without(bench, options(lines=lines), quiet, waiting)
    world = bench.world
    dirty, clean = lines[HOME]
    problems = []

    # Let the holder take both lines, one of them modified
    bench.info(f"socket {HOLDER} takes line {dirty:#x} in M and line {clean:#x} in E, both homed on socket {HOME}")
    for line in (dirty, clean):
        await bench.operate(HOLDER, "read_unique", line)
    world.agent(HOLDER, dirty).store(dirty)
    bench.expect_state(HOLDER, dirty, (M,))
    bench.expect_state(HOLDER, clean, (E,))
    await bench.cycles(4 * bench.half_delay + 40)
    bench.check("holder set up")

    # Read both lines from the reader, then from the third socket
    start_probe(bench)
    reader_issued = bench.edge_now()
    bench.info(f"socket {READER} ReadShared of line {dirty:#x} and ReadUnique of line {clean:#x}, each answered by a "
               f"forwarding SnpUnique to socket {HOLDER}, whose link to socket {READER} is not UP")
    world.agent(READER, dirty).operate("read_shared", dirty)
    world.agent(READER, clean).operate("read_unique", clean)
    await bench.cycles(40)
    third_issued = bench.edge_now()
    bench.info(f"socket {THIRD} ReadShared of both lines")
    for line in (dirty, clean):
        world.agent(THIRD, line).operate("read_shared", line)
    readers = [(READER, dirty, reader_issued, FORWARD_BOUND, M), (READER, clean, reader_issued, FORWARD_BOUND, E),
               (THIRD, dirty, third_issued, BEHIND_BOUND, M), (THIRD, clean, third_issued, BEHIND_BOUND, E)]
    waited = await wait_or_observe(bench, lambda: any(world.agent(s, line).busy(line) for s, line, *_ in readers),
                                   OBSERVE)

    # Check each read against its bound and the grant of the decision table
    for socket, line, issued, bound, grant in readers:
        taken = next(iter(taken_events(bench, socket, line)), None)
        done = answer_of(bench, socket, taken, "dat_out", COMP_DATA)
        state = done and "ISEM"[done[3].state]
        bench.info(f"socket {socket} read of line {line:#x}: issued at edge {issued}, CompData "
                   f"{describe_edge(done and done[0])} granting {state}")
        if done is None or done[0] - issued > bound:
            problems.append(f"socket {socket} read of line {line:#x} issued at edge {issued} completed "
                            f"{describe_edge(done and done[0])}, bound {bound} edges")
        elif done[3].state != grant:
            problems.append(f"socket {socket} read of line {line:#x} granted {state}, expected {'ISEM'[grant]}")
    for line in (dirty, clean):
        snoops = [(h[0], h[1].fwd, h[1].fwd_socket) for h in sent_headers(bench, HOME, HOLDER, line, fl.OP_SNP_UNIQUE)]
        bench.info(f"SnpUnique of line {line:#x} from home {HOME} to socket {HOLDER} (edge, fwd, fwd socket): {snoops}")
    if await link_is_up(bench, HOLDER, READER) or await link_is_up(bench, READER, HOLDER):
        bench.fail(f"the link between sockets {HOLDER} and {READER} came up during the observation")
    bench.info(f"after {waited} edges: {len(problems)} problems with the reads beside the link that is not UP")

    # Enable the late link and check the final states and data
    await enable_late_link(bench, quiet, waiting)
    await bench.wait_until(world.idle, 2000, "every read to complete")
    for line, grant in ((dirty, M), (clean, E)):
        bench.expect_state(HOLDER, line, (I,))
        bench.expect_state(READER, line, (I,))
        bench.expect_state(THIRD, line, (grant,))
        if world.agent(THIRD, line).data.get(line) != world.model.golden[line]:
            problems.append(f"socket {THIRD} holds line {line:#x} with data that differs from the golden memory")
    await finish(bench, name)
    for problem in problems:
        bench.fail(problem)
    bench.check(name)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_forward_beside_init_link(dut):
    """A forwarding snoop whose forward link is in INIT does not hold the home's line.

    The specification states no outcome for a holder whose link to the requester is not UP, so the
    rule checked is "transactions that need it wait ... They hold no other link's traffic": the
    home's line and its other requesters must not wait for that link. Socket 1 holds one line of
    socket 0 in M and one in E, socket 1's link to socket 2 is in INIT and socket 2's side is
    DISABLED. Socket 2 reads both lines, then socket 3. Socket 2's reads must complete within
    FORWARD_BOUND and socket 3's within BEHIND_BOUND, with the grants of the decision table for reads,
    and the data is checked against the golden memory.
    """
    await forward_beside_late_link(dut, READER, HOLDER, "test_forward_beside_init_link")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_forward_beside_disabled_link(dut):
    """A forwarding snoop whose forward link is DISABLED does not hold the home's line.

    As test_forward_beside_init_link, with socket 1's link to socket 2 DISABLED and socket 2's side in
    INIT.
    """
    await forward_beside_late_link(dut, HOLDER, READER, "test_forward_beside_disabled_link")


# Case 4: the limit on tracker entries for a link that is not UP
LINK_LIMIT = 32
BEYOND_LIMIT = 2


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_link_limit_beside_disabled_link(dut):
    """Requests for a link that is not UP take at most 32 tracker entries.

    Socket 0 reads 32 lines of socket 3 while its link 2 is disabled, then two lines of sockets 1 and 2,
    which must be taken, sent and complete within COMPLETION_BOUND of their issue. It then reads two
    more lines of socket 3 and two more of sockets 1 and 2. The specification's meetings table holds a
    request past the 32 at the REQ input with every request behind it until the link is UP, so those
    two reads must not complete while the link stays disabled, and every read must complete once the
    link is enabled.
    """
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    late_lines = [home_line(LATE_HOME, 0x80 + k) for k in range(LINK_LIMIT + BEYOND_LIMIT)]
    lines = {home: [home_line(home, 0x80 + k) for k in range(2)] for home in SOCKETS}
    lines[LATE_HOME] = late_lines
    await bring_up_without(bench, options(lines=lines), REQUESTER, LATE_HOME)
    world = bench.world
    first_fast = [lines[1][0], lines[2][0]]
    behind_fast = [lines[1][1], lines[2][1]]
    problems = []

    # Fill the limit for the disabled link, then read lines of the UP links
    start_probe(bench)
    bench.info(f"socket {REQUESTER} reads {LINK_LIMIT} lines of socket {LATE_HOME} behind its disabled link "
               f"{link_of(REQUESTER, LATE_HOME)}, then lines {[hex(line) for line in first_fast]}")
    for line in late_lines[:LINK_LIMIT]:
        world.agent(REQUESTER, line).operate("read_shared", line)
    await bench.cycles(LINK_LIMIT + 20)
    issued = bench.edge_now()
    for line in first_fast:
        world.agent(REQUESTER, line).operate("read_shared", line)
    waited = await wait_or_observe(bench, lambda: any(world.agent(REQUESTER, line).busy(line) for line in first_fast),
                                   OBSERVE)
    check_up_reads(bench, first_fast, issued, problems,
                   lambda home: f"behind {LINK_LIMIT} reads for the disabled link")
    bench.info(f"after {waited} edges: {len(problems)} problems with the reads within the limit")

    # Read past the limit, then lines of the UP links behind those reads
    bench.info(f"socket {REQUESTER} reads {BEYOND_LIMIT} more lines of socket {LATE_HOME}, then lines "
               f"{[hex(line) for line in behind_fast]}")
    for line in late_lines[LINK_LIMIT:]:
        world.agent(REQUESTER, line).operate("read_shared", line)
    for line in behind_fast:
        world.agent(REQUESTER, line).operate("read_shared", line)
    await bench.cycles(OBSERVE)
    for line in behind_fast:
        taken = next(iter(taken_events(bench, REQUESTER, line)), None)
        done = answer_of(bench, REQUESTER, taken, "dat_out", COMP_DATA)
        if done is not None:
            problems.append(f"ReadShared of line {line:#x}, behind reads past the limit of the disabled link, "
                            f"completed at edge {done[0]} before the link was enabled")
    early = [line for line in late_lines if sent_headers(bench, REQUESTER, LATE_HOME, line, fl.OP_READ_SHARED)]
    if early:
        problems.append(f"reads of lines {[hex(line) for line in early]} left on the disabled link")
    bench.info(f"after {OBSERVE} more edges: {len(problems)} problems so far")

    # Enable the late link and let every read complete
    enabled = bench.edge_now()
    await enable_late_link(bench, REQUESTER, LATE_HOME)
    await bench.wait_until(world.idle, 4000, "every read to complete")
    for line in late_lines:
        taken = taken_events(bench, REQUESTER, line)
        sent = sent_headers(bench, REQUESTER, LATE_HOME, line, fl.OP_READ_SHARED)
        done = answer_of(bench, REQUESTER, next(iter(taken), None), "dat_out", COMP_DATA)
        if len(taken) != 1 or len(sent) != 1 or done is None or sent[0][0] < enabled:
            problems.append(f"line {line:#x}: {len(taken)} reads taken, {len(sent)} sent, CompData "
                            f"{describe_edge(done and done[0])}, expected one of each after edge {enabled}")
    for line in late_lines + first_fast + behind_fast:
        bench.expect_state(REQUESTER, line, (S,))
        if world.agent(REQUESTER, line).data.get(line) != world.model.golden[line]:
            problems.append(f"line {line:#x}: data differs from the golden memory")
    await finish(bench, "test_link_limit_beside_disabled_link")
    for problem in problems:
        bench.fail(problem)
    bench.check("test_link_limit_beside_disabled_link")


# Case 5: the same-line store fills behind a DISABLED link
STORE_SLOTS = 8
# One read holds the line's entry, the store takes the next eight, and the last waits at the input
BLOCKED_READS = 1 + STORE_SLOTS + 1


def check_in_order(bench, line, taken, done, problems):
    """Check that the die reads of one line completed in the order in which die_req_in took them."""
    order = [event[3].txnid for event in taken]
    finished = [event[3].txnid for event in sorted((event for event in done if event), key=lambda event: event[0])]
    bench.info(f"line {line:#x}: txnids taken {order}, completed {finished}")
    if finished != order:
        problems.append(f"line {line:#x}: reads completed in txnid order {finished}, taken in order {order}")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_store_full_beside_disabled_link(dut):
    """A same-line request past the store's eight slots holds the REQ input.

    Socket 0 reads a line of socket 3 while its link 2 is disabled, then nine more requesters of socket 0
    read the same line. The first read takes the line's tracker entry, the store takes the next eight,
    and the tenth waits at the tracker input, so a read of a line of socket 1 issued after them must not
    be sent while the link stays disabled. Once the link is UP, the ten reads must complete in the order
    in which they were taken, each within COMPLETION_BOUND of the one before, and the read for socket 1
    within 2 * COMPLETION_BOUND, with the data of the golden memory.
    """
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    lines = {home: [home_line(home, 0x40 + k) for k in range(2)] for home in SOCKETS}
    await bring_up_without(bench, options(agents_per_socket=BLOCKED_READS, lines=lines), REQUESTER, LATE_HOME)
    world = bench.world
    world.model.several_requesters = True
    blocked = lines[LATE_HOME][0]
    fast = lines[FAST_HOME][0]
    agents = world.dies[REQUESTER].agents
    problems = []

    # Issue the blocked read, nine more of its line, then a read for an UP link
    start_probe(bench)
    bench.info(f"socket {REQUESTER} ReadShared of line {blocked:#x}, homed on socket {LATE_HOME} behind its disabled "
               f"link {link_of(REQUESTER, LATE_HOME)}")
    agents[0].operate("read_shared", blocked)
    await bench.cycles(20)
    bench.info(f"{BLOCKED_READS - 1} more requesters of socket {REQUESTER} read line {blocked:#x}")
    for agent in agents[1:]:
        agent.operate("read_shared", blocked)
    await bench.cycles(4 * BLOCKED_READS)
    bench.info(f"socket {REQUESTER} ReadShared of line {fast:#x}, homed on socket {FAST_HOME} behind UP link "
               f"{link_of(REQUESTER, FAST_HOME)}")
    agents[0].operate("read_shared", fast)
    await bench.cycles(OBSERVE)

    # Nothing of either line may have left while the store is full
    taken = taken_events(bench, REQUESTER, blocked)
    bench.info(f"after {OBSERVE} edges: {len(taken)} reads of line {blocked:#x} taken on die_req_in")
    if sent_headers(bench, REQUESTER, LATE_HOME, blocked, fl.OP_READ_SHARED):
        problems.append(f"a read of line {blocked:#x} left on the disabled link")
    early = sent_headers(bench, REQUESTER, FAST_HOME, fast, fl.OP_READ_SHARED)
    if early:
        problems.append(f"ReadShared of line {fast:#x} was sent at edge {early[0][0]} past a full same-line store")

    # Enable the late link and let every read complete
    up = await enable_late_link(bench, REQUESTER, LATE_HOME)
    await bench.wait_until(world.idle, (BLOCKED_READS + 2) * COMPLETION_BOUND, "every read to complete")
    taken = taken_events(bench, REQUESTER, blocked)
    sent = sent_headers(bench, REQUESTER, LATE_HOME, blocked, fl.OP_READ_SHARED)
    done = [answer_of(bench, REQUESTER, event, "dat_out", COMP_DATA) for event in taken]
    if len(taken) != BLOCKED_READS or len(sent) != BLOCKED_READS or None in done:
        problems.append(f"line {blocked:#x}: {len(taken)} reads taken, {len(sent)} sent and "
                        f"{sum(event is not None for event in done)} completed, expected {BLOCKED_READS} of each")
    else:
        check_in_order(bench, blocked, taken, done, problems)
        for index, answer in enumerate(sorted(done, key=lambda event: event[0])):
            if answer[0] - up > (index + 1) * COMPLETION_BOUND:
                problems.append(f"read {index} of line {blocked:#x} completed at edge {answer[0]}, beyond "
                                f"{index + 1} * {COMPLETION_BOUND} edges of the link coming up at edge {up}")
    fast_taken = next(iter(taken_events(bench, REQUESTER, fast)), None)
    fast_done = answer_of(bench, REQUESTER, fast_taken, "dat_out", COMP_DATA)
    bench.info(f"line {fast:#x}: taken {describe_edge(fast_taken and fast_taken[0])}, CompData "
               f"{describe_edge(fast_done and fast_done[0])}, link up at edge {up}")
    if fast_done is None or fast_done[0] - up > 2 * COMPLETION_BOUND:
        problems.append(f"ReadShared of line {fast:#x} completed {describe_edge(fast_done and fast_done[0])}, bound "
                        f"2 * {COMPLETION_BOUND} edges after the link came up at edge {up}")
    for agent in agents:
        if agent.state.get(blocked, I) != S or agent.data.get(blocked) != world.model.golden[blocked]:
            problems.append(f"a requester of socket {REQUESTER} holds line {blocked:#x} in state "
                            f"{'ISEM'[agent.state.get(blocked, I)]}, or with data that differs from the golden memory")
    if agents[0].data.get(fast) != world.model.golden[fast]:
        problems.append(f"line {fast:#x}: data differs from the golden memory")
    await finish(bench, "test_store_full_beside_disabled_link")
    for problem in problems:
        bench.fail(problem)
    bench.check("test_store_full_beside_disabled_link")


# Case 6: a stream of same-line reads for an UP link
STREAM_READS = 6
STREAM_HOLDER = 2
# The driver offers one request a cycle, and each waits at most the skid and the tracker's compare
TAKE_BOUND = 2 * (STREAM_READS + 1) + 8


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_same_line_stream(dut):
    """Same-line reads for an UP link enter the tracker one after another, in arrival order.

    Socket 2 holds a line of socket 1 in S. Six requesters of socket 0 then read the line back to back,
    followed by a read of a line of socket 3. A holder in M is not used, because in 4S the first read
    may then be granted M with the dirty data, and the reads behind it would ask for a line their own
    die holds in M. Every request must be taken on die_req_in within
    TAKE_BOUND of its issue, the read of socket 3's line must complete within COMPLETION_BOUND, and
    the six reads must complete in the order in which they were taken, the k-th (from 0) within
    (k + 2) * COMPLETION_BOUND, with the data of the golden memory.
    """
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    lines = {home: [home_line(home, 0x40 + k) for k in range(2)] for home in SOCKETS}
    await bench.bring_up(world_options=options(agents_per_socket=STREAM_READS, lines=lines))
    await bench.wait_filter_cleared()
    world = bench.world
    world.model.several_requesters = True
    line = lines[FAST_HOME][0]
    other = lines[LATE_HOME][0]
    agents = world.dies[REQUESTER].agents
    problems = []

    # Let another socket share the line
    bench.info(f"socket {STREAM_HOLDER} reads line {line:#x} (home {FAST_HOME}) shared")
    await bench.operate(STREAM_HOLDER, "read_shared", line)
    await bench.cycles(4 * bench.half_delay + 40)

    # Read the line from every requester of socket 0, then another home's line
    start_probe(bench)
    issued = bench.edge_now()
    bench.info(f"{STREAM_READS} requesters of socket {REQUESTER} read line {line:#x}, then line {other:#x} "
               f"(home {LATE_HOME})")
    for agent in agents:
        agent.operate("read_shared", line)
    agents[0].operate("read_shared", other)
    await bench.wait_until(world.idle, (STREAM_READS + 2) * COMPLETION_BOUND, "every read to complete")

    # Check the takes, the order and the data
    taken = taken_events(bench, REQUESTER, line)
    done = [answer_of(bench, REQUESTER, event, "dat_out", COMP_DATA) for event in taken]
    other_taken = next(iter(taken_events(bench, REQUESTER, other)), None)
    other_done = answer_of(bench, REQUESTER, other_taken, "dat_out", COMP_DATA)
    bench.info(f"line {line:#x}: taken at edges {[event[0] for event in taken]}, CompData at edges "
               f"{[event and event[0] for event in done]}; line {other:#x} taken "
               f"{describe_edge(other_taken and other_taken[0])}, CompData {describe_edge(other_done and other_done[0])}")
    late = [event[0] for event in taken + [other_taken] if event and event[0] - issued > TAKE_BOUND]
    if len(taken) != STREAM_READS or other_taken is None or late:
        problems.append(f"{len(taken)} reads of line {line:#x} and {int(other_taken is not None)} of line {other:#x} "
                        f"taken, takes at edges {late} beyond {TAKE_BOUND} edges of the issue at edge {issued}")
    if other_done is None or other_done[0] - issued > COMPLETION_BOUND:
        problems.append(f"ReadShared of line {other:#x} completed {describe_edge(other_done and other_done[0])}, "
                        f"bound {COMPLETION_BOUND} edges after edge {issued}")
    if None in done:
        problems.append(f"line {line:#x}: {sum(event is not None for event in done)} of {len(taken)} reads completed")
    else:
        check_in_order(bench, line, taken, done, problems)
        for index, answer in enumerate(sorted(done, key=lambda event: event[0])):
            if answer[0] - issued > (index + 2) * COMPLETION_BOUND:
                problems.append(f"read {index} of line {line:#x} completed at edge {answer[0]}, beyond "
                                f"{index + 2} * {COMPLETION_BOUND} edges of edge {issued}")
    for agent in agents:
        if agent.state.get(line, I) != S or agent.data.get(line) != world.model.golden[line]:
            problems.append(f"a requester of socket {REQUESTER} holds line {line:#x} in state "
                            f"{'ISEM'[agent.state.get(line, I)]}, or with data that differs from the golden memory")
    await finish(bench, "test_same_line_stream")
    for problem in problems:
        bench.fail(problem)
    bench.check("test_same_line_stream")


TEST_NAMES = [
    "test_second_request_beside_disabled_link",
    "test_writebacks_beside_link_without_credit",
    "test_forward_beside_init_link",
    "test_forward_beside_disabled_link",
    "test_link_limit_beside_disabled_link",
    "test_store_full_beside_disabled_link",
    "test_same_line_stream",
]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_link_wait_more = bridge_4s_cases(__name__, TEST_NAMES)
