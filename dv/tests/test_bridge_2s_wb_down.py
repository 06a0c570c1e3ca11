# Two-socket given WriteBack that reaches the bridge after its link is DOWN

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import FILTER_SETS, bridge_2s_cases  # noqa: E402
from tlm.bench2s import CSR, Bench, home_line  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, SNP_RESP_DATA, SNP_SHARED, WRITE_BACK, WRITE_DATA, I, Msg  # noqa: E402
from tlm.stress import (DieLog, cut_link, expect_link_loss_errors, held_modified, home_snoop,  # noqa: E402
                        set_replay, settle, wait_down)
from tlm.writeback import hold_write_back, take_next_snoop  # noqa: E402

HOME, REQUESTER = 0, 1
HALF_DELAY = 8
REPLAY_TIMER, REPLAY_LIMIT = 200, 2
LINK_DOWN = 1 << CSR["LINK_STATUS_DOWN_BIT"]
SET = 5


async def new_bench(dut, lines):
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    await bench.bring_up(world_options={"lines": {HOME: lines, REQUESTER: []}, "stall": 0.0, "gap": 0.0,
                                        "filter_sets": FILTER_SETS})
    await set_replay(bench, (HOME, REQUESTER), REPLAY_TIMER, REPLAY_LIMIT)
    return bench


def give_and_hold_write_back(bench, line, held):
    """Replace the requester die's snoop handling for line: issue a WriteBack inside the die, answer
    SnpRespData (I, dirty = 1) with its data at once, and keep the WriteBack off die_req_in.

    held gets the WriteBack's txnid and data, so that the test can offer it later (mesh rule 6).
    """
    agent = bench.world.agent(REQUESTER, line)

    def snoop(msg, plain):
        # Issue the WriteBack without offering its REQ
        txnid, value = hold_write_back(agent, line)
        agent.given_first.add(line)
        held.update(txnid=txnid, value=value)

        # Answer with the WriteBack's data
        answer = Msg(SNP_RESP_DATA, txnid=msg.txnid, state=I, dirty=1, data=value)
        agent.env.send(REQUESTER, "dat_in", answer, lambda: agent.snooping.discard(line))

    take_next_snoop(agent, line, snoop)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_given_beat_after_down(dut):
    """The die gives its WriteBack's data in a snoop answer, the link goes DOWN, and only then does the
    WriteBack arrive with its WriteData beat (dirty = 0).

    The answer may have been lost with the link, so the bridge must complete the WriteBack with Comp
    (state I, err = 1). It must not send the WriteBack anywhere.
    """
    line, probe, late = (home_line(HOME, SET + FILTER_SETS * k) for k in range(3))
    bench = await new_bench(dut, [line, probe, late])
    world = bench.world
    log = DieLog(bench, REQUESTER)
    home_log = DieLog(bench, HOME)

    # Take the line modified, and a line for the home to snoop later
    bench.info(f"socket {REQUESTER} takes line {line:#x} modified and line {probe:#x} shared")
    await bench.operate(REQUESTER, "read_unique", line)
    await bench.operate(REQUESTER, "store", line)
    await bench.operate(REQUESTER, "read_shared", probe)
    agent = world.agent(REQUESTER, line)

    # Let the home core read the line, which the die answers from its held WriteBack
    held = {}
    give_and_hold_write_back(bench, line, held)
    core = world.agent(HOME, line)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: not core.busy(line), 3000, "home core grant after the die's answer")
    answered = bench.edge_now()
    if not held:
        bench.fail(f"line {line:#x}: the requester die was never snooped")
        bench.check("test_given_beat_after_down")
    bench.info(f"home core granted at edge {answered}, socket {REQUESTER} holds its WriteBack txnid {held['txnid']}")
    await bench.cycles(4 * bench.half_delay + 20)

    # Cut the link, and give each side a flit to replay so that both reach their replay limits
    lost_lines = held_modified(world, REQUESTER)
    cut = cut_link(bench, HOME, REQUESTER)
    probed = home_snoop(bench, HOME, probe, SNP_SHARED)
    world.agent(REQUESTER, late).operate("read_shared", late)
    down = await wait_down(bench, REQUESTER, LINK_DOWN, 6000, "replay limit at the requester")
    await wait_down(bench, HOME, LINK_DOWN, 6000, "replay limit at the home")

    # Offer the WriteBack and its beat now that the link is DOWN
    bench.info(f"socket {REQUESTER} offers its WriteBack of line {line:#x} at edge {bench.edge_now()}")
    txnid, value = held["txnid"], held["value"]
    request = Msg(WRITE_BACK, addr=line << LINE_SHIFT, txnid=txnid)
    agent.env.send(REQUESTER, "req_in", request, lambda: agent._write_data(line, txnid, value))
    await bench.wait_until(lambda: probed and not agent.busy(line) and not world.agent(REQUESTER, late).busy(late),
                           3000, f"the WriteBack of line {line:#x}, the late read and the snoop to complete")

    # Check the beat and the WriteBack's Comp
    beats = log.seen("dat_in", WRITE_DATA, down)
    entry = log.completion(line)
    bench.info(f"beat {beats and beats[0][1]} at edge {beats and beats[0][0]}, completion {entry and entry[3]} at "
               f"edge {entry and entry[1]}")
    if len(beats) != 1 or beats[0][1].dirty:
        bench.fail(f"setup sent beats {beats}; mesh rule 6 asks for one beat with dirty = 0 after the answer")
    if entry is None or entry[3].op != COMP or entry[3].state != I or not entry[3].err:
        bench.fail(f"WriteBack of line {line:#x} after the link went DOWN at edge {down}: expected Comp (I, err = 1), "
                   f"saw {entry and entry[3]}")
    late_entry = log.completion(late)
    if late_entry is None or not late_entry[3].err:
        bench.fail(f"late read of line {late:#x}: expected an error completion, saw {late_entry and late_entry[3]}")
    copies = home_log.seen("dat_out", WRITE_DATA, cut)
    if copies:
        bench.fail(f"the home die received WriteData after the cut at edge {cut}: {copies}")

    await settle(bench, lost_lines, 4000)
    for socket in (HOME, REQUESTER):
        await expect_link_loss_errors(bench, socket, (0,))
    bench.check("test_given_beat_after_down")


TEST_NAMES = ["test_given_beat_after_down"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_down = bridge_2s_cases(__name__, TEST_NAMES)
