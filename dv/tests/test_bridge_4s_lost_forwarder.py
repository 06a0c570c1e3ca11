# Four-socket remote phase whose forwarder is lost

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import KnownFailure, bridge_4s_cases  # noqa: E402
from test_bridge_4s import first, start_probe  # noqa: E402
from test_bridge_4s_protocol import cab_reads, die_events, kicker, name, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import Bench4, home_line, link_of  # noqa: E402
from tlm.refmodel import COMP_DATA, SNP_RESP, SNP_RESP_DATA, WRITE_DATA, CoherenceError, E, I, M, S  # noqa: E402
from tlm.stress import set_replay  # noqa: E402

HOME, READER, FORWARDER, OTHER = 0, 1, 2, 3
SURVIVORS = (HOME, READER, OTHER)
HALF_DELAY = 4
HOME_LATENCY = 20
KICK_LINES = 40

# The forwarder is reset this many edges after the reader's request, and held in reset for RESET_HOLD
RESET_AT = 60
RESET_HOLD = 8

# Reset edges of the sweep. The forwarding snoop leaves the home 32 edges after the read, the
# forwarded CompData leaves the forwarder at 51 and reaches the reader's die at 61.
SWEEP = range(40, 72, 2)

# The 4S die request bound of the crowded-set case, 6 (L + H + 48) + 640, counted from the reset
BOUND = 6 * (2 * HALF_DELAY + HOME_LATENCY + 48) + 640

LINE = home_line(HOME, 0x40)
ANSWERS = (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)


def down_bit(socket, other):
    return 1 << (4 * link_of(socket, other) + 1)


def up_bit(socket, other):
    return 1 << (4 * link_of(socket, other))


class Shape:
    """One way of losing the forwarder.

    hold is the forwarder's first grant of the line (read_unique for E and U = 1, read_shared for
    S and U = 0); writeback stores into the line and leaves its WriteBack waiting in the forwarder's
    tracker for REQ credit, so the writeback buffer answers the snoop; local is the local core's
    read that makes the local home snoop CA-B during the remote phase (None for no snoop);
    data_held keeps the forwarded CompData in the forwarder's transmitter as well; answered lets
    the forwarder's SnpResp reach the home before the reset, so no answer is lost.
    """

    def __init__(self, label, hold, writeback=False, local=None, data_held=False, answered=False, reset_at=RESET_AT):
        self.label = label
        self.reset_at = reset_at
        self.hold = hold
        self.writeback = writeback
        self.local = local
        self.data_held = data_held
        self.answered = answered
        self.snoop = fl.OP_SNP_SHARED if hold == "read_shared" else fl.OP_SNP_UNIQUE
        self.forwarded_state = S if hold == "read_shared" else M if writeback else E
        # After a lost forwarder the home's Comp grants S after SnpShared and M after SnpUnique, with err
        self.comp_state = S if self.snoop == fl.OP_SNP_SHARED else M
        self.comp_err = 1
        if answered:
            self.comp_state = self.forwarded_state
            self.comp_err = 0


async def bounded(bench, predicate, start, what, since="the reset"):
    """Wait until predicate holds, failing once BOUND edges have passed since edge start."""
    await bench.wait_until(predicate, max(1, start + BOUND - bench.edge_now()), f"{what} within {BOUND} edges of {since}")
    return bench.edge_now()


def local_snoop_of(bench, after):
    """The local home's snoop of the line on die_snp_in and its answer, as (edge, msg) or None."""
    snoop = first(die_events(bench, HOME, "snp_in", lambda m: m.line == LINE, after), lambda e: True)
    if snoop is None:
        return None, None
    answers = die_events(bench, HOME, "rsp_out", lambda m: m.op == SNP_RESP and m.txnid == snoop[3].txnid, snoop[0])
    answers += die_events(bench, HOME, "dat_out", lambda m: m.op == SNP_RESP_DATA and m.txnid == snoop[3].txnid, snoop[0])
    return snoop, min(answers, key=lambda e: e[0]) if answers else None


