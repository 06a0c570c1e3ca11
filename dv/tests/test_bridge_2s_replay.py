# Two-socket replay under random flit corruption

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
from test_bridge_2s import finish, first, handshakes, new_bench  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR, SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP_ACK, COMP_DATA, READ_SHARED  # noqa: E402
from tlm.replay import ReplayMeter, isolate, summary  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
CORRUPTION = 1 / 10000
HALF_DELAY = 50
REPLAY_MARGIN = 12
THROUGHPUT_TARGET = 0.68
# PHY seeds whose corruption falls in both directions within the traffic: the mixed case draws 7 and 6
# faults in 40,000 flits, and the sequential case 4 in each direction inside its window
SEEDS = {"test_replay_mixed": (16,), "test_replay_seq_read": (9,)}


def counter(socket_counter):
    return CSR["CSR_CNT_BASE"] + 4 * (4 * CSR[socket_counter] + 0)


def arm(bench, seed):
    """Corrupt one flit in 10,000 in each direction, each direction with its own printed seed."""
    meters = []
    for watch in bench.watches:
        direction_seed = seed * 1000 + 17 * watch.sender + 1
        meters.append(ReplayMeter(watch, direction_seed, CORRUPTION))
        bench.info(f"link {watch.name}: one flit in {round(1 / CORRUPTION)} corrupted, PHY seed {direction_seed}")
    return meters


