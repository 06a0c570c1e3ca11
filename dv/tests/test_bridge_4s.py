# Four-socket bridge tests

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from simbuild import KnownFailure, bridge_4s_cases  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import CSR, DEFAULT_SPLIT, SOCKETS, Bench4, home_line, link_of, split_word  # noqa: E402
from tlm.refmodel import COMP_ACK, COMP_DATA, LINE_SHIFT, READ_SHARED, WRITE_BACK, E, I, S  # noqa: E402

SEED = int(os.environ.get("MCB_SEED", "1"))
HOME_SIDE_BOUND_4S = 8
SPLIT_RESET = 0x002A_2B2B


async def new_bench(dut, half_delay=4, seed=1, splits=None, **world):
    bench = Bench4(dut, half_delay)
    await bench.start()
    bench.info(f"bring-up of four sockets with L = {2 * half_delay}, seed {seed}")
    await bench.bring_up(world_options=world, seed=seed, splits=splits)
    return bench


def others(socket):
    return [other for other in SOCKETS if other != socket]


def handshakes(bench, socket, channel, op):
    return bench.world.env.handshakes[(socket, channel, op)]


def first(events, predicate, after=0):
    for event in events:
        if event[0] >= after and predicate(event):
            return event
    return None


def start_probe(bench):
    bench.probing = True
    bench.events.clear()
    for watch in bench.watches:
        watch.tx_headers.clear()
        watch.rx_headers.clear()
        watch.rx_messages.clear()


def link_totals(bench):
    return ", ".join(f"{s}->{r} {watch.total['new']}" for (s, r), watch in bench.watch.items())


async def finish(bench, what, error_log_clean=True):
    bench.info("draining")
    await bench.drain()
    if error_log_clean:
        await bench.expect_no_errors()
    bench.check(what)
    stats = bench.world.model.stats
    bench.info(f"{what}: drained with every check clean, model saw "
               f"{sum(v for k, v in stats.items() if k.startswith('req_in'))} bridge requests, "
               f"{sum(v for k, v in stats.items() if k.startswith('grant'))} grants; new flits per link {link_totals(bench)}")


def pair_line(world, requester, home, offset):
    """A line of home's range used by one requester only, so that no two sockets share it."""
    return world.lines[home][4 * requester + offset]


# Reads and writebacks from every socket to every other home
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_read_write_every_home(dut):
    bench = await new_bench(dut, lines_per_home=16)
    world = bench.world
    for requester in SOCKETS:
        for home in others(requester):
            line = pair_line(world, requester, home, 0)
            bench.info(f"socket {requester} ReadShared of line {line:#x}, homed on socket {home} behind its link "
                       f"{link_of(requester, home)}")
            acks = handshakes(bench, home, "rsp_out", COMP_ACK)
            agent = await bench.operate(requester, "read_shared", line)
            bench.expect_state(requester, line, (S,))
            if agent.data.get(line) != world.homes[home].memory[line]:
                bench.fail(f"socket {requester} read line {line:#x}: data differs from the golden memory of home {home}")
            await bench.cycles(4 * bench.half_delay + 30)
            if handshakes(bench, home, "rsp_out", COMP_ACK) != acks + 1:
                bench.fail(f"read of line {line:#x} by socket {requester}: no CA-B CompAck reached home {home}")

            line = pair_line(world, requester, home, 1)
            bench.info(f"socket {requester} takes line {line:#x} of home {home} unique, stores and writes it back")
            agent = await bench.operate(requester, "read_unique", line)
            bench.expect_state(requester, line, (E,))
            if agent.data.get(line) != world.homes[home].memory[line]:
                bench.fail(f"socket {requester} ReadUnique of line {line:#x}: data differs from the golden memory of home {home}")
            await bench.operate(requester, "store", line)
            value = agent.data[line]
            presented = handshakes(bench, home, "req_out", WRITE_BACK)
            await bench.operate(requester, "write_back", line)
            bench.expect_state(requester, line, (I,))
            if handshakes(bench, home, "req_out", WRITE_BACK) != presented + 1:
                bench.fail(f"WriteBack of line {line:#x} from socket {requester}: no CA-B WriteBack reached home {home}")
            if world.homes[home].memory.get(line) != value:
                bench.fail(f"WriteBack of line {line:#x} from socket {requester}: home {home} memory lacks the stored value")
            again = await bench.operate(requester, "read_shared", line)
            if again.data.get(line) != value:
                bench.fail(f"socket {requester} rereads line {line:#x} without its written-back value")
            core = await bench.operate(home, "read_unique", line)
            if core.data.get(line) != value:
                bench.fail(f"home core of socket {home} reads line {line:#x} without the written-back value")
            bench.expect_state(requester, line, (I,))
        bench.check(f"socket {requester} to every home")
    await finish(bench, "test_read_write_every_home")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_idle_reads_all_at_once(dut):
    bench = await new_bench(dut, lines_per_home=16)
    world = bench.world
    lines = []
    for requester in SOCKETS:
        for home in others(requester):
            for offset in (0, 1):
                line = pair_line(world, requester, home, offset)
                world.agent(requester, line).operate("read_shared" if offset == 0 else "read_unique", line)
                lines.append((requester, home, line, S if offset == 0 else E))
    bench.info(f"{len(lines)} reads in flight at once from every socket to every other home")
    await bench.wait_until(world.idle, 4000, "every read to complete")
    for requester, home, line, state in lines:
        bench.expect_state(requester, line, (state,))
        if world.agent(requester, line).data.get(line) != world.homes[home].memory[line]:
            bench.fail(f"socket {requester} read line {line:#x}: data differs from the golden memory of home {home}")
    await finish(bench, "test_idle_reads_all_at_once")