async def bring_up(bench, shape):
    """Bring up four sockets with the forwarder's credits held at the PHY from reset on."""
    held = [(HOME, fl.RSP, FORWARDER)]
    if shape.writeback:
        held.append((HOME, fl.REQ, FORWARDER))
    if shape.data_held:
        held.append((READER, fl.DAT, FORWARDER))
    for watch in bench.watches:
        watch.channel.held.clear()
        watch.channel.bank = [0] * len(fl.CLASSES)
        watch.channel.allowance = [0] * len(fl.CLASSES)
    for sender, cls, receiver in held:
        bench.hold_credits(sender, cls, receiver)
        bench.info(f"every {fl.CLASS_NAMES[cls]} credit that socket {sender} returns to socket {receiver} is held in the PHY")
    lines = {HOME: [LINE], FORWARDER: [home_line(FORWARDER, 0x400 + k) for k in range(KICK_LINES)]}
    await bench.bring_up(world_options={"lines": lines, "stall": 0.0, "gap": 0.0, "home_latency": HOME_LATENCY})
    bench.watchdog = 2 * BOUND
    await bench.wait_filter_cleared()


async def setup(bench, shape):
    """Give the forwarder the line, leaving it without RSP credit towards the home."""
    await bring_up(bench, shape)
    kick = kicker(bench, HOME, FORWARDER, KICK_LINES)

    # Let one CompAck (and one request) through for the forwarder's own grant of the line
    bench.info(f"{shape.label}: passing one RSP credit of home {HOME} to socket {FORWARDER}"
               f"{' and one REQ credit' if shape.writeback else ''}")
    await bench.give_credits(HOME, fl.RSP, 1, kick, receiver=FORWARDER)
    if shape.writeback:
        await bench.give_credits(HOME, fl.REQ, 1, kick, receiver=FORWARDER)
    await bench.operate(FORWARDER, shape.hold, LINE)
    if shape.writeback:
        await bench.operate(FORWARDER, "store", LINE)
    await bench.wait_until(bench.world.idle, 1000, "the kick reads to complete")
    await bench.cycles(4 * HALF_DELAY + 40)
    bench.info(f"{shape.label}: socket {FORWARDER} holds line {LINE:#x} in {name(bench.state_of(FORWARDER, LINE))}")

    if shape.writeback:
        beat = []

        def listen(edge, socket, channel, msg):
            if (socket, channel, msg.op) == (FORWARDER, "dat_in", WRITE_DATA):
                beat.append(edge)
        bench.listeners.append(listen)
        bench.world.agent(FORWARDER, LINE).operate("write_back", LINE)
        await bench.wait_until(lambda: beat, 200, f"socket {FORWARDER}'s WriteData beat for line {LINE:#x}")
        bench.listeners.remove(listen)
        await bench.cycles(20)
        bench.info(f"{shape.label}: socket {FORWARDER}'s WriteBack holds its beat (edge {beat[0]}) and waits for REQ credit")
    return kick


async def lose_forwarder(bench, shape, start, tracker):
    """Reset the forwarder shape.reset_at edges after start, then release it and enable its links, so that its
    init flits take its peers' links DOWN."""
    wait = start + shape.reset_at - bench.edge_now()
    if wait > 0:
        await bench.cycles(wait)
    reset = bench.edge_now()

    # Note the forwarded CompData already on the PHY, as the reset clears the record of sent flits
    forwarded = [stamp for stamp, h in sent(bench, FORWARDER, READER, (fl.OP_COMP_DATA,), after=start) if h.txnid == tracker]
    lost = bench.reset_one(FORWARDER)
    bench.info(f"{shape.label}: socket {FORWARDER} reset at edge {reset} ({reset - start} edges after the read)")
    await bench.rejoin(FORWARDER, RESET_HOLD)
    return reset, lost, forwarded


