# Two-socket WriteBack whose WriteData beat says the die gave its data first

import sys
from functools import partial
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import first, link_headers, modify, new_bench, start_probe  # noqa: E402
from test_bridge_2s_wb_given import die_snoops, extra_snoop, new_kicker, sweep  # noqa: E402
from test_bridge_2s_wb_paths import (AT_HOME, KICK_LINES, TRACKER_ENTRIES, close_and_collect,  # noqa: E402
                                     fill_lines, handshakes_of, world_lines)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import home_line  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, READ_SHARED, SNP_RESP_DATA, WRITE_BACK, WRITE_DATA  # noqa: E402

REQUESTER = 0
HOME = 1
HALF_DELAY = 16
VICTIM_BASE = 0x300
# Reads that fill the REQ skid and the driver head once the tracker is full
BLOCKERS = 3
# Where the extra SnpShared meets the WriteBack: still queued on die_req_in, or in the tracker after its beat
POINTS = ("queued", "after_beat")


async def beat_after_answer(bench, kicker, point, line, where):
    world = bench.world
    label = f"line {line:#x}, extra snoop {where}"
    fills = fill_lines(point, TRACKER_ENTRIES + BLOCKERS)
    agent, _ = await modify(bench, REQUESTER, line)
    start_probe(bench)
    address = line << LINE_SHIFT

    # Fill the tracker with reads whose CompData the home die holds back, then queue the WriteBack behind more
    bench.info(f"{label}: socket {REQUESTER} fills its {TRACKER_ENTRIES} tracker entries and queues {BLOCKERS} "
               f"more reads ahead of the WriteBack")
    grants = world.env.drivers[(HOME, "dat_in")]
    grants.gap = 1.0
    for fill in fills:
        world.agent(REQUESTER, fill).operate("read_shared", fill)
    await bench.wait_until(lambda: len(handshakes_of(bench, HOME, "req_out", READ_SHARED, fills)) == TRACKER_ENTRIES,
                           4000, f"{label}: the tracker's reads at the local home")
    agent.operate("write_back", line)
    value = agent.writebacks[line]
    await bench.cycles(4 * bench.half_delay)

    # Let the home core read the line, which snoops the die while its WriteBack cannot raise its valid
    bench.info(f"{label}: home core reads the line held M by socket {REQUESTER}, whose WriteBack is queued")
    core = world.agent(HOME, line)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: not core.busy(line), 3000, f"{label}: home core grant while the tracker is full")
    granted = bench.edge_now()
    await bench.operate(HOME, "store", line)
    newer = core.data[line]
    queued = not handshakes_of(bench, REQUESTER, "req_in", WRITE_BACK, (line,))
    bench.info(f"{label}: home core granted at edge {granted}, WriteBack still queued: {queued}")
    if not queued:
        bench.fail(f"{label}: setup let the WriteBack's REQ transfer before the home core's grant")

    # Hold the die's Comps so that the WriteBack's entry stays live after its beat
    responses = world.env.monitors[(REQUESTER, "rsp_out")]
    extra = None
    if where == "queued":
        extra = extra_snoop(bench, line)
        arrived = await extra.exchange(kicker, label)
    responses.stall = 1.0
    grants.gap = 0.0
    beat_seen = lambda: first(handshakes_of(bench, REQUESTER, "dat_in", WRITE_DATA), lambda e: True)  # noqa: E731
    await bench.wait_until(lambda: beat_seen() is not None, 4000, f"{label}: the WriteData beat")
    beat = beat_seen()
    if where == "after_beat":
        await bench.cycles(8)
        extra = extra_snoop(bench, line)
        arrived = await extra.exchange(kicker, label)
    released = bench.edge_now()
    responses.stall = 0.0

    # Drain and write the home core's line back, then check the answers, the beat and the WriteBack's end
    request, given, _, first_fill, home_answer = await close_and_collect(bench, kicker, extra, agent, line, fills,
                                                                         newer, label, 4000)
    answer = extra.answer()
    comp = first(handshakes_of(bench, REQUESTER, "rsp_out", COMP), lambda e: True)
    sent = link_headers(bench, REQUESTER, (fl.OP_WRITE_BACK,), address)
    copies = [event for event in bench.events if event[1] == HOME and event[2] == "dat_out"
              and event[3].op in (SNP_RESP_DATA, WRITE_DATA) and event[3].data == value]
    bench.info(f"{label}: die answer at edge {given and given[0]}, home answer {home_answer and home_answer[3].op} "
               f"at edge {home_answer and home_answer[0]}, first fill CompData at edge {first_fill}, WriteBack REQ "
               f"at edge {request and request[0]}, beat dirty {beat[3].dirty} at edge {beat[0]}, extra snoop at "
               f"edge {arrived} answered {answer and answer[1]} at edge {answer and answer[0]}, die Comp at edge "
               f"{comp and comp[0]}, die_rsp_out released at edge {released}")

    # Check that the die's answer reached the home while the tracker was full
    if given is None or given[3].data != value or not given[3].dirty:
        bench.fail(f"{label}: the die did not give its WriteBack's data ({given})")
    elif request is not None and request[0] <= given[0]:
        bench.fail(f"{label}: setup transferred the WriteBack's REQ at edge {request[0]}, before the die's answer")
    if home_answer is None or home_answer[3].op != SNP_RESP_DATA or home_answer[3].data != value:
        bench.fail(f"{label}: the die's data did not reach the local home ({home_answer})")
    elif first_fill is None or home_answer[0] >= first_fill:
        bench.fail(f"{label}: the home's snoop answer at edge {home_answer[0]} waited for the tracker to drain "
                   f"(first fill CompData at edge {first_fill})")

    # Check the beat's mark and that the WriteBack ended at the bridge
    if beat[3].dirty or beat[3].data != value:
        bench.fail(f"{label}: setup sent the beat with dirty {beat[3].dirty}; mesh rule 6 asks for 0 after the answer")
    if sent:
        bench.fail(f"{label}: the WriteBack went on the link at edge {sent[0][0]}, after its beat said the data was "
                   f"given")
    if len(copies) != 1:
        bench.fail(f"{label}: the local home received the WriteBack's data {len(copies)} times, at edges "
                   f"{[event[0] for event in copies]}; expected once")
    if comp is None or comp[3].err:
        bench.fail(f"{label}: the WriteBack expected Comp without err, saw {comp and comp[3]}")

    # Check the extra snoop's answer, and that the die was not snooped after the beat
    extra.check_answer(label, AT_HOME)
    for event in die_snoops(bench, line)[1:]:
        if where == "after_beat" and comp is not None and beat[0] <= event[0] <= comp[0]:
            bench.fail(f"{label}: the die was snooped at edge {event[0]}, after its beat said the data was given "
                       f"and before it took its Comp at edge {comp[0]}")


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_beat_given_after_answer(dut):
    """A die answers a snoop with its WriteBack's data while that WriteBack is queued behind requests the
    bridge cannot take, and then sends the WriteData beat with dirty = 0.

    The answer must reach the home at once, the WriteBack must end at the bridge with a Comp to the die and
    never go on the link, and a later SnpShared of the line must get SnpResp I, from the die while the
    WriteBack is queued and from the bridge once its beat has arrived.
    """
    lines = world_lines(len(POINTS), TRACKER_ENTRIES + BLOCKERS)
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    kicker = new_kicker(bench, KICK_LINES)
    await sweep(bench, "test_beat_given_after_answer",
                [(f"extra snoop {where}",
                  partial(beat_after_answer, bench, kicker, point, home_line(HOME, VICTIM_BASE + point), where))
                 for point, where in enumerate(POINTS)])


TEST_NAMES = ["test_beat_given_after_answer"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_beat = bridge_2s_cases(__name__, TEST_NAMES)
