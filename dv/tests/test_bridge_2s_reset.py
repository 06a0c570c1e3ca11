# Two-socket reset and link-down tests

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from simbuild import bridge_2s_cases  # noqa: E402
from tlm.agents import FIELDS  # noqa: E402
from tlm.bench2s import (COUNTER_PROTOCOL, CSR, SOCKETS, Bench, LossOutcome, World, home_line,  # noqa: E402
                         reset_and_probe)
from tlm.refmodel import COMP, COMP_DATA, I, Msg  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
PEER_RESET = 1 << CSR["ERR_PEER_RESET"]
REPLAY_LIMIT = 1 << CSR["ERR_REPLAY_LIMIT"]
REPLAY_TIMEOUT = 1 << CSR["ERR_REPLAY_TIMEOUT"]
LINK_UP = 1
LINK_DOWN = 2

# Lines of each home kept out of random traffic, which the peer holds when its link is lost
TRAFFIC_LINES = 8
PINNED_LINES = 4

def peer(socket):
    return 1 - socket


def pin_lines(world, holder, home):
    """Keep the last PINNED_LINES lines of `home` out of random traffic; return them."""
    pinned = world.lines[home][TRAFFIC_LINES:]
    for socket in SOCKETS:
        for agent in world.dies[socket].agents:
            agent.lines = [line for line in agent.lines if line not in pinned]
    return pinned


async def hold_pinned(bench, holder, pinned):
    """Have `holder` take the pinned lines: E, M, S and E."""
    for index, line in enumerate(pinned):
        await bench.operate(holder, "read_shared" if index == 2 else "read_unique", line)
        if index == 1:
            await bench.operate(holder, "store", line)
    await bench.cycles(4 * bench.half_delay + 40)


async def random_traffic(bench, sockets, edges, rng, rate=0.3):
    agents = [agent for socket in sockets for agent in bench.world.dies[socket].agents]
    for _ in range(edges):
        for agent in agents:
            if rng.random() < rate:
                agent.random_step()
        await RisingEdge(bench.clk)
        bench.check("random traffic")


async def wait_status(bench, socket, mask, limit, what):
    start = bench.edge_now()
    while True:
        status = await bench.link_status(socket)
        if status & mask == mask:
            return status
        if bench.edge_now() - start > limit:
            bench.fail(f"socket {socket} {what}: LINK_STATUS {status:#x} after {limit} edges")
            bench.check(what)
        await bench.cycles(4)


async def settle(bench, sockets, limit=20000):
    """Let every die transaction of the surviving sockets end, then check the model's tables."""
    world = bench.world
    await bench.wait_until(world.idle, limit, f"sockets {sockets} to complete their transactions")
    await bench.cycles(4 * bench.half_delay + 80)
    await bench.wait_until(world.idle, limit, f"sockets {sockets} to complete their transactions")


async def recover(bench, seed, rng, sockets_to_reset):
    """Reset the given bridges, probe their first cycles, bring the link up and run checked traffic."""
    if bench.world is not None:
        bench.world.stop()
        bench.world = None
    for socket in sockets_to_reset:
        bench.apb[socket].idle()
        bench.apb[socket].busy = False
        bench.assert_reset(socket)
    bench.address_map.clear()
    await bench.cycles(1)
    await reset_and_probe(bench, sockets_to_reset, stray=False)
    bench.world = World(bench, seed, agents_per_socket=2, lines_per_home=6)
    bench.progress = bench.edge_now()
    tasks = [cocotb.start_soon(bench.program(socket)) for socket in sockets_to_reset]
    for task in tasks:
        await task
    bench.address_map.load()
    took = await bench.wait_link_up(limit=4000)
    bench.info(f"link up again {took} edges after programming sockets {sockets_to_reset}")
    await bench.cycles(4 * bench.half_delay + 60)
    await random_traffic(bench, SOCKETS, 1500, rng)
    for socket in SOCKETS:
        line = bench.world.lines[peer(socket)][0]
        if not bench.world.agent(socket, line).busy(line) and bench.state_of(socket, line) == I:
            await bench.operate(socket, "read_shared", line)
    bench.info("draining the traffic after recovery")
    await bench.drain()
    await bench.expect_no_errors()
    stats = bench.world.model.stats
    bench.info(f"recovered: {sum(v for k, v in stats.items() if k.startswith('req_in'))} bridge requests, "
               f"{sum(v for k, v in stats.items() if k.startswith('grant'))} grants, no error completion "
               f"({stats['error_completion']} seen)")
    if stats["error_completion"]:
        bench.fail(f"{stats['error_completion']} error completions after the link formed again")
    bench.check("recovery")


