# Four-socket WriteBack data given once

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, new_bench, start_probe  # noqa: E402
from test_bridge_4s_protocol import modify  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.writeback import HELD_LINES, STORE_SLOTS, GivenOnce, Kicker, check_error_log  # noqa: E402

HOME = 1
OWNER = 2
READER = 3
HALF_DELAY = 16
KICK_LINES = 120


async def writeback_given_once(dut, given, second, queued=False, forward=False):
    """The owner's die answers a snoop of line X with its WriteBack's data while the WriteBack waits on die_req_in.

    The snoop is a SnpUnique from the home for its core, or with forward a forwarding SnpUnique for socket READER's
    ReadUnique (see GivenOnce). The home socket's ReadShared of spare lines homed on the owner makes sequenced flits
    cross both ways for the PHY edits.
    """
    lines = {HOME: [home_line(HOME, 0x300 + k) for k in range(HELD_LINES + 3)],
             OWNER: [home_line(OWNER, 0x200 + k) for k in range(KICK_LINES)]}
    bench = await new_bench(dut, half_delay=HALF_DELAY, stall=0.0, gap=0.0, lines=lines,
                            agents_per_socket=STORE_SLOTS + 2)
    bench.world.model.several_requesters = True
    kicker = Kicker(bench, HOME, bench.world.lines[OWNER][:KICK_LINES], 2 * bench.half_delay)
    writer = READER if forward else HOME
    case = GivenOnce(bench, kicker, OWNER, HOME, writer, bench.world.lines[HOME], given, second, queued)
    await modify(bench, OWNER, case.line)
    start_probe(bench)
    await case.run()

    # Write the new value back and drain
    await bench.operate(writer, "write_back", case.line)
    await finish(bench, case.label, error_log_clean=False)
    await check_error_log(bench, SOCKETS)
    bench.check(case.label)


SHAPES = {
    "test_given_offered_comp_held": (True, "held", False, False),
    "test_given_offered_comp_passed": (True, "passed", False, False),
    "test_given_offered_die_comp_stalled": (True, "stalled", False, False),
    "test_given_queued_comp_held": (True, "held", True, False),
    "test_given_queued_comp_passed": (True, "passed", True, False),
    "test_given_queued_die_comp_stalled": (True, "stalled", True, False),
    "test_late_answer_comp_held": (False, "held", True, False),
    "test_late_answer_comp_passed": (False, "passed", True, False),
    "test_late_answer_die_comp_stalled": (False, "stalled", True, False),
    "test_forward_given_offered_comp_held": (True, "held", False, True),
    "test_forward_given_queued_comp_held": (True, "held", True, True),
    "test_forward_given_queued_die_comp_stalled": (True, "stalled", True, True),
    "test_forward_late_answer_comp_held": (False, "held", True, True),
}


def shape_test(name):
    given, second, queued, forward = SHAPES[name]

    async def case(dut):
        await writeback_given_once(dut, given, second, queued=queued, forward=forward)

    case.__name__ = case.__qualname__ = name
    case.__doc__ = (f"{'Forwarding SnpUnique' if forward else 'SnpUnique'}, WriteBack "
                    f"{'queued in the die' if queued else 'offered on die_req_in'}, answer "
                    f"{'ahead of' if given else 'after'} the beat, later snoop with the home's Comp {second}.")
    return cocotb.test(timeout_time=12, timeout_unit="ms")(case)


for _name in SHAPES:
    globals()[_name] = shape_test(_name)

TEST_NAMES = list(SHAPES)

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_wb_once = bridge_4s_cases(__name__, TEST_NAMES)
