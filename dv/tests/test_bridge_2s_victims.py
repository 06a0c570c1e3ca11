# Two-socket victim ways, victim WriteBacks and snoops held behind them

import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import KnownFailure, bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, finish, first, handshakes, home_snoop_answer, link_headers,  # noqa: E402
                            modify, new_bench, peer, start_probe)
from test_bridge_2s_release import SNOOP_RELEASE_BOUND  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, SOCKETS, home_line, set_lines  # noqa: E402
from tlm.coverage import CoverProbe, find_scope  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP, LINE_SHIFT, SNP_RESP, SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, WRITE_BACK, I, M, S  # noqa: E402
from tlm.stress import TransactionAges, random_traffic, request_bound  # noqa: E402

ROUNDS = 20
WAKES = ("busy_wake_due", "take_wake_due")
# A checker input that every local snoop drives, to show the probe reads live values
ALIVE = "se_snp_in_valid"
TAKE_COUNT = "take_count_q"
TAKES = 12


def wake_probe(bench):
    """Count the snoop engines' back-invalidation and take-queue wake-ups, as their checkers see them."""
    scopes = {socket: find_scope(getattr(bench.dut, f"u_socket{socket}"), WAKES) for socket in SOCKETS}
    missing = [socket for socket, scope in scopes.items() if scope is None]
    if missing:
        bench.fail(f"no snoop engine checker with {WAKES} found below sockets {missing}, so the wake-ups cannot be counted")
        bench.check("wake-up probe")
    probe = CoverProbe(bench.clk, scopes, WAKES + (ALIVE, TAKE_COUNT))
    probe.start(bench.edge_now)
    return probe


def backinvs(bench, home, after=0):
    return [(stamp, header.addr >> LINE_SHIFT, header) for stamp, header in link_headers(bench, home, (fl.OP_SNP_BACK_INV,))
            if stamp >= after]


# Victim ways taken again
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_victim_ways_reused(dut):
    """Every newcomer to a full set takes a victim's way and is tracked there.

    A set is filled with 16 lines and then read ROUNDS more times, each read displacing one
    line, which needs a way that is neither busy nor reserved every time. After each
    newcomer is granted, the local home snoops it shared, and the filter must still name its holder.
    """
    count = 16 + ROUNDS
    lines = {home: set_lines(home, 0x1A9, count) for home in SOCKETS}
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        members = lines[home]
        label = f"set {members[0] % FILTER_SETS:#x} of home {home}, socket {requester}"
        bench.info(f"{label}: fill the set with 16 shared lines")
        for line in members[:16]:
            await bench.operate(requester, "read_shared", line)
        start_probe(bench)
        for round_index, newcomer in enumerate(members[16:]):
            start = bench.edge_now()
            await bench.operate(requester, "read_shared", newcomer, limit=2000)
            bench.expect_state(requester, newcomer, (S,))
            sent = backinvs(bench, home, start)
            if len(sent) != 1:
                bench.fail(f"{label}: newcomer {round_index} ({newcomer:#x}) expected one SnpBackInv, saw {len(sent)}")
            bench.info(f"{label}: newcomer {round_index} {newcomer:#x} granted S after {bench.edge_now() - start} edges, "
                       f"victim {[hex(line) for _, line, _ in sent]}")

            # Snoop the newcomer from the local home: the filter must name its holder, which keeps S
            answered = []
            snooped = len(link_headers(bench, home, (fl.OP_SNP_SHARED,), newcomer << LINE_SHIFT))
            world.homes[home]._snoop_cab(newcomer, SNP_SHARED, lambda: answered.append(bench.edge_now()))
            await bench.wait_until(lambda: answered and world.idle(), 2000, f"{label}: snoop of newcomer {newcomer:#x}")
            if len(link_headers(bench, home, (fl.OP_SNP_SHARED,), newcomer << LINE_SHIFT)) != snooped + 1:
                bench.fail(f"{label}: the local-home SnpShared of newcomer {newcomer:#x}, held in S by socket {requester}, "
                           f"was not sent to that socket")
            bench.expect_state(requester, newcomer, (S,))
            bench.check(f"{label}: newcomer {round_index}")
        for line in members:
            if world.agent(requester, line).state.get(line, I) != I:
                await bench.operate(requester, "evict", line)
    bench.probing = False
    await finish(bench, "test_victim_ways_reused")