async def new_bench(dut, seed):
    bench = Bench(dut, 4)
    await bench.start()
    bench.info(f"bring-up, seed {seed}")
    lines = {home: [home_line(home, k) for k in range(TRAFFIC_LINES + PINNED_LINES)] for home in SOCKETS}
    await bench.bring_up(world_options={"lines": lines}, seed=seed)
    return bench


# First cycles after each kind of reset
async def stray_beats(bench, socket, offers):
    """Offer beats that no entry expects, each from its own cycle on; return the PROTOCOL count they add."""
    apb = bench.apb[socket]
    await apb.write(COUNTER_PROTOCOL, 0)
    ports = bench.ports[socket]
    for channel, msg in offers:
        for name in FIELDS[channel.split("_")[0]]:
            getattr(ports, f"die_{channel}_{name}").value = msg.op if name == "opcode" else getattr(msg, name)
        getattr(ports, f"die_{channel}_valid").value = 1
        await ReadOnly()
        while not int(getattr(ports, f"die_{channel}_ready").value):
            await RisingEdge(bench.clk)
            await ReadOnly()
        await RisingEdge(bench.clk)
        getattr(ports, f"die_{channel}_valid").value = 0
    for _ in range(20):
        await RisingEdge(bench.clk)
    return await apb.read(COUNTER_PROTOCOL)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_first_cycle_after_each_reset(dut):
    bench = await new_bench(dut, SEED)
    bench.world.stop()
    bench.world = None
    for socket in SOCKETS:
        bench.info(f"socket {socket} reset alone, its peer's link up")
        bench.apb[socket].idle()
        bench.reset_alone(socket)
        await RisingEdge(bench.clk)
        await reset_and_probe(bench, [socket], check=False)
    bench.info("both sockets reset together")
    for socket in SOCKETS:
        bench.assert_reset(socket)
    await RisingEdge(bench.clk)
    await reset_and_probe(bench, SOCKETS, check=False)

    # Tell a lost report from a missing one: the same two beats in separate cycles
    offers = [("rsp_in", Msg(COMP, txnid=3, dbid=0, state=I)), ("dat_in", Msg(COMP_DATA, txnid=4, dbid=5, state=1))]
    counted = await stray_beats(bench, 0, offers)
    bench.info(f"the Comp and CompData that no entry expects, taken in separate cycles, add {counted} PROTOCOL counts")
    if counted != 2:
        bench.fail(f"the Comp and CompData that no entry expects, taken in separate cycles, add {counted} PROTOCOL "
                   f"counts, expected 2")
    bench.check("test_first_cycle_after_each_reset")


# Both bridges together
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_both_mid_traffic(dut):
    rng = random.Random(SEED)
    bench = await new_bench(dut, SEED)
    bench.info("random traffic before the reset of both bridges")
    await random_traffic(bench, SOCKETS, 1500, rng)
    bench.info(f"resetting both bridges and dies with work open: {bench.world.describe()}")
    await recover(bench, SEED + 1, rng, SOCKETS)
    bench.check("test_reset_both_mid_traffic")


