# Two-socket full-rate targets

import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import finish, first, new_bench, peer, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP_ACK, COMP_DATA, LINE_SHIFT, READ_SHARED, READ_UNIQUE, SNP_RESP, SNP_SHARED, SNP_UNIQUE  # noqa: E402

WAIT_BOUND = 16
SNOOP_MISS_BOUND = 4
SNOOP_OPCODES = (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE, fl.OP_SNP_BACK_INV)


def last_before(items, before):
    """The last (edge, item) of a list in edge order at or before edge `before`."""
    found = None
    for item in items or ():
        if item[0] > before:
            break
        found = item
    return found


def first_after(items, after):
    for item in items or ():
        if item[0] >= after:
            return item
    return None


class WaitMeter:
    """Start and PHY edges of every SNP and RSP message each bridge sends, from die events and link headers."""

    def __init__(self, bench):
        self.bench = bench

    def index(self):
        bench = self.bench
        die = defaultdict(list)
        for stamp, socket, channel, msg in bench.events:
            if not hasattr(msg, "op"):
                continue
            if channel in ("req_in", "snp_out", "snp_in"):
                die[(socket, channel, msg.line)].append((stamp, msg))
            else:
                die[(socket, channel, msg.op, msg.txnid)].append((stamp, msg))
        links = defaultdict(list)
        for watch in bench.watches:
            for way, headers in (("tx", watch.tx_headers), ("rx", watch.rx_headers)):
                for stamp, header in headers:
                    tag = {fl.REQ: "REQ", fl.SNP: "SNP"}.get(header.cls, header.opcode)
                    ident = header.dbid if header.opcode == fl.OP_COMP_DATA else header.txnid
                    links[(watch.sender, way, tag, ident)].append((stamp, header))
        self.die_events = die
        self.link_events = links

    def start_of(self, sender, stamp, header):
        """Die handshake that made the message available, or None when the chain is not found."""
        receiver = peer(sender)
        die = self.die_events
        links = self.link_events
        if header.opcode == fl.OP_COMP_ACK:
            data = last_before(links[(receiver, "rx", fl.OP_COMP_DATA, header.txnid)], stamp)
            request = data and last_before(links[(sender, "tx", "REQ", data[1].txnid)], data[0])
            die_request = request and last_before(die[(sender, "req_in", request[1].addr >> LINE_SHIFT)], request[0])
            die_data = die_request and first_after(die[(sender, "dat_out", COMP_DATA, die_request[1].txnid)], die_request[0])
            ack = die_data and first_after(die[(sender, "rsp_in", COMP_ACK, die_data[1].dbid)], die_data[0])
            return ack and ack[0]
        if header.opcode == fl.OP_SNP_RESP:
            snoop = last_before(links[(receiver, "tx", "SNP", header.txnid)], stamp)
            die_snoop = snoop and first_after(die[(sender, "snp_out", snoop[1].addr >> LINE_SHIFT)], snoop[0])
            answer = die_snoop and first_after(die[(sender, "rsp_in", SNP_RESP, die_snoop[1].txnid)], die_snoop[0])
            return answer and answer[0]
        if header.cls == fl.SNP:
            local = last_before(die[(sender, "snp_in", header.addr >> LINE_SHIFT)], stamp)
            return local and local[0]
        return None

    def collect(self):
        """Return {kind: [(start, end)]} for every SNP and RSP header sent, and the unmatched count."""
        self.index()
        found = defaultdict(list)
        unmatched = 0
        for sender in SOCKETS:
            for stamp, header in self.bench.watches[sender].tx_headers:
                if header.cls not in (fl.SNP, fl.RSP):
                    continue
                kind = {fl.OP_COMP_ACK: "CompAck", fl.OP_SNP_RESP: "SnpResp", fl.OP_COMP: "Comp"}.get(header.opcode, "SNP")
                start = self.start_of(sender, stamp, header)
                if start is None:
                    unmatched += 1
                    continue
                found[kind].append((start, stamp))
        return found, unmatched