async def wait_down(bench, socket, since):
    while not await bench.link_status(socket) & down_bit(socket, FORWARDER):
        if bench.edge_now() - since > BOUND:
            bench.fail(f"socket {socket}'s link to socket {FORWARDER} not DOWN {BOUND} edges after the reset")
            return None
        await bench.cycles(2)
    return bench.edge_now()


def check_read(bench, shape, start, tracker, forwarded):
    """The reader's read against the rule for a lost forwarder, at its die and on its links."""
    label = shape.label
    data = die_events(bench, READER, "dat_out", lambda m: m.op == COMP_DATA, start)
    if len(data) != 1:
        bench.fail(f"{label}: socket {READER}'s die received {len(data)} CompData for its ReadShared, one expected")
    elif forwarded and (data[0][3].err or data[0][3].state != shape.forwarded_state):
        bench.fail(f"{label}: socket {READER}'s read had the forwarded line and completed with err {data[0][3].err} "
                   f"state {name(data[0][3].state)}, err 0 and {name(shape.forwarded_state)} expected")
    elif not forwarded and (not data[0][3].err or data[0][3].state != I):
        bench.fail(f"{label}: socket {READER}'s read lost its forwarder before the data and completed with err "
                   f"{data[0][3].err} state {name(data[0][3].state)}, err 1 and I expected")
    home_data = [(stamp, h) for stamp, h in sent(bench, HOME, READER, (fl.OP_COMP_DATA,), after=start) if h.txnid == tracker]
    if home_data:
        given = "the line given twice" if forwarded else "the home phase ran"
        bench.fail(f"{label}: home {HOME} sent socket {READER} CompData {name(home_data[0][1].state)} at edge "
                   f"{home_data[0][0]} after socket {FORWARDER} was asked to forward ({given})")
    comps = [(stamp, h) for stamp, h in sent(bench, HOME, READER, (fl.OP_COMP,), after=start) if h.txnid == tracker]
    wanted = (1, FORWARDER, shape.comp_state, shape.comp_err)
    if len(comps) != 1 or (comps[0][1].fwd, comps[0][1].fwd_socket, comps[0][1].state, comps[0][1].err) != wanted:
        bench.fail(f"{label}: home {HOME} sent socket {READER} Comp as (fwd, fwd socket, state, err) "
                   f"{[(h.fwd, h.fwd_socket, name(h.state), h.err) for _, h in comps]}, one with (1, {FORWARDER}, "
                   f"{name(shape.comp_state)}, {shape.comp_err}) expected")
        return None
    acks = [h.txnid for _, h in sent(bench, READER, HOME, (fl.OP_COMP_ACK,), after=start)]
    if acks != [comps[0][1].dbid]:
        bench.fail(f"{label}: socket {READER} sent the home CompAck with txnid {acks}, one with the Comp's dbid "
                   f"{comps[0][1].dbid} expected")
    return comps[0][0]


async def reuse(bench, label):
    """Read and write the line from every survivor; every read must return the last value written."""
    world = bench.world
    steps = [(OTHER, "read_unique"), (OTHER, "store"), (READER, "read_shared"), (HOME, "read_unique"),
             (HOME, "store"), (OTHER, "read_shared"), (READER, "read_unique"), (READER, "store"),
             (HOME, "read_shared"), (READER, "write_back")]
    for socket, operation in steps:
        agent = world.agent(socket, LINE)
        held = agent.state.get(LINE, I)
        if (operation, held) in (("read_unique", E), ("read_unique", M)) or operation == "read_shared" and held != I:
            continue
        if operation == "write_back" and held != M:
            continue
        await bench.operate(socket, operation, LINE, limit=BOUND)
        if operation != "write_back" and agent.data.get(LINE) != world.model.golden.get(LINE):
            bench.fail(f"{label}: socket {socket} holds line {LINE:#x} after {operation} with a value other than the "
                       f"last one written")
    bench.info(f"{label}: line {LINE:#x} read and written again by sockets {SURVIVORS}, states "
               f"{[name(bench.state_of(socket, LINE)) for socket in SURVIVORS]}")


