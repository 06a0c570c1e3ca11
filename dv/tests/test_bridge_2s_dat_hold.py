# Two-socket die answer held at the tracker's DAT input while early WriteData is released

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, modify  # noqa: E402
from test_bridge_2s_wb_paths import let_one_through  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import Bench, home_line  # noqa: E402
from tlm.refmodel import COMP_ACK, DEFS, READ_SHARED, SNP_RESP_DATA, WRITE_BACK, WRITE_DATA  # noqa: E402

REQUESTER = 0
HOME = 1
HALF_DELAY = 8
TRACKER_ENTRIES = DEFS["TRACKER_ENTRIES"]
ANSWERS = 8
SPARE_LINES = 40


class DieLog:
    """The requester die's handshakes, as (edge, channel, msg)."""

    def __init__(self, bench):
        self.seen = []
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket == REQUESTER:
            self.seen.append((edge, channel, msg))

    def of(self, channel, op, lines=None, txnid=None):
        return [(edge, msg) for edge, name, msg in self.seen if name == channel and msg.op == op
                and (lines is None or msg.line in lines) and (txnid is None or msg.txnid == txnid)]


async def wait_refused(bench, streak, limit):
    """The edge at which die_dat_in of the requester has been valid and not ready for streak edges in a row.

    Returns None when that does not happen within limit edges.
    """
    ports = bench.ports[REQUESTER]
    run = 0
    for _ in range(limit):
        await ReadOnly()
        refused = int(ports.die_dat_in_valid.value) and not int(ports.die_dat_in_ready.value)
        run = run + 1 if refused else 0
        await RisingEdge(bench.clk)
        bench.check("waiting for die_dat_in to be refused")
        if run == streak:
            return bench.edge_now()
    return None


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_answer_held_over_release(dut):
    victim = home_line(HOME, 0x40)
    answered = [home_line(HOME, 0x80 + k) for k in range(ANSWERS)]
    fills = [home_line(HOME, 0x1000 + k) for k in range(TRACKER_ENTRIES)]
    spare = [home_line(HOME, 0x2000 + k) for k in range(SPARE_LINES)]
    lines = {HOME: [victim] + answered + fills + spare, REQUESTER: [home_line(REQUESTER, 0x300)]}
    label = f"WriteBack of line {victim:#x}"

    # Keep socket 0 without DAT credits, so its die answers wait in the tracker
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    bench.hold_credits(HOME, fl.DAT)
    bench.info(f"bring-up with every DAT credit returned by socket {HOME} held, L = {2 * HALF_DELAY}")
    await bench.bring_up(world_options={"stall": 0.0, "gap": 0.0, "lines": lines, "home_latency": 10}, seed=5)
    world = bench.world
    log = DieLog(bench)

    # Let the die hold the victim and the answered lines in M
    bench.info(f"socket {REQUESTER} takes {1 + ANSWERS} lines of socket {HOME} in M")
    agent, value = await modify(bench, REQUESTER, victim)
    for line in answered:
        await modify(bench, REQUESTER, line)

    # Fill the tracker with reads whose CompData the home die holds back
    bench.info(f"socket {REQUESTER} fills its {TRACKER_ENTRIES} tracker entries with ReadShared")
    grants = world.env.drivers[(HOME, "dat_in")]
    grants.gap = 1.0
    for fill in fills:
        world.agent(REQUESTER, fill).operate("read_shared", fill)
    await bench.wait_until(lambda: len(log.of("req_in", READ_SHARED, fills)) == len(fills), 3000,
                           "the fill reads taken")
    await bench.cycles(4 * bench.half_delay)

    # Issue the WriteBack, which waits in the REQ skid while the fabric port keeps its WriteData
    bench.info(f"{label}: issued while the tracker is full")
    agent.operate("write_back", victim)
    await bench.wait_until(lambda: log.of("req_in", WRITE_BACK, [victim]), 200, f"{label}: REQ transfer")
    txnid = log.of("req_in", WRITE_BACK, [victim])[0][1].txnid
    await bench.wait_until(lambda: log.of("dat_in", WRITE_DATA, txnid=txnid), 200, f"{label}: WriteData transfer")

    # Snoop the answered lines from the home core, so that die SnpRespData queue behind the first answer
    bench.info(f"home core reads {ANSWERS} lines held M by socket {REQUESTER}, whose answers cannot leave")
    for line in answered:
        world.agent(HOME, line).operate("read_shared", line)
    refused = await wait_refused(bench, 20, 1000)
    if refused is None:
        bench.fail(f"die_dat_in was not refused for 20 cycles in a row after {len(log.of('dat_in', SNP_RESP_DATA))} "
                   f"SnpRespData, so no die answer waits at the tracker's DAT input")
        bench.check("die answers")
    bench.info(f"die_dat_in refused for 20 cycles up to edge {refused} after "
               f"{len(log.of('dat_in', SNP_RESP_DATA))} SnpRespData: a die answer waits at the tracker's DAT input")

    # Free one tracker entry, so that the WriteBack leaves the REQ skid and its WriteData is released
    bench.info(f"{label}: one fill read completes, which frees an entry for the WriteBack")
    acks = len(log.of("rsp_in", COMP_ACK))
    one = let_one_through(bench, grants)
    await bench.wait_until(lambda: len(log.of("rsp_in", COMP_ACK)) > acks, 1000, "the first fill read's CompAck")
    await bench.cycles(100)

    # Return the credits and let everything complete
    bench.info("returning the DAT credits and the held CompData")
    bench.listeners.remove(one)
    grants.gap = 0.0
    kicks = iter(spare)

    async def kick():
        line = next(kicks)
        world.agent(REQUESTER, line).operate("read_shared", line)

    await bench.give_credits(HOME, fl.DAT, None, kick)
    await bench.wait_until(lambda: world.idle(), 5000, "every request to complete")
    memory = world.homes[HOME].memory.get(victim)
    if memory != value:
        bench.fail(f"{label}: the home memory holds {memory}, not the value {value:#x} that the die wrote back")
        bench.check(label)
    bench.info(f"{label}: home memory holds the die's value {value:#x}")
    await finish(bench, "test_answer_held_over_release")


TEST_NAMES = ["test_answer_held_over_release"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_dat_hold = bridge_2s_cases(__name__, TEST_NAMES)
