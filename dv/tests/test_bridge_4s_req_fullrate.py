# Four-socket REQ bursts from three peers into one home

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR  # noqa: E402
from tlm.bench4s import LINKS, SOCKETS, Bench4, home_line, link_of  # noqa: E402
from tlm.refmodel import COMP_DATA, READ_SHARED, S  # noqa: E402

HOME = 0
PEERS = [socket for socket in SOCKETS if socket != HOME]
HOME_LATENCY = 4
# Start offsets of the three peers' bursts, in edges after the first, one round each
STAGGERS = ((0, 0, 0), (0, 1, 2), (2, 1, 0), (0, 3, 6))


def protocol_counter(link):
    return CSR["CSR_CNT_BASE"] + 4 * (4 * CSR["CNT_PROTOCOL"] + link)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_req_bursts_from_three_links(dut):
    """Every REQ sent within its link's credits reaches the home's proxy and completes.

    A REQ credit is one inbound proxy entry and its line buffer, so the specification says that a
    busy proxy entry on every link cannot happen and that no REQ is lost. Sockets 1, 2 and 3 each
    send exactly their REQ credits (43, 43 and 42) of ReadShared to distinct lines of home 0 at full
    rate, in one cycle or staggered by a few cycles, with the local home answering CA-B in 4 cycles.
    Every read must complete with the golden data, the home must present every line once, no
    PROTOCOL error may be logged, and no checker may fire.
    """
    bench = Bench4(dut, 4)
    await bench.start()
    credits = {peer: bench.split[HOME][link_of(HOME, peer)] for peer in PEERS}
    per_round = sum(credits.values())
    lines = {HOME: [home_line(HOME, 0x100 + k) for k in range(per_round * len(STAGGERS))]}
    await bench.bring_up(world_options={"lines": lines, "stall": 0.0, "gap": 0.0, "home_latency": HOME_LATENCY})
    await bench.wait_filter_cleared()
    world = bench.world
    bench.info(f"home {HOME} advertises {credits} REQ credits to sockets {PEERS}")

    for number, stagger in enumerate(STAGGERS):
        base = number * per_round
        batches = {}
        for peer in PEERS:
            batches[peer] = lines[HOME][base:base + credits[peer]]
            base += credits[peer]
        label = f"round {number}, peer starts {dict(zip(PEERS, stagger))}"
        bench.info(f"{label}: {per_round} ReadShared at full rate")
        start_probe(bench)
        began = bench.edge_now()

        # Start each peer's burst at its offset
        for step in range(max(stagger) + 1):
            for peer, offset in zip(PEERS, stagger):
                if offset == step:
                    for line in batches[peer]:
                        world.agent(peer, line).operate("read_shared", line)
            await bench.cycles(1)
        await bench.wait_until(world.idle, 4000, f"{label}: every read to complete")
        await bench.cycles(4 * bench.half_delay + 40)

        # Check what the home received and what each peer got back
        for peer in PEERS:
            watch = bench.watch[(peer, HOME)]
            sent = [header for _, header in watch.tx_headers if header.opcode == fl.OP_READ_SHARED]
            arrived = [header for _, header in watch.rx_headers if header.opcode == fl.OP_READ_SHARED]
            if len(sent) != credits[peer] or len(arrived) != credits[peer]:
                bench.fail(f"{label}: socket {peer} put {len(sent)} ReadShared on its link to home {HOME} and "
                           f"{len(arrived)} reached the home's PHY, {credits[peer]} expected")
            for line in batches[peer]:
                agent = world.agent(peer, line)
                if agent.state.get(line) != S or agent.data.get(line) != world.model.golden.get(line):
                    bench.fail(f"{label}: socket {peer} holds line {line:#x} in {'ISEM'[agent.state.get(line, 0)]} "
                               f"with {'the golden' if agent.data.get(line) == world.model.golden.get(line) else 'other'} "
                               f"data, S with the golden data expected")
            data = [event for event in bench.events if event[1] == peer and event[2] == "dat_out"
                    and event[3].op == COMP_DATA]
            if len(data) != credits[peer]:
                bench.fail(f"{label}: socket {peer}'s die received {len(data)} CompData, {credits[peer]} expected")
        presented = [event[3].line for event in bench.events if event[1] == HOME and event[2] == "req_out"
                     and event[3].op == READ_SHARED]
        wanted = sorted(line for batch in batches.values() for line in batch)
        if sorted(presented) != wanted:
            missing = sorted(set(wanted) - set(presented))
            bench.fail(f"{label}: home {HOME} presented {len(presented)} CA-B ReadShared for {len(set(presented))} lines, "
                       f"{len(wanted)} expected once each, missing {[hex(line) for line in missing[:8]]}")
        counts = [await bench.apb[HOME].read(protocol_counter(link)) for link in range(LINKS)]
        status = await bench.error_status(HOME)
        bench.info(f"{label}: completed in {bench.edge_now() - began} edges, home PROTOCOL counters per link {counts}, "
                   f"ERR_STATUS {status:#x}")
        if any(counts) or status:
            bench.fail(f"{label}: home {HOME} logged errors (ERR_STATUS {status:#x}, PROTOCOL counters {counts})")
        bench.check(label)
    await finish(bench, "test_req_bursts_from_three_links")


TEST_NAMES = ["test_req_bursts_from_three_links"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_req_fullrate = bridge_4s_cases(__name__, TEST_NAMES)
