# Four-socket protocol tests: remote phases, forwarding and the domain-unique bit

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import KnownFailure, bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS  # noqa: E402
from tlm.bench4s import SOCKETS, Bench4, home_line, link_of  # noqa: E402
from tlm.refmodel import (COMP_ACK, COMP_DATA, LINE_SHIFT,  # noqa: E402
                          SNP_RESP, SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, STATE_NAMES, WRITE_BACK, E, I, M, S)

HOME = 0
SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)
LINK_OPCODE = {SNP_SHARED: fl.OP_SNP_SHARED, SNP_UNIQUE: fl.OP_SNP_UNIQUE}
REQUEST_OPCODE = {"read_shared": fl.OP_READ_SHARED, "read_unique": fl.OP_READ_UNIQUE, "clean_unique": fl.OP_CLEAN_UNIQUE}


async def protocol_bench(dut, lines=None, half_delay=4, home_latency=20, seed=1, held=(), held_after=()):
    """Bring up four sockets with die traffic at full rate.

    held and held_after list (sender, class, receiver) credit holds at the PHY, taken before the
    links come up (so the receiver's whole advertisement is held) or once they are up.
    """
    bench = Bench4(dut, half_delay)
    await bench.start()
    for sender, cls, receiver in held:
        bench.hold_credits(sender, cls, receiver)
        bench.info(f"every {fl.CLASS_NAMES[cls]} credit that socket {sender} returns to socket {receiver} is held in the PHY")
    options = {"stall": 0.0, "gap": 0.0, "home_latency": home_latency}
    if lines is not None:
        options["lines"] = lines
    else:
        options["lines_per_home"] = 16
    await bench.bring_up(world_options=options, seed=seed)
    for sender, cls, receiver in held_after:
        bench.hold_credits(sender, cls, receiver)
        bench.info(f"from now on every {fl.CLASS_NAMES[cls]} credit that socket {sender} returns to socket {receiver} is held")
    bench.watchdog = 3000
    return bench


def name(state):
    return STATE_NAMES.get(state, str(state))


def sent(bench, sender, receiver, opcodes, line=None, after=0):
    """Headers socket sender put on its link to receiver, as (edge, header)."""
    return [(stamp, header) for stamp, header in bench.watch[(sender, receiver)].tx_headers
            if header.opcode in opcodes and stamp >= after and (line is None or header.addr == line << LINE_SHIFT)]


def arrived(bench, sender, receiver, opcodes, after=0):
    """Headers from sender sampled at receiver's PHY, as (edge, header)."""
    return [(stamp, header) for stamp, header in bench.watch[(sender, receiver)].rx_headers
            if header.opcode in opcodes and stamp >= after]


def die_events(bench, socket, channel, predicate=lambda msg: True, after=0):
    return [event for event in bench.events if event[1] == socket and event[2] == channel and hasattr(event[3], "op")
            and event[0] >= after and predicate(event[3])]


def cab_reads(bench, home, line, after=0):
    return die_events(bench, home, "req_out", lambda m: m.line == line and m.op != WRITE_BACK, after)


def set_modified(bench, socket, line, value):
    """Let socket's die write value into a line it holds in E or M."""
    agent = bench.world.agent(socket, line)
    if agent.state.get(line, I) not in (E, M):
        bench.fail(f"setup: socket {socket} cannot write line {line:#x} held in {name(agent.state.get(line, I))}")
        bench.check("setup")
    bench.world.model.store(socket, line, value)
    agent.state[line] = M
    agent.data[line] = value


async def modify(bench, socket, line):
    agent = await bench.operate(socket, "read_unique", line)
    await bench.operate(socket, "store", line)
    return agent.data[line]


def check_remote_phase(bench, label, requester, line, request, snooped, forwarder, grant, home_phase, dirty=None,
                       asked=None):
    """Check one read's remote phase at the link level against the decision table.

    snooped maps each socket the home must snoop to its snoop opcode; forwarder is the socket that
    must forward (None when no data may go straight to the requester); asked is the socket whose
    snoop must carry fwd = 1 when it differs from forwarder (a forwarding snoop answered without
    data); grant is the state the requester must be given; home_phase says whether a CA-B read
    must follow the remote phase. Returns the edges of the main events, or None when a check failed.
    """
    problems = []
    home = HOME
    address = line << LINE_SHIFT
    req = first(sent(bench, requester, home, (REQUEST_OPCODE[request],), line), lambda h: True)
    if req is None:
        bench.fail(f"{label}: socket {requester}'s {request} never went on its link to home {home}")
        return None
    tracker = req[1].txnid
    edges = {"request": req[0]}

    # Snoops from the home
    for target in SOCKETS:
        if target in (home, requester):
            continue
        snoops = sent(bench, home, target, SNOOP_OPCODES, line, after=req[0])
        expected = snooped.get(target)
        if expected is None:
            if snoops:
                problems.append(f"home sent socket {target} {[(h.opcode, h.fwd) for _, h in snoops]}, no snoop expected")
            continue
        if len(snoops) != 1:
            problems.append(f"home sent socket {target} {len(snoops)} snoops of the line, one "
                            f"{'SnpShared' if expected == SNP_SHARED else 'SnpUnique'} expected")
            continue
        stamp, header = snoops[0]
        forwarding = target == forwarder
        wanted = (LINK_OPCODE[expected], int(forwarding or target == asked))
        if (header.opcode, header.fwd) != wanted:
            problems.append(f"home snooped socket {target} with opcode {header.opcode} fwd {header.fwd}, expected opcode "
                            f"{wanted[0]} fwd {wanted[1]}")
        if (forwarding or target == asked) and (header.fwd_socket != requester or header.dbid != tracker):
            problems.append(f"forwarding snoop to socket {target} names fwd socket {header.fwd_socket} and dbid "
                            f"{header.dbid}, expected socket {requester} and tracker entry {tracker}")
        edges[f"snoop {target}"] = stamp
        answer = first(sent(bench, target, home, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA), after=stamp),
                       lambda h: h[1].txnid == header.txnid)
        if answer is None:
            problems.append(f"socket {target} never answered the home's snoop")
        else:
            edges[f"answer {target}"] = answer[0]
            if forwarding and (answer[1].opcode, answer[1].fwd) != (fl.OP_SNP_RESP, 1):
                problems.append(f"forwarder {target} answered the home with opcode {answer[1].opcode} fwd {answer[1].fwd}, "
                                f"SnpResp with fwd 1 expected")
            if forwarding and dirty is not None and answer[1].dirty != int(dirty):
                problems.append(f"forwarder {target} answered with dirty {answer[1].dirty}, {int(dirty)} expected")

    # Data straight from the forwarder and Comp from the home
    if forwarder is not None:
        data = sent(bench, forwarder, requester, (fl.OP_COMP_DATA,), after=req[0])
        data = [item for item in data if item[1].txnid == tracker]
        if len(data) != 1 or data[0][1].fwd != 1 or data[0][1].state != grant:
            problems.append(f"socket {forwarder} sent socket {requester} "
                            f"{[(name(h.state), h.fwd) for _, h in data]} as forwarded CompData, one with fwd 1 and "
                            f"{name(grant)} expected")
        else:
            edges["forwarded data"] = data[0][0]
        comps = [item for item in sent(bench, home, requester, (fl.OP_COMP,), after=req[0]) if item[1].txnid == tracker]
        if len(comps) != 1 or comps[0][1].state != grant:
            problems.append(f"home sent socket {requester} Comp {[name(h.state) for _, h in comps]}, one Comp "
                            f"{name(grant)} expected")
        else:
            edges["comp"] = comps[0][0]
    home_data = [item for item in sent(bench, home, requester, (fl.OP_COMP_DATA,), after=req[0]) if item[1].txnid == tracker]
    if forwarder is not None and home_data:
        problems.append(f"home sent socket {requester} its own CompData although the line was forwarded")
    if forwarder is None and (len(home_data) != 1 or home_data[0][1].fwd or home_data[0][1].state != grant):
        problems.append(f"home sent socket {requester} CompData {[(name(h.state), h.fwd) for _, h in home_data]}, "
                        f"one with fwd 0 and {name(grant)} expected")

    # Home phase only when no data reached the requester
    reads = cab_reads(bench, home, line, after=req[0])
    if home_phase:
        last_answer = max([stamp for key, stamp in edges.items() if key.startswith("answer")], default=req[0])
        if len(reads) != 1:
            problems.append(f"expected one CA-B read at home {home} after the remote phase, saw {len(reads)}")
        elif reads[0][0] < last_answer:
            problems.append(f"CA-B read presented at edge {reads[0][0]}, before the last snoop answer was sent "
                            f"(edge {last_answer})")
    elif reads:
        problems.append(f"home phase ran (CA-B {[e[3].op for e in reads]}) although data went to the requester")

    # Die of the requester, for this read only
    die_req = first(die_events(bench, requester, "req_in", lambda m: m.line == line), lambda e: True)
    die_txnid = die_req[3].txnid if die_req else None
    data = die_events(bench, requester, "dat_out", lambda m: m.op == COMP_DATA and m.txnid == die_txnid, after=req[0])
    if len(data) != 1 or data[0][3].state != grant:
        problems.append(f"socket {requester}'s die received CompData {[name(e[3].state) for e in data]}, {name(grant)} expected")
    else:
        edges["die data"] = data[0][0]
    for problem in problems:
        bench.fail(f"{label}: {problem}")
    bench.info(f"{label}: edges {edges}")
    return None if problems else edges