async def check_links(bench, label):
    for socket in SURVIVORS:
        status = await bench.link_status(socket)
        expected = down_bit(socket, FORWARDER) | sum(up_bit(socket, other) for other in SURVIVORS if other != socket)
        if status & 0x333 != expected:
            bench.fail(f"{label}: socket {socket} LINK_STATUS {status:#x}, expected {expected:#x} (only the link to "
                       f"socket {FORWARDER} DOWN)")


async def lost_forwarder(bench, shape, sweep=False):
    """Run one shape on a fresh bring-up; returns whether the forwarded CompData reached the reader.

    In a sweep point the forwarder may be reset before it forwards, so the window is reported rather
    than required, and the reader's outcome follows from whether the forwarded CompData left the
    forwarder before its reset.
    """
    label = shape.label
    kick = await setup(bench, shape)
    world = bench.world

    # Start the read and, once the forwarding snoop is out, the local core's read
    start_probe(bench)
    start = bench.edge_now()
    bench.info(f"{label}: socket {READER} ReadShared of line {LINE:#x} at edge {start}")
    world.agent(READER, LINE).operate("read_shared", LINE)
    await bench.wait_until(lambda: sent(bench, HOME, FORWARDER, (shape.snoop,), LINE), 200,
                           f"the home's snoop of line {LINE:#x} to socket {FORWARDER}")
    snooped = sent(bench, HOME, FORWARDER, (shape.snoop,), LINE)[0]
    if not snooped[1].fwd or snooped[1].fwd_socket != READER:
        bench.fail(f"{label}: the home's snoop to socket {FORWARDER} carries fwd {snooped[1].fwd} fwd socket "
                   f"{snooped[1].fwd_socket}, a forward to socket {READER} expected (setup failed)")
        bench.check(label)
    tracker = snooped[1].dbid
    if shape.local:
        world.agent(HOME, LINE).operate(shape.local, LINE)

    # See the forward reach the reader while the forwarder's answer waits for RSP credit
    if not shape.data_held and not sweep:
        await bench.wait_until(lambda: die_events(bench, READER, "dat_out", lambda m: m.op == COMP_DATA, start), 200,
                               f"the forwarded CompData at socket {READER}")
    await bench.cycles(max(0, start + shape.reset_at - 2 - bench.edge_now()))
    sent_data = [stamp for stamp, h in sent(bench, FORWARDER, READER, (fl.OP_COMP_DATA,), after=start) if h.txnid == tracker]
    answered = sent(bench, FORWARDER, HOME, ANSWERS, after=start)
    die_data = first(die_events(bench, READER, "dat_out", lambda m: m.op == COMP_DATA, start), lambda e: True)
    snoop, _ = local_snoop_of(bench, start)
    bench.info(f"{label}: window at edge {bench.edge_now()}: snoop to socket {FORWARDER} sent at edge {snooped[0]}, "
               f"forwarded CompData sent at {sent_data}, at socket {READER}'s die at "
               f"{die_data and die_data[0]}, socket {FORWARDER}'s answers to the home {len(answered)}, local snoop on "
               f"die_snp_in at {snoop and snoop[0]}")
    if answered:
        bench.fail(f"{label}: socket {FORWARDER} answered the home at edge {answered[0][0]} before its reset (setup "
                   f"missed the window)")
    if shape.data_held == bool(die_data) and not sweep:
        bench.fail(f"{label}: forwarded CompData at socket {READER}'s die {die_data and die_data[0]}, "
                   f"{'none' if shape.data_held else 'one'} expected before the reset (setup missed the window)")
    if shape.local and snoop is None and not sweep:
        bench.fail(f"{label}: the local home's snoop of line {LINE:#x} did not arrive before the reset (setup failed)")
    die_snoops = die_events(bench, FORWARDER, "snp_out", lambda m: m.line == LINE, start)
    if shape.writeback and die_snoops:
        bench.fail(f"{label}: socket {FORWARDER}'s die was snooped at edge {die_snoops[0][0]}, the writeback buffer "
                   f"was to answer (setup failed)")
    bench.check(label)

    # Let the answer reach the home first when the forwarder is to be lost only afterwards
    if shape.answered:
        bench.info(f"{label}: returning the RSP credits of socket {FORWARDER}")
        await bench.give_credits(HOME, fl.RSP, None, kick, receiver=FORWARDER)
        await bench.wait_until(lambda: sent(bench, READER, HOME, (fl.OP_COMP_ACK,), after=start), BOUND,
                               f"socket {READER}'s CompAck to the home")
        bench.info(f"{label}: socket {FORWARDER} answered the home at edge "
                   f"{first(sent(bench, FORWARDER, HOME, ANSWERS, after=start), lambda h: True)[0]}")

    # Lose the forwarder, then every open transaction of the line must end within the bound
    reset, lost, forwarded_edges = await lose_forwarder(bench, shape, start, tracker)
    downs = {socket: cocotb.start_soon(wait_down(bench, socket, reset)) for socket in SURVIVORS}
    reader_done = await bounded(bench, lambda: not world.agent(READER, LINE).busy(LINE)
                                and sent(bench, READER, HOME, (fl.OP_COMP_ACK,), after=start), reset,
                                f"socket {READER}'s ReadShared of line {LINE:#x} and its CompAck to the home")
    local_done = None
    if shape.local:
        local_done = await bounded(bench, lambda: not world.agent(HOME, LINE).busy(LINE), reset,
                                   f"the local core's {shape.local} of line {LINE:#x} and its CA-B snoop")
    cab_done = await bounded(bench, lambda: not any(entry[1] == LINE for entry in world.model.cab_requests.values()),
                             reset, f"every CA-B request of line {LINE:#x}")
    down = {socket: await task for socket, task in downs.items()}
    await bench.cycles(4 * HALF_DELAY + 40)
    bench.info(f"{label}: links to socket {FORWARDER} DOWN by edges {down}; read done at {reader_done}, local core "
               f"read at {local_done}, CA-B requests closed at {cab_done}")

    # Check the outcome against the rule for a lost forwarder. A CompData that left the forwarder
    # before its reset is on the PHY ahead of its init flits, so it reaches the reader.
    forwarded = bool(forwarded_edges) if sweep else not shape.data_held
    completion = first(die_events(bench, READER, "dat_out", lambda m: m.op == COMP_DATA, start), lambda e: True)
    if sweep:
        bench.info(f"{label}: forwarded CompData {'left' if forwarded else 'did not leave'} socket {FORWARDER} "
                   f"before its reset")
    comp = check_read(bench, shape, start, tracker, forwarded)
    reads = cab_reads(bench, HOME, LINE, after=start)
    if reads:
        bench.fail(f"{label}: home {HOME} presented CA-B {[e[3].op for e in reads]} of line {LINE:#x} at edges "
                   f"{[e[0] for e in reads]}; after a forward no home phase runs")
    snoop, answer = local_snoop_of(bench, start)
    if shape.local and answer is None:
        bench.fail(f"{label}: the local home's snoop of line {LINE:#x} was not answered")
    if answer is not None:
        answer = (answer[0], "SnpRespData" if answer[3].op == SNP_RESP_DATA else "SnpResp", name(answer[3].state),
                  f"err {answer[3].err}")
    bench.info(f"{label}: home Comp at edge {comp}, local snoop answered {answer}")
    bench.check(label)

    # The line is usable again, and every value read is the last one written
    if forwarded:
        lost.discard(LINE)
    else:
        lost.add(LINE)
    world.settle_lost(lost, homes=[FORWARDER])
    await reuse(bench, label)
    await bench.wait_until(world.idle, BOUND, "the survivors' transactions to complete")
    await bench.cycles(4 * HALF_DELAY + 80)
    try:
        world.model.check_quiescent()
    except CoherenceError as error:
        bench.fail(f"{label}: quiescence: [{error.kind}] {error}")
    for watch in bench.watches:
        if FORWARDER not in (watch.sender, watch.receiver):
            watch.check_drained()
    await check_links(bench, label)
    bench.check(label)
    bench.info(f"{label}: done")
    return forwarded, {"snoop sent": snooped[0] - start, "data sent": forwarded_edges and forwarded_edges[0] - start,
                       "read done": completion[0] - start, "err": completion[3].err, "reset": reset - start,
                       "down": min(down.values()) - start}


