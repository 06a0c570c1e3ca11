# Two-socket WriteBack data given once

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, modify, new_bench, start_probe  # noqa: E402
from test_bridge_2s_wb_given import new_kicker, world_lines  # noqa: E402
from tlm.bench2s import SOCKETS, home_line  # noqa: E402
from tlm.writeback import HELD_LINES, GivenOnce, check_error_log  # noqa: E402

REQUESTER = 0
HOME = 1
HALF_DELAY = 16


async def writeback_given_once(dut, given, second, queued=False):
    """The die answers a snoop of line X from the home core with its WriteBack's data while the WriteBack waits on
    die_req_in (see GivenOnce)."""
    lines = world_lines()
    lines[HOME] = [home_line(HOME, 0x300 + k) for k in range(HELD_LINES + 3)]
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines, agents_per_socket=2)
    bench.probing = True
    bench.world.model.several_requesters = True
    case = GivenOnce(bench, new_kicker(bench), REQUESTER, HOME, HOME, bench.world.lines[HOME], given, second, queued)
    await modify(bench, REQUESTER, case.line)
    start_probe(bench)
    await case.run()

    # Write the home core's line back and drain
    await bench.operate(HOME, "write_back", case.line)
    await finish(bench, case.label, error_log_clean=False)
    await check_error_log(bench, SOCKETS)
    bench.check(case.label)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_offered_comp_held(dut):
    """WriteBack offered on die_req_in, answer ahead of the beat, later snoop while the home's Comp is held at the PHY."""
    await writeback_given_once(dut, True, "held", queued=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_offered_comp_passed(dut):
    """WriteBack offered on die_req_in, answer ahead of the beat, later snoop after the die took its Comp."""
    await writeback_given_once(dut, True, "passed", queued=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_offered_die_comp_stalled(dut):
    """WriteBack offered on die_req_in, answer ahead of the beat, later snoop while die_rsp_out holds the die's Comp."""
    await writeback_given_once(dut, True, "stalled", queued=False)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_queued_comp_held(dut):
    """WriteBack queued in the die, answer ahead of the beat, later snoop while the home's Comp is held at the PHY."""
    await writeback_given_once(dut, True, "held", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_queued_comp_passed(dut):
    """WriteBack queued in the die, answer ahead of the beat, later snoop after the die took its Comp."""
    await writeback_given_once(dut, True, "passed", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_given_queued_die_comp_stalled(dut):
    """WriteBack queued in the die, answer ahead of the beat, later snoop while die_rsp_out holds the die's Comp."""
    await writeback_given_once(dut, True, "stalled", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_late_answer_comp_held(dut):
    """WriteBack queued in the die, answer after the beat, later snoop while the home's Comp is held at the PHY."""
    await writeback_given_once(dut, False, "held", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_late_answer_comp_passed(dut):
    """WriteBack queued in the die, answer after the beat, later snoop after the die took its Comp."""
    await writeback_given_once(dut, False, "passed", queued=True)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_late_answer_die_comp_stalled(dut):
    """WriteBack queued in the die, answer after the beat, later snoop while die_rsp_out holds the die's Comp."""
    await writeback_given_once(dut, False, "stalled", queued=True)


TEST_NAMES = ["test_given_offered_comp_held", "test_given_offered_comp_passed",
              "test_given_offered_die_comp_stalled", "test_given_queued_comp_held", "test_given_queued_comp_passed",
              "test_given_queued_die_comp_stalled", "test_late_answer_comp_held", "test_late_answer_comp_passed",
              "test_late_answer_die_comp_stalled"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_once = bridge_2s_cases(__name__, TEST_NAMES)