async def read_and_check(bench, label, requester, request, line, **expect):
    start_probe(bench)
    await bench.operate(requester, request, line)
    await bench.cycles(4 * bench.half_delay + 40)
    return check_remote_phase(bench, label, requester, line, request, **expect)


def expect_states(bench, line, states):
    for socket, allowed in states.items():
        bench.expect_state(socket, line, allowed)
    data_holders = [socket for socket in states if bench.state_of(socket, line) != I]
    for socket in data_holders:
        if bench.world.agent(socket, line).data.get(line) != bench.world.model.golden.get(line):
            bench.fail(f"socket {socket} holds line {line:#x} with a stale value")


# Decision table
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_readshared_clean_holders_forward(dut):
    bench = await protocol_bench(dut)
    line = bench.world.lines[HOME][0]
    bench.info(f"line {line:#x}: socket 1 reads it shared from the home")
    await read_and_check(bench, "first ReadShared", 1, "read_shared", line, snooped={}, forwarder=None, grant=S,
                         home_phase=True)
    bench.info(f"line {line:#x}: socket 3 ReadShared with socket 1 holding S: SnpShared forwarding from socket 1")
    await read_and_check(bench, "ReadShared, P' = {1}, U = 0", 3, "read_shared", line, snooped={1: SNP_SHARED},
                         forwarder=1, grant=S, home_phase=False, dirty=False)
    bench.info(f"line {line:#x}: socket 2 ReadShared with sockets 1 and 3 holding S: only the lowest, socket 1, is snooped")
    await read_and_check(bench, "ReadShared, P' = {1, 3}, U = 0", 2, "read_shared", line, snooped={1: SNP_SHARED},
                         forwarder=1, grant=S, home_phase=False, dirty=False)
    expect_states(bench, line, {1: (S,), 2: (S,), 3: (S,)})
    await finish(bench, "test_readshared_clean_holders_forward")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_readshared_unique_owner(dut):
    bench = await protocol_bench(dut)
    clean, dirty = bench.world.lines[HOME][0:2]
    bench.info(f"line {clean:#x}: socket 2 holds it E; socket 1 ReadShared invalidates and forwards, grant E")
    await bench.operate(2, "read_unique", clean)
    await read_and_check(bench, "ReadShared, P' = {2} in E, U = 1", 1, "read_shared", clean, snooped={2: SNP_UNIQUE},
                         forwarder=2, grant=E, home_phase=False, dirty=False)
    expect_states(bench, clean, {1: (E,), 2: (I,)})
    bench.info(f"line {dirty:#x}: socket 3 holds it M; socket 1 ReadShared invalidates and forwards, grant M")
    await modify(bench, 3, dirty)
    await read_and_check(bench, "ReadShared, P' = {3} in M, U = 1", 1, "read_shared", dirty, snooped={3: SNP_UNIQUE},
                         forwarder=3, grant=M, home_phase=False, dirty=True)
    expect_states(bench, dirty, {1: (M,), 3: (I,)})
    await finish(bench, "test_readshared_unique_owner")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_unique_request_shared_holders(dut):
    bench = await protocol_bench(dut)
    line, other = bench.world.lines[HOME][0:2]
    bench.info(f"line {line:#x}: sockets 1 and 3 hold S; socket 2 ReadUnique snoops both without forwarding, then home phase")
    await bench.operate(1, "read_shared", line)
    await bench.operate(3, "read_shared", line)
    await read_and_check(bench, "ReadUnique, P' = {1, 3}, U = 0", 2, "read_unique", line,
                         snooped={1: SNP_UNIQUE, 3: SNP_UNIQUE}, forwarder=None, grant=E, home_phase=True)
    expect_states(bench, line, {1: (I,), 2: (E,), 3: (I,)})
    bench.info(f"line {other:#x}: sockets 1 and 2 hold S; socket 2 CleanUnique snoops socket 1, then home phase")
    await bench.operate(1, "read_shared", other)
    await bench.operate(2, "read_shared", other)
    await read_and_check(bench, "CleanUnique, P' = {1}, U = 0", 2, "clean_unique", other, snooped={1: SNP_UNIQUE},
                         forwarder=None, grant=E, home_phase=True)
    expect_states(bench, other, {1: (I,), 2: (E,)})
    await finish(bench, "test_unique_request_shared_holders")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_unique_request_unique_owner(dut):
    bench = await protocol_bench(dut)
    line, other = bench.world.lines[HOME][0:2]
    bench.info(f"line {line:#x}: socket 1 holds M; socket 3 ReadUnique gets it forwarded in M")
    await modify(bench, 1, line)
    await read_and_check(bench, "ReadUnique, P' = {1} in M, U = 1", 3, "read_unique", line, snooped={1: SNP_UNIQUE},
                         forwarder=1, grant=M, home_phase=False, dirty=True)
    expect_states(bench, line, {1: (I,), 3: (M,)})
    bench.info(f"line {other:#x}: socket 2 held S and lost it to socket 3's ReadUnique; its CleanUnique is "
               f"answered as a ReadShared with U = 1")
    await bench.operate(2, "read_shared", other)
    await bench.operate(3, "read_unique", other)
    await read_and_check(bench, "CleanUnique, P' = {3} in E, U = 1", 2, "clean_unique", other, snooped={3: SNP_UNIQUE},
                         forwarder=3, grant=E, home_phase=False, dirty=False)
    expect_states(bench, other, {2: (E,), 3: (I,)})
    await finish(bench, "test_unique_request_unique_owner")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_home_phase_when_nothing_forwarded(dut):
    bench = await protocol_bench(dut)
    line = bench.world.lines[HOME][0]
    holder = bench.world.agent(1, line)
    holder.clean_without_data = True
    bench.info(f"line {line:#x}: socket 1 holds S and answers snoops without data; socket 2 ReadShared falls back "
               f"to the home phase")
    await bench.operate(1, "read_shared", line)
    edges = await read_and_check(bench, "ReadShared, holder returns no data", 2, "read_shared", line,
                                 snooped={1: SNP_SHARED}, forwarder=None, grant=S, home_phase=True, asked=1)
    answers = sent(bench, 1, HOME, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA), line=None)
    if edges is not None and [(h.opcode, h.fwd) for _, h in answers] != [(fl.OP_SNP_RESP, 0)]:
        bench.fail(f"socket 1 answered {[(h.opcode, h.fwd) for _, h in answers]}, one SnpResp with fwd 0 expected")
    expect_states(bench, line, {1: (S, I), 2: (S,)})
    await finish(bench, "test_home_phase_when_nothing_forwarded")


