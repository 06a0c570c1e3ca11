# Two-socket WriteBacks given to the home before the tracker sees it

import sys
from functools import partial
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import first, home_snoop_answer, link_headers, modify, new_bench, start_probe  # noqa: E402
from test_bridge_2s_wb_given import die_snoops, extra_snoop, new_kicker, sweep  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import (COMP, COMP_DATA, DEFS, LINE_SHIFT, READ_SHARED, SNP_RESP_DATA, WRITE_BACK,  # noqa: E402
                          WRITE_DATA, I, Msg)
from tlm.writeback import hold_write_back, take_next_snoop  # noqa: E402

REQUESTER = 0
HOME = 1
HALF_DELAY = 16
TRACKER_ENTRIES = DEFS["TRACKER_ENTRIES"]
KICK_LINES = 400

# Case A: die answer delays after the WriteBack's REQ transfer
ANSWER_DELAYS = (1, 3, 10, 40)
# Case B: completions queued ahead of the WriteBack's Comp, and snoop offsets after that Comp
FILLERS = (0, 2, 4, 8, 16, 32)
SNOOP_OFFSETS = (0, 20, 80)

FILL_BASE = 0x1000
FILL_STRIDE = 0x100
VICTIM_BASE = 0x300


def world_lines(points, per_point):
    fills = [line for point in range(points) for line in fill_lines(point, per_point)]
    return {REQUESTER: [home_line(REQUESTER, 0x200 + k) for k in range(KICK_LINES)],
            HOME: [home_line(HOME, VICTIM_BASE + k) for k in range(points)] + fills}


def fill_lines(point, count):
    return [home_line(HOME, FILL_BASE + FILL_STRIDE * point + k) for k in range(count)]


def handshakes_of(bench, socket, channel, op, lines=None):
    return [event for event in bench.events if event[1] == socket and event[2] == channel and event[3].op == op
            and (lines is None or event[3].line in lines)]


# Why every extra snoop of these cases must get SnpResp I
AT_HOME = "the WriteBack's data is already at the home"


async def write_home_line_back(bench, line, newer, label):
    """Write the home core's modified line back (mesh rule 4) and check that memory holds its newer value."""
    await bench.operate(HOME, "write_back", line)
    memory = bench.world.homes[HOME].memory.get(line)
    golden = bench.world.model.golden.get(line)
    if memory != newer or golden != newer:
        bench.fail(f"{label}: after the home core's WriteBack memory holds {memory:#x} and golden memory "
                   f"{golden:#x}, not the home core's newer value {newer:#x}")


async def close_and_collect(bench, kicker, extra, agent, line, fills, newer, label, limit):
    """Wait for the extra snoop's answer and every completion, write the home core's line back, and return the
    WriteBack's REQ, the die's answer, the fill reads' CompData, the first of them and the home's snoop answer."""
    await extra.close(kicker, label, lambda: not agent.busy(line) and not any(agent.busy(fill) for fill in fills),
                      limit, "every completion")
    await write_home_line_back(bench, line, newer, label)
    request = first(handshakes_of(bench, REQUESTER, "req_in", WRITE_BACK, (line,)), lambda e: True)
    given = first(handshakes_of(bench, REQUESTER, "dat_in", SNP_RESP_DATA), lambda e: True)
    fill_ids = {event[3].txnid for event in handshakes_of(bench, REQUESTER, "req_in", READ_SHARED, fills)}
    filled = [event for event in handshakes_of(bench, REQUESTER, "dat_out", COMP_DATA) if event[3].txnid in fill_ids]
    first_fill = min((event[0] for event in filled), default=None)
    _, home_answer = home_snoop_answer(bench, HOME, line)
    return request, given, filled, first_fill, home_answer


# Case A: the die answers while its WriteBack waits before the tracker
def let_one_through(bench, driver):
    """Let the held CompData driver of the home die send one beat, then hold it again.

    Returns the listener, which the caller removes.
    """
    sent = []

    def listen(edge, socket, channel, msg):
        if (socket, channel) == (HOME, "dat_in") and not sent:
            sent.append(edge)
            driver.gap = 1.0

    bench.listeners.append(listen)
    driver.gap = 0.0
    return listen


