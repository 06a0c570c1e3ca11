# Two-socket local-home snoops when the link goes DOWN

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import home_snoop_answer, link_headers, new_bench, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR, FILTER_SETS, home_line  # noqa: E402
from tlm.refmodel import SNP_RESP, SNP_SHARED, SNP_UNIQUE, I  # noqa: E402

HOME, LOST = 0, 1
REPLAY_TIMER, REPLAY_LIMIT = 200, 2
LINK_DOWN = 1 << CSR["LINK_STATUS_DOWN_BIT"]
# Sets far from set 0, so the filter's link-drop sweep has not reached them when they are snooped
FIRST_SET = 0xC00


def lines_from(start, count):
    return [home_line(HOME, FIRST_SET + start + k) for k in range(count)]


async def set_replay(bench):
    for socket in (HOME, LOST):
        await bench.apb[socket].write(CSR["CSR_REPLAY_TIMER"], REPLAY_TIMER)
        await bench.apb[socket].write(CSR["CSR_REPLAY_LIMIT"], REPLAY_LIMIT)


def lose_link(bench):
    """Drop every flit from the lost socket to the home, so the home takes the link DOWN by its replay limit."""
    bench.watches[LOST].channel.drop_probability = 1.0
    bench.world.model.link_down(HOME, LOST)
    bench.watchdog = 20000


async def wait_down(bench, socket, limit, what):
    start = bench.edge_now()
    while True:
        status = await bench.link_status(socket)
        if status & LINK_DOWN:
            bench.info(f"{what}: socket {socket} LINK_STATUS {status:#x} at edge {bench.edge_now()}")
            return bench.edge_now()
        if bench.edge_now() - start > limit:
            bench.fail(f"{what}: socket {socket} link not DOWN after {limit} edges, LINK_STATUS {status:#x}")
        await bench.cycles(16)


def snoop(bench, line, op, done):
    bench.world.homes[HOME]._snoop_cab(line, op, lambda: done.append((line, bench.edge_now())))