# Three-hop forwarding in both orders
def kicker(bench, sender, receiver, count=60):
    """Reads by sender of lines homed on receiver; each puts sequenced flits on sender's link to receiver."""
    spare = iter(bench.world.lines[receiver][-count:])

    async def kick():
        line = next(spare)
        bench.world.agent(sender, line).operate("read_shared", line)
    return kick


def spare_lines(home, count=60):
    return [home_line(home, 0x400 + k) for k in range(count)]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_forward_before_comp(dut):
    requester, owner = 2, 1
    lines = {HOME: [home_line(HOME, 0x10)] + spare_lines(HOME)}
    bench = await protocol_bench(dut, lines=lines, held=[(requester, fl.RSP, HOME)])
    line = lines[HOME][0]
    await modify(bench, owner, line)
    start_probe(bench)
    bench.info(f"line {line:#x}: socket {owner} holds M; socket {requester} ReadShared while the home's Comp cannot leave")
    bench.world.agent(requester, line).operate("read_shared", line)
    await bench.cycles(300)
    data = die_events(bench, requester, "dat_out", lambda m: m.op == COMP_DATA)
    acks = sent(bench, requester, HOME, (fl.OP_COMP_ACK,))
    if len(data) != 1 or data[0][3].state != M:
        bench.fail(f"socket {requester}'s die has CompData {[name(e[3].state) for e in data]} while the Comp is held, "
                   f"one forwarded CompData M expected at once")
    if acks:
        bench.fail(f"socket {requester} sent CompAck to the home at edge {acks[0][0]} before the home's Comp arrived")
    bench.info(f"line {line:#x}: returning the RSP credits")
    await bench.give_credits(requester, fl.RSP, None, kicker(bench, requester, HOME), receiver=HOME)
    await bench.wait_until(bench.world.idle, 2000, "the read to complete")
    await bench.cycles(4 * bench.half_delay + 40)
    edges = check_remote_phase(bench, "forwarded data before Comp", requester, line, "read_shared",
                               snooped={owner: SNP_UNIQUE}, forwarder=owner, grant=M, home_phase=False, dirty=True)
    if edges is not None:
        comp = first(arrived(bench, HOME, requester, (fl.OP_COMP,)), lambda h: True)
        ack = first(sent(bench, requester, HOME, (fl.OP_COMP_ACK,)), lambda h: True)
        die_ack = first(die_events(bench, requester, "rsp_in", lambda m: m.op == COMP_ACK), lambda e: True)
        if comp is None or ack is None or die_ack is None or not (edges["die data"] < comp[0] < ack[0]):
            bench.fail(f"expected die CompData before the Comp arrived and CompAck to the home after it: die data edge "
                       f"{edges['die data']}, Comp arrival {comp and comp[0]}, die CompAck {die_ack and die_ack[0]}, "
                       f"CompAck sent {ack and ack[0]}")
        elif ack[1].txnid != comp[1].dbid:
            bench.fail(f"CompAck to the home carries txnid {ack[1].txnid}, the Comp's dbid was {comp[1].dbid}")
    expect_states(bench, line, {owner: (I,), requester: (M,)})
    await finish(bench, "test_forward_before_comp")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_forward_after_comp(dut):
    requester, owner = 2, 1
    lines = {HOME: [home_line(HOME, 0x11)], owner: spare_lines(owner)}
    bench = await protocol_bench(dut, lines=lines, held=[(requester, fl.DAT, owner)])
    line = lines[HOME][0]
    await modify(bench, owner, line)
    start_probe(bench)
    bench.info(f"line {line:#x}: socket {owner} holds M; socket {requester} ReadUnique while socket {owner} has no DAT "
               f"credit towards it")
    bench.world.agent(requester, line).operate("read_unique", line)
    await bench.cycles(300)
    comp = first(arrived(bench, HOME, requester, (fl.OP_COMP,)), lambda h: True)
    early = die_events(bench, requester, "dat_out", lambda m: m.op == COMP_DATA)
    if comp is None:
        bench.fail(f"the home's Comp did not reach socket {requester} while the forwarded data was held")
    if early:
        bench.fail(f"socket {requester}'s die received CompData at edge {early[0][0]} before any forwarded data arrived")
    bench.info(f"line {line:#x}: returning the DAT credits")
    await bench.give_credits(requester, fl.DAT, None, kicker(bench, requester, owner), receiver=owner)
    await bench.wait_until(bench.world.idle, 2000, "the read to complete")
    await bench.cycles(4 * bench.half_delay + 40)
    edges = check_remote_phase(bench, "forwarded data after Comp", requester, line, "read_unique",
                               snooped={owner: SNP_UNIQUE}, forwarder=owner, grant=M, home_phase=False, dirty=True)
    if edges is not None:
        data = first(arrived(bench, owner, requester, (fl.OP_COMP_DATA,)), lambda h: h[1].fwd == 1)
        die_ack = first(die_events(bench, requester, "rsp_in", lambda m: m.op == COMP_ACK), lambda e: True)
        ack = first(sent(bench, requester, HOME, (fl.OP_COMP_ACK,)), lambda h: True)
        if data is None or die_ack is None or ack is None or not (comp[0] < data[0] <= edges["die data"] < die_ack[0] <= ack[0]):
            bench.fail(f"expected Comp, then forwarded data, die CompData, die CompAck and CompAck to the home: Comp "
                       f"{comp and comp[0]}, data {data and data[0]}, die data {edges['die data']}, die CompAck "
                       f"{die_ack and die_ack[0]}, CompAck sent {ack and ack[0]}")
    expect_states(bench, line, {owner: (I,), requester: (M,)})
    await finish(bench, "test_forward_after_comp")