SHAPES = {
    "test_exclusive_forwarder_local_snoop": Shape("E forwarder, local SnpShared", "read_unique", local="read_shared"),
    "test_writeback_forwarder": Shape("M forwarder from its writeback buffer", "read_unique", writeback=True),
    "test_shared_forwarder_local_snoop": Shape("S forwarder, local SnpUnique", "read_shared", local="read_unique"),
    "test_forwarder_lost_with_data": Shape("E forwarder, forwarded data lost", "read_unique", local="read_shared",
                                           data_held=True),
    "test_forwarder_answered_before_reset": Shape("E forwarder answered before its reset", "read_unique",
                                                  local="read_shared", answered=True),
}


async def new_bench(dut):
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    return bench


def shape_test(test_name):
    shape = SHAPES[test_name]

    async def case(dut):
        bench = await new_bench(dut)
        await lost_forwarder(bench, shape)

    case.__name__ = case.__qualname__ = test_name
    case.__doc__ = f"{shape.label}: the forwarder is reset {'after' if shape.answered else 'before'} its SnpResp reaches the home."
    return cocotb.test(timeout_time=8, timeout_unit="ms")(case)


for _name in SHAPES:
    globals()[_name] = shape_test(_name)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reset_time_sweep(dut):
    """E forwarder with the local SnpShared, reset at each edge of SWEEP after the reader's request."""
    bench = await new_bench(dut)
    outcomes = {}
    for reset_at in SWEEP:
        shape = Shape(f"reset {reset_at} edges after the read", "read_unique", local="read_shared", reset_at=reset_at)
        outcomes[reset_at] = await lost_forwarder(bench, shape, sweep=True)
    bench.info("sweep outcomes (reset edge: forwarded CompData sent before the reset, edges after the read): "
               + "; ".join(f"{edge}: {received} {times}" for edge, (received, times) in outcomes.items()))
    kinds = {received for received, _ in outcomes.values()}
    if kinds != {True, False}:
        bench.fail(f"the sweep reached only reads that {'had' if True in kinds else 'lacked'} the forwarded CompData")
    bench.check("test_reset_time_sweep")