# Local snoop held by a back-invalidation with a dirty victim
async def snoop_behind_victim_writeback(bench, requester, members, unoffered=False):
    """A local-home snoop of a dirty victim arrives while the victim's CA-B WriteBack waits for its Comp.

    The back-invalidation snoop has already left the snoop table, and the snoop is released when
    the local home's Comp for the victim's WriteBack ends the back-invalidation. With unoffered the
    home die holds die_req_out_ready low from before the read, so the victim's WriteBack is still
    queued behind the read's CA-B request, not yet offered, when the snoop arrives, and the snoop
    can only be held by the back-invalidation itself.
    """
    world = bench.world
    home = peer(requester)
    label = f"snoop behind {'an unoffered' if unoffered else 'a presented'} victim WriteBack, home {home}, socket {requester}"
    values = {}
    bench.info(f"{label}: socket {requester} modifies the 16 lines of set {members[0] % FILTER_SETS:#x}")
    for line in members[:16]:
        _, values[line] = await modify(bench, requester, line)
    start_probe(bench)
    latency = world.homes[home].latency
    world.homes[home].latency = 200
    newcomer = members[16]
    bench.info(f"{label}: read {newcomer:#x}, the 17th line, with a home that answers 200 edges after each request")
    requests = world.env.monitors[(home, "req_out")]
    victim_writeback = lambda: first(bench.events, lambda e: e[1] == home and e[2] == "req_out" and e[3].op == WRITE_BACK)  # noqa: E731
    answered = []
    if unoffered:
        requests.stall = 1.0
        world.agent(requester, newcomer).operate("read_shared", newcomer)
        await bench.wait_until(lambda: backinvs(bench, home), 2000, f"{label}: SnpBackInv")
        backinv = backinvs(bench, home)[0][2]
        victim = backinv.addr >> LINE_SHIFT
        await bench.wait_until(lambda: first(bench.watches[requester].rx_headers, lambda h: h[1].txnid == backinv.txnid
                                             and h[1].opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)),
                               2000, f"{label}: the SnpBackInv answer at the home")
        await bench.cycles(12)
        bench.info(f"{label}: victim {victim:#x} answered with die_req_out stalled; the local home snoops it")
        world.homes[home]._snoop_cab(victim, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
        await bench.cycles(4 * bench.half_delay + 40)
        offered = first(bench.events, lambda e: e[1] == home and e[2] == "req_out_valid" and e[3]["opcode"] == WRITE_BACK)
        if answered or offered:
            bench.fail(f"{label}: setup failed, snoop answered {answered} or victim WriteBack offered at edge "
                       f"{offered and offered[0]} while die_req_out was stalled")
        requests.stall = 0.0
        await bench.wait_until(victim_writeback, 2000, f"{label}: CA-B WriteBack of the victim")
        taken = victim_writeback()
    else:
        world.agent(requester, newcomer).operate("read_shared", newcomer)
        await bench.wait_until(victim_writeback, 2000, f"{label}: CA-B WriteBack of the victim")
        taken = victim_writeback()
        victim = taken[3].line
        bench.info(f"{label}: CA-B WriteBack of victim {victim:#x} taken at edge {taken[0]}; the local home snoops it")
        world.homes[home]._snoop_cab(victim, SNP_UNIQUE, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: answered and world.idle(), 3000, f"{label}: the snoop answer and the read")
    world.homes[home].latency = latency
    await bench.cycles(8)

    sent = backinvs(bench, home)
    reply = sent and first(bench.watches[requester].rx_headers, lambda h: h[1].opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)
                           and h[1].txnid == sent[0][2].txnid)
    comp = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_in" and e[3].op == COMP and e[3].txnid == taken[3].txnid)
    snoop, answer = home_snoop_answer(bench, home, victim)
    valid = snoop and first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out_valid", "dat_out_valid")
                            and e[3]["opcode"] in (SNP_RESP, SNP_RESP_DATA) and e[3]["txnid"] == snoop[3].txnid)
    bench.info(f"{label}: SnpBackInv {[(stamp, hex(line)) for stamp, line, _ in sent]}, its answer at the home edge "
               f"{reply and reply[0]}, CA-B WriteBack edge {taken[0]}, local snoop edge {snoop and snoop[0]}, local "
               f"home's Comp edge {comp and comp[0]}, answer offered edge {valid and valid[0]}")
    if len(sent) != 1 or sent[0][1] != victim or reply is None or reply[1].opcode != fl.OP_SNP_RESP_DATA:
        bench.fail(f"{label}: expected one SnpBackInv of victim {victim:#x} answered with dirty data, saw "
                   f"{[(hex(line), header.opcode) for _, line, header in sent]}, answer {reply and reply[1]}")
    if snoop is None or comp is None or snoop[0] >= comp[0] or (snoop[0] >= taken[0] if unoffered else snoop[0] <= taken[0]):
        bench.fail(f"{label}: setup did not place the local snoop {'before' if unoffered else 'after'} the victim's "
                   f"CA-B WriteBack and before its Comp")
    seen = answer[3] if answer else None
    if seen is None or seen.op != SNP_RESP or seen.state != I:
        bench.fail(f"{label}: expected SnpResp I for the back-invalidated victim, saw {seen}")
    if len(cab_writebacks_of(bench, home, victim)) != 1 or world.homes[home].memory.get(victim) != values[victim]:
        bench.fail(f"{label}: expected one CA-B WriteBack of the victim with its modified value")
    took = None
    if valid is not None and comp is not None:
        took = valid[0] - comp[0]
        if took <= 0:
            bench.fail(f"{label}: the snoop of victim {victim:#x} was answered at edge {valid[0]}, before the local "
                       f"home's Comp ended its back-invalidation at edge {comp[0]}")
        elif took > SNOOP_RELEASE_BOUND:
            bench.release_misses.append(f"{label}: answer offered {took} cycles after the local home's Comp, bound "
                                        f"{SNOOP_RELEASE_BOUND}")
    bench.info(f"{label}: release of the held snoop took {took} cycles (bound {SNOOP_RELEASE_BOUND})")
    for line in members:
        state = world.agent(requester, line).state.get(line, I)
        if state != I:
            await bench.operate(requester, "write_back" if state == M else "evict", line)
    return took


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_snoop_held_by_victim_writeback(dut):
    lines = {home: set_lines(home, 0x0E3, 17) + set_lines(home, 0x0E4, 17) for home in SOCKETS}
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0, lines=lines)
    probe = wake_probe(bench)
    bench.probing = True
    bench.release_misses = []
    figures = []
    for requester in SOCKETS:
        pool = lines[peer(requester)]
        figures.append(await snoop_behind_victim_writeback(bench, requester, pool[:17]))
        bench.check(f"snoop behind a presented victim WriteBack at home {peer(requester)}")
        figures.append(await snoop_behind_victim_writeback(bench, requester, pool[17:], unoffered=True))
        bench.check(f"snoop behind an unoffered victim WriteBack at home {peer(requester)}")
    bench.probing = False
    probe.stop()
    bench.info(f"wake-up cycles seen by the snoop engine checkers: {dict(probe.cycles)}, first at {probe.first}")
    for home in SOCKETS:
        if not probe.cycles[(home, ALIVE)]:
            bench.fail(f"home {home}: the probe never saw {ALIVE} high, so it cannot count wake-ups")
        # The checker tells which hold released the snoop: a back-invalidation end or a WriteBack Comp
        bench.info(f"home {home}: back-invalidation wake-ups {probe.cycles[(home, 'busy_wake_due')]} cycles")
    bench.info(f"release cycles from the local home's Comp to the held snoop's answer: {figures} "
               f"(bound {SNOOP_RELEASE_BOUND})")
    await finish(bench, "test_snoop_held_by_victim_writeback")
    for miss in bench.release_misses:
        bench.fail(miss)
    bench.check("test_snoop_held_by_victim_writeback")