# Snoop engine gathering three peers
async def local_snoop(bench, op, line, limit=1000):
    """Send a snoop from home HOME's local home to CA-B and return the bridge's answer event."""
    done = []
    bench.world.homes[HOME]._snoop_cab(line, op, lambda: done.append(bench.edge_now()))
    await bench.wait_until(lambda: done, limit, f"the answer to the local {op} of line {line:#x}")
    answers = die_events(bench, HOME, "rsp_out", lambda m: m.op == SNP_RESP) + \
        die_events(bench, HOME, "dat_out", lambda m: m.op == SNP_RESP_DATA)
    snoop = first(die_events(bench, HOME, "snp_in", lambda m: m.line == line), lambda e: True)
    return snoop, [event for event in answers if snoop is not None and event[3].txnid == snoop[3].txnid]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_snoop_combines_three_peers(dut):
    bench = await protocol_bench(dut)
    world = bench.world
    cases = [
        (world.lines[HOME][0], SNP_SHARED, {1: False, 2: True, 3: False}, (SNP_RESP_DATA, S, 0)),
        (world.lines[HOME][1], SNP_UNIQUE, {1: True, 2: True, 3: True}, (SNP_RESP, I, 0)),
        (world.lines[HOME][2], SNP_UNIQUE, {1: True, 2: False, 3: True}, (SNP_RESP_DATA, I, 0)),
    ]
    for line, op, without_data, (opcode, kept, dirty) in cases:
        label = f"line {line:#x}, local {'SnpShared' if op == SNP_SHARED else 'SnpUnique'}"
        for socket in (1, 2, 3):
            await bench.operate(socket, "read_shared", line)
        for socket, flag in without_data.items():
            world.agent(socket, line).clean_without_data = flag
        bench.info(f"{label}: sockets 1, 2 and 3 hold S, sockets {[s for s, f in without_data.items() if f]} answer "
                   f"without data")
        await bench.cycles(4 * bench.half_delay + 20)
        start_probe(bench)
        snoop, answers = await local_snoop(bench, op, line)
        for socket in (1, 2, 3):
            snoops = sent(bench, HOME, socket, SNOOP_OPCODES, line)
            if [(h.opcode, h.fwd) for _, h in snoops] != [(LINK_OPCODE[op], 0)]:
                bench.fail(f"{label}: home sent socket {socket} {[(h.opcode, h.fwd) for _, h in snoops]}, one "
                           f"non-forwarding snoop of the same kind expected")
        if len(answers) != 1:
            bench.fail(f"{label}: the local home received {len(answers)} answers, one combined answer expected")
        else:
            msg = answers[0][3]
            if (msg.op, msg.state, msg.dirty) != (opcode, kept, dirty):
                bench.fail(f"{label}: combined answer opcode {msg.op} kept {name(msg.state)} dirty {msg.dirty}, expected "
                           f"opcode {opcode} kept {name(kept)} dirty {dirty}")
        for socket in (1, 2, 3):
            world.agent(socket, line).clean_without_data = False
            bench.expect_state(socket, line, (S,) if op == SNP_SHARED else (I,))
        bench.check(label)
    await finish(bench, "test_snoop_combines_three_peers")


# Snoop between CompData and Comp of our own ReadUnique
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_snpunique_between_compdata_and_comp(dut):
    requester, owner, third = 2, 1, 3
    lines = {HOME: [home_line(HOME, 0x12)] + spare_lines(HOME)}
    bench = await protocol_bench(dut, lines=lines, held=[(requester, fl.RSP, HOME)])
    line = lines[HOME][0]
    await modify(bench, owner, line)
    start_probe(bench)
    bench.info(f"line {line:#x}: socket {requester} ReadUnique gets forwarded data while the home's Comp is held, "
               f"then socket {third} asks for the line unique")
    bench.world.agent(requester, line).operate("read_unique", line)
    await bench.wait_until(lambda: die_events(bench, requester, "rsp_in", lambda m: m.op == COMP_ACK), 400,
                           f"socket {requester}'s die to take forwarded CompData and send CompAck")
    value = 0x5A5A << 200
    set_modified(bench, requester, line, value)
    bench.world.agent(third, line).operate("read_unique", line)
    await bench.cycles(300)
    early = die_events(bench, requester, "snp_out", lambda m: m.line == line)
    if early:
        bench.fail(f"socket {requester}'s die was snooped at edge {early[0][0]} while its ReadUnique still lacked the Comp")
    bench.info(f"line {line:#x}: returning the RSP credits")
    await bench.give_credits(requester, fl.RSP, None, kicker(bench, requester, HOME), receiver=HOME)
    await bench.wait_until(bench.world.idle, 3000, "both reads to complete")
    await bench.cycles(4 * bench.half_delay + 40)
    comp = first(arrived(bench, HOME, requester, (fl.OP_COMP,)), lambda h: True)
    ack = first(sent(bench, requester, HOME, (fl.OP_COMP_ACK,)), lambda h: True)
    snoop_sent = first(sent(bench, HOME, requester, SNOOP_OPCODES, line), lambda h: True)
    die_snoop = first(die_events(bench, requester, "snp_out", lambda m: m.line == line), lambda e: True)
    bench.info(f"line {line:#x}: Comp arrived {comp and comp[0]}, CompAck sent {ack and ack[0]}, home snoop sent "
               f"{snoop_sent and snoop_sent[0]}, die snoop {die_snoop and die_snoop[0]}")
    if comp is None or ack is None or die_snoop is None or not (comp[0] <= ack[0] and ack[0] < die_snoop[0]):
        bench.fail(f"line {line:#x}: expected the snoop to reach socket {requester}'s die only after the Comp arrived and "
                   f"the entry retired with its CompAck")
    if snoop_sent is not None and ack is not None and snoop_sent[0] < ack[0]:
        bench.info(f"line {line:#x}: the home sent its snoop before socket {requester}'s CompAck (grant-table hold not applied)")
    if snoop_sent is None or snoop_sent[1].fwd != 1 or snoop_sent[1].fwd_socket != third:
        bench.fail(f"line {line:#x}: expected a SnpUnique forwarding to socket {third}, saw {snoop_sent and snoop_sent[1]}")
    expect_states(bench, line, {requester: (I,), third: (M,), owner: (I,)})
    if bench.world.agent(third, line).data.get(line) != value:
        bench.fail(f"line {line:#x}: socket {third} did not receive socket {requester}'s value")
    await finish(bench, "test_snpunique_between_compdata_and_comp")