# Latency
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_idle_latency(dut):
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0, lines_per_home=16)
    world = bench.world
    await bench.wait_filter_cleared()
    figures = {"request to PHY": [], "home REQ flit to die": [], "home CompData to PHY": [], "CompData flit to die": []}
    misses = []
    for requester in SOCKETS:
        for home in others(requester):
            line = pair_line(world, requester, home, 2)
            address = line << LINE_SHIFT
            out_watch = bench.watch[(requester, home)]
            back_watch = bench.watch[(home, requester)]
            start_probe(bench)
            await bench.operate(requester, "read_shared", line)
            await bench.cycles(4 * bench.half_delay + 20)
            bench.probing = False

            request = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].addr == address)
            sent = first(out_watch.tx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED and h[1].addr == address)
            arrived = first(out_watch.rx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED and h[1].addr == address)
            presented = first(bench.events, lambda e: e[1] == home and e[2] == "req_out_valid" and e[3]["addr"] == address)
            cab = first(bench.events, lambda e: e[1] == home and e[2] == "req_out" and e[3].addr == address)
            home_data = first(bench.events, lambda e: e[1] == home and e[2] == "dat_in" and e[3].op == COMP_DATA
                              and cab is not None and e[3].txnid == cab[3].txnid)
            found = (request, sent, arrived, presented, cab, home_data)
            if None in found:
                bench.fail(f"socket {requester} to home {home}: missing events {[x is None for x in found]}")
                continue
            tracker = sent[1].txnid
            data_sent = first(back_watch.tx_headers, lambda h: h[1].opcode == fl.OP_COMP_DATA and h[1].txnid == tracker,
                              after=home_data[0])
            data_arrived = first(back_watch.rx_messages, lambda m: m[1].opcode == fl.OP_COMP_DATA
                                 and fl.Header.decode(m[1].hdr).txnid == tracker)
            delivered = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_out_valid"
                              and e[3]["opcode"] == COMP_DATA and e[3]["txnid"] == request[3].txnid)
            if None in (data_sent, data_arrived, delivered):
                bench.fail(f"socket {requester} to home {home}: missing CompData events")
                continue
            measured = {
                "request to PHY": (request[0], sent[0]),
                "home REQ flit to die": (arrived[0], presented[0]),
                "home CompData to PHY": (home_data[0], data_sent[0]),
                "CompData flit to die": (data_arrived[0], delivered[0]),
            }
            for name, (begin, end) in measured.items():
                figures[name].append(end - begin)
            begin, end = measured["home REQ flit to die"]
            if end - begin > HOME_SIDE_BOUND_4S:
                misses.append(f"home side, ReadShared of line {line:#x} from socket {requester} at home {home} link "
                              f"{link_of(home, requester)}: flit edge {begin}, die REQ valid edge {end}, "
                              f"{end - begin} edges, bound {HOME_SIDE_BOUND_4S}")
            bench.info(f"socket {requester} to home {home}: " + ", ".join(f"{k} {e - b}" for k, (b, e) in measured.items()))
    for name, values in figures.items():
        bound = f"bound {HOME_SIDE_BOUND_4S} in 4S" if name == "home REQ flit to die" else "2S bound 6, none stated for 4S"
        bench.info(f"{name}: {values} edges, worst {max(values) if values else None} ({bound})")
    if len(figures["home REQ flit to die"]) != 12:
        bench.fail(f"home-side path measured on {len(figures['home REQ flit to die'])} of 12 requester and home pairs")
    await finish(bench, "test_idle_latency")
    for miss in misses:
        bench.fail(miss)
    bench.check("test_idle_latency home-side bound")


# REQ credit split
async def advertised_req(bench, settle=None):
    """REQ credits each receiver has returned on each link direction since the links came up."""
    await bench.cycles(settle or 4 * bench.half_delay + 80)
    return {(watch.sender, watch.receiver): watch.credit_in[fl.REQ] - watch.used[fl.REQ] for watch in bench.watches}


