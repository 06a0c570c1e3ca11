# Two-socket protocol model cases with held credits

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import die_snoops_of, finish, first, home_snoop_answer  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import Bench, home_line  # noqa: E402
from tlm.refmodel import COMP_ACK, COMP_DATA, LINE_SHIFT, READ_SHARED, READ_UNIQUE, SNP_RESP, SNP_RESP_DATA, E, I, M, S  # noqa: E402

REQUESTER, HOME = 1, 0
GRANT_ENTRIES = 128


async def held_bench(dut, sender, cls, lines, half_delay=8, home_latency=40):
    """Bring up with every credit of class cls that socket sender returns held in the PHY model."""
    bench = Bench(dut, half_delay)
    await bench.start()
    bench.hold_credits(sender, cls)
    bench.info(f"bring-up with every {fl.CLASS_NAMES[cls]} credit returned by socket {sender} held, L = {2 * half_delay}")
    await bench.bring_up(world_options={"stall": 0.0, "gap": 0.0, "lines": lines, "home_latency": home_latency}, seed=9)
    bench.probing = True
    spare = iter(lines[REQUESTER])

    async def kick():
        line = next(spare)
        bench.world.agent(HOME, line).operate("read_shared", line)
    return bench, kick


async def soft_wait(bench, predicate, limit):
    """Wait up to limit edges for predicate and return whether it came true, without failing."""
    for _ in range(limit):
        if predicate():
            return True
        await RisingEdge(bench.clk)
        bench.check("waiting")
    return bool(predicate())