async def check_replays(bench, meters, what):
    """Check the replay of every corrupted sequenced flit and the link's error registers."""
    loop = 2 * bench.half_delay
    bound = loop + REPLAY_MARGIN
    isolate(meters)
    measured = []
    for meter in meters:
        name = meter.watch.name
        faults = meter.corrupted
        kinds = {kind: sum(1 for fault in faults if fault["kind"] == kind) for kind in (fl.KIND_IDLE, fl.KIND_SEQ)}
        bench.info(f"{what}: link {name}: {len(faults)} corrupted flits ({kinds[fl.KIND_SEQ]} sequenced, "
                   f"{kinds[fl.KIND_IDLE]} idle), {meter.episodes} error episodes, {meter.compound} with more than one fault")
        for fault in faults:
            bench.info(f"{what}: link {name}: fault at edge {fault['edge']} on a {fl.KIND_NAMES.get(fault['kind'])} flit "
                       f"seq {fault['seq']} (receiver expecting {fault['expected']}, waiting {fault['waiting']}, next "
                       f"flit on the wire {fl.KIND_NAMES.get(fault['next_kind'])})")
        for replay in meter.replays:
            bench.info(f"{what}: link {name}: seq {replay['seq']} corrupted at edge {replay['start']}, next copy at edge "
                       f"{replay['end']}{' (corrupted again)' if replay['again'] else ''}, {replay['took']} cycles (bound "
                       f"L + 12 = {bound}){'' if replay['isolated'] else ', outside the conditions of the bound'}")
            if replay["took"] > bound and replay["isolated"]:
                bench.fail(f"{what}: link {name}: replay of seq {replay['seq']} took {replay['took']} cycles from edge "
                           f"{replay['start']}, bound L + 12 = {bound}")
            measured.append(replay["took"])
        for seq, (start, _) in meter.pending.items():
            bench.fail(f"{what}: link {name}: seq {seq} corrupted at edge {start} never arrived again")
    isolated = [replay["took"] for meter in meters for replay in meter.replays if replay["isolated"]]
    bench.info(f"{what}: replay cycles {summary(measured)}, isolated {summary(isolated)}, worst "
               f"{max(measured) if measured else None} (bound L + 12 = {bound})")
    for meter in meters:
        if not meter.replays:
            bench.fail(f"{what}: link {meter.watch.name}: no corrupted sequenced flit was replayed, so the replay bound "
                       f"was not measured in this direction (PHY seed {meter.seed})")

    # Error registers: CRC at the receiver, replays at the sender
    for meter in meters:
        sender, receiver = meter.watch.sender, meter.watch.receiver
        crc = await bench.apb[receiver].read(counter("CNT_CRC"))
        sequence = await bench.apb[receiver].read(counter("CNT_SEQUENCE"))
        replays = await bench.apb[sender].read(counter("CNT_REPLAY"))
        timeouts = await bench.apb[sender].read(counter("CNT_REPLAY_TIMEOUT"))
        bench.info(f"{what}: link {meter.watch.name}: CRC {crc} and SEQUENCE {sequence} at socket {receiver}, REPLAY "
                   f"{replays} and REPLAY_TIMEOUT {timeouts} at socket {sender}")
        if crc != len(meter.corrupted):
            bench.fail(f"{what}: socket {receiver} counts {crc} bad CRCs, {len(meter.corrupted)} flits were corrupted")
        if sequence:
            bench.fail(f"{what}: socket {receiver} counts {sequence} sequence errors; corruption alone must give none")
        if timeouts and not meter.compound:
            bench.fail(f"{what}: socket {sender} replayed {timeouts} times by timer although every error episode had "
                       f"one fault, whose replay request is served at once")
        if replays - timeouts != meter.requests:
            bench.fail(f"{what}: socket {sender} started {replays - timeouts} replays by request, socket {receiver} "
                       f"asked {meter.requests} times in {meter.episodes} error episodes")
    for socket in SOCKETS:
        status = await bench.error_status(socket)
        kind = await bench.apb[socket].read(CSR["CSR_ERR_KIND"])
        link = await bench.link_status(socket)
        faults = len(meters[1 - socket].corrupted)
        allowed = (1 << CSR["ERR_CRC"]) | (1 << CSR["ERR_REPLAY_TIMEOUT"])
        bench.info(f"{what}: socket {socket} ERR_STATUS {status:#x}, ERR_KIND {kind:#x}, LINK_STATUS {link:#x}")
        if status & ~allowed or bool(status & (1 << CSR["ERR_CRC"])) != bool(faults):
            bench.fail(f"{what}: socket {socket} ERR_STATUS {status:#x} after {faults} corrupted flits and no other fault")
        if faults and kind & ((1 << 31) | 0x3F) not in ((1 << 31) | CSR["ERR_CRC"], (1 << 31) | CSR["ERR_REPLAY_TIMEOUT"]):
            bench.fail(f"{what}: socket {socket} ERR_KIND {kind:#x}, expected a held CRC error of link 0")
        if link & 0xB != 1:
            bench.fail(f"{what}: socket {socket} LINK_STATUS {link:#x}: expected up, not down, not waiting for a replay")
    bench.check(f"{what} replay checks")
    return measured


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_replay_mixed(dut):
    seed = SEED
    rng = random.Random(seed)
    edges = int(os.environ.get("MCB_REPLAY_EDGES", "40000"))
    lines = {home: [home_line(home, k) for k in range(12)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, agents_per_socket=2, lines=lines,
                            pass_dirty=(rng.random() < 0.5, rng.random() < 0.5))
    world = bench.world
    agents = [agent for socket in SOCKETS for agent in world.dies[socket].agents]
    for agent in agents:
        agent.offsets = True
    meters = arm(bench, seed)
    bench.info(f"seed {seed}: {len(agents)} caching agents on both sockets, L = {2 * HALF_DELAY}, {edges} edges of "
               f"mixed traffic with corruption")
    start = bench.edge_now()
    while bench.edge_now() < start + edges:
        for agent in agents:
            if rng.random() < 0.5:
                agent.random_step()
        await RisingEdge(bench.clk)
        bench.check("mixed traffic under corruption")
        now = bench.edge_now() - start
        if now % 5000 == 0:
            bench.info(f"{now} edges, {world.completed()} die requests completed, "
                       f"{sum(len(meter.corrupted) for meter in meters)} flits corrupted so far")
    for meter in meters:
        meter.stop()
    bench.info(f"corruption stopped after {world.completed()} die requests; draining")
    await finish(bench, f"test_replay_mixed seed {seed}", error_log_clean=False)
    await check_replays(bench, meters, "mixed traffic")
    stats = world.model.stats
    bench.info(f"figures: {world.completed()} die requests, every one checked against the reference model; "
               + ", ".join(f"{key} {value}" for key, value in sorted(stats.items()) if not key.startswith("violation")))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_replay_seq_read(dut):
    seed = SEED
    window = int(os.environ.get("MCB_WINDOW", "30000"))
    warmup = 1000
    count = warmup + window + 1000
    lines = {0: [home_line(0, k) for k in range(count)], 1: []}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(1, lines[0][0])
    driver = world.env.drivers[(1, "req_in")]
    home = world.homes[0]

    # Calibrate the home so that its CompData is offered exactly 40 edges after the CA-B request transfer
    for attempt in range(3):
        bench.probing = True
        bench.events.clear()
        line = lines[0][count - 1 - attempt]
        await bench.operate(1, "read_shared", line)
        await bench.cycles(8)
        bench.probing = False
        request = first(bench.events, lambda e: e[1] == 0 and e[2] == "req_out")
        answer = first(bench.events, lambda e: e[1] == 0 and e[2] == "dat_in" and e[3].op == COMP_DATA)
        delay = answer[0] - request[0]
        bench.info(f"home answers {delay} edges after the CA-B request (latency setting {home.latency})")
        if delay == 40:
            break
        home.latency += 40 - delay
    else:
        bench.fail(f"could not set the home's answer to 40 edges after the request, last {delay}")
    await bench.cycles(300)
    meters = arm(bench, seed)
    bench.info(f"socket 1 streams ReadShared over {count} lines homed on socket 0, L = {2 * HALF_DELAY}, 40-cycle home, "
               f"window {window} edges after {warmup} edges of traffic")
    received = lambda: handshakes(bench, 1, "dat_out", COMP_DATA)  # noqa: E731
    faults = lambda: [len(meter.corrupted) for meter in meters]  # noqa: E731

    issued = 0
    start = bench.edge_now()
    marks = {}
    while bench.edge_now() < start + warmup + window:
        while issued < count - 3 and len(driver.queue) < 2:
            agent.request(READ_SHARED, lines[0][issued])
            issued += 1
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = {"edge": bench.edge_now(), "lines": received(), "faults": faults(),
                              "acks": handshakes(bench, 0, "rsp_out", COMP_ACK)}
        if now % 5000 == 0:
            bench.info(f"{now} edges of traffic, {received()} lines received, corrupted flits 0->1 and 1->0 {faults()}")
        await RisingEdge(bench.clk)
        bench.check("sequential reads under corruption")
    marks["end"] = {"edge": bench.edge_now(), "lines": received(), "faults": faults(),
                    "acks": handshakes(bench, 0, "rsp_out", COMP_ACK)}
    for meter in meters:
        meter.stop()
    edges = marks["end"]["edge"] - marks["begin"]["edge"]
    rate = (marks["end"]["lines"] - marks["begin"]["lines"]) / edges
    in_window = [end - begin for begin, end in zip(marks["begin"]["faults"], marks["end"]["faults"])]
    bench.info(f"sequential ReadShared under corruption: {marks['end']['lines'] - marks['begin']['lines']} CompData beats "
               f"in {edges} edges = {rate:.4f} lines per cycle (target {THROUGHPUT_TARGET}), corrupted flits in the "
               f"window 0->1 {in_window[0]}, 1->0 {in_window[1]}")
    await finish(bench, "test_replay_seq_read", error_log_clean=False)
    await check_replays(bench, meters, "sequential reads")
    for meter, count_in_window in zip(meters, in_window):
        if not count_in_window:
            bench.fail(f"link {meter.watch.name}: no flit was corrupted inside the window, so the throughput was not "
                       f"measured under corruption in this direction (PHY seed {meter.seed})")
    if rate < THROUGHPUT_TARGET:
        bench.fail(f"sequential read throughput under corruption {rate:.4f} lines per cycle over {edges} edges, "
                   f"target {THROUGHPUT_TARGET}")
    bench.check("test_replay_seq_read targets")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_replay_copy_corrupted(dut):
    """Sequential reads with one flit of socket 0 corrupted, and then its first replayed copy as well."""
    seed = SEED
    count = 4000
    lines = {0: [home_line(0, k) for k in range(count)], 1: []}
    bench = await new_bench(dut, half_delay=HALF_DELAY, seed=seed, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    agent = world.agent(1, lines[0][0])
    driver = world.env.drivers[(1, "req_in")]
    meters = [ReplayMeter(watch, seed * 1000 + 17 * watch.sender + 1, 0.0) for watch in bench.watches]
    bound = 2 * HALF_DELAY + REPLAY_MARGIN
    target = {}

    def both_copies(flit, index, cycle):
        """Corrupt the first sequenced flit with slots that is offered, then its next copy."""
        if flit.kind != fl.KIND_SEQ or not any(flit.slots):
            return False
        if "seq" not in target:
            target.update(seq=flit.seq, cycle=cycle)
            return True
        return flit.seq == target["seq"]

    bench.info(f"socket 1 streams ReadShared over lines homed on socket 0, L = {2 * HALF_DELAY}; one flit of socket 0 "
               f"is corrupted after 1,000 edges and then its first replayed copy")
    issued = 0
    start = bench.edge_now()
    while bench.edge_now() < start + 3000:
        while issued < count - 3 and len(driver.queue) < 2:
            agent.request(READ_SHARED, lines[0][issued])
            issued += 1
        if bench.edge_now() == start + 1000:
            bench.watches[0].channel.add_rule(both_copies, count=2)
        await RisingEdge(bench.clk)
        bench.check("sequential reads with a corrupted replay")
    await finish(bench, "test_replay_copy_corrupted", error_log_clean=False)

    isolate(meters)
    meter = meters[0]
    bench.info(f"seq {target.get('seq')} corrupted twice; {len(meter.corrupted)} corrupted flits, {meter.episodes} "
               f"episodes, {meter.requests} requests by the receiver's rules")
    for replay in meter.replays:
        bench.info(f"seq {replay['seq']} corrupted at edge {replay['start']}, next copy at edge {replay['end']}"
                   f"{' (corrupted again)' if replay['again'] else ''}, {replay['took']} cycles (bound L + 12 = {bound})")
        if replay["took"] > bound:
            bench.fail(f"seq {replay['seq']} corrupted at edge {replay['start']}: next copy after {replay['took']} "
                       f"cycles, bound L + 12 = {bound}")
    for seq, (edge, _) in meter.pending.items():
        bench.fail(f"seq {seq} corrupted at edge {edge} never arrived again")
    if [replay["again"] for replay in meter.replays] != [True, False]:
        bench.fail(f"expected a corrupted first copy, a corrupted replayed copy and a good copy, saw "
                   f"{[(replay['start'], replay['again']) for replay in meter.replays]}")
    replays = await bench.apb[0].read(counter("CNT_REPLAY"))
    timeouts = await bench.apb[0].read(counter("CNT_REPLAY_TIMEOUT"))
    bench.info(f"socket 0 REPLAY {replays}, REPLAY_TIMEOUT {timeouts}")
    if timeouts:
        bench.fail(f"socket 0 replayed {timeouts} times by timer; both copies must be recovered by request")
    if (meter.requests, replays) != (2, 2):
        bench.fail(f"socket 1 asked {meter.requests} times and socket 0 replayed {replays} times, 2 and 2 expected")
    bench.check("test_replay_copy_corrupted")


TEST_NAMES = ["test_replay_mixed", "test_replay_seq_read", "test_replay_copy_corrupted"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_replay = bridge_2s_cases(__name__, TEST_NAMES, seeds=SEEDS)