# One bridge alone
async def reset_one_alone(dut, reset, home_snoops=True):
    """Reset one bridge alone in mid-traffic, check what its peer's die sees, then bring the link back.

    Without home_snoops both dies use only lines homed on the reset socket, so the survivor's home
    never snoops its bridge.
    """
    survivor = peer(reset)
    rng = random.Random(SEED + 10 * reset)
    bench = await new_bench(dut, SEED + reset)
    world = bench.world
    pinned = pin_lines(world, reset, survivor)
    if home_snoops:
        bench.info(f"socket {reset} takes pinned lines {[hex(line) for line in pinned]} of home {survivor}")
        await hold_pinned(bench, reset, pinned)
    else:
        pinned = []
        for socket in SOCKETS:
            for agent in world.dies[socket].agents:
                agent.lines = [line for line in agent.lines if bench.address_map(line) == reset]
    outcome = LossOutcome(bench, survivor, pinned)
    bench.info("random traffic from both sockets")
    await random_traffic(bench, SOCKETS, 1200, rng)

    bench.info(f"resetting socket {reset} alone, work open: {world.describe()}")
    bench.apb[reset].idle()
    bench.apb[reset].busy = False
    outcome.held = {line for (holder, line), state in world.model.view.items() if holder == reset and state != I}
    lost = bench.reset_alone(reset)
    outcome.strict_from = bench.edge_now()
    bench.info(f"socket {reset} reset at edge {outcome.strict_from}; its die loses {len(lost)} modified lines, "
               f"and {len(world.model.orphan_reads)} of its reads may still reach home {survivor}")

    # Snoop the lines the reset socket held while the link still waits for it
    for line in pinned:
        world.agent(survivor, line).operate("read_unique", line)
    probing = cocotb.start_soon(reset_and_probe(bench, [reset], hold=200, stray=False))
    await random_traffic(bench, [survivor], 150, rng)
    await probing
    bench.info(f"socket {reset} programmed and its link enabled")
    await bench.program(reset)
    status = await wait_status(bench, survivor, LINK_DOWN, 3000, "link DOWN after the peer's reset")
    down = bench.edge_now()
    outcome.strict_until = down
    bench.info(f"socket {survivor} LINK_STATUS {status:#x}: DOWN seen at edge {down}")

    bench.info(f"traffic of socket {survivor} alone after the link went DOWN")
    await random_traffic(bench, [survivor], 1500, rng)
    await settle(bench, [survivor])
    world.settle_lost(lost)
    world.model.check_quiescent()
    bench.info(f"socket {survivor} completed everything: {outcome.counts}, and presented "
               f"{world.model.stats['orphan_read.presented']} reads of socket {reset} to its local home")
    if outcome.counts["pinned"] != len(pinned):
        bench.fail(f"{outcome.counts['pinned']} snoops of pinned lines answered, {len(pinned)} expected")
    if not outcome.counts["requests"]:
        bench.fail("no request of the survivor was checked after the link was lost")

    # The link stays down until the survivor is reset too
    watch = bench.watches[survivor]
    for _ in range(10):
        await bench.cycles(200)
        status = [await bench.link_status(socket) for socket in SOCKETS]
        if status[survivor] & 3 != LINK_DOWN or status[reset] & 3:
            bench.fail(f"LINK_STATUS {[hex(value) for value in status]} while only socket {reset} has been reset: "
                       f"expected socket {survivor} DOWN and socket {reset} neither up nor down")
        bench.check("link stays down")
    bench.info(f"link stayed down for 2000 edges, LINK_STATUS {[hex(value) for value in status]}")
    if watch.live_edge is not None and watch.live_edge > down:
        bench.fail(f"socket {survivor} sent a flit other than an idle flit with ack 0 and no flags at edge "
                   f"{watch.live_edge}, after its link was seen DOWN at edge {down}")
    errors = await bench.error_status(survivor)
    kind = await bench.apb[survivor].read(CSR["CSR_ERR_KIND"])
    bench.info(f"socket {survivor} ERR_STATUS {errors:#x}, ERR_KIND {kind:#x}")
    if errors & ~REPLAY_TIMEOUT != PEER_RESET:
        bench.fail(f"socket {survivor} ERR_STATUS {errors:#x}, expected PEER_RESET ({PEER_RESET:#x}) and at most "
                   f"REPLAY_TIMEOUT besides")
    if not errors & REPLAY_TIMEOUT and kind != (CSR["ERR_PEER_RESET"] | 1 << 31):
        bench.fail(f"socket {survivor} ERR_KIND {kind:#x}, expected PEER_RESET on link 0")
    outcome.stop()

    bench.info(f"resetting socket {survivor} too")
    await recover(bench, SEED + 20, rng, [survivor])


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reset_socket0_alone(dut):
    await reset_one_alone(dut, 0)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reset_socket1_alone(dut):
    await reset_one_alone(dut, 1)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reset_socket1_alone_remote_lines(dut):
    await reset_one_alone(dut, 1, home_snoops=False)


