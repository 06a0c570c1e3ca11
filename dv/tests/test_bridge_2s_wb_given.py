# Two-socket WriteBack whose data the die has already given to the home

import sys
from functools import partial
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, first, modify, new_bench, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import SOCKETS, home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, SNP_RESP_DATA, WRITE_BACK, WRITE_DATA, I, Msg  # noqa: E402
from tlm.writeback import ExtraSnoop, Kicker, check_error_log, take_next_snoop  # noqa: E402

REQUESTER = 0
HOME = 1
HALF_DELAY = 16
# Die answer delays swept in case 1, around the 40 cycles of the report
ANSWER_DELAYS = (10, 40, 70)
KICK_LINES = 120


def new_kicker(bench, count=KICK_LINES):
    """ReadShared by the home of spare lines homed on the requester, so that the home bridge sends sequenced flits."""
    return Kicker(bench, HOME, bench.world.lines[REQUESTER][:count], 2 * bench.half_delay)


def extra_snoop(bench, line):
    return ExtraSnoop(bench, line, FlitEditor(bench, HOME), FlitEditor(bench, REQUESTER))


def world_lines():
    return {REQUESTER: [home_line(REQUESTER, 0x200 + k) for k in range(KICK_LINES)],
            HOME: [home_line(HOME, 0x300 + k) for k in range(8)]}


def die_snoops(bench, line):
    return [event for event in bench.events if event[1] == REQUESTER and event[2] == "snp_out" and event[3].line == line]


def rx_edge(bench, receiver, opcode, predicate=lambda header: True):
    found = first(bench.watches[1 - receiver].rx_headers, lambda item: item[1].opcode == opcode and predicate(item[1]))
    return found[0] if found else None


def set_aside(bench, failures, what):
    """Keep the failures of one sweep step aside, so that the next step still runs and reports its own."""
    if bench.errors:
        bench.info(f"{what}: {len(bench.errors)} failures kept for the end of the sweep")
    failures.extend(bench.errors)
    bench.errors.clear()


def restore(bench, failures, what):
    bench.errors[:0] = failures
    bench.check(what)


async def sweep(bench, name, steps):
    """Run every (what, step) of steps, keeping each step's failures aside, then drain and check the error logs."""
    failures = []
    for what, step in steps:
        try:
            await step()
        except AssertionError:
            pass
        set_aside(bench, failures, what)

        # Release the holds that a failed step can leave
        bench.world.env.drivers[(HOME, "dat_in")].gap = 0.0
        bench.world.env.monitors[(REQUESTER, "rsp_out")].stall = 0.0
    restore(bench, failures, name)
    await finish(bench, name, error_log_clean=False)
    await check_error_log(bench, SOCKETS)
    bench.check(name)


# Case 1: the die has already answered with the WriteBack's data
def give_then_write_back(bench, line, delay, log):
    """Replace the requester die's snoop handling for line: store, WriteBack, then SnpRespData (I, dirty) after delay.

    This is mesh rule 6 with the WriteBack issued after the snoop was taken.
    """
    agent = bench.world.agent(REQUESTER, line)

    def snoop(msg, plain):
        if not agent.store(line) or not agent.request(WRITE_BACK, line):
            bench.fail(f"line {line:#x}: the die could not store and write back on the snoop")
            return plain(msg)
        value = agent.data[line]
        log["value"] = value
        answer = Msg(SNP_RESP_DATA, txnid=msg.txnid, state=I, dirty=1, data=value)
        agent.snooping.add(line)
        agent.given.add(line)

        def send():
            # A beat not yet queued now follows the answer and carries dirty = 0
            agent.given_first.add(line)
            agent.env.send(REQUESTER, "dat_in", answer, lambda: agent.snooping.discard(line))

        agent.env.after(delay, send)

    take_next_snoop(agent, line, snoop)


