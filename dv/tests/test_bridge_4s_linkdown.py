# Four-socket link-down tests

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from simbuild import bridge_4s_cases  # noqa: E402
from tlm.bench2s import CSR, LossOutcome, reset_and_probe  # noqa: E402
from tlm.bench4s import LINKS, SOCKETS, Bench4, World4, home_line, link_of  # noqa: E402
from tlm.refmodel import I, M  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
TRAFFIC_LINES = 8
PINNED_LINES = 4
PEER_RESET = 1 << CSR["ERR_PEER_RESET"]
REPLAY_TIMEOUT = 1 << CSR["ERR_REPLAY_TIMEOUT"]


async def random_traffic(bench, sockets, edges, rng, rate=0.3):
    agents = [agent for socket in sockets for agent in bench.world.dies[socket].agents]
    for _ in range(edges):
        for agent in agents:
            if rng.random() < rate:
                agent.random_step()
        await RisingEdge(bench.clk)
        bench.check("random traffic")


def partition(world, socket, homes):
    """Give a socket's agents the traffic lines of the given homes.

    Each home's lines are used remotely by one socket only, because the 4S inbound decision table
    that serves several remote holders of a line is not built.
    """
    for agent in world.dies[socket].agents:
        agent.lines = [line for home in homes for line in world.lines[home][:TRAFFIC_LINES]]


def link_bits(socket, other, bit):
    return 1 << (4 * link_of(socket, other) + bit)