def check_split(bench, held, splits, what):
    for (sender, receiver), count in sorted(held.items()):
        expected = splits[receiver][link_of(receiver, sender)]
        if count != expected:
            bench.fail(f"{what}: socket {sender} holds {count} REQ credits for its link {link_of(sender, receiver)} to "
                       f"socket {receiver}, whose link {link_of(receiver, sender)} field is {expected}")


async def burst(bench, requester, home, count, base):
    """count ReadShared from requester to home at once; the link watch fails any REQ sent without a credit."""
    world = bench.world
    lines = [world.lines[home][base + k] for k in range(count)]
    for line in lines:
        world.agent(requester, line).operate("read_shared", line)
    watch = bench.watch[(requester, home)]
    sent = watch.used[fl.REQ]
    await bench.wait_until(world.idle, 6000, f"{count} reads from socket {requester} to home {home}")
    if watch.used[fl.REQ] - sent != count:
        bench.fail(f"{count} reads from socket {requester} to home {home} sent {watch.used[fl.REQ] - sent} REQ messages")
    for line in lines:
        if world.agent(requester, line).data.get(line) != world.homes[home].memory[line]:
            bench.fail(f"burst read of line {line:#x} by socket {requester}: data differs from home {home} memory")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_credit_split_default(dut):
    bench = Bench4(dut, 4)
    await bench.start()
    await bench.system_reset(seed=3, world_options={"lines_per_home": 200})
    for socket in SOCKETS:
        value = await bench.apb[socket].read(CSR["CSR_REQ_CREDIT_SPLIT"])
        bench.info(f"socket {socket} REQ_CREDIT_SPLIT after reset {value:#010x}")
        if value != SPLIT_RESET:
            bench.fail(f"socket {socket} REQ_CREDIT_SPLIT reads {value:#010x} after reset, {SPLIT_RESET:#010x} expected")
    if DEFAULT_SPLIT != (43, 43, 42) or split_word(DEFAULT_SPLIT) != SPLIT_RESET:
        bench.fail(f"the include file's 4S split {DEFAULT_SPLIT} is not the specified 43, 43, 42")
    await bench.program_both()
    await bench.wait_link_up()
    held = await advertised_req(bench)
    bench.info("REQ credits advertised per direction: " + ", ".join(f"{s}->{r} {n}" for (s, r), n in sorted(held.items())))
    check_split(bench, held, bench.split, "default split")
    bench.check("default split")

    # A burst larger than the link's REQ credits must wait for returns, never exceed them
    for requester, home in ((1, 0), (0, 3), (3, 2)):
        count = bench.split[home][link_of(home, requester)] + 20
        bench.info(f"socket {requester} issues {count} ReadShared to home {home}, whose link "
                   f"{link_of(home, requester)} advertises {bench.split[home][link_of(home, requester)]}")
        await burst(bench, requester, home, count, 0 if requester != 3 else 100)
    await finish(bench, "test_credit_split_default")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_credit_split_register(dut):
    bench = Bench4(dut, 4)
    await bench.start()
    await bench.system_reset(seed=5, world_options={"lines_per_home": 200})
    apb = bench.apb[2]
    offset = CSR["CSR_REQ_CREDIT_SPLIT"]
    bench.info("socket 2: REQ_CREDIT_SPLIT writes that the specification refuses")
    await apb.write(offset, split_word((60, 40, 29)), expect_error=True)
    value = await apb.read(offset)
    if value != SPLIT_RESET:
        bench.fail(f"REQ_CREDIT_SPLIT reads {value:#010x} after a refused write of 129 credits, {SPLIT_RESET:#010x} expected")
    await apb.write(offset, split_word((128, 0, 0)) | 0xFF00_0000)
    value = await apb.read(offset)
    if value != split_word((128, 0, 0)):
        bench.fail(f"REQ_CREDIT_SPLIT reads {value:#010x} after writing 128, 0, 0 with undefined bits set")

    splits = {0: (10, 60, 58), 1: (7, 100, 21), 2: (64, 1, 63), 3: (30, 30, 30)}
    bench.info(f"programming splits {splits} before LINK_CTRL")
    await bench.program_both(splits)
    for socket, split in splits.items():
        value = await bench.apb[socket].read(offset)
        if value != split_word(split):
            bench.fail(f"socket {socket} REQ_CREDIT_SPLIT reads {value:#010x}, {split_word(split):#010x} written")
    await bench.wait_link_up()
    bench.info("socket 2: a write with LINK_CTRL set is refused")
    await apb.write(offset, split_word((43, 43, 42)), expect_error=True)
    value = await apb.read(offset)
    if value != split_word(splits[2]):
        bench.fail(f"socket 2 REQ_CREDIT_SPLIT reads {value:#010x} after a refused write with links enabled")
    held = await advertised_req(bench)
    bench.info("REQ credits advertised per direction: " + ", ".join(f"{s}->{r} {n}" for (s, r), n in sorted(held.items())))
    check_split(bench, held, bench.split, "programmed split")
    bench.check("programmed split")

    # Socket 1 advertises 7 on link 0 (to socket 0) and socket 2 only 1 on its link 1 (to socket 1)
    for requester, home in ((0, 1), (1, 2), (3, 0)):
        count = bench.split[home][link_of(home, requester)] + 12
        bench.info(f"socket {requester} issues {count} ReadShared to home {home}, whose link "
                   f"{link_of(home, requester)} advertises {bench.split[home][link_of(home, requester)]}")
        await burst(bench, requester, home, count, 4 * requester)
    await finish(bench, "test_credit_split_register")