# Dirty owner under concurrent ReadShared
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_dirty_owner_two_readshared(dut):
    bench = await protocol_bench(dut)
    world = bench.world
    line = world.lines[HOME][0]
    await modify(bench, 1, line)
    start_probe(bench)
    bench.info(f"line {line:#x}: socket 1 holds M; sockets 2 and 3 ReadShared in the same cycle")
    world.agent(2, line).operate("read_shared", line)
    world.agent(3, line).operate("read_shared", line)
    await bench.wait_until(world.idle, 2000, "both reads to complete")
    await bench.cycles(4 * bench.half_delay + 40)
    grants = {socket: die_events(bench, socket, "dat_out", lambda m: m.op == COMP_DATA) for socket in (2, 3)}
    bench.info(f"line {line:#x}: grants {[(s, [name(e[3].state) for e in g]) for s, g in grants.items()]}")
    if cab_reads(bench, HOME, line):
        bench.fail(f"line {line:#x}: a home phase ran although an owner held the line for both reads")
    forwarding = [(target, header) for target in (1, 2, 3) for _, header in sent(bench, HOME, target, SNOOP_OPCODES, line)]
    if len(forwarding) != 2 or any(header.opcode != fl.OP_SNP_UNIQUE or header.fwd != 1 for _, header in forwarding):
        bench.fail(f"line {line:#x}: expected two forwarding SnpUnique (one per read), saw "
                   f"{[(t, h.opcode, h.fwd, h.fwd_socket) for t, h in forwarding]}")
    for socket, events in grants.items():
        if len(events) != 1 or events[0][3].state != M:
            bench.fail(f"line {line:#x}: socket {socket} granted {[name(e[3].state) for e in events]}, M expected "
                       f"(the dirty line moves with the grant)")
    holders = [socket for socket in (1, 2, 3) if bench.state_of(socket, line) != I]
    if len(holders) != 1:
        bench.fail(f"line {line:#x}: holders {holders} after both reads, exactly one expected")
    await finish(bench, "test_dirty_owner_two_readshared")


# Dirty data returned to the home without forwarding
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_dirty_data_at_home_to_requester(dut):
    requester, owner = 1, 3
    bench = await protocol_bench(dut)
    world = bench.world
    lines = world.lines[HOME][:14]
    calibration, sweep = lines[0], lines[1:]

    # Find when a ReadShared's forwarding SnpUnique leaves the home with no local snoop about
    await modify(bench, owner, calibration)
    start_probe(bench)
    begin = bench.edge_now()
    await bench.operate(requester, "read_shared", calibration)
    snoop = first(sent(bench, HOME, owner, (fl.OP_SNP_UNIQUE,), calibration), lambda h: True)
    if snoop is None:
        bench.fail(f"calibration: no SnpUnique of line {calibration:#x} reached socket {owner}")
        bench.check("calibration")
    lead = snoop[0] - begin
    bench.info(f"calibration: the forwarding SnpUnique left the home {lead} edges after the ReadShared was issued")

    # Send a local SnpShared around that time, one edge later on each line. A remote phase that
    # waited for the local snoop sends its SnpUnique without forwarding, and when the local snoop
    # in turn waits for the remote phase the owner still returns its dirty line to the home.
    outcomes = {}
    for step, line in enumerate(sweep):
        value = await modify(bench, owner, line)
        delay = max(0, lead - 10 + step)
        label = f"line {line:#x}, local SnpShared {delay} edges after the ReadShared"
        start_probe(bench)
        begin = bench.edge_now()
        world.agent(requester, line).operate("read_shared", line)
        await bench.cycles(delay)
        answered = []
        world.homes[HOME]._snoop_cab(line, SNP_SHARED, lambda: answered.append(bench.edge_now()))
        await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label} to complete")
        await bench.cycles(4 * bench.half_delay + 40)
        request = first(sent(bench, requester, HOME, (fl.OP_READ_SHARED,), line), lambda h: True)
        tracker = request[1].txnid if request else None
        home_data = [h for _, h in sent(bench, HOME, requester, (fl.OP_COMP_DATA,)) if h.txnid == tracker]
        forwarded = [h for _, h in sent(bench, owner, requester, (fl.OP_COMP_DATA,)) if h.txnid == tracker]
        reads = cab_reads(bench, HOME, line, after=begin)
        if forwarded:
            outcome = "forwarded"
        elif home_data and not reads and home_data[0].state == M:
            outcome = "dirty data at the home"
        elif reads:
            outcome = "home phase"
        else:
            outcome = "none"
        outcomes[line] = outcome
        bench.info(f"{label}: {outcome}, home CompData {[(name(h.state), h.fwd) for h in home_data]}, "
                   f"forwarded {[name(h.state) for h in forwarded]}, CA-B reads {len(reads)}")
        if outcome == "none":
            bench.fail(f"{label}: socket {requester} got neither forwarded data, the home's CompData M, nor a home phase")
        if outcome == "dirty data at the home":
            snoops = {h.txnid for _, h in sent(bench, HOME, owner, SNOOP_OPCODES, line)}
            answer = [h for _, h in sent(bench, owner, HOME, (fl.OP_SNP_RESP_DATA,)) if h.dirty and h.txnid in snoops]
            comps = [h for _, h in sent(bench, HOME, requester, (fl.OP_COMP,)) if h.txnid == tracker]
            if not answer or comps or len(home_data) != 1 or home_data[0].fwd:
                bench.fail(f"{label}: expected the owner's dirty SnpRespData, one CompData M with fwd 0 and no Comp, "
                           f"saw owner data {len(answer)}, Comp {len(comps)}")
            if world.agent(requester, line).data.get(line) != value:
                bench.fail(f"{label}: socket {requester} did not receive the owner's dirty value")
        holders = [socket for socket in SOCKETS if socket != HOME and bench.state_of(socket, line) in (E, M)]
        if holders and bench.state_of(HOME, line) != I:
            bench.fail(f"{label}: sockets {holders} hold the line unique while the local core holds it")
        for socket in (requester, owner):
            if bench.state_of(socket, line) != I and world.agent(socket, line).data.get(line) != world.model.golden.get(line):
                bench.fail(f"{label}: socket {socket} holds a stale value")
        bench.check(label)
    if "dirty data at the home" not in outcomes.values():
        bench.fail(f"no line of the sweep reached the outcome with dirty data at the home: {sorted(set(outcomes.values()))}")
    await finish(bench, "test_dirty_data_at_home_to_requester")