def die_event(bench, socket, channel, predicate, after=0):
    return first(bench.events, lambda e: e[1] == socket and e[2] == channel and hasattr(e[3], "op") and predicate(e[3]),
                 after=after)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_grant_recorded_at_home_grant(dut):
    line = home_line(HOME, 0x77)
    lines = {HOME: [line], REQUESTER: [home_line(REQUESTER, 0x300 + k) for k in range(40)]}
    bench, kick = await held_bench(dut, REQUESTER, fl.DAT, lines, home_latency=10)
    world = bench.world
    agent = world.agent(REQUESTER, line)
    core = world.agent(HOME, line)
    label = f"line {line:#x}"

    # Home-side timing applies once the filter has cleared its sets after reset
    await bench.wait_filter_cleared()
    bench.info(f"{label}: socket {REQUESTER} ReadShared while socket {HOME} has no DAT credit")
    agent.operate("read_shared", line)
    cab_ack = lambda: die_event(bench, HOME, "rsp_out", lambda m: m.op == COMP_ACK)  # noqa: E731
    acked = await soft_wait(bench, cab_ack, 300)
    bench.info(f"{label}: CA-B CompAck to the local home {'at edge ' + str(cab_ack()[0]) if acked else 'not sent in 300 edges'}; "
               f"a local core asks for the line unique")
    core.operate("read_unique", line)
    await bench.cycles(200)
    bench.info(f"{label}: returning the DAT credits after 200 edges")
    await bench.give_credits(REQUESTER, fl.DAT, None, kick)
    await bench.wait_until(lambda: world.idle(), 2000, f"{label}: all to complete")
    await bench.cycles(40)
    die_ack = die_event(bench, REQUESTER, "rsp_in", lambda m: m.op == COMP_ACK)
    data = die_event(bench, REQUESTER, "dat_out", lambda m: m.op == COMP_DATA)
    die_snoop = first(die_snoops_of(bench, REQUESTER, line), lambda e: True)
    link_ack = first(bench.watches[REQUESTER].rx_headers, lambda h: h[1].opcode == fl.OP_COMP_ACK)
    snoop, answer = home_snoop_answer(bench, HOME, line)
    answers = [e for e in bench.events if e[1] == HOME and e[2] in ("rsp_out", "dat_out") and snoop is not None
               and e[3].op in (SNP_RESP, SNP_RESP_DATA) and e[3].txnid == snoop[3].txnid]
    bench.info(f"{label}: CompData at the die edge {data and data[0]}, die CompAck edge {die_ack and die_ack[0]}, die snoop "
               f"edge {die_snoop and die_snoop[0]}, CompAck at the home PHY edge {link_ack and link_ack[0]}, local snoop "
               f"answered {answer and (answer[3].op, answer[0])}")
    if not acked:
        bench.fail(f"{label}: the bridge sent the local home no CompAck for its granted ReadShared while the CompData "
                   f"waited for DAT credits; it came at edge {cab_ack() and cab_ack()[0]}, after the credits returned")
    if data is None or data[3].state != S:
        bench.fail(f"{label}: expected CompData S, saw {data and data[3]}")
    if die_snoop is None or die_ack is None or die_snoop[0] <= die_ack[0]:
        bench.fail(f"{label}: the SnpUnique reached the die at edge {die_snoop and die_snoop[0]}, not after its CompAck "
                   f"at edge {die_ack and die_ack[0]}")
    if answer is None or answer[3].op != SNP_RESP or answer[3].state != I or link_ack is None or answer[0] <= link_ack[0]:
        bench.fail(f"{label}: expected one SnpResp I to the local home after the CompAck crossed the link, saw "
                   f"{answer and answer[3]} at edge {answer and answer[0]}")
    if len(answers) > 1:
        bench.fail(f"{label}: the local home received {len(answers)} answers to one snoop")
    if core.data.get(line) != world.model.golden.get(line):
        bench.fail(f"{label}: the local core read a stale value")
    await finish(bench, "test_grant_recorded_at_home_grant")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_request_behind_own_compack(dut):
    line = home_line(HOME, 0x78)
    lines = {HOME: [line], REQUESTER: [home_line(REQUESTER, 0x340 + k) for k in range(40)]}
    bench, kick = await held_bench(dut, HOME, fl.RSP, lines)
    world = bench.world
    agent = world.agent(REQUESTER, line)
    label = f"line {line:#x}"
    bench.info(f"{label}: socket {REQUESTER} has no RSP credit; ReadShared, then CleanUnique right after its CompAck")
    agent.operate("read_shared", line)
    await bench.wait_until(lambda: not agent.busy(line), 1000, f"{label}: ReadShared")
    await bench.wait_until(lambda: die_event(bench, REQUESTER, "rsp_in", lambda m: m.op == COMP_ACK), 100, f"{label}: die CompAck")
    agent.operate("clean_unique", line)
    await bench.cycles(100)
    early = die_event(bench, HOME, "req_out", lambda m: m.op == READ_UNIQUE)
    bench.info(f"{label}: returning the RSP credits after 100 edges")
    await bench.give_credits(HOME, fl.RSP, None, kick)
    await bench.wait_until(lambda: world.idle(), 2000, f"{label}: all to complete")
    await bench.cycles(40)
    arrived = first(bench.watches[REQUESTER].rx_headers, lambda h: h[1].opcode == fl.OP_CLEAN_UNIQUE)
    link_ack = first(bench.watches[REQUESTER].rx_headers, lambda h: h[1].opcode == fl.OP_COMP_ACK)
    presented = die_event(bench, HOME, "req_out", lambda m: m.op == READ_UNIQUE)
    data = [e for e in bench.events if e[1] == REQUESTER and e[2] == "dat_out" and e[3].op == COMP_DATA]
    bench.info(f"{label}: CleanUnique at the home PHY edge {arrived and arrived[0]}, CompAck there edge "
               f"{link_ack and link_ack[0]}, CA-B ReadUnique edge {presented and presented[0]}")
    if arrived is None or link_ack is None or arrived[0] >= link_ack[0]:
        bench.fail(f"{label}: setup did not bring the CleanUnique ahead of the CompAck")
    if early is not None or presented is None or presented[0] <= link_ack[0]:
        bench.fail(f"{label}: the CleanUnique was presented at edge {presented and presented[0]}, not after the CompAck "
                   f"arrived at edge {link_ack and link_ack[0]}")
    if len(data) != 2 or data[-1][3].state not in (E, M):
        bench.fail(f"{label}: expected CompData E or M for the CleanUnique, saw {[e[3] for e in data]}")
    await finish(bench, "test_request_behind_own_compack")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_grant_entry_reserved_before_home(dut):
    members = [home_line(HOME, 0x800 + k) for k in range(GRANT_ENTRIES)]
    line = home_line(HOME, 0x79)
    lines = {HOME: members + [line], REQUESTER: [home_line(REQUESTER, 0x380 + k) for k in range(60)]}
    bench, kick = await held_bench(dut, HOME, fl.RSP, lines)
    world = bench.world
    bench.watchdog = 3000
    agent = world.agent(REQUESTER, line)
    core = world.agent(HOME, line)
    label = f"line {line:#x}"
    bench.info(f"{label}: socket {REQUESTER} reads {GRANT_ENTRIES} lines while its CompAcks cannot leave")
    for member in members:
        world.agent(REQUESTER, member).operate("read_shared", member)
    await bench.wait_until(lambda: all(not agent.busy(member) for member in members), 5000, f"{label}: {GRANT_ENTRIES} reads")
    acks = lambda: sum(1 for e in bench.events if e[1] == REQUESTER and e[2] == "rsp_in" and e[3].op == COMP_ACK)  # noqa: E731
    await bench.cycles(100)
    bench.info(f"{label}: {acks()} die CompAcks taken; ReadShared of the line with the grant table full")
    agent.operate("read_shared", line)
    await bench.cycles(150)
    early = die_event(bench, HOME, "req_out", lambda m: m.line == line)
    if early is not None:
        bench.fail(f"{label}: ReadShared presented at edge {early[0]} while every grant-table entry was held")
    if first(bench.watches[REQUESTER].rx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED
             and h[1].addr == line << LINE_SHIFT) is None:
        bench.fail(f"{label}: setup failed, the ReadShared did not reach the home while the CompAcks were held "
                   f"({acks()} die CompAcks taken)")
    bench.info(f"{label}: passing one RSP credit, so one CompAck frees one grant-table entry")
    await bench.give_credits(HOME, fl.RSP, 1, kick)
    await bench.wait_until(lambda: die_event(bench, HOME, "req_out", lambda m: m.line == line), 1000, f"{label}: presented")
    cab = die_event(bench, HOME, "req_out", lambda m: m.line == line)
    await bench.wait_until(lambda: die_event(bench, HOME, "rsp_out", lambda m: m.op == COMP_ACK, after=cab[0]), 500,
                           f"{label}: CA-B CompAck")
    core.operate("read_unique", line)
    await bench.cycles(100)
    bench.info(f"{label}: returning the other RSP credits")
    await bench.give_credits(HOME, fl.RSP, None, kick)
    await bench.wait_until(lambda: world.idle(), 4000, f"{label}: all to complete")
    await bench.cycles(40)
    first_ack = first(bench.watches[REQUESTER].rx_headers, lambda h: h[1].opcode == fl.OP_COMP_ACK)
    data = die_event(bench, REQUESTER, "dat_out", lambda m: m.op == COMP_DATA and m.txnid == agent_txnid(bench, line))
    die_ack = data and die_event(bench, REQUESTER, "rsp_in", lambda m: m.op == COMP_ACK and m.txnid == data[3].dbid, after=data[0])
    die_snoop = first(die_snoops_of(bench, REQUESTER, line), lambda e: True)
    bench.info(f"{label}: first CompAck at the home edge {first_ack and first_ack[0]}, CA-B ReadShared edge {cab[0]}, "
               f"die CompAck edge {die_ack and die_ack[0]}, die snoop edge {die_snoop and die_snoop[0]}")
    if first_ack is None or cab[0] <= first_ack[0]:
        bench.fail(f"{label}: ReadShared presented at edge {cab[0]} before any grant-table entry freed "
                   f"(first CompAck at edge {first_ack and first_ack[0]})")
    if die_snoop is None or die_ack is None or die_snoop[0] <= die_ack[0]:
        bench.fail(f"{label}: SnpUnique reached socket {REQUESTER} at edge {die_snoop and die_snoop[0]}, not after its "
                   f"CompAck for the line at edge {die_ack and die_ack[0]}")
    if core.data.get(line) != world.model.golden.get(line):
        bench.fail(f"{label}: the local core read a stale value")
    await finish(bench, "test_grant_entry_reserved_before_home")


def agent_txnid(bench, line):
    request = first(bench.events, lambda e: e[1] == REQUESTER and e[2] == "req_in" and e[3].op == READ_SHARED and e[3].line == line)
    return request[3].txnid if request else None


TESTS = ["test_grant_recorded_at_home_grant", "test_request_behind_own_compack", "test_grant_entry_reserved_before_home"]


# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_models = bridge_2s_cases(
    __name__,
    TESTS,
)