# Per-home sequential reads
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_seq_read_per_home(dut):
    window = int(os.environ.get("MCB_WINDOW", "10000"))
    warmup = 1000
    count = warmup + window + 1000
    requester, home = 1, 0
    lines = {home: [home_line(home, k) for k in range(count)]}
    bench = await new_bench(dut, half_delay=50, stall=0.0, gap=0.0, home_latency=40, lines=lines)
    world = bench.world
    bench.watchdog = 6000
    agent = world.agent(requester, lines[home][0])
    driver = world.env.drivers[(requester, "req_in")]
    local = world.homes[home]

    # Calibrate the home so that its CompData is offered exactly 40 edges after the CA-B request transfer
    for attempt in range(3):
        start_probe(bench)
        line = lines[home][count - 1 - attempt]
        await bench.operate(requester, "read_shared", line)
        await bench.cycles(8)
        bench.probing = False
        request = first(bench.events, lambda e: e[1] == home and e[2] == "req_out")
        answer = first(bench.events, lambda e: e[1] == home and e[2] == "dat_in" and e[3].op == COMP_DATA)
        delay = answer[0] - request[0]
        bench.info(f"home answers {delay} edges after the CA-B request (latency setting {local.latency})")
        if delay == 40:
            break
        local.latency += 40 - delay
    else:
        bench.fail(f"could not set the home's answer to 40 edges after the request, last {delay}")
    await bench.cycles(300)
    credits = bench.split[home][link_of(home, requester)]
    bench.info(f"socket {requester} streams ReadShared over {count} lines homed on socket {home}, L = 100, 40-cycle home, "
               f"window {window} edges, {credits} REQ credits on the home's link {link_of(home, requester)}")
    received = lambda: handshakes(bench, requester, "dat_out", COMP_DATA)  # noqa: E731
    issued = 0
    start = bench.edge_now()
    marks = {}
    while bench.edge_now() < start + warmup + window:
        while issued < count - 3 and len(driver.queue) < 2:
            agent.request(READ_SHARED, lines[home][issued])
            issued += 1
        now = bench.edge_now() - start
        if now >= warmup and "begin" not in marks:
            marks["begin"] = (bench.edge_now(), received())
        if now % 1000 == 0:
            bench.info(f"{now} edges of traffic, {received()} lines received")
        await RisingEdge(bench.clk)
        bench.check("sequential reads")
    marks["end"] = (bench.edge_now(), received())
    edges = marks["end"][0] - marks["begin"][0]
    beats = marks["end"][1] - marks["begin"][1]
    rate = beats / edges
    # One home's REQ credits bound its rate: at most `credits` reads per proxy round trip
    bench.info(f"4S per-home sequential ReadShared: {beats} CompData beats in {edges} edges = {rate:.4f} lines per cycle "
               f"with {credits} REQ credits (the specification expects about 0.28, no target in 4S)")
    if beats == 0:
        bench.fail("no CompData reached the requester in the measuring window")
    if rate > 0.8:
        bench.fail(f"rate {rate:.4f} exceeds the 0.8 lines per cycle that five slots per line allow")
    await finish(bench, "test_seq_read_per_home")


TEST_NAMES = [
    "test_read_write_every_home",
    "test_idle_reads_all_at_once",
    "test_idle_latency",
    "test_credit_split_default",
    "test_credit_split_register",
    "test_seq_read_per_home",
]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s = bridge_4s_cases(
    __name__,
    TEST_NAMES,
    known_failures={
        "test_idle_latency": KnownFailure(
            "a 4S read is presented from the decision on a filter lookup loaded into the proxy's filter request "
            "register at accept, and the filter answers two edges after its handshake, so the home side takes 9 "
            "edges against the bound of 8",
            r"ERROR .* home side, ReadShared of line 0xc0002 from socket 0 at home 1 link 0: flit edge 1046, die REQ "
            r"valid edge 1055, 9 edges, bound 8$"),
    },
)