# Local downgrade finishing while a remote phase is between its filter read and the snoop table
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_local_downgrade_before_remote_phase(dut):
    requester, owner = 1, 2
    lines = {HOME: [home_line(HOME, 0x30 + k) for k in range(34)]}
    bench = await protocol_bench(dut, lines=lines)
    world = bench.world
    calibration, sweep = lines[HOME][0], lines[HOME][1:]

    # Time the local SnpShared of an E line and, on another line, the ReadUnique's forwarding SnpUnique
    await bench.operate(owner, "read_unique", calibration)
    await bench.cycles(4 * bench.half_delay + 20)
    start_probe(bench)
    begin = bench.edge_now()
    answered = []
    world.homes[HOME]._snoop_cab(calibration, SNP_SHARED, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered and world.idle(), 3000, "the calibration snoop to complete")
    snoop_time = answered[0] - begin
    probe = sweep.pop()
    await bench.operate(owner, "read_unique", probe)
    await bench.cycles(4 * bench.half_delay + 20)
    start_probe(bench)
    begin = bench.edge_now()
    await bench.operate(requester, "read_unique", probe)
    unique = first(sent(bench, HOME, owner, (fl.OP_SNP_UNIQUE,), probe), lambda h: True)
    if not answered or unique is None:
        bench.fail("calibration: the local SnpShared or the forwarding SnpUnique did not happen")
        bench.check("calibration")
    request_time = unique[0] - begin
    bench.info(f"calibration: the local SnpShared is answered after {snoop_time} edges, the forwarding SnpUnique "
               f"leaves {request_time} edges after the ReadUnique")

    # Issue the ReadUnique one edge later on each line, so the local snoop ends around the time the
    # remote phase reaches the snoop table. Once the SnpShared has gone out first, U is clear and the
    # remote phase may neither forward nor skip the home phase.
    outcomes = {}
    for step, line in enumerate(sweep):
        await bench.operate(owner, "read_unique", line)
        await bench.cycles(4 * bench.half_delay + 20)
        delay = snoop_time - request_time - 12 + step
        label = f"line {line:#x}, ReadUnique {delay} edges after the local SnpShared"
        start_probe(bench)
        begin = bench.edge_now()
        answered = []
        if delay < 0:
            world.agent(requester, line).operate("read_unique", line)
            await bench.cycles(-delay)
        world.homes[HOME]._snoop_cab(line, SNP_SHARED, lambda: answered.append(bench.edge_now()))
        if delay >= 0:
            await bench.cycles(delay)
            world.agent(requester, line).operate("read_unique", line)
        await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label} to complete")
        await bench.cycles(4 * bench.half_delay + 40)
        shared = first(sent(bench, HOME, owner, (fl.OP_SNP_SHARED,), line), lambda h: True)
        unique = first(sent(bench, HOME, owner, (fl.OP_SNP_UNIQUE,), line), lambda h: True)
        forwarded = sent(bench, owner, requester, (fl.OP_COMP_DATA,))
        reads = cab_reads(bench, HOME, line, after=begin)
        if shared is None:
            bench.fail(f"{label}: the local SnpShared never reached socket {owner}")
        elif unique is None:
            outcomes[line] = "no remote phase"
            if forwarded or not reads:
                bench.fail(f"{label}: with no SnpUnique, socket {owner} forwarded {len(forwarded)} CompData and the "
                           f"home saw {len(reads)} CA-B reads; a home phase alone expected")
        elif unique[0] < shared[0]:
            outcomes[line] = "remote phase first"
        else:
            outcomes[line] = "local snoop first"
            if unique[1].fwd or forwarded or not reads:
                bench.fail(f"{label}: after the local SnpShared the SnpUnique carried fwd {unique[1].fwd}, socket "
                           f"{owner} forwarded {len(forwarded)} CompData and the home saw {len(reads)} CA-B reads; "
                           f"fwd 0, no forwarded data and a home phase expected")
        bench.info(f"{label}: {outcomes.get(line)}, SnpUnique fwd {unique and unique[1].fwd}, forwarded "
                   f"{len(forwarded)}, CA-B reads {len(reads)}")
        holders = [socket for socket in SOCKETS if socket != HOME and bench.state_of(socket, line) in (E, M)]
        if holders and bench.state_of(HOME, line) != I:
            bench.fail(f"{label}: sockets {holders} hold the line unique while the local core holds it")
        bench.check(label)
    if "local snoop first" not in outcomes.values():
        bench.fail(f"no line of the sweep had its local SnpShared reach socket {owner} first: "
                   f"{sorted(set(outcomes.values()))}")
    await finish(bench, "test_local_downgrade_before_remote_phase")