def check_answers(bench, lines, label, expect_err):
    """Each line's local-home snoop was answered SnpResp I, with err as expected."""
    for line in lines:
        issued, answer = home_snoop_answer(bench, HOME, line)
        seen = answer[3] if answer else None
        bench.info(f"{label}: line {line:#x} snooped at edge {issued and issued[0]}, answered "
                   f"{seen and (seen.op, 'ISEM'[seen.state], seen.err)} at edge {answer and answer[0]}")
        if seen is None:
            bench.fail(f"{label}: line {line:#x}: no answer to the local-home snoop")
        elif seen.op != SNP_RESP or seen.state != I or bool(seen.err) != expect_err:
            bench.fail(f"{label}: line {line:#x}: expected SnpResp I with err = {int(expect_err)}, saw opcode "
                       f"{seen.op}, state {'ISEM'[seen.state]}, err {seen.err}")


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_linkdown_local_snoops(dut):
    """Local-home snoops waiting for the lost socket, held for its CompAck, and sent after the link went DOWN.

    Socket 1 holds lines of home 0 in S and E, one more in E with its CompAck held at the die, and
    has evicted others. Every flit from socket 1 is then dropped while socket 1 reads more lines,
    so the snoops sent at that moment never get their answers. Each must complete with err = 1
    when home 0 takes the link DOWN. Snoops after that point are answered at once with err = 1
    for lines socket 1 may hold, and without err for the evicted lines, which miss in the filter.
    """
    shared, unique, evicted, reads = lines_from(0, 6), lines_from(8, 4), lines_from(16, 4), lines_from(24, 4)
    granted = lines_from(32, 1)[0]
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0,
                            lines={HOME: shared + unique + evicted + reads + [granted], LOST: []})
    world = bench.world
    await set_replay(bench)
    bench.info(f"socket {LOST} reads {len(shared)} lines shared, {len(unique)} unique and evicts {len(evicted)}")
    for line in shared:
        await bench.operate(LOST, "read_shared", line)
    for line in unique:
        await bench.operate(LOST, "read_unique", line)
    for line in evicted:
        await bench.operate(LOST, "read_shared", line)
        await bench.operate(LOST, "evict", line)
    bench.info(f"socket {LOST} reads line {granted:#x} unique with its CompAck held at the die")
    acks = world.env.drivers[(LOST, "rsp_in")]
    acks.gap = 1.0
    world.agent(LOST, granted).operate("read_unique", granted)
    await bench.wait_until(lambda: not world.agent(LOST, granted).busy(granted), 2000, "CompData of the granted line")
    bench.probing = True
    start_probe(bench)

    before, after = shared[:3], shared[3:] + unique
    done = []
    bench.info(f"home {HOME} snoops {len(before)} held lines and the granted line; socket {LOST} starts "
               f"{len(reads)} reads; every flit from socket {LOST} is dropped from now on")
    for line in before:
        snoop(bench, line, SNP_UNIQUE, done)
    snoop(bench, granted, SNP_SHARED, done)
    for line in reads:
        world.agent(LOST, line).operate("read_shared", line)
    lose_link(bench)
    lost_at = bench.edge_now()
    down = await wait_down(bench, HOME, 6000, "replay limit")
    early = [line for line, stamp in done if stamp < down]
    bench.info(f"link DOWN at home {HOME} {down - lost_at} edges after the loss; snoops answered before it: "
               f"{[hex(line) for line in early]}")
    if early:
        bench.fail(f"snoops of {[hex(line) for line in early]} were answered before the link went DOWN, with no "
                   f"answer from socket {LOST}")

    bench.info(f"home {HOME} snoops {len(after)} more held lines and {len(evicted)} evicted lines")
    for line in after:
        snoop(bench, line, SNP_UNIQUE, done)
    for line in evicted:
        snoop(bench, line, SNP_SHARED, done)
    expected = before + [granted] + after + evicted
    await bench.wait_until(lambda: len(done) == len(expected), 2000, "every local-home snoop to complete")
    sets = sorted({line % FILTER_SETS for line in expected})
    bench.info(f"every snoop answered by edge {bench.edge_now()}, {bench.edge_now() - down} edges after DOWN; "
               f"sets {sets[0]:#x} to {sets[-1]:#x}")

    check_answers(bench, before, "snoop waiting for the lost socket", True)
    check_answers(bench, [granted], "snoop held for the lost socket's CompAck", True)
    check_answers(bench, after, "snoop after DOWN of a line the lost socket holds", True)
    check_answers(bench, evicted, "snoop after DOWN of an evicted line", False)
    sent = link_headers(bench, HOME, (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV), after=down + 1)
    if sent:
        bench.fail(f"home {HOME} sent {len(sent)} snoops on its DOWN link, first at edge {sent[0][0]}")
    acks.gap = 0.0

    bench.info("home core reads every snooped line and must see memory, the golden value of a clean line")
    for line in expected:
        await bench.operate(HOME, "read_unique", line)
        core = world.agent(HOME, line)
        memory = world.homes[HOME].memory.get(line, 0)
        if core.data.get(line) != memory or world.model.golden.get(line, 0) != memory:
            bench.fail(f"line {line:#x}: home core read {core.data.get(line)}, memory {memory:#x}, model golden "
                       f"{world.model.golden.get(line, 0):#x}")
    await wait_down(bench, LOST, 6000, "replay limit at the lost socket")
    await bench.wait_until(lambda: not any(world.agent(LOST, line).busy(line) for line in reads), 3000,
                           f"socket {LOST}'s reads to complete")
    completions = [event[3] for event in bench.events if event[1] == LOST and event[2] == "dat_out"]
    bench.info(f"socket {LOST}'s reads completed: {[(message.txnid, message.err) for message in completions]}")
    errors = await bench.error_status(HOME)
    bench.info(f"home {HOME} ERR_STATUS {errors:#x}")
    if errors & ~(1 << CSR["ERR_REPLAY_LIMIT"] | 1 << CSR["ERR_REPLAY_TIMEOUT"]):
        bench.fail(f"home {HOME} ERR_STATUS {errors:#x}: errors other than the replay limit and time-outs")
    bench.check("local-home snoops across the link loss")


TEST_NAMES = ["test_linkdown_local_snoops"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_linkdown_snoop = bridge_2s_cases(__name__, TEST_NAMES)