def answer_behind_write_back(bench, line, delay, log):
    """Replace the requester die's snoop handling for line with mesh rule 6 on a WriteBack issued on the snoop.

    The WriteBack's REQ goes first. delay cycles after its transfer the die sends the WriteData beat
    (dirty = 1) and then answers SnpRespData (I, dirty = 1) with the WriteBack's data. The beat goes
    first, so the bridge learns of the gift only from the answer while the WriteBack waits in the
    REQ input.
    """
    agent = bench.world.agent(REQUESTER, line)
    env = agent.env

    def snoop(msg, plain):
        if agent.busy(line) or agent.state.get(line, I) == I:
            bench.fail(f"line {line:#x}: the die does not hold the line it should write back on the snoop")
            return plain(msg)

        # Issue the WriteBack, holding its beat back
        txnid, value = hold_write_back(agent, line)
        log["value"] = value
        answer = Msg(SNP_RESP_DATA, txnid=msg.txnid, state=I, dirty=1, data=value)
        beat = Msg(WRITE_DATA, txnid=txnid, dirty=1, data=value)

        def beat_then_answer():
            env.send(REQUESTER, "dat_in", beat)
            env.send(REQUESTER, "dat_in", answer, lambda: agent.snooping.discard(line))

        env.send(REQUESTER, "req_in", Msg(WRITE_BACK, addr=line << LINE_SHIFT, txnid=txnid),
                 lambda: env.after(delay, beat_then_answer))

    take_next_snoop(agent, line, snoop)