def miss_latencies(bench, home, lines, blocked=None):
    """Edges from each local snoop transfer of lines to its SnpResp valid.

    When blocked is a list, each late answer adds the edges in which die_rsp_out
    was valid with another message between the transfer and the answer.
    """
    transfers = {}
    answers = {}
    others = {}
    for stamp, socket, channel, msg in bench.events:
        if socket != home:
            continue
        if channel == "snp_in" and msg.line not in transfers:
            transfers[msg.line] = (stamp, msg.txnid)
        elif channel == "rsp_out_valid":
            others[stamp] = (msg["opcode"], msg["txnid"])
            if msg["opcode"] == SNP_RESP:
                answers.setdefault(msg["txnid"], []).append(stamp)
    figures = []
    for line in lines:
        transfer = transfers.get(line)
        valid = transfer and next((stamp for stamp in answers.get(transfer[1], []) if stamp >= transfer[0]), None)
        latency = valid - transfer[0] if valid is not None else None
        figures.append((line, latency))
        if blocked is not None and latency is not None and latency > SNOOP_MISS_BOUND:
            blocked.append(sum(1 for stamp in range(transfer[0], valid) if stamp in others
                               and others[stamp] != (SNP_RESP, transfer[1])))
    return figures


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_full_rate(dut):
    half_delay = 8
    window = int(os.environ.get("MCB_WINDOW", "2500"))
    count = 3200
    lines = {home: [home_line(home, k) for k in range(count)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=half_delay, stall=0.0, gap=0.0, home_latency=20, lines=lines)
    world = bench.world
    bench.watchdog = 3000
    rng = random.Random(61)
    await bench.wait_filter_cleared()
    for socket in SOCKETS:
        world.dies[socket].agents[0].clean_without_data = True
    bench.probing = True
    meter = WaitMeter(bench)
    used = {home: 0 for home in SOCKETS}

    def next_line(home):
        line = lines[home][used[home]]
        used[home] += 1
        return line

    bench.info("idle baseline: one read, one snoop hit and one snoop answer each way")
    baseline = defaultdict(list)
    for requester in SOCKETS:
        home = peer(requester)
        start_probe(bench)
        line = next_line(home)
        await bench.operate(requester, "read_shared", line)
        await bench.operate(home, "read_unique", line)
        await bench.operate(home, "evict", line)
        await bench.cycles(4 * half_delay + 20)
        found, _ = meter.collect()
        for kind, pairs in found.items():
            baseline[kind] += [end - start for start, end in pairs]
    idle = {kind: min(values) for kind, values in baseline.items()}
    bench.info(f"idle path from die handshake to PHY slot: {idle} edges")
    for kind in ("CompAck", "SNP", "SnpResp"):
        if kind not in idle:
            bench.fail(f"idle baseline: no {kind} message was matched to its die handshake")
    bench.check("idle baseline")

    bench.info(f"full rate: both dies stream ReadShared to the peer for {window} edges, home cores snoop held lines, "
               f"and filter misses go to sets under update")
    start_probe(bench)
    held = {home: [] for home in SOCKETS}
    misses = {home: [] for home in SOCKETS}
    seen_requests = {home: 0 for home in SOCKETS}
    credit_gaps = defaultdict(int)
    begin = bench.edge_now()
    while bench.edge_now() < begin + window:
        for requester in SOCKETS:
            home = peer(requester)
            agent = world.dies[requester].agents[0]
            driver = world.env.drivers[(requester, "req_in")]
            while len(driver.queue) < 2 and used[home] < count - 100:
                line = next_line(home)
                agent.request(READ_SHARED, line)
                held[home].append(line)
            # Snoop a line the peer holds, now and then
            core = world.dies[home].agents[0]
            if rng.random() < 0.03 and len(held[home]) > 40:
                line = held[home].pop(rng.randrange(len(held[home]) - 20))
                if not core.busy(line) and agent.state.get(line) and not agent.busy(line):
                    core.operate("read_unique", line)
            # Miss into the set of the newest remote request at this home
            arrivals = [h for h in bench.watches[requester].rx_headers[seen_requests[home]:] if h[1].opcode == fl.OP_READ_SHARED]
            seen_requests[home] = len(bench.watches[requester].rx_headers)
            if arrivals and rng.random() < 0.25:
                alias = (arrivals[-1][1].addr >> LINE_SHIFT) + FILTER_SETS * rng.randrange(1, 30)
                misses[home].append(alias)
                world.homes[home]._snoop_cab(alias, SNP_SHARED, lambda: None)
        for watch in bench.watches:
            for cls in (fl.SNP, fl.RSP):
                if watch.credit_in[cls] - watch.used[cls] <= 0:
                    credit_gaps[(watch.sender, fl.CLASS_NAMES[cls])] += 1
        if (bench.edge_now() - begin) % 500 == 0:
            bench.info(f"{bench.edge_now() - begin} edges of load, {world.completed()} requests completed")
        await RisingEdge(bench.clk)
        bench.check("full-rate traffic")
    end = bench.edge_now()
    rates = {f"{w.sender}->{w.receiver}": w.total["slots"] for w in bench.watches}
    bench.info("load ends; draining")
    await bench.wait_until(lambda: world.idle(), 6000, "load to drain")
    await bench.cycles(4 * half_delay + 40)

    found, unmatched = meter.collect()
    worst = {}
    for kind, pairs in found.items():
        base = idle.get(kind, idle.get("SNP"))
        loaded = [(end_edge - start, start) for start, end_edge in pairs if begin <= start <= end]
        if not loaded:
            continue
        latency, at = max(loaded)
        worst[kind] = (latency, latency - base, len(loaded))
        bench.info(f"{kind}: {len(loaded)} messages in the window, worst die-to-PHY {latency} edges (start edge {at}), "
                   f"idle {base}, worst wait {latency - base} (bound {WAIT_BOUND})")
        over = [(start, e - start - base) for e, start in ((e, s) for s, e in pairs) if begin <= start <= end and e - start - base > WAIT_BOUND]
        if over:
            bench.fail(f"{kind}: {len(over)} messages waited over {WAIT_BOUND} edges in the transmitter, first at start edge "
                       f"{over[0][0]} with {over[0][1]} edges")
    for kind in ("CompAck", "SNP"):
        if kind not in worst:
            bench.fail(f"full rate: no {kind} message was measured under load")
    bench.info(f"{unmatched} SNP and RSP messages not matched to a die handshake (Comp, and answers after a link retry)")
    for home in SOCKETS:
        blocked = []
        figures = miss_latencies(bench, home, misses[home], blocked)
        late = [(hex(line), latency) for line, latency in figures if latency is None or latency > SNOOP_MISS_BOUND]
        measured = [latency for _, latency in figures if latency is not None]
        bench.info(f"home {home}: {len(figures)} filter-miss snoops into sets under allocation, worst "
                   f"{max(measured) if measured else None} edges (bound {SNOOP_MISS_BOUND}); {len(late)} late, "
                   f"{sum(1 for count in blocked if count)} of them with die_rsp_out valid for another message "
                   f"before the answer")
        if not figures:
            bench.fail(f"home {home}: no filter-miss snoop was sent under load")
        if late:
            bench.fail(f"home {home}: {len(late)} filter-miss snoops not answered within {SNOOP_MISS_BOUND} edges, first {late[:3]}")
    span = end - begin
    bench.info(f"link slots used per cycle over the load: "
               + ", ".join(f"{name} {slots / span:.2f} of 4" for name, slots in rates.items())
               + f"; SNP or RSP credit at zero in {dict(credit_gaps)} edges")
    bench.probing = False
    await finish(bench, "test_full_rate")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_snoop_miss_during_update(dut):
    half_delay = 8
    lines = {home: [home_line(home, 0x600 + trial) for trial in range(3)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=half_delay, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    await bench.wait_filter_cleared()
    bench.probing = True
    worst = 0
    for requester in SOCKETS:
        home = peer(requester)
        for trial in range(3):
            line = home_line(home, 0x600 + trial)
            aliases = [line + FILTER_SETS * (k + 1) for k in range(16)]
            label = f"misses into the set of line {line:#x}, requester {requester}"
            start_probe(bench)
            agent = world.agent(requester, line)
            agent.request(READ_UNIQUE if trial == 1 else READ_SHARED, line)
            await bench.wait_until(lambda: first(bench.watches[requester].tx_headers, lambda h: h[1].cls == fl.REQ), 200,
                                   f"{label}: request on the link")
            sent = first(bench.watches[requester].tx_headers, lambda h: h[1].cls == fl.REQ)
            wait = sent[0] + half_delay - 4 - bench.edge_now()
            if wait > 0:
                await bench.cycles(wait)
            for alias in aliases:
                world.homes[home]._snoop_cab(alias, SNP_SHARED if alias % 2 else SNP_UNIQUE, lambda: None)
            await bench.wait_until(lambda: world.idle(), 2000, f"{label}: request and snoops to complete")
            await bench.cycles(8)
            arrived = first(bench.watches[requester].rx_headers, lambda h: h[1].cls == fl.REQ)
            presented = first(bench.events, lambda e: e[1] == home and e[2] == "req_out")
            figures = miss_latencies(bench, home, aliases)
            transfers = [first(bench.events, lambda e: e[1] == home and e[2] == "snp_in" and e[3].line == alias) for alias in aliases]
            offsets = [t[0] - arrived[0] if t and arrived else None for t in transfers]
            bench.info(f"{label}: request at the home PHY edge {arrived and arrived[0]}, CA-B request edge "
                       f"{presented and presented[0]}; snoop transfer offsets {offsets}; latencies {[l for _, l in figures]}")
            for alias, latency in figures:
                if latency is None or latency > SNOOP_MISS_BOUND:
                    bench.fail(f"{label}: filter-miss snoop of {alias:#x} answered after {latency} edges, bound {SNOOP_MISS_BOUND}")
                else:
                    worst = max(worst, latency)
            await bench.operate(requester, "evict", line)
    bench.probing = False
    bench.info(f"filter-miss snoops into sets under update: worst {worst} edges (bound {SNOOP_MISS_BOUND})")
    await finish(bench, "test_snoop_miss_during_update")


TESTS = ["test_full_rate", "test_snoop_miss_during_update"]


# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_fullrate = bridge_2s_cases(
    __name__,
    TESTS,
)