# Local snoops taking unpresented WriteBacks
async def snoops_take_writebacks(bench, requester, lines, blocker, spares):
    """Local-home snoops of many lines whose WriteBacks wait unpresented behind open grants.

    Each line's link CompAck is held back in the PHY model, so the WriteBack that follows waits
    in its proxy entry with its sender still present. The local home then snoops every line back
    to back, and each snoop takes its WriteBack's data from the proxy, more takes than the take
    queue holds. Meanwhile the WriteData of another WriteBack (blocker), presented normally, is held
    at the home die with die_dat_out_ready low, so the proxy's line data path is occupied while the
    takes queue up.
    """
    world = bench.world
    home = peer(requester)
    label = f"{len(lines)} takes at home {home}, socket {requester}"
    back = FlitEditor(bench, requester)
    start_probe(bench)
    held, values = [], {}
    for line in lines:
        back.remove(lambda header: header.opcode == fl.OP_COMP_ACK, after=bench.edge_now())
        agent = await bench.operate(requester, "read_unique", line)
        await bench.wait_until(lambda: not back.pending(), 1000, f"{label}: the link CompAck of {line:#x} held at the PHY")
        held.append(back.watch.removed[-1].encode())
        await bench.operate(requester, "store", line)
        values[line] = agent.data[line]
        agent.operate("write_back", line)
    arrived = lambda: {header.addr >> LINE_SHIFT for _, header in bench.watches[requester].rx_headers  # noqa: E731
                       if header.opcode == fl.OP_WRITE_BACK}
    await bench.wait_until(lambda: set(lines) <= arrived(), 2000, f"{label}: every WriteBack at the home")
    await bench.cycles(20)
    if [e for e in bench.events if e[1] == home and e[2] == "req_out" and e[3].op == WRITE_BACK]:
        bench.fail(f"{label}: a WriteBack was presented while its sender's CompAck was outstanding")

    blocker_agent, blocker_value = await modify(bench, requester, blocker)
    data_out = world.env.monitors[(home, "dat_out")]
    data_out.stall = 1.0
    presented = handshakes(bench, home, "req_out", WRITE_BACK)
    blocker_agent.operate("write_back", blocker)
    await bench.wait_until(lambda: handshakes(bench, home, "req_out", WRITE_BACK) > presented, 1000,
                           f"{label}: the WriteBack of {blocker:#x} presented")
    bench.info(f"{label}: WriteData of {blocker:#x} held at the die; the local home snoops all {len(lines)} lines back to back")
    answered = {}
    for line in lines:
        world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda line=line: answered.setdefault(line, bench.edge_now()))
    await bench.cycles(len(lines) + 4 * bench.half_delay + 40)
    data_out.stall = 0.0
    await bench.wait_until(lambda: len(answered) == len(lines), 2000, f"{label}: every snoop answered")
    for header in held:
        back.inject(header, after=bench.edge_now())
    spare = iter(spares)
    while back.pending() or not world.idle():
        await bench.cycles(4 * bench.half_delay)
        if back.pending():
            line = next(spare)
            world.agent(requester, line).operate("read_shared", line)
    await bench.cycles(8)

    transfers, offers = [], []
    for line in lines:
        snoop, answer = home_snoop_answer(bench, home, line)
        valid = snoop and first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out_valid", "dat_out_valid")
                                and e[3]["opcode"] in (SNP_RESP, SNP_RESP_DATA) and e[3]["txnid"] == snoop[3].txnid)
        seen = answer[3] if answer else None
        if seen is None or seen.op != SNP_RESP_DATA or seen.state != I or not seen.dirty or seen.data != values[line]:
            bench.fail(f"{label}: line {line:#x}: expected SnpRespData I dirty with the WriteBack's data, saw {seen}")
        if snoop is not None and valid is not None:
            transfers.append(snoop[0])
            offers.append(valid[0])
    if link_headers(bench, home, (fl.OP_SNP_SHARED, fl.OP_SNP_UNIQUE)):
        bench.fail(f"{label}: socket {requester} was snooped although every WriteBack waited at the home")
    for line in lines:
        if cab_writebacks_of(bench, home, line):
            bench.fail(f"{label}: the WriteBack of {line:#x}, answered from the proxy, was presented to the local home")
    if world.homes[home].memory.get(blocker) != blocker_value:
        bench.fail(f"{label}: the home memory lacks the value written back for {blocker:#x}")
    comps = [e for e in bench.events if e[1] == requester and e[2] == "rsp_out" and e[3].op == COMP]
    if len(comps) != len(lines) + 1 or any(e[3].err or e[3].state != I for e in comps):
        bench.fail(f"{label}: expected {len(lines) + 1} Comp I without err for the WriteBacks, saw "
                   f"{[(e[3].state, e[3].err) for e in comps]}")
    latencies = [offer - transfer for transfer, offer in zip(transfers, offers)]
    gaps = [later - earlier for earlier, later in zip(sorted(offers), sorted(offers)[1:])]
    bench.info(f"{label}: snoops taken at edges {transfers}, answers offered at {offers}; transfer to answer "
               f"{latencies}, gaps between answers {gaps}")
    return latencies, gaps


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_snoop_take_queue_full(dut):
    lines = {home: [home_line(home, 0x610 + k) for k in range(TAKES + 8)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0, lines=lines)
    probe = wake_probe(bench)
    bench.probing = True
    figures = {}
    for requester in SOCKETS:
        pool = lines[peer(requester)]
        figures[peer(requester)] = await snoops_take_writebacks(bench, requester, pool[:TAKES], pool[TAKES], pool[TAKES + 1:])
        bench.check(f"takes at home {peer(requester)}")
    bench.probing = False
    probe.stop()
    bench.info(f"wake-up cycles seen by the snoop engine checkers: {dict(probe.cycles)}, first at {probe.first}, "
               f"peak values {dict(probe.peak)}")
    for home in SOCKETS:
        if not probe.cycles[(home, ALIVE)]:
            bench.fail(f"home {home}: the probe never saw {ALIVE} high, so it cannot count wake-ups")
    await finish(bench, "test_snoop_take_queue_full")
    for home, (latencies, gaps) in figures.items():
        # A take that finds no hold answers within the first snoop's time; a held one may add its
        # wake-up (3 cycles) and 2 cycles for every other woken snoop served ahead of it.
        unheld = latencies[0] if latencies else None
        bound = None if unheld is None else unheld + 3 + 2 * (TAKES - 1)
        worst_gap = max(gaps) if gaps else None
        bench.info(f"home {home}: first take answered {unheld} edges after its transfer; worst gap between answers "
                   f"{worst_gap} (bound {bound})")
        if worst_gap is not None and bound is not None and worst_gap > bound:
            bench.fail(f"home {home}: a snoop held for the take queue was answered {worst_gap} edges after the one "
                       f"before it, bound {bound}")
        bench.info(f"home {home}: take queue peak {probe.peak[(home, TAKE_COUNT)]}, take wake-ups "
                   f"{probe.cycles[(home, 'take_wake_due')]} cycles")
    bench.check("test_snoop_take_queue_full")


# Reads that need a victim among steady reads of the same set
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_crowded_set_steady_reads(dut):
    """Steady requests over 64 lines of one set, each finished within the die request bound under load.

    One socket keeps requests open on four times as many lines as the set has ways, so new reads of
    the set arrive while earlier allocations of the set need a victim. Every die ready input is
    high, so every request must finish within the die request bound of the interface
    specification, and a request whose allocation is answered RETRY at every try breaks it.
    """
    home, requester = 0, 1
    half_delay, home_latency = 8, 40
    bound = request_bound(2 * half_delay, home_latency)
    lines = {home: set_lines(home, 0x2B3, 64), requester: [home_line(requester, 0x10)]}
    bench = await new_bench(dut, half_delay=half_delay, stall=0.0, gap=0.0, home_latency=home_latency, lines=lines)
    world = bench.world
    agents = [agent for agent in world.dies[requester].agents if agent.lines]
    ages = TransactionAges(bench, bound)
    bench.info(f"socket {requester}: steady requests over 64 lines of set {0x2B3:#x} of home {home} for 6000 edges, "
               f"bound {bound} edges")
    await random_traffic(bench, agents, random.Random(1), 6000, 0.5, "crowded set")
    await bench.drain()
    ages.stop()
    bench.info(f"ages: {ages.report()}; {world.model.stats['remote_snoop.SnpBackInv']} back-invalidations")
    if not world.model.stats["remote_snoop.SnpBackInv"]:
        bench.fail("no back-invalidation reached the requester, so the set was never full")
    await finish(bench, "test_crowded_set_steady_reads")


TEST_NAMES = ["test_victim_ways_reused", "test_snoop_held_by_victim_writeback", "test_snoop_take_queue_full",
              "test_crowded_set_steady_reads"]

# Cases that fail on the design today, each with the failure it must end in
KNOWN_FAILURES = {
    "test_crowded_set_steady_reads": KnownFailure(
        "the stream keeps up to 64 requests open in one set of 16 ways, so allocations queue for ways and the set "
        "turns over about 16 of them in each round trip; socket 1's ReadUnique of line 0x4d2b3, accepted at edge 191 "
        "in the opening burst, is still open at the 1160-edge die request bound, within the specification's bound "
        "for an allocation answered RETRY, which adds a round trip for every 16 allocations of the set",
        r"^\s*3393\.25ns ERROR .* die request of socket 1 \(txnid 16, line 0x4d2b3, op 1\) open since edge 191, "
        r"longer than the 1160-edge transaction watchdog$"),
}

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_victims = bridge_2s_cases(__name__, TEST_NAMES, known_failures=KNOWN_FAILURES)