async def answered_before_tracker(bench, kicker, point, line, delay):
    world = bench.world
    label = f"line {line:#x}, tracker full, die answer {delay} cycles after the WriteBack's REQ transfer"
    fills = fill_lines(point, TRACKER_ENTRIES)
    agent, _ = await modify(bench, REQUESTER, line)
    start_probe(bench)

    # Fill the tracker with reads whose CompData the home die holds back
    bench.info(f"{label}: socket {REQUESTER} fills its {TRACKER_ENTRIES} tracker entries with ReadShared")
    grants = world.env.drivers[(HOME, "dat_in")]
    grants.gap = 1.0
    for fill in fills:
        world.agent(REQUESTER, fill).operate("read_shared", fill)
    await bench.wait_until(lambda: len(handshakes_of(bench, REQUESTER, "req_in", READ_SHARED)) == len(fills),
                           3000, f"{label}: the fill reads taken")
    await bench.wait_until(lambda: len(handshakes_of(bench, HOME, "req_out", READ_SHARED, fills)) == len(fills),
                           3000, f"{label}: the fill reads at the local home")

    # Let the home core read the line, which snoops the die
    log = {}
    answer_behind_write_back(bench, line, delay, log)
    bench.info(f"{label}: home core reads the line held M by socket {REQUESTER}")
    core = world.agent(HOME, line)
    core.operate("read_shared", line)
    await bench.wait_until(lambda: not core.busy(line), 2000, f"{label}: home core grant")
    await bench.operate(HOME, "store", line)
    newer = core.data[line]

    # Hold the WriteBack's Comp at the PHY, then let one fill read complete so that the tracker takes the WriteBack
    comp_hold = FlitEditor(bench, HOME)
    comp_hold.remove(lambda header: header.opcode == fl.OP_COMP, after=bench.edge_now())
    let_through = bench.edge_now()
    one_grant = let_one_through(bench, grants)
    await bench.wait_until(lambda: not comp_hold.pending(), 3000, f"{label}: the WriteBack's Comp held at the PHY")
    held = comp_hold.watch.removed[-1].encode()

    # Send the extra SnpShared ahead of the Comp
    bench.info(f"{label}: die gave its WriteBack's data and the home core wrote the line, so an extra SnpShared "
               f"goes out")
    extra = extra_snoop(bench, line)
    arrived = await extra.exchange(kicker, label)

    # Let the held Comp and the other fill reads go on
    comp_hold.inject(held, after=bench.edge_now())
    bench.listeners.remove(one_grant)
    grants.gap = 0.0
    await kicker.until_done(comp_hold, f"{label}: held Comp")

    # Drain and write the home core's line back, then check the setup and the answer
    request, given, filled, first_fill, home_answer = await close_and_collect(bench, kicker, extra, agent, line, fills,
                                                                              newer, label, 3000)
    answer = extra.answer()
    bench.info(f"{label}: WriteBack REQ at edge {request and request[0]}, die answer at edge {given and given[0]}, "
               f"one fill read let through at edge {let_through}, first fill CompData at edge {first_fill}, extra "
               f"snoop at socket {REQUESTER} edge {arrived} answered {answer and answer[1]} at edge "
               f"{answer and answer[0]}")
    # The WriteBack's REQ transfer comes first, and the die answers before any fill read completes
    if request is None or given is None or request[0] > given[0]:
        bench.fail(f"{label}: setup did not take the WriteBack's REQ before the die's answer (WriteBack {request}, "
                   f"answer {given})")
    elif len(filled) != len(fills) or first_fill <= given[0]:
        bench.fail(f"{label}: setup did not keep the tracker full up to the die's answer (first fill CompData at "
                   f"edge {first_fill}, {len(filled)} of {len(fills)})")
    if given is None or given[3].data != log.get("value") or not given[3].dirty:
        bench.fail(f"{label}: the die did not give its WriteBack's data ({given})")
    if home_answer is None or home_answer[3].op != SNP_RESP_DATA or home_answer[3].data != log.get("value"):
        bench.fail(f"{label}: the die's data did not reach the local home ({home_answer})")
    extra.check_answer(label, AT_HOME)
    comp = first(handshakes_of(bench, REQUESTER, "rsp_out", COMP), lambda e: True)
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
    for event in die_snoops(bench, line)[1:]:
        if comp is not None and event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped again at edge {event[0]}, before it took its WriteBack's Comp "
                       f"at edge {comp[0]}")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_answer_before_tracker_take(dut):
    """A snoop after the die gave its WriteBack's data from the REQ input gets SnpResp I.

    The tracker is full, so the die's WriteBack waits in the REQ input after its transfer. The die sends
    its WriteData beat with dirty = 1, which waits in the fabric port, and then answers the home's
    SnpShared with SnpRespData (I, dirty = 1) and that data (mesh rule 6). The home then owns the data
    ("Remote snoops at the requesting bridge": the data goes to the home once), and only the REQ skid's
    mark says so. A later SnpShared of the line before the WriteBack's Comp must be answered SnpResp I
    without data, and the home's newer value must stay in memory. The die's answer delay after the
    WriteBack's transfer is swept.
    """
    lines = world_lines(len(ANSWER_DELAYS), TRACKER_ENTRIES)
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    kicker = new_kicker(bench, KICK_LINES)
    await sweep(bench, "test_answer_before_tracker_take",
                [(f"die answer delay {delay}",
                  partial(answered_before_tracker, bench, kicker, point, home_line(HOME, VICTIM_BASE + point), delay))
                 for point, delay in enumerate(ANSWER_DELAYS)])


