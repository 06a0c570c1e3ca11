# Two-socket link loss with the lost socket's transactions in the home's proxy

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import FILTER_SETS, bridge_2s_cases  # noqa: E402
from tlm.bench2s import CSR, Bench, home_line  # noqa: E402
from tlm.refmodel import (COMP_ACK, READ_SHARED, READ_UNIQUE, SNP_BACK_INV, SNP_SHARED, SNP_UNIQUE,  # noqa: E402
                          WRITE_BACK, I)
from tlm.stress import (DieLog, TransactionAges, check_silent, cut_link, expect_answer,  # noqa: E402
                        expect_error_completions, expect_finished_at_home, expect_link_loss_errors, held_modified,
                        home_snoop, set_replay, settle, wait_down)

HOME, LOST = 0, 1
HALF_DELAY = 8
REPLAY_TIMER, REPLAY_LIMIT = 200, 2
LINK_DOWN = 1 << CSR["LINK_STATUS_DOWN_BIT"]
# The home answers CA-B long after the link is DOWN, so every grant meets a DOWN transmitter
SLOW_HOME = 3000
# The lost die answers snoops after the link is DOWN
SLOW_SNOOP = 2500
SET = 3


def members(count, index=SET):
    return [home_line(HOME, index + FILTER_SETS * k) for k in range(count)]


async def new_bench(dut, lines):
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    await bench.bring_up(world_options={"lines": {HOME: lines, LOST: []}, "stall": 0.0, "gap": 0.0,
                                        "filter_sets": FILTER_SETS})
    await set_replay(bench, (HOME, LOST), REPLAY_TIMER, REPLAY_LIMIT)
    bench.watchdog = 4 * SLOW_HOME
    return bench