# Replay settings that take the cut link between the home and the forwarder DOWN soon
REPLAY_TIMER, REPLAY_LIMIT = 200, 2


async def forwarder_link_lost(bench, answer_sent):
    """Lose only the link between the home and a forwarder that sends the reader nothing.

    The forwarder holds the line in S. With answer_sent clear, every flit between the home and the
    forwarder is dropped from before the reader's ReadShared, so the forwarding SnpShared never
    arrives. With answer_sent set, the forwarder's die evicts the line first and only the flits from
    the forwarder to the home are dropped, so the snoop arrives, the forwarder answers SnpResp I with
    fwd = 0 and no data, and that answer is lost. Either way the home's link to the forwarder goes DOWN
    at its replay limit while the reader's link to the forwarder stays UP. The home counts the
    forwarder as having forwarded, so its Comp names the forwarder with err = 1, and the reader's read
    must complete with err = 1 within the bound instead of waiting for data that never comes.
    """
    label = "forwarder answered I, answer lost" if answer_sent else "forwarding snoop lost"
    await bench.bring_up(world_options={"lines": {HOME: [LINE]}, "stall": 0.0, "gap": 0.0,
                                        "home_latency": HOME_LATENCY})
    bench.watchdog = 4 * BOUND
    await bench.wait_filter_cleared()
    await set_replay(bench, (HOME, FORWARDER), REPLAY_TIMER, REPLAY_LIMIT)
    world = bench.world
    await bench.operate(FORWARDER, "read_shared", LINE)
    await bench.cycles(4 * HALF_DELAY + 40)
    bench.info(f"{label}: socket {FORWARDER} holds line {LINE:#x} in {name(bench.state_of(FORWARDER, LINE))}")

    # Cut the link, both ways or only towards the home. The watches of the cut link record its
    # headers until the loss is declared, once the flits that the case needs have been sent.
    start_probe(bench)
    for watch in bench.watches:
        if (watch.sender, watch.receiver) == (FORWARDER, HOME) or (not answer_sent and
                                                                   (watch.sender, watch.receiver) == (HOME, FORWARDER)):
            watch.channel.drop_probability = 1.0
    cut = bench.edge_now()
    bench.info(f"{label}: flits from socket {FORWARDER} to home {HOME}{'' if answer_sent else ' and back'} dropped "
               f"from edge {cut}")
    if answer_sent:
        world.agent(FORWARDER, LINE).operate("evict", LINE)
        await bench.wait_until(lambda: sent(bench, FORWARDER, HOME, (fl.OP_EVICT,), LINE), 200,
                               f"socket {FORWARDER}'s Evict of line {LINE:#x}")

    # Start the read; the home snoops the forwarder, which the filter still shows present
    start = bench.edge_now()
    bench.info(f"{label}: socket {READER} ReadShared of line {LINE:#x} at edge {start}")
    world.agent(READER, LINE).operate("read_shared", LINE)
    await bench.wait_until(lambda: sent(bench, HOME, FORWARDER, (fl.OP_SNP_SHARED,), LINE, after=start), 400,
                           f"the home's SnpShared of line {LINE:#x} to socket {FORWARDER}")
    snooped = sent(bench, HOME, FORWARDER, (fl.OP_SNP_SHARED,), LINE, after=start)[0]
    if not snooped[1].fwd or snooped[1].fwd_socket != READER:
        bench.fail(f"{label}: the home's SnpShared carries fwd {snooped[1].fwd} fwd socket {snooped[1].fwd_socket}, "
                   f"a forward to socket {READER} expected (setup failed)")
    bench.check(label)
    tracker = snooped[1].dbid
    if answer_sent:
        await bench.wait_until(lambda: sent(bench, FORWARDER, HOME, ANSWERS, after=start), 400,
                               f"socket {FORWARDER}'s answer to the SnpShared")
        answer = sent(bench, FORWARDER, HOME, ANSWERS, after=start)[0][1]
        if answer.opcode != fl.OP_SNP_RESP or answer.fwd or answer.state != I:
            bench.fail(f"{label}: socket {FORWARDER} answered opcode {answer.opcode} fwd {answer.fwd} state "
                       f"{name(answer.state)}, SnpResp I with fwd = 0 expected (setup failed)")
        bench.check(label)
    forwarded = [h for _, h in sent(bench, FORWARDER, READER, (fl.OP_COMP_DATA,), after=start)]
    if forwarded:
        bench.fail(f"{label}: socket {FORWARDER} forwarded CompData to socket {READER} (setup failed)")
    bench.lose_link(HOME, FORWARDER)
    bench.info(f"{label}: link between home {HOME} and socket {FORWARDER} declared lost at edge {bench.edge_now()}")

    # The home sees its link to the forwarder DOWN, then the read must end within the bound
    down = await wait_down(bench, HOME, cut)
    if down is None:
        bench.check(label)
    done = await bounded(bench, lambda: not world.agent(READER, LINE).busy(LINE)
                         and sent(bench, READER, HOME, (fl.OP_COMP_ACK,), after=start), down,
                         f"socket {READER}'s ReadShared of line {LINE:#x} and its CompAck to the home",
                         since="the home's link DOWN")
    await bench.cycles(4 * HALF_DELAY + 40)
    bench.info(f"{label}: home's link DOWN seen at edge {down}, read done at edge {done}")

    # The Comp names the forwarder with err, and the read completes with err and no data
    data = die_events(bench, READER, "dat_out", lambda m: m.op == COMP_DATA, start)
    if len(data) != 1 or not data[0][3].err or data[0][3].state != I or data[0][3].data:
        bench.fail(f"{label}: socket {READER}'s die received {[(m.err, name(m.state)) for _, _, _, m in data]} "
                   f"as (err, state), one CompData of zeros with err 1 and I expected")
    comps = [h for _, h in sent(bench, HOME, READER, (fl.OP_COMP,), after=start) if h.txnid == tracker]
    fields = [(h.fwd, h.fwd_socket, name(h.state), h.err) for h in comps]
    if fields != [(1, FORWARDER, "S", 1)]:
        bench.fail(f"{label}: home {HOME} sent socket {READER} Comp as (fwd, fwd socket, state, err) {fields}, "
                   f"one with (1, {FORWARDER}, S, 1) expected")
    home_data = [h for _, h in sent(bench, HOME, READER, (fl.OP_COMP_DATA,), after=start) if h.txnid == tracker]
    if home_data or cab_reads(bench, HOME, LINE, after=start):
        bench.fail(f"{label}: home {HOME} ran a home phase after counting socket {FORWARDER} as forwarder")
    acks = [h.txnid for _, h in sent(bench, READER, HOME, (fl.OP_COMP_ACK,), after=start)]
    if not comps or acks != [comps[0].dbid]:
        bench.fail(f"{label}: socket {READER} sent the home CompAck with txnid {acks}, one with the Comp's dbid "
                   f"expected")
    bench.check(label)

    # Same-line requests behind the read go on, and the links other than the cut one stay UP
    await bench.operate(READER, "read_shared", LINE, limit=BOUND)
    if world.agent(READER, LINE).data.get(LINE) != world.model.golden.get(LINE):
        bench.fail(f"{label}: socket {READER} read line {LINE:#x} again and got a value other than the last written")
    await bench.operate(OTHER, "read_unique", LINE, limit=BOUND)
    for socket, other in ((READER, FORWARDER), (READER, HOME), (HOME, OTHER)):
        status = await bench.link_status(socket)
        if not status & up_bit(socket, other):
            bench.fail(f"{label}: socket {socket} LINK_STATUS {status:#x}, its link to socket {other} should be UP")
    bench.check(label)
    bench.info(f"{label}: done")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_forwarding_snoop_lost(dut):
    """The forwarding SnpShared never reaches the forwarder, and only the home's link to it goes DOWN."""
    bench = await new_bench(dut)
    await forwarder_link_lost(bench, answer_sent=False)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_forwarder_answer_lost(dut):
    """The forwarder, which evicted the line, answers SnpResp I without forwarding, and the answer is lost."""
    bench = await new_bench(dut)
    await forwarder_link_lost(bench, answer_sent=True)


TEST_NAMES = list(SHAPES) + ["test_reset_time_sweep", "test_forwarding_snoop_lost", "test_forwarder_answer_lost"]

# Cases that fail on the design today, each with the failure it must end in
KNOWN_FAILURES = {
    "test_reset_time_sweep": KnownFailure(
        "with the reset 50 edges after the read, socket 2's forwarded CompData reaches socket 1 but is taken after "
        "the home's Comp with err, so the read completes with err and the forwarded line is dropped",
        r"^\s*27078\.25ns ERROR .* reset 50 edges after the read: socket 1's read had the forwarded line and "
        r"completed with err 1 state I, err 0 and E expected$"),
}

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_lost_forwarder = bridge_4s_cases(__name__, TEST_NAMES, known_failures=KNOWN_FAILURES)