async def answered_then_snooped(bench, kicker, line, delay):
    world = bench.world
    label = f"line {line:#x}, die answer {delay} cycles after its snoop"
    start_probe(bench)
    await bench.operate(REQUESTER, "read_unique", line)
    await bench.cycles(4 * bench.half_delay + 20)
    log = {}
    give_then_write_back(bench, line, delay, log)

    # Hold the WriteBack's Comp at the PHY
    comp_hold = FlitEditor(bench, HOME)
    comp_hold.remove(lambda header: header.opcode == fl.OP_COMP, after=bench.edge_now())
    bench.info(f"{label}: home core asks for the line held E by socket {REQUESTER}")
    core = world.agent(HOME, line)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: not core.busy(line), 2000, f"{label}: home core grant")
    await bench.operate(HOME, "store", line)
    await bench.wait_until(lambda: not comp_hold.pending(), 2000, f"{label}: the WriteBack's Comp held at the PHY")
    held = comp_hold.watch.removed[-1].encode()

    # Send the extra SnpShared ahead of the Comp
    bench.info(f"{label}: die answered with its WriteBack's data and the home core wrote the line, so an "
               f"extra SnpShared goes out")
    extra = extra_snoop(bench, line)
    arrived = await extra.exchange(kicker, label)

    # Let the held Comp go on
    released = bench.edge_now()
    comp_hold.inject(held, after=released)
    await kicker.until_done(comp_hold, f"{label}: held Comp")
    agent = world.agent(REQUESTER, line)
    await extra.close(kicker, label, lambda: not agent.busy(line), 2000, "the die's Comp")

    # Check the answer and the setup
    beat = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "dat_in" and e[3].op == WRITE_DATA)
    given = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "dat_in" and e[3].op == SNP_RESP_DATA)
    answer = extra.answer()
    snoops = die_snoops(bench, line)
    bench.info(f"{label}: die snooped at edges {[e[0] for e in snoops]}, WriteData edge {beat and beat[0]}, "
               f"SnpRespData edge {given and given[0]}, extra snoop answered {answer and answer[1]} at edge "
               f"{answer and answer[0]}")
    if beat is None or given is None or given[3].data != log.get("value") or not given[3].dirty:
        bench.fail(f"{label}: setup did not have the die give its WriteBack's data (WriteData {beat}, answer {given})")
    extra.check_answer(label, "the die has already given that data to the home")
    comp = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "rsp_out" and e[3].op == COMP)
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")
    for event in snoops[1:]:
        if comp is not None and event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped again at edge {event[0]}, before it took its WriteBack's Comp "
                       f"at edge {comp[0]}")
    bench.info(f"{label}: extra snoop at socket {REQUESTER} edge {arrived}, held Comp let go at edge {released}")
    # Write the home core's modified line back, as mesh rule 4 asks
    await bench.operate(HOME, "write_back", line)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_snoop_after_die_gave_data(dut):
    """A snoop that meets a WriteBack whose data the die has already given to the home gets SnpResp I.

    The remote-snoop table lets the writeback buffer give its data away once. Here the die itself gave
    it, answering a SnpUnique with SnpRespData (I, dirty = 1) under mesh rule 6, so a later SnpShared
    of the line before the WriteBack's Comp must be answered SnpResp I without data. The die's answer
    delay is swept.
    """
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=world_lines())
    bench.probing = True
    kicker = new_kicker(bench)
    lines = bench.world.lines[HOME]
    await sweep(bench, "test_snoop_after_die_gave_data",
                [(f"die answer delay {delay}", partial(answered_then_snooped, bench, kicker, lines[index], delay))
                 for index, delay in enumerate(ANSWER_DELAYS)])


# Case 2: a snoop between the home's Comp and the die's Comp
async def snooped_before_die_comp(bench, kicker, line, offset):
    world = bench.world
    label = f"line {line:#x}, extra snoop {offset} cycles after the home's Comp reached socket {REQUESTER}"
    agent, _ = await modify(bench, REQUESTER, line)
    start_probe(bench)
    responses = world.env.monitors[(REQUESTER, "rsp_out")]
    responses.stall = 1.0
    bench.info(f"{label}: socket {REQUESTER} writes the line back with die_rsp_out_ready low")
    agent.operate("write_back", line)
    await bench.wait_until(lambda: rx_edge(bench, REQUESTER, fl.OP_COMP) is not None, 2000,
                           f"{label}: the home's Comp at socket {REQUESTER}")
    comp_edge = rx_edge(bench, REQUESTER, fl.OP_COMP)
    await bench.cycles(offset)

    # Let the home core write the line, then send the extra SnpShared
    await bench.operate(HOME, "read_unique", line)
    await bench.operate(HOME, "store", line)
    extra = extra_snoop(bench, line)
    arrived = await extra.exchange(kicker, label)
    bench.info(f"{label}: home Comp at socket {REQUESTER} edge {comp_edge}, extra snoop there at edge {arrived}")
    released = bench.edge_now()
    responses.stall = 0.0
    await extra.close(kicker, label, lambda: not agent.busy(line), 2000, "the die's Comp")

    # Check the answer against the die's Comp
    answer = extra.answer()
    comp = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "rsp_out" and e[3].op == COMP)
    snoops = die_snoops(bench, line)
    bench.info(f"{label}: die_rsp_out_ready released at edge {released}, die Comp at edge {comp and comp[0]}, die "
               f"snooped at {[e[0] for e in snoops]}, answer {answer[1]} at edge {answer[0]}")
    if comp is None or arrived is None or comp[0] <= arrived:
        bench.fail(f"{label}: setup did not put the snoop before the die's Comp (snoop edge {arrived}, Comp {comp})")
    extra.check_answer(label, "the home's Comp gave the WriteBack's data to the home")
    for event in snoops:
        if comp is not None and event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped at edge {event[0]}, before it took its WriteBack's Comp at "
                       f"edge {comp[0]}")
    # Write the home core's modified line back, as mesh rule 4 asks
    await bench.operate(HOME, "write_back", line)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_snoop_before_die_comp(dut):
    """A snoop that arrives after the home's Comp for the die's WriteBack but before the die has taken that Comp
    is answered SnpResp I by the bridge, or waits until the die has taken its Comp. The die still answers
    from its writeback buffer until then (mesh rule 6), and that data is older than the home's.
    """
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=world_lines())
    bench.probing = True
    kicker = new_kicker(bench)
    lines = bench.world.lines[HOME]
    await sweep(bench, "test_snoop_before_die_comp",
                [(f"extra snoop offset {offset}",
                  partial(snooped_before_die_comp, bench, kicker, lines[4 + index], offset))
                 for index, offset in enumerate((0, 10, 40))])


TEST_NAMES = ["test_snoop_after_die_gave_data", "test_snoop_before_die_comp"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_given = bridge_2s_cases(__name__, TEST_NAMES)