# Model cases
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_model_cleanunique_gets_compdata(dut):
    bench = await protocol_bench(dut)
    world = bench.world
    line = world.lines[HOME][0]
    d1 = 0xD1 << 300
    await bench.operate(1, "read_shared", line)
    await bench.operate(2, "read_shared", line)
    start_probe(bench)
    written = []

    def write_at_grant(edge, socket, channel, msg):
        # The winner writes D1 as soon as its CompData is taken
        if channel == "dat_out" and msg.op == COMP_DATA and socket in (1, 2) and not written:
            written.append(socket)
            world.env.after(1, lambda: set_modified(bench, socket, line, d1))
    bench.listeners.append(write_at_grant)
    bench.info(f"line {line:#x}: sockets 1 and 2 hold S and both send CleanUnique in the same cycle")
    world.agent(1, line).operate("clean_unique", line)
    world.agent(2, line).operate("clean_unique", line)
    await bench.wait_until(world.idle, 3000, "both CleanUnique to complete")
    await bench.cycles(4 * bench.half_delay + 40)
    bench.listeners.remove(write_at_grant)
    for socket in (1, 2):
        request = first(sent(bench, socket, HOME, (fl.OP_CLEAN_UNIQUE,), line), lambda h: True)
        if request is None:
            bench.fail(f"socket {socket}'s CleanUnique never reached the link")
            continue
        tracker = request[1].txnid
        data = [(s, h) for s in SOCKETS if s != socket for _, h in sent(bench, s, socket, (fl.OP_COMP_DATA,))
                if h.txnid == tracker]
        comps = [h for _, h in sent(bench, HOME, socket, (fl.OP_COMP,)) if h.txnid == tracker]
        bench.info(f"socket {socket} CleanUnique: CompData from {[(s, name(h.state), h.fwd) for s, h in data]}, "
                   f"Comp {[name(h.state) for h in comps]}")
        if len(data) != 1 or data[0][1].state not in (E, M):
            bench.fail(f"socket {socket}'s CleanUnique got CompData {[(s, name(h.state)) for s, h in data]}, one CompData "
                       f"E or M expected")
        elif data[0][0] != HOME and len(comps) != 1:
            bench.fail(f"socket {socket}'s CleanUnique got forwarded data but {len(comps)} Comp from the home")
        elif data[0][0] == HOME and comps:
            bench.fail(f"socket {socket}'s CleanUnique got CompData from the home and also a Comp")
    if not written:
        bench.fail(f"line {line:#x}: neither CleanUnique delivered CompData to its die")
    else:
        loser = 3 - written[0]
        bench.expect_state(loser, line, (E, M))
        if world.agent(loser, line).data.get(line) != d1:
            bench.fail(f"socket {loser} completed its CleanUnique without the winner's value D1")
    await finish(bench, "test_model_cleanunique_gets_compdata")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_model_unique_bit_every_grant(dut):
    bench = await protocol_bench(dut)
    world = bench.world
    line, other = world.lines[HOME][0:2]
    d1, d2 = 0xD1 << 100, 0xD2 << 100
    await bench.operate(1, "read_unique", line)
    set_modified(bench, 1, line, d1)
    bench.info(f"line {line:#x}: socket 1 holds M (U = 1); socket 2 ReadShared")
    await read_and_check(bench, "ReadShared after ReadUnique", 2, "read_shared", line, snooped={1: SNP_UNIQUE},
                         forwarder=1, grant=M, home_phase=False, dirty=True)
    if world.agent(2, line).data.get(line) != d1:
        bench.fail(f"line {line:#x}: socket 2 did not read D1")
    if bench.state_of(2, line) in (E, M):
        set_modified(bench, 2, line, d2)
    bench.info(f"line {line:#x}: socket 2 wrote D2; socket 1 ReadShared")
    await read_and_check(bench, "ReadShared after forwarded grant", 1, "read_shared", line, snooped={2: SNP_UNIQUE},
                         forwarder=2, grant=M, home_phase=False, dirty=True)
    if world.agent(1, line).data.get(line) != d2:
        bench.fail(f"line {line:#x}: socket 1 did not read D2")

    bench.info(f"line {other:#x}: socket 3 holds E (U = 1), the local home downgrades CA-B (U = 0); socket 1 ReadShared")
    await bench.operate(3, "read_unique", other)
    await bench.cycles(4 * bench.half_delay + 20)
    start_probe(bench)
    snoop, answers = await local_snoop(bench, SNP_SHARED, other)
    if len(answers) != 1:
        bench.fail(f"line {other:#x}: the local SnpShared got {len(answers)} answers")
    bench.expect_state(3, other, (S, I))
    if bench.state_of(3, other) == S:
        await read_and_check(bench, "ReadShared after a local downgrade", 1, "read_shared", other,
                             snooped={3: SNP_SHARED}, forwarder=3, grant=S, home_phase=False, dirty=False)
        expect_states(bench, other, {1: (S,), 3: (S,)})
    await finish(bench, "test_model_unique_bit_every_grant")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_model_backinv_after_snoop_of_writeback(dut):
    owner, filler = 2, 1
    index = 0x2C3
    members = [home_line(HOME, index + FILTER_SETS * k) for k in range(17)]
    victim, fills, newcomer = members[0], members[1:16], members[16]
    others = [home_line(HOME, 0x600 + k) for k in range(50)]
    lines = {HOME: members + others, owner: spare_lines(owner)}
    bench = await protocol_bench(dut, lines=lines, held_after=[(HOME, fl.REQ, owner)], home_latency=10, half_delay=8)
    world = bench.world
    label = f"victim {victim:#x} in set {index:#x}"
    d1, d2 = 0xD1 << 400, 0xD2 << 400

    bench.info(f"{label}: the local core holds V in M with D1")
    core = await bench.operate(HOME, "read_unique", victim)
    set_modified(bench, HOME, victim, d1)
    credits = bench.split[HOME][link_of(HOME, owner)]
    bench.info(f"{label}: socket {owner} spends {credits - 1} of its {credits} REQ credits to home {HOME} (returns held)")
    for line in others[:credits - 1]:
        world.agent(owner, line).operate("read_shared", line)
    await bench.wait_until(world.idle, 3000, "the credit-spending reads")

    # Socket 2's CompAck for V, and the local home's CompData for the fill lines, are held back until
    # released below. Each held fill read keeps its proxy transaction open, so its way stays busy and
    # V is the only way of the full set that the victim choice may take, whatever its pick order.
    original_send = world.env.send
    held_acks = []
    held_fills = []
    home = world.homes[HOME]

    def send(socket, channel, msg, on_accept=None):
        if socket == owner and channel == "rsp_in" and msg.op == COMP_ACK and not held_acks:
            held_acks.append((socket, channel, msg, on_accept))
            return
        if socket == HOME and channel == "dat_in" and msg.op == COMP_DATA and home.grants.get(msg.dbid) in fills:
            held_fills.append((socket, channel, msg, on_accept))
            return
        original_send(socket, channel, msg, on_accept)
    world.env.send = send
    start_probe(bench)

    def core_after_grant(edge, socket, channel, msg):
        # A second local core asks for V as soon as the local home has granted the bridge
        if socket == HOME and channel == "dat_in" and msg.op == COMP_DATA and not core.busy(victim):
            world.env.after(1, lambda: core.operate("read_unique", victim))
            bench.listeners.remove(core_after_grant)
    bench.listeners.append(core_after_grant)
    bench.info(f"{label}: socket {owner} ReadUnique V with its CompAck held; the local core asks for V right after")
    world.agent(owner, victim).operate("read_unique", victim)
    await bench.wait_until(lambda: held_acks, 500, "socket 2's CompData for V")
    await bench.wait_until(lambda: die_events(bench, HOME, "snp_in", lambda m: m.line == victim), 500,
                           "the local home's SnpUnique of V")
    bench.info(f"{label}: socket {filler} fills the other 15 ways and the local home holds their CompData, "
               f"so only V can be the victim of N")
    for line in fills:
        world.agent(filler, line).operate("read_shared", line)
    await bench.wait_until(lambda: len(held_fills) == len(fills), 3000, "the local home's CompData for the 15 fills")
    world.agent(filler, newcomer).operate("read_shared", newcomer)
    await bench.cycles(200)
    bench.info(f"{label}: releasing the fills' CompData, then socket {owner}'s CompAck; it then writes V back with D1")
    world.env.send = original_send
    for held in held_fills:
        original_send(*held)
    await bench.wait_until(lambda: not any(world.agent(filler, line).busy(line) for line in fills), 1500,
                           "the 15 fill reads")
    original_send(*held_acks[0])
    await bench.wait_until(lambda: not world.agent(owner, victim).busy(victim), 500, "socket 2's read of V to retire")
    set_modified(bench, owner, victim, d1)
    world.agent(owner, victim).operate("write_back", victim)
    await bench.wait_until(lambda: not core.busy(victim), 1500, "the local core's ReadUnique of V")
    set_modified(bench, HOME, victim, d2)
    await bench.operate(HOME, "write_back", victim)
    await bench.wait_until(lambda: not world.agent(filler, newcomer).busy(newcomer), 1500, "the ReadShared of N")
    bench.info(f"{label}: returning socket {owner}'s REQ credits so its WriteBack reaches the home")
    await bench.give_credits(HOME, fl.REQ, None, kicker(bench, HOME, owner), receiver=owner)
    await bench.wait_until(world.idle, 3000, "everything to complete")
    await bench.cycles(4 * bench.half_delay + 60)

    snoop = first(die_events(bench, HOME, "snp_in", lambda m: m.line == victim), lambda e: True)
    answer = snoop and first(die_events(bench, HOME, "dat_out", lambda m: m.op == SNP_RESP_DATA and m.txnid == snoop[3].txnid)
                             + die_events(bench, HOME, "rsp_out", lambda m: m.op == SNP_RESP and m.txnid == snoop[3].txnid),
                             lambda e: True)
    backinv = first(sent(bench, HOME, owner, (fl.OP_SNP_BACK_INV,), victim), lambda h: True)
    backinv_answer = backinv and first(sent(bench, owner, HOME, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)),
                                       lambda h: h[1].txnid == backinv[1].txnid and h[0] >= backinv[0])
    die_snoops = die_events(bench, owner, "snp_out", lambda m: m.line == victim)
    cab_writebacks = die_events(bench, HOME, "req_out", lambda m: m.op == WRITE_BACK and m.line == victim)
    any_backinv = [(socket, hex(h.addr >> LINE_SHIFT), stamp) for socket in SOCKETS if socket != HOME
                   for stamp, h in sent(bench, HOME, socket, (fl.OP_SNP_BACK_INV,))]
    fill_reads = die_events(bench, HOME, "req_out", lambda m: m.line in fills or m.line == newcomer)
    bench.info(f"{label}: every SnpBackInv from home {HOME} (socket, line, edge) {any_backinv}; CA-B reads of the fills "
               f"and N at the local home (line, edge) {[(hex(e[3].line), e[0]) for e in fill_reads]}")
    bench.info(f"{label}: local snoop answer {answer and (answer[3].op, answer[0])}, SnpBackInv sent "
               f"{backinv and backinv[0]}, its answer {backinv_answer and (backinv_answer[1].opcode, backinv_answer[0])}, "
               f"die snoops at socket {owner} {[(e[3].op, e[0]) for e in die_snoops]}, CA-B WriteBacks of V "
               f"{[(e[3].txnid, e[0]) for e in cab_writebacks]}")
    if answer is None or answer[3].op != SNP_RESP_DATA or answer[3].data != d1 or answer[3].state != I:
        bench.fail(f"{label}: the local home's SnpUnique of V expected SnpRespData I with D1, saw {answer and answer[3]}")
    if die_snoops:
        bench.fail(f"{label}: socket {owner}'s die was snooped for V although its WriteBack buffer held the line")
    if backinv is None:
        bench.fail(f"{label}: no SnpBackInv of V reached socket {owner}; the victim was not V (setup failed)")
    elif answer is None or backinv[0] <= answer[0]:
        bench.fail(f"{label}: SnpBackInv of V sent at edge {backinv[0]}, not after the local snoop's answer")
    elif backinv_answer is None or backinv_answer[1].opcode != fl.OP_SNP_RESP or backinv_answer[1].state != I:
        bench.fail(f"{label}: the SnpBackInv of V expected SnpResp I without data, saw {backinv_answer and backinv_answer[1]}")
    # The only CA-B WriteBack of V allowed is none: the back-invalidation and the stale WriteBack both end without one
    if cab_writebacks:
        bench.fail(f"{label}: {len(cab_writebacks)} CA-B WriteBack of V reached the local home")
    if world.homes[HOME].memory.get(victim) != d2:
        bench.fail(f"{label}: home memory holds {world.homes[HOME].memory.get(victim, 0):#x} for V, D2 expected")
    again = await bench.operate(HOME, "read_shared", victim)
    if again.data.get(victim) != d2:
        bench.fail(f"{label}: a later local read of V returns a stale value")
    await finish(bench, "test_model_backinv_after_snoop_of_writeback")


