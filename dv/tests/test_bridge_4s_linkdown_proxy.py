# Four-socket link loss with the lost socket's transactions in a home's proxy

import os
import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import FILTER_SETS, bridge_4s_cases  # noqa: E402
from tlm.bench4s import SOCKETS, Bench4, home_line, link_of  # noqa: E402
from tlm.refmodel import (READ_SHARED, READ_UNIQUE, SNP_BACK_INV, SNP_SHARED, SNP_UNIQUE, WRITE_BACK,  # noqa: E402
                          I)
from tlm.stress import (DieLog, TransactionAges, check_silent, cut_link, expect_answer,  # noqa: E402
                        expect_error_completions, expect_finished_at_home, expect_link_loss_errors, home_snoop,
                        held_modified, random_traffic, set_replay, settle, wait_down)

SEED = int(os.environ.get("MCB_SEED", "1"))
HOME, LOST = 0, 3
SURVIVORS = (1, 2)
HALF_DELAY = 8
HOME_LATENCY = 40
REPLAY_TIMER, REPLAY_LIMIT = 200, 2
# The home answers CA-B long after the link is DOWN, so every grant meets a DOWN transmitter
SLOW_HOME = 3000
# The lost die answers snoops after the link is DOWN
SLOW_SNOOP = 2500
SET = 7


def members(count):
    return [home_line(HOME, SET + FILTER_SETS * k) for k in range(count)]


def down_bit(socket, other):
    return 1 << (4 * link_of(socket, other) + 1)


def up_bit(socket, other):
    return 1 << (4 * link_of(socket, other))


async def new_bench(dut, lines):
    bench = Bench4(dut, HALF_DELAY)
    await bench.start()
    await bench.bring_up(seed=SEED, world_options={"lines": {HOME: lines}, "stall": 0.0, "gap": 0.0,
                                                   "home_latency": HOME_LATENCY, "filter_sets": FILTER_SETS})
    await set_replay(bench, SOCKETS, REPLAY_TIMER, REPLAY_LIMIT)
    bench.watchdog = 4 * SLOW_HOME
    return bench


async def lose(bench, probe, late=None, op=SNP_SHARED):
    """Cut the link between the home and the lost socket and wait until both ends see it DOWN.

    A link with no unacknowledged flit never replays, so it cannot see the cut. The local home
    therefore snoops probe, a line that the lost socket holds, and the lost socket reads late, so
    that each side has a flit to replay.
    """
    cut = cut_link(bench, HOME, LOST)
    probed = home_snoop(bench, HOME, probe, op)
    if late is not None:
        bench.world.agent(LOST, late).operate("read_shared", late)
    down = await wait_down(bench, HOME, down_bit(HOME, LOST), 6000, "replay limit at the home")
    lost_down = await wait_down(bench, LOST, down_bit(LOST, HOME), 6000, "replay limit at the lost socket")
    await bench.wait_until(lambda: probed, 2000, f"the local-home snoop of line {probe:#x}")
    return cut, down, lost_down


async def check_registers(bench, lost_down, down):
    """Only the cut link is DOWN and reports errors; the survivors log nothing."""
    check_silent(bench, HOME, LOST, down)
    check_silent(bench, LOST, HOME, lost_down)
    await expect_link_loss_errors(bench, HOME, (link_of(HOME, LOST),))
    await expect_link_loss_errors(bench, LOST, (link_of(LOST, HOME),))
    for socket in SURVIVORS:
        status = await bench.error_status(socket)
        if status:
            bench.fail(f"survivor {socket} ERR_STATUS {status:#x}, expected 0")
    for socket, other in ((HOME, LOST), (LOST, HOME)):
        status = await bench.link_status(socket)
        expected = down_bit(socket, other) | sum(up_bit(socket, peer) for peer in SOCKETS if peer not in (socket, other))
        if status & 0x333 != expected:
            bench.fail(f"socket {socket} LINK_STATUS {status:#x}, expected {expected:#x} (only the link to socket "
                       f"{other} DOWN)")
    bench.check("registers after the loss")