# Case B: the home's Comp waits behind other completions before the tracker
async def comp_held_before_tracker(bench, kicker, point, line, fillers, offset):
    world = bench.world
    label = f"line {line:#x}, {fillers} Comps ahead of the WriteBack's Comp, snoop {offset} cycles after it"
    fills = fill_lines(point, fillers)
    agent, _ = await modify(bench, REQUESTER, line)
    for fill in fills:
        world.agent(REQUESTER, fill).operate("read_shared", fill)
    await bench.wait_until(lambda: not any(agent.busy(fill) for fill in fills), 3000, f"{label}: the filler reads")
    start_probe(bench)

    # Queue the Evicts' Comps towards the die with die_rsp_out_ready low, then write the line back
    responses = world.env.monitors[(REQUESTER, "rsp_out")]
    responses.stall = 1.0
    bench.info(f"{label}: socket {REQUESTER} evicts {fillers} lines and writes the line back with die_rsp_out_ready "
               f"low")
    for fill in fills:
        agent.operate("evict", fill)
    await bench.wait_until(lambda: len(comps_at_requester(bench)) >= fillers, 3000,
                           f"{label}: the Evicts' Comps at socket {REQUESTER}")
    agent.operate("write_back", line)
    address = line << LINE_SHIFT
    await bench.wait_until(lambda: link_headers(bench, REQUESTER, (fl.OP_WRITE_BACK,), address), 2000,
                           f"{label}: the WriteBack on the link")
    sent = link_headers(bench, REQUESTER, (fl.OP_WRITE_BACK,), address)[0]
    own_comp = lambda: first(comps_at_requester(bench), lambda item: item[1].txnid == sent[1].txnid)  # noqa: E731
    await bench.wait_until(lambda: own_comp() is not None, 2000, f"{label}: the home's Comp at socket {REQUESTER}")
    comp_edge = own_comp()[0]
    await bench.cycles(offset)

    # Let the home core write the line, then send the extra SnpShared
    await bench.operate(HOME, "read_unique", line)
    await bench.operate(HOME, "store", line)
    newer = world.agent(HOME, line).data[line]
    extra = extra_snoop(bench, line)
    arrived = await extra.exchange(kicker, label)

    # Let the die take its Comps
    released = bench.edge_now()
    responses.stall = 0.0
    await extra.close(kicker, label, lambda: not agent.busy(line) and not any(agent.busy(fill) for fill in fills), 3000,
                      "every Comp")

    # Write the home core's line back, then check the setup and the answer
    await write_home_line_back(bench, line, newer, label)
    answer = extra.answer()
    request = first(handshakes_of(bench, REQUESTER, "req_in", WRITE_BACK, (line,)), lambda e: True)
    comp = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "rsp_out" and e[3].op == COMP
                 and request is not None and e[3].txnid == request[3].txnid)
    bench.info(f"{label}: home's Comp at socket {REQUESTER} edge {comp_edge}, extra snoop there at edge {arrived} "
               f"answered {answer and answer[1]} at edge {answer and answer[0]}, die_rsp_out_ready high again at "
               f"edge {released}, die Comp at edge {comp and comp[0]}")
    # The home's Comp reaches the bridge before the extra snoop, and the die takes it after the answer
    if comp is None or arrived is None or comp_edge >= arrived or comp[0] <= arrived:
        bench.fail(f"{label}: setup did not put the snoop between the home's Comp at edge {comp_edge} and the die's "
                   f"Comp ({comp})")
    extra.check_answer(label, AT_HOME)
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
    for event in die_snoops(bench, line):
        if comp is not None and event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped at edge {event[0]}, before it took its WriteBack's Comp at edge "
                       f"{comp[0]}")


def comps_at_requester(bench):
    """(edge, header) of every Comp that the requesting bridge's link took since the probe started."""
    return [item for item in bench.watches[HOME].rx_headers if item[1].opcode == fl.OP_COMP]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_comp_held_before_tracker(dut):
    """A snoop after the home's Comp for a WriteBack reached the bridge gets SnpResp I, wherever that Comp waits.

    With die_rsp_out_ready low, the Comps of earlier Evicts fill the bridge's path to the die, so the
    home's Comp for the WriteBack is taken by the link but cannot reach the die. The home has the data
    from then on ("Remote snoops at the requesting bridge": the data is given away when the home's Comp
    arrives, and it goes to the home once), so a SnpShared of the line after the home core wrote it must
    be answered SnpResp I without data, and the home's newer value must stay in memory. The number of
    Evicts ahead and the snoop's offset after the Comp are swept.
    """
    points = [(fillers, offset) for fillers in FILLERS for offset in SNOOP_OFFSETS]
    lines = world_lines(len(points), max(FILLERS))
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    kicker = new_kicker(bench, KICK_LINES)
    await sweep(bench, "test_comp_held_before_tracker",
                [(f"{fillers} Comps ahead, snoop offset {offset}",
                  partial(comp_held_before_tracker, bench, kicker, point, home_line(HOME, VICTIM_BASE + point), fillers,
                          offset))
                 for point, (fillers, offset) in enumerate(points)])


TEST_NAMES = ["test_answer_before_tracker_take", "test_comp_held_before_tracker"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_paths = bridge_2s_cases(__name__, TEST_NAMES)