async def reset_one_of_four(dut, home_snoops=True):
    """Reset socket 3 alone while the other three run traffic among themselves, then reset those three.

    Without home_snoops socket 3 uses only its own lines, so no survivor's home snoops its bridge
    for a line that socket 3 may hold.
    """
    reset = 3
    survivors = [socket for socket in SOCKETS if socket != reset]
    rng = random.Random(SEED)
    bench = Bench4(dut, 4)
    await bench.start()
    lines = {home: [home_line(home, k) for k in range(TRAFFIC_LINES + (PINNED_LINES if home == 0 else 0))]
             for home in SOCKETS}
    await bench.bring_up(world_options={"lines": lines}, seed=SEED)
    world = bench.world
    pinned = lines[0][TRAFFIC_LINES:]
    for socket in survivors:
        partition(world, socket, [socket, survivors[(socket + 1) % len(survivors)]])
    partition(world, reset, [reset])
    if home_snoops:
        bench.info(f"socket {reset} takes pinned lines {[hex(line) for line in pinned]} of home 0")
        for index, line in enumerate(pinned):
            await bench.operate(reset, "read_shared" if index == 2 else "read_unique", line)
            if index == 1:
                await bench.operate(reset, "store", line)
        await bench.cycles(4 * bench.half_delay + 40)
    else:
        pinned = []

    home_of = bench.address_map
    outcomes = {socket: LossOutcome(bench, socket, pinned if socket == 0 else (), fails=lambda line: home_of(line) == reset)
                for socket in survivors}
    bench.info("random traffic from all four sockets")
    await random_traffic(bench, SOCKETS, 1200, rng)

    bench.info(f"resetting socket {reset} alone, work open: {world.describe()}")
    bench.apb[reset].idle()
    bench.apb[reset].busy = False
    lost = bench.reset_alone(reset)
    strict_from = bench.edge_now()
    for outcome in outcomes.values():
        outcome.strict_from = strict_from
    for line in pinned:
        world.agent(0, line).operate("read_unique", line)

    # The survivors keep to lines homed among themselves, and each reads lines of the lost home
    for socket in survivors:
        for agent in world.dies[socket].agents:
            agent.lines = [line for line in agent.lines if home_of(line) != reset]
    probing = cocotb.start_soon(reset_and_probe(bench, [reset], hold=200, home_line=home_line, stray=False))
    await random_traffic(bench, survivors, 150, rng)
    await probing
    await bench.program(reset)
    for socket in survivors:
        mask = link_bits(socket, reset, 1)
        start = bench.edge_now()
        while not await bench.link_status(socket) & mask:
            if bench.edge_now() - start > 3000:
                bench.fail(f"socket {socket} link to socket {reset} not DOWN 3000 edges after the peer's reset")
                bench.check("link DOWN")
            await bench.cycles(4)
        outcomes[socket].strict_until = bench.edge_now()
    bench.info(f"links to socket {reset} DOWN at every survivor")

    traffic = cocotb.start_soon(random_traffic(bench, survivors, 1500, rng))
    for socket in survivors:
        for index in range(2):
            line = home_line(reset, index)
            agent = world.agent(socket, line)
            if not agent.busy(line):
                if agent.state.get(line, I) == I:
                    agent.operate("read_shared", line)
                elif agent.state.get(line, I) == M:
                    agent.operate("write_back", line)
                else:
                    agent.operate("evict", line)
    await traffic
    await bench.wait_until(world.idle, 20000, "the survivors to complete their transactions")
    await bench.cycles(4 * bench.half_delay + 80)
    await bench.wait_until(world.idle, 20000, "the survivors to complete their transactions")
    world.settle_lost(lost, homes=[reset])
    world.model.check_quiescent()
    for socket in survivors:
        counts = outcomes[socket].counts
        bench.info(f"socket {socket}: {counts}")
        if not counts["requests"]:
            bench.fail(f"socket {socket} completed no request to the lost home after the reset")
        outcomes[socket].stop()
    if outcomes[0].counts["pinned"] != len(pinned):
        bench.fail(f"{outcomes[0].counts['pinned']} snoops of pinned lines answered at home 0, {len(pinned)} expected")

    for socket in survivors:
        status = await bench.link_status(socket)
        expected_up = sum(link_bits(socket, other, 0) for other in survivors if other != socket)
        expected = expected_up | link_bits(socket, reset, 1)
        if status & 0x333 != expected:
            bench.fail(f"socket {socket} LINK_STATUS {status:#x}, expected {expected:#x} (links to survivors up, "
                       f"link to socket {reset} DOWN)")
        errors = await bench.error_status(socket)
        if errors & ~REPLAY_TIMEOUT != PEER_RESET:
            bench.fail(f"socket {socket} ERR_STATUS {errors:#x}, expected PEER_RESET and at most REPLAY_TIMEOUT besides")
    status = await bench.link_status(reset)
    if status & 0x333:
        bench.fail(f"socket {reset} LINK_STATUS {status:#x}: its links must wait in INIT")
    bench.check("survivors after the reset")

    bench.info("resetting the three survivors so that every link forms again")
    world.stop()
    bench.world = None
    for socket in survivors:
        bench.apb[socket].idle()
        bench.apb[socket].busy = False
        bench.assert_reset(socket)
    bench.address_map.clear()
    await bench.cycles(8)
    bench.world = World4(bench, SEED + 1)
    for socket in SOCKETS:
        partition(bench.world, socket, [socket, (socket + 1) % len(SOCKETS)])
    bench.progress = bench.edge_now()
    for socket in survivors:
        bench.release(socket)
    await bench.cycles(2)
    tasks = [cocotb.start_soon(bench.program(socket)) for socket in survivors]
    for task in tasks:
        await task
    bench.address_map.load()
    took = await bench.wait_link_up(limit=4000)
    bench.info(f"all six links up again {took} edges after programming")
    await bench.cycles(4 * bench.half_delay + 60)
    await random_traffic(bench, SOCKETS, 1500, rng)
    await bench.drain()
    every = sum(1 << (4 * link) for link in range(LINKS))
    for socket in SOCKETS:
        errors = await bench.error_status(socket)
        if errors:
            bench.fail(f"socket {socket} ERR_STATUS {errors:#x} after the recovery traffic")
        status = await bench.link_status(socket)
        if status & 0xBBB != every:
            bench.fail(f"socket {socket} LINK_STATUS {status:#x} after the recovery traffic")
    if bench.world.model.stats["error_completion"]:
        bench.fail(f"{bench.world.model.stats['error_completion']} error completions after every link formed again")
    bench.check("test_reset_one_of_four")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_one_of_four(dut):
    await reset_one_of_four(dut)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_one_of_four_remote_lines(dut):
    await reset_one_of_four(dut, home_snoops=False)


TEST_NAMES = [
    "test_reset_one_of_four",
    "test_reset_one_of_four_remote_lines",
]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_linkdown = bridge_4s_cases(
    __name__,
    TEST_NAMES,
)