def survivors_clean(bench, logs, after):
    for socket, log in logs.items():
        failed = [entry for entry in log.completed if entry[1] > after and entry[3].err]
        if failed:
            accepted, edge, request, msg = failed[0]
            bench.fail(f"survivor {socket}: {len(failed)} requests completed with err after the loss, first line "
                       f"{request.line:#x} at edge {edge}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lost_requester_in_proxy(dut):
    """Socket 3's link to home 0 is lost while its transactions wait at home 0's local home.

    Socket 3 has ReadShared, ReadUnique (one after a remote phase that invalidated socket 1) and
    WriteBack transactions presented to the slow local home of socket 0 when the link between
    them is cut. Socket 3 must complete each with err = 1. Home 0 must finish each towards its
    local home (grants acknowledged, WriteBack data in memory) and drop the answers. Then sockets
    1 and 2 run random traffic over 24 lines of the same filter set, which needs back-invalidations
    of every way, so every busy mark and entry of the lost transactions must have been freed.
    """
    rng = random.Random(SEED)
    lines = members(24)
    shared, unique, upgraded, written = lines[0:4], lines[4:6], lines[12], lines[8:10]
    probe, late = lines[20], lines[21]
    bench = await new_bench(dut, lines)
    world = bench.world
    log = DieLog(bench, LOST)
    home_log = DieLog(bench, HOME)
    survivor_logs = {socket: DieLog(bench, socket) for socket in SURVIVORS}
    ages = TransactionAges(bench, 2 * SLOW_HOME)
    bench.info(f"socket 1 reads line {upgraded:#x} shared; socket {LOST} takes lines to write back")
    await bench.operate(1, "read_shared", upgraded)
    await bench.operate(LOST, "read_shared", probe)
    for line in written:
        await bench.operate(LOST, "read_unique", line)
        await bench.operate(LOST, "store", line)
    values = {line: world.agent(LOST, line).data[line] for line in written}

    world.homes[HOME].latency = SLOW_HOME
    start = bench.edge_now()
    reads = shared + unique + [upgraded]
    bench.info(f"home {HOME} now answers after {SLOW_HOME} cycles; socket {LOST} issues {len(shared)} ReadShared, "
               f"{len(unique) + 1} ReadUnique and {len(written)} WriteBack")
    agent = world.agent(LOST, lines[0])
    for line in shared:
        agent.operate("read_shared", line)
    for line in unique + [upgraded]:
        agent.operate("read_unique", line)
    for line in written:
        agent.operate("write_back", line)
    presented = lambda: home_log.seen("req_out", READ_SHARED, start) + home_log.seen("req_out", READ_UNIQUE, start)  # noqa: E731
    await bench.wait_until(lambda: len(presented()) == len(reads)
                           and all(world.homes[HOME].memory[line] == values[line] for line in written),
                           3000, "every read presented to the local home and every WriteBack's data in memory")
    lost_lines = held_modified(world, LOST)

    cut, down, lost_down = await lose(bench, probe, late)
    expect_answer(bench, home_log, probe, cut + REPLAY_TIMER, 1, "snoop waiting for the lost socket")
    await bench.wait_until(lambda: not any(agent.busy(line) for line in reads + written + [late]), 3000,
                           f"socket {LOST}'s transactions to complete")
    expect_error_completions(bench, log, reads + written + [late], cut)
    bench.info(f"home {HOME} grants every read after the link is DOWN; the proxy must acknowledge each grant")
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    expect_finished_at_home(bench, home_log, down, reads, values)
    await check_registers(bench, lost_down, down)

    world.homes[HOME].latency = HOME_LATENCY
    agents = [agent for socket in SURVIVORS for agent in world.dies[socket].agents]
    bench.info(f"sockets {SURVIVORS} run random traffic over the {len(lines)} lines of set {SET} of home {HOME}")
    stats = world.model.stats
    backinv = stats["remote_snoop.SnpBackInv"]
    await random_traffic(bench, agents, rng, 4000, 0.3, "survivor traffic")
    await bench.wait_until(world.idle, 4000, "the survivors' traffic to complete")
    for line in lines:
        if world.agent(2, line).state.get(line, I) == I:
            await bench.operate(2, "read_shared", line, limit=4000)
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    survivors_clean(bench, survivor_logs, cut)
    if stats["remote_snoop.SnpBackInv"] == backinv:
        bench.fail(f"the survivors' traffic over set {SET} back-invalidated nothing")
    await check_registers(bench, lost_down, down)
    ages.stop()
    bench.info(f"ages: {ages.report()}; survivors completed "
               f"{sum(len(log.completed) for log in survivor_logs.values())} requests, "
               f"{stats['remote_snoop.SnpBackInv'] - backinv} back-invalidation snoops after the loss")
    bench.check("test_lost_requester_in_proxy")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_backinv_victim_of_lost_socket(dut):
    """A back-invalidation for socket 2's read waits for the lost socket 3 when its link goes DOWN.

    Sockets 1 and 3 hold the 16 lines of one filter set shared (socket 3 by forwarding from socket
    1). Socket 3's die holds its snoop answers, and socket 2 reads a 17th line of the set, whose
    allocation back-invalidates a victim at sockets 1 and 3. A local-home snoop of the victim waits
    for the back-invalidation. The link between home 0 and socket 3 is then cut. At DOWN the
    back-invalidation must count socket 3 as having answered I, so socket 2's read completes
    without err and with the line's data, and the victim's snoop is answered SnpResp I without err.
    A SnpUnique of another line of the set, sent to sockets 1 and 3 at the cut, completes with err = 1.
    """
    lines = members(17)
    bench = await new_bench(dut, lines)
    world = bench.world
    lost_log = DieLog(bench, LOST)
    home_log = DieLog(bench, HOME)
    reader_log = DieLog(bench, 2)
    ages = TransactionAges(bench, 4000)
    bench.info(f"sockets 1 and {LOST} read the 16 lines of set {SET} of home {HOME} shared")
    for line in lines[:16]:
        await bench.operate(1, "read_shared", line)
        await bench.operate(LOST, "read_shared", line)
    world.agent(LOST, lines[0]).snoop_delay = SLOW_SNOOP
    start = bench.edge_now()
    reader = world.agent(2, lines[16])
    reader.operate("read_shared", lines[16])
    await bench.wait_until(lambda: lost_log.seen("snp_out", SNP_BACK_INV, start), 2000,
                           f"a SnpBackInv at socket {LOST} for socket 2's read of line {lines[16]:#x}")
    victim = lost_log.seen("snp_out", SNP_BACK_INV, start)[0][1].line
    bench.info(f"victim {victim:#x}; home {HOME} snoops it while the back-invalidation waits for socket {LOST}")
    done = home_snoop(bench, HOME, victim, SNP_UNIQUE)
    await bench.cycles(40)
    if done or not reader.busy(lines[16]):
        bench.fail(f"the snoop of victim {victim:#x} or socket 2's read ended while the back-invalidation waited")
    lost_lines = held_modified(world, LOST)

    probe = next(line for line in lines[:16] if line != victim)
    cut, down, lost_down = await lose(bench, probe, op=SNP_UNIQUE)
    await bench.wait_until(lambda: done and not reader.busy(lines[16]), 2000,
                           "the victim's snoop and socket 2's read")
    expect_answer(bench, home_log, victim, cut + REPLAY_TIMER, 0, "snoop of the victim held by the back-invalidation")
    expect_answer(bench, home_log, probe, cut + REPLAY_TIMER, 1, "snoop waiting for the lost socket")
    entry = reader_log.completion(lines[16])
    bench.info(f"socket 2's read completed at edge {entry and entry[1]}: {entry and entry[3]}")
    if entry is None or entry[1] < cut + REPLAY_TIMER or entry[3].err:
        bench.fail(f"socket 2's read of line {lines[16]:#x}: expected a completion without err once the link was "
                   f"DOWN, saw {entry and (entry[1], entry[3])}")
    await bench.wait_until(lambda: not world.agent(LOST, victim).busy(victim), 2 * SLOW_SNOOP,
                           f"socket {LOST}'s answer to the SnpBackInv")
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    written = home_log.seen("req_out", WRITE_BACK, start)
    if written:
        bench.fail(f"home {HOME} was presented a CA-B WriteBack of {[hex(m.line) for _, m in written]} for a clean victim")
    await check_registers(bench, lost_down, down)

    bench.info("home core takes every line of the set; snoops reach socket 1 and count socket 3 as I")
    for line in lines:
        await bench.operate(HOME, "read_unique", line, limit=4000)
    await settle(bench, lost_lines, 4 * SLOW_HOME)
    ages.stop()
    bench.info(f"ages: {ages.report()}")
    bench.check("test_backinv_victim_of_lost_socket")


TEST_NAMES = ["test_lost_requester_in_proxy", "test_backinv_victim_of_lost_socket"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_linkdown_proxy = bridge_4s_cases(__name__, TEST_NAMES)