async def home_core_takes(bench, lines, what):
    """The home core reads each line unique, which snoops CA-B wherever a remote socket was granted the line."""
    for line in lines:
        await bench.operate(HOME, "read_unique", line, limit=4000)
    bench.check(what)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_lost_requester_in_proxy(dut):
    """The requester's link is lost while its reads and WriteBacks wait at the home's local home.

    Socket 1 has ReadShared, ReadUnique, CleanUnique and WriteBack transactions presented to the
    slow local home of socket 0 when every flit between the sockets starts being dropped. Socket 1
    must complete each with err = 1 once its link is DOWN. At socket 0 each transaction must still
    finish towards the local home: every CA-B read is granted and acknowledged with CompAck, and
    every WriteBack's data reaches memory. The answers meet the DOWN transmitter and are dropped, so
    no sequenced flit leaves socket 0 after DOWN, and no protocol error is logged.

    A link with no unacknowledged flit never replays, so it cannot see the cut. Right after the cut
    the local home therefore snoops a line that socket 1 holds, and socket 1 sends one more read,
    which gives each side a flit to replay. The snoop completes with err = 1 at DOWN.
    """
    lines = members(16) + members(8, SET + 1)
    shared, unique, clean, written, kept = lines[0:4], lines[4:8], lines[8:10], lines[10:14], lines[14:16]
    probe, late = lines[16], lines[17]
    bench = await new_bench(dut, lines)
    world = bench.world
    log = DieLog(bench, LOST)
    home_log = DieLog(bench, HOME)
    ages = TransactionAges(bench, 2 * SLOW_HOME)
    bench.info(f"socket {LOST} takes lines to upgrade, to write back and to keep modified")
    for line in clean + [probe]:
        await bench.operate(LOST, "read_shared", line)
    for line in written + kept:
        await bench.operate(LOST, "read_unique", line)
        await bench.operate(LOST, "store", line)
    values = {line: world.agent(LOST, line).data[line] for line in written}

    world.homes[HOME].latency = SLOW_HOME
    start = bench.edge_now()
    bench.info(f"home {HOME} now answers after {SLOW_HOME} cycles; socket {LOST} issues {len(shared)} ReadShared, "
               f"{len(unique)} ReadUnique, {len(clean)} CleanUnique and {len(written)} WriteBack")
    agent = world.agent(LOST, lines[0])
    for line in shared:
        agent.operate("read_shared", line)
    for line in unique:
        agent.operate("read_unique", line)
    for line in clean:
        agent.operate("clean_unique", line)
    for line in written:
        agent.operate("write_back", line)
    reads = shared + unique + clean
    presented = lambda: home_log.seen("req_out", READ_SHARED, start) + home_log.seen("req_out", READ_UNIQUE, start)  # noqa: E731
    await bench.wait_until(lambda: len(presented()) == len(reads)
                           and all(world.homes[HOME].memory[line] == values[line] for line in written),
                           2000, "every read presented to the local home and every WriteBack's data in memory")
    lost_lines = held_modified(world, LOST)

    cut = cut_link(bench, HOME, LOST)
    probed = home_snoop(bench, HOME, probe, SNP_SHARED)
    agent.operate("read_shared", late)
    down = await wait_down(bench, HOME, LINK_DOWN, 6000, "replay limit at the home")
    await wait_down(bench, LOST, LINK_DOWN, 6000, "replay limit at the requester")
    await bench.wait_until(lambda: probed and not any(agent.busy(line) for line in reads + written + [late]), 3000,
                           f"socket {LOST}'s transactions and the snoop of line {probe:#x} to complete")
    expect_answer(bench, home_log, probe, cut + REPLAY_TIMER, 1, "snoop waiting for the lost socket")
    expect_error_completions(bench, log, reads + written + [late], cut)

    bench.info(f"home {HOME} grants every read after the link is DOWN; the proxy must acknowledge each grant")
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    expect_finished_at_home(bench, home_log, down, reads, values)
    world.homes[HOME].latency = 40
    check_silent(bench, HOME, LOST, down)
    for socket in (HOME, LOST):
        await expect_link_loss_errors(bench, socket, (0,))

    bench.info("home core takes every line of the lost transactions; each local-home snoop must be answered I")
    await home_core_takes(bench, lines, "home core after the loss")
    for line in lines:
        answer = home_log.answer(line)
        if answer is not None and answer[3].state != I:
            bench.fail(f"local-home snoop of line {line:#x} after the loss answered state {answer[3].state}, not I")
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    ages.stop()
    bench.info(f"ages: {ages.report()}")
    bench.check("test_lost_requester_in_proxy")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_backinv_victim_of_lost_socket(dut):
    """A back-invalidation waits for the lost socket's answer when the link goes DOWN.

    Socket 1 fills one set of the filter with lines of home 0, some modified, and then reads
    a 17th line of the set. Its die holds its snoop answers, so the SnpBackInv of the victim is
    unanswered when every flit between the sockets starts being dropped. A local-home snoop of the
    victim waits for the back-invalidation. At DOWN the back-invalidation must count socket 1 as
    having answered I: the victim gets no CA-B WriteBack, the snoop is answered SnpResp I without
    err (the victim has no presence left), and the new read is presented to the local home and
    acknowledged. The requester's read completes with err = 1. Right after the cut the local home
    snoops another line of the set, which gives the home a flit to replay (a link with nothing
    unacknowledged cannot see the cut), and that snoop completes with err = 1. The lost die's late
    answer to the SnpBackInv does the same at socket 1.
    """
    lines = members(17)
    bench = await new_bench(dut, lines)
    world = bench.world
    log = DieLog(bench, LOST)
    home_log = DieLog(bench, HOME)
    ages = TransactionAges(bench, 4000)
    bench.info(f"socket {LOST} fills set {SET} of home {HOME}'s filter with 16 lines, every third one modified")
    for index, line in enumerate(lines[:16]):
        await bench.operate(LOST, "read_unique" if index % 3 == 0 else "read_shared", line)
        if index % 3 == 0:
            await bench.operate(LOST, "store", line)
    agent = world.agent(LOST, lines[16])
    agent.snoop_delay = SLOW_SNOOP
    start = bench.edge_now()
    agent.operate("read_shared", lines[16])
    await bench.wait_until(lambda: log.seen("snp_out", SNP_BACK_INV, start), 2000,
                           f"a SnpBackInv at socket {LOST} for the read of line {lines[16]:#x}")
    victim = log.seen("snp_out", SNP_BACK_INV, start)[0][1].line
    bench.info(f"victim {victim:#x}; home {HOME} snoops it while the back-invalidation waits")
    done = home_snoop(bench, HOME, victim, SNP_UNIQUE)
    await bench.cycles(40)
    if done:
        bench.fail(f"local-home snoop of victim {victim:#x} answered at edge {done[0]} while its back-invalidation waited")
    lost_lines = held_modified(world, LOST)

    cut = cut_link(bench, HOME, LOST)
    probe = next(line for line in lines[:16] if line != victim)
    probed = home_snoop(bench, HOME, probe, SNP_SHARED)
    down = await wait_down(bench, HOME, LINK_DOWN, 6000, "replay limit at the home")
    lost_down = await wait_down(bench, LOST, LINK_DOWN, 6000, "replay limit at the requester")
    await bench.wait_until(lambda: done and probed, 2000, f"the local-home snoops of lines {victim:#x} and {probe:#x}")
    expect_answer(bench, home_log, victim, cut + REPLAY_TIMER, 0, "snoop of the victim held by the back-invalidation")
    expect_answer(bench, home_log, probe, cut + REPLAY_TIMER, 1, "snoop waiting for the lost socket")

    await bench.wait_until(lambda: not agent.busy(lines[16]), 4000, f"socket {LOST}'s read of line {lines[16]:#x}")
    expect_error_completions(bench, log, lines[16:], cut)
    await bench.wait_until(lambda: not agent.busy(victim), 2 * SLOW_SNOOP, f"socket {LOST}'s answer to the SnpBackInv")
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    presented = home_log.seen("req_out", READ_SHARED, start)
    if [msg.line for _, msg in presented] != [lines[16]]:
        bench.fail(f"home {HOME} was presented {[(hex(m.line), m.op) for _, m in presented]} for the read, expected "
                   f"the ReadShared of line {lines[16]:#x} alone")
    acks = home_log.seen("rsp_out", COMP_ACK, cut)
    if len(acks) != 1:
        bench.fail(f"home {HOME} took {len(acks)} CA-B CompAcks after the cut, expected the one for line "
                   f"{lines[16]:#x} once its allocation ended")
    written = home_log.seen("req_out", WRITE_BACK, start)
    if written:
        bench.fail(f"home {HOME} was presented a CA-B WriteBack of {[hex(m.line) for _, m in written]}, but no victim "
                   f"data reached it")
    check_silent(bench, HOME, LOST, down)
    check_silent(bench, LOST, HOME, lost_down)
    for socket in (HOME, LOST):
        await expect_link_loss_errors(bench, socket, (0,))

    bench.info("home core takes every line of the set")
    await home_core_takes(bench, lines, "home core after the loss")
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    ages.stop()
    bench.info(f"ages: {ages.report()}")
    bench.check("test_backinv_victim_of_lost_socket")


TEST_NAMES = ["test_lost_requester_in_proxy", "test_backinv_victim_of_lost_socket"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_linkdown_proxy = bridge_2s_cases(__name__, TEST_NAMES)