# Decisions taken on the filter's answer at the home
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reads_meet_at_accept(dut):
    first_socket, second_socket = 1, 3
    bench = await protocol_bench(dut)
    world = bench.world
    line = world.lines[HOME][0]
    pair = (first_socket, second_socket)
    bench.info(f"line {line:#x}: sockets {first_socket} and {second_socket} send ReadUnique in the same cycle; the one "
               f"accepted second finds the other active and must be decided on the other's presence")
    start_probe(bench)
    for socket in pair:
        world.agent(socket, line).operate("read_unique", line)
    await bench.wait_until(world.idle, 3000, "both ReadUnique")
    await bench.cycles(4 * bench.half_delay + 40)

    reads = cab_reads(bench, HOME, line)
    snoops = [(target, stamp, header) for target in pair for stamp, header in sent(bench, HOME, target, SNOOP_OPCODES, line)]
    bench.info(f"line {line:#x}: CA-B reads {[(e[0], e[3].op) for e in reads]}, snoops "
               f"{[(t, st, h.opcode, h.fwd, h.fwd_socket) for t, st, h in snoops]}")
    if len(reads) != 1:
        bench.fail(f"line {line:#x}: {len(reads)} CA-B reads at home {HOME}, one expected (the second read must take a "
                   f"remote phase)")
    if len(snoops) != 1:
        bench.fail(f"line {line:#x}: {len(snoops)} snoops from the home to sockets {pair}, one expected")
    else:
        target, _, header = snoops[0]
        winner = second_socket if target == first_socket else first_socket
        # The earlier requester holds E, so U = 1: SnpUnique, the holder forwarding to the later one
        if (header.opcode, header.fwd, header.fwd_socket) != (fl.OP_SNP_UNIQUE, 1, winner):
            bench.fail(f"line {line:#x}: snoop to socket {target} has opcode {header.opcode} fwd {header.fwd} fwd socket "
                       f"{header.fwd_socket}, SnpUnique forwarding to socket {winner} expected")
        expect_states(bench, line, {winner: (E, M), target: (I,)})
    await finish(bench, "test_reads_meet_at_accept")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_read_alone_with_backinv(dut):
    requester = 1
    index = 0x1A7
    members = [home_line(HOME, index + FILTER_SETS * k) for k in range(17)]
    fills, newcomer = members[:16], members[16]
    bench = await protocol_bench(dut, lines={HOME: members})
    world = bench.world
    label = f"set {index:#x}"
    bench.info(f"{label}: socket {requester} reads 16 lines of the set, one after another, so every way is taken")
    for line in fills:
        await bench.operate(requester, "read_shared", line)
    bench.info(f"{label}: socket {requester} reads line {newcomer:#x}; no other socket holds it, and its ALLOC needs a "
               f"back-invalidation")
    start_probe(bench)
    await bench.operate(requester, "read_shared", newcomer)
    await bench.wait_until(world.idle, 3000, "the back-invalidation")
    await bench.cycles(4 * bench.half_delay + 40)

    reads = cab_reads(bench, HOME, newcomer)
    backinvs = sent(bench, HOME, requester, (fl.OP_SNP_BACK_INV,))
    bench.info(f"{label}: CA-B reads of the new line at edges {[e[0] for e in reads]}, SnpBackInv "
               f"{[(stamp, hex(h.addr >> LINE_SHIFT)) for stamp, h in backinvs]}")
    if len(reads) != 1:
        bench.fail(f"{label}: {len(reads)} CA-B reads of line {newcomer:#x}, one expected")
    if len(backinvs) != 1 or (backinvs[0][1].addr >> LINE_SHIFT) not in fills:
        bench.fail(f"{label}: expected one SnpBackInv of a line of the set to socket {requester}, saw "
                   f"{[hex(h.addr >> LINE_SHIFT) for _, h in backinvs]}")
    else:
        victim = backinvs[0][1].addr >> LINE_SHIFT
        expect_states(bench, victim, {requester: (I,)})
    expect_states(bench, newcomer, {requester: (S,)})
    await finish(bench, "test_read_alone_with_backinv")


TEST_NAMES = [
    "test_readshared_clean_holders_forward",
    "test_readshared_unique_owner",
    "test_unique_request_shared_holders",
    "test_unique_request_unique_owner",
    "test_home_phase_when_nothing_forwarded",
    "test_forward_before_comp",
    "test_forward_after_comp",
    "test_snoop_combines_three_peers",
    "test_snpunique_between_compdata_and_comp",
    "test_dirty_owner_two_readshared",
    "test_dirty_data_at_home_to_requester",
    "test_local_downgrade_before_remote_phase",
    "test_model_cleanunique_gets_compdata",
    "test_model_unique_bit_every_grant",
    "test_model_backinv_after_snoop_of_writeback",
    "test_reads_meet_at_accept",
    "test_read_alone_with_backinv",
]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_protocol = bridge_4s_cases(
    __name__,
    TEST_NAMES,
    known_failures={
        "test_model_backinv_after_snoop_of_writeback": KnownFailure(
            "with the other 15 ways of V's set busy (their local-home CompData held), N's allocation does not take V "
            "while socket 2's CompAck for V is held and the local home's SnpUnique of V waits: N reaches the local "
            "home only after the fills are released and that snoop has been answered, and no SnpBackInv is sent at "
            "all",
            r"ERROR .* victim 0x402c3 in set 0x2c3: no SnpBackInv of V reached socket 2; the victim was not V "
            r"\(setup failed\)$"),
    },
)
