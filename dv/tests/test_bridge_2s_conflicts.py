# Two-socket same-line conflict tests

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, first, new_bench, peer  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import SOCKETS  # noqa: E402
from tlm.refmodel import COMP, COMP_ACK, COMP_DATA, EVICT, LINE_SHIFT, READ_SHARED, I, S  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_same_line_random(dut):
    seed = SEED
    rng = random.Random(seed)
    half_delay = 2 + seed % 5
    pass_dirty = (rng.random() < 0.5, rng.random() < 0.5)
    target = int(os.environ.get("MCB_REQUESTS", "1500"))
    bench = await new_bench(dut, half_delay=half_delay, seed=seed, agents_per_socket=3, lines_per_home=3,
                            pass_dirty=pass_dirty, home_latency=rng.choice((10, 25, 40)))
    world = bench.world
    bench.watchdog = 3000
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    for agent in agents:
        agent.offsets = True
    lines = sorted(line for home in SOCKETS for line in world.lines[home])
    bench.info(f"seed {seed}: {len(agents)} caching agents on {len(lines)} lines {[hex(line) for line in lines]}, "
               f"L = {2 * half_delay}, homes pass dirty data {pass_dirty}, {target} requests")
    start = bench.edge_now()
    limit = 200 * target
    reported = 0
    while world.completed() < target:
        for agent in agents:
            if rng.random() < 0.6:
                agent.random_step()
        await RisingEdge(bench.clk)
        bench.check("same-line traffic")
        if bench.edge_now() - start > limit:
            bench.fail(f"cycle watchdog: {world.completed()} of {target} requests after {limit} edges: {world.describe()}")
            bench.check("same-line traffic")
        if world.completed() >= reported + 250:
            reported = world.completed() // 250 * 250
            bench.info(f"{world.completed()} requests completed after {bench.edge_now() - start} edges")
    await finish(bench, f"test_same_line_random seed {seed}")
    stats = world.model.stats
    bench.info(f"figures: {world.completed()} requests in {bench.edge_now() - start} edges; "
               + ", ".join(f"{key} {value}" for key, value in sorted(stats.items()) if not key.startswith("violation")))
    for needed in ("home_snoop.SnpUnique.hit", "remote_snoop.SnpUnique", "comp.WriteBack"):
        if not stats.get(needed):
            bench.fail(f"seed {seed}: the traffic never produced {needed}, so the conflicts were not exercised")
    bench.check("test_same_line_random")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_same_line_requests(dut):
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0)
    world = bench.world
    golden = world.model.golden
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        line, other = world.lines[home][0], world.lines[home][1]
        agent = world.agent(requester, line)
        behind = world.agent(requester, other)
        label = f"socket {requester}, line {line:#x}"
        bench.events.clear()
        bench.info(f"{label}: ReadShared with the die CompAck held, then Evict of the same line and a read of {other:#x}")
        acks = world.env.drivers[(requester, "rsp_in")]
        acks.gap = 1.0
        agent.operate("read_shared", line)
        await bench.wait_until(lambda: not agent.busy(line), 1000, f"{label}: CompData")
        agent.operate("evict", line)
        await bench.cycles(2)
        behind.operate("read_shared", other)
        await bench.cycles(60)
        hold = bench.edge_now()
        acks.gap = 0.0
        await bench.wait_until(lambda: not agent.busy(line) and not behind.busy(other), 1000, f"{label}: both to complete")
        await bench.cycles(8)

        # Collect the handshakes and the link flits of both requests
        opened = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].op == READ_SHARED
                       and e[3].line == line)
        ack = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_in" and e[3].op == COMP_ACK)
        evict = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].op == EVICT)
        read = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].op == READ_SHARED
                     and e[3].line == other)
        sent = first(bench.watches[requester].tx_headers,
                     lambda h: h[1].opcode == fl.OP_EVICT and h[1].addr >> LINE_SHIFT == line)
        bench.info(f"{label}: CompAck released at edge {hold}, taken at edge {ack and ack[0]}, Evict taken at edge "
                   f"{evict and evict[0]} and sent on the link at edge {sent and sent[0]}, read of the other line taken "
                   f"at edge {read and read[0]}")
        if opened is None or ack is None or evict is None or read is None:
            bench.fail(f"{label}: missing handshakes (first read {opened}, CompAck {ack}, Evict {evict}, read {read})")
            continue
        if ack[0] < hold:
            bench.fail(f"{label}: CompAck taken at edge {ack[0]} while the testbench held it until edge {hold}")
        if read[0] <= evict[0]:
            bench.fail(f"{label}: the request behind the waiting one was taken at edge {read[0]}, ahead of it "
                       f"(edge {evict[0]})")
        if read[0] >= hold:
            bench.fail(f"{label}: the read of {other:#x} behind the stored Evict was taken at edge {read[0]}, only "
                       f"after the CompAck was released at edge {hold}, while the same-line store lets it go on")

        # Check that the stored Evict leaves on the link only after the entry it waits for retired
        if sent is None:
            bench.fail(f"{label}: the Evict taken at edge {evict[0]} never left on the link")
        elif sent[0] <= ack[0]:
            bench.fail(f"{label}: the Evict left on the link at edge {sent[0]}, before the first request's entry "
                       f"retired on its CompAck at edge {ack[0]}")

        # Check both completions against the reference model
        for target, request in ((line, opened), (other, read)):
            data = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_out" and e[3].op == COMP_DATA
                         and e[3].txnid == request[3].txnid)
            if data is None or data[3].err or data[3].data != golden[target]:
                bench.fail(f"{label}: CompData for {target:#x} is {data and data[3]}, expected err 0 and the model's "
                           f"value {golden[target]:#x}")
        comp = first(bench.events, lambda e: e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP
                     and e[3].txnid == evict[3].txnid)
        if comp is None or comp[3].err or comp[3].state != I or (sent is not None and comp[0] <= sent[0]):
            bench.fail(f"{label}: the Evict's Comp is {comp}, expected state I and err 0 after its flit left at edge "
                       f"{sent and sent[0]}")
        bench.expect_state(requester, line, (I,))
        bench.expect_state(requester, other, (S,))
    bench.probing = False
    await finish(bench, "test_same_line_requests")


RANDOM_SEEDS = (5, 19, 42, 77)
TESTS = ["test_same_line_random", "test_same_line_requests"]


# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_conflicts = bridge_2s_cases(
    __name__,
    TESTS,
    seeds={"test_same_line_random": RANDOM_SEEDS},
)