# Link lost by the replay limit
async def replay_limit_link_down(dut, home_snoops=True):
    """Drop every flit of one direction until both links go DOWN, check both dies, then reset both.

    Without home_snoops socket 0 uses lines 0 to 3 of home 1 and socket 1's core lines 4 to 7, so
    no home snoops its bridge.
    """
    rng = random.Random(SEED + 30)
    bench = await new_bench(dut, SEED + 30)
    world = bench.world
    timer, limit = 200, 2
    for socket in SOCKETS:
        await bench.apb[socket].write(CSR["CSR_REPLAY_TIMER"], timer)
        await bench.apb[socket].write(CSR["CSR_REPLAY_LIMIT"], limit)
    pinned = {home: pin_lines(world, peer(home), home) for home in SOCKETS}
    if home_snoops:
        for home in SOCKETS:
            await hold_pinned(bench, peer(home), pinned[home])
    else:
        pinned = {home: [] for home in SOCKETS}
        for agent in world.dies[0].agents:
            agent.lines = world.lines[1][:4]
        for agent in world.dies[1].agents:
            agent.lines = world.lines[1][4:TRAFFIC_LINES]
    outcomes = {socket: LossOutcome(bench, socket, pinned[socket]) for socket in SOCKETS}
    bench.info("random traffic from both sockets")
    await random_traffic(bench, SOCKETS, 1200, rng)

    bench.info(f"dropping every flit from socket 1 to socket 0 (REPLAY_TIMER {timer}, REPLAY_LIMIT {limit})")
    bench.watches[1].channel.drop_probability = 1.0
    bench.lose_link(0, 1)
    for outcome in outcomes.values():
        outcome.strict_from = bench.edge_now()
    for home in SOCKETS:
        for line in pinned[home]:
            world.agent(home, line).operate("read_unique", line)
    traffic = cocotb.start_soon(random_traffic(bench, SOCKETS, 3000, rng))
    downs = {}
    for socket in SOCKETS:
        await wait_status(bench, socket, LINK_DOWN, 6000, "link DOWN by the replay limit")
        downs[socket] = bench.edge_now()
        outcomes[socket].strict_until = downs[socket]
    bench.info(f"both links DOWN, seen at edges {downs}")
    await traffic
    await settle(bench, SOCKETS)
    world.settle_lost()
    world.model.check_quiescent()
    for socket in SOCKETS:
        bench.info(f"socket {socket} completed everything: {outcomes[socket].counts}")
        if outcomes[socket].counts["pinned"] != len(pinned[socket]):
            bench.fail(f"socket {socket}: {outcomes[socket].counts['pinned']} snoops of pinned lines answered, "
                       f"{len(pinned[socket])} expected")
        outcomes[socket].stop()

    bench.watches[1].channel.clear_faults()
    await bench.cycles(1000)
    for socket in SOCKETS:
        status = await bench.link_status(socket)
        if status & 3 != LINK_DOWN:
            bench.fail(f"socket {socket} LINK_STATUS {status:#x} 1000 edges after the fault ended, expected DOWN "
                       f"until reset")
        if bench.watches[socket].live_edge is not None and bench.watches[socket].live_edge > downs[socket]:
            bench.fail(f"socket {socket} sent a flit other than an idle flit with ack 0 and no flags at edge "
                       f"{bench.watches[socket].live_edge}, after its link was seen DOWN at edge {downs[socket]}")
        errors = await bench.error_status(socket)
        bench.info(f"socket {socket} ERR_STATUS {errors:#x}")
        if not errors & REPLAY_LIMIT or errors & PEER_RESET:
            bench.fail(f"socket {socket} ERR_STATUS {errors:#x}, expected REPLAY_LIMIT set and PEER_RESET clear")
    bench.check("link down by the replay limit")
    await recover(bench, SEED + 31, rng, SOCKETS)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_replay_limit_link_down(dut):
    await replay_limit_link_down(dut)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_replay_limit_remote_lines(dut):
    await replay_limit_link_down(dut, home_snoops=False)


TEST_NAMES = [
    "test_first_cycle_after_each_reset",
    "test_reset_both_mid_traffic",
    "test_reset_socket0_alone",
    "test_reset_socket1_alone",
    "test_reset_socket1_alone_remote_lines",
    "test_replay_limit_link_down",
    "test_replay_limit_remote_lines",
]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_reset = bridge_2s_cases(__name__, TEST_NAMES)
