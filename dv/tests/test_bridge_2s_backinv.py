# Two-socket back-invalidation races

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import (cab_writebacks_of, die_snoops_of, finish, first, home_snoop_answer,  # noqa: E402
                            link_headers, modify, new_bench, peer, start_probe)
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import FILTER_SETS, SOCKETS, Bench, home_line, set_lines  # noqa: E402
from test_bridge_2s_victims import wake_probe  # noqa: E402
from tlm.refmodel import (COMP_DATA, LINE_SHIFT, READ_UNIQUE, SNP_BACK_INV, SNP_RESP,  # noqa: E402
                          SNP_RESP_DATA, SNP_SHARED, SNP_UNIQUE, E, I, M)

SNOOP_MISS_BOUND = 4


def backinvs(bench, home):
    """SnpBackInv headers sent by home, as (edge, line, header)."""
    return [(stamp, header.addr >> LINE_SHIFT, header) for stamp, header in link_headers(bench, home, (fl.OP_SNP_BACK_INV,))]


def link_reply(bench, requester, header, after):
    """The requester's answer on the link to the snoop header, as (edge at the home PHY, header)."""
    return first(bench.watches[requester].rx_headers, lambda h: h[1].opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)
                 and h[1].txnid == header.txnid and h[0] >= after)


async def fill(bench, requester, members, grab="read_shared"):
    for line in members:
        await bench.operate(requester, grab, line)


# Grant unacknowledged
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_backinv_grant_unacked(dut):
    half_delay = 8
    requester, home = 1, 0
    members = set_lines(home, 0x155, 17)
    kicks = [home_line(requester, 0x500 + k) for k in range(40)]
    bench = Bench(dut, half_delay)
    await bench.start()
    bench.hold_credits(requester, fl.DAT)
    bench.info(f"bring-up with every DAT credit that socket {requester} returns to socket {home} held in the PHY model")
    await bench.bring_up(world_options={"stall": 0.0, "gap": 0.0, "lines": {home: members, requester: kicks}}, seed=4)
    world = bench.world
    bench.probing = True
    spare = iter(kicks)

    async def kick():
        line = next(spare)
        world.agent(home, line).operate("read_shared", line)

    label = f"set {members[0] % FILTER_SETS:#x} of home {home}"
    bench.info(f"{label}: socket {requester} reads 17 lines of the set while socket {home} has no DAT credit")
    for line in members:
        world.agent(requester, line).operate("read_shared", line)
    await bench.cycles(400)
    early = backinvs(bench, home)
    grants = [e for e in bench.events if e[1] == home and e[2] == "dat_in" and e[3].op == COMP_DATA]
    bench.info(f"{label}: {len(grants)} local home grants taken, {len(early)} SnpBackInv sent while no CompData can leave")
    if early:
        bench.fail(f"{label}: SnpBackInv of {[hex(line) for _, line, _ in early]} sent while every grant of the set "
                   f"was unacknowledged")
    bench.info(f"{label}: returning the DAT credits")
    await bench.give_credits(requester, fl.DAT, None, kick)
    await bench.wait_until(lambda: world.idle(), 4000, f"{label}: every read to complete")
    await bench.cycles(4 * half_delay + 40)
    sent = backinvs(bench, home)
    bench.info(f"{label}: SnpBackInv of {[hex(line) for _, line, _ in sent]} at edges {[stamp for stamp, _, _ in sent]}")
    if len(sent) != 1:
        bench.fail(f"{label}: expected exactly one SnpBackInv for the 17th line, saw {len(sent)}")
    for stamp, victim, header in sent:
        request = first(bench.watches[requester].tx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED
                        and h[1].addr == victim << LINE_SHIFT)
        comp_data = request and first(bench.watches[home].tx_headers, lambda h: h[1].opcode == fl.OP_COMP_DATA
                                      and h[1].txnid == request[1].txnid)
        ack = comp_data and first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_COMP_ACK
                                  and h[1].txnid == comp_data[1].dbid)
        die_snoop = first(die_snoops_of(bench, requester, victim), lambda e: e[3].op == SNP_BACK_INV)
        bench.info(f"{label}: victim {victim:#x}: CompData sent edge {comp_data and comp_data[0]}, CompAck at the home "
                   f"edge {ack and ack[0]}, SnpBackInv sent edge {stamp}, at the die edge {die_snoop and die_snoop[0]}")
        if ack is None or stamp <= ack[0]:
            bench.fail(f"{label}: SnpBackInv of {victim:#x} sent at edge {stamp}, before the requester's CompAck reached "
                       f"the home (edge {ack and ack[0]})")
        if die_snoop is None:
            bench.fail(f"{label}: the SnpBackInv of {victim:#x} never reached the die of socket {requester}")
        bench.expect_state(requester, victim, (I,))
    for line in members:
        if world.agent(requester, line).data.get(line) != world.model.golden.get(line):
            bench.fail(f"{label}: line {line:#x} read a stale value")
    await bench.give_credits(requester, fl.DAT, None, kick)
    bench.probing = False
    await finish(bench, "test_backinv_grant_unacked")


# Owner racing its own back-invalidation
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_backinv_races_owner(dut):
    half_delay = 16
    lines = {home: set_lines(home, 0x0AA, 18) for home in SOCKETS}
    bench = await new_bench(dut, half_delay=half_delay, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    bench.probing = True
    for requester, race in ((1, "clean_unique"), (0, "read_unique")):
        home = peer(requester)
        members = lines[home]
        label = f"socket {requester} racing its back-invalidation with {race}"
        bench.info(f"{label}: fill the set with 16 shared lines")
        await fill(bench, requester, members[:16])
        start_probe(bench)
        newcomer = members[16]
        world.agent(requester, newcomer).operate("read_shared", newcomer)
        await bench.wait_until(lambda: backinvs(bench, home), 1000, f"{label}: SnpBackInv")
        _, victim, header = backinvs(bench, home)[0]
        owner = world.agent(requester, victim)
        bench.info(f"{label}: SnpBackInv of {victim:#x} on the link; the owner sends {race} for it")
        if not owner.operate(race, victim):
            bench.fail(f"{label}: the owner could not issue {race} for {victim:#x} in state "
                       f"{'ISEM'[owner.state.get(victim, I)]}")
        await bench.wait_until(lambda: world.idle(), 4000, f"{label}: all to complete")
        await bench.cycles(4 * half_delay + 40)
        request_in = first(bench.events, lambda e: e[1] == requester and e[2] == "req_in" and e[3].line == victim)
        reached = first(bench.watches[home].rx_headers, lambda h: h[1].opcode == fl.OP_SNP_BACK_INV
                        and h[1].addr == victim << LINE_SHIFT)
        reply = link_reply(bench, requester, header, 0)
        presented = first(bench.events, lambda e: e[1] == home and e[2] == "req_out" and e[3].line == victim
                          and e[3].op == READ_UNIQUE)
        data = first(bench.events, lambda e: e[1] == requester and e[2] == "dat_out" and e[3].op == COMP_DATA
                     and request_in is not None and e[3].txnid == request_in[3].txnid)
        later = [item for item in backinvs(bench, home) if item[1] != victim]
        bench.info(f"{label}: {race} taken edge {request_in and request_in[0]}, SnpBackInv at the owner's PHY edge "
                   f"{reached and reached[0]}, answer at the home edge {reply and reply[0]}, CA-B ReadUnique edge "
                   f"{presented and presented[0]}, CompData {data and (data[3].state, data[0])}, further victims "
                   f"{[hex(item[1]) for item in later]}")
        if request_in is None or reached is None or request_in[0] >= reached[0]:
            bench.fail(f"{label}: setup did not put the owner's request in its tracker before the SnpBackInv arrived")
        if reply is None or presented is None or presented[0] <= reply[0]:
            bench.fail(f"{label}: the owner's request was presented at edge {presented and presented[0]}, not after the "
                       f"back-invalidation answer at edge {reply and reply[0]}")
        if data is None or data[3].state not in (E, M) or data[3].data != world.model.golden.get(victim):
            bench.fail(f"{label}: expected CompData E or M with the latest value for the owner's {race}, saw {data and data[3]}")
        if len(later) != 1:
            bench.fail(f"{label}: the request allocating again into the full set expected one more SnpBackInv, saw {len(later)}")
        for line in members:
            if world.agent(requester, line).state.get(line, I) != I:
                await bench.operate(requester, "evict", line)
    bench.probing = False
    await finish(bench, "test_backinv_races_owner")


# Every way busy
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_backinv_busy_set(dut):
    lines = {home: set_lines(home, 0x1C3, 17) for home in SOCKETS}
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        members = lines[home]
        label = f"busy set of home {home}, socket {requester}"
        await fill(bench, requester, members[:16])
        start_probe(bench)
        latency = world.homes[home].latency
        world.homes[home].latency = 200
        bench.info(f"{label}: ReadUnique of all 16 held lines with a 200-edge home, then a read of a 17th line")
        for line in members[:16]:
            world.agent(requester, line).operate("read_unique", line)
        presented = lambda: sum(1 for e in bench.events if e[1] == home and e[2] == "req_out" and e[3].op == READ_UNIQUE)  # noqa: E731
        await bench.wait_until(lambda: presented() == 16, 1000, f"{label}: 16 upgrades presented")
        world.agent(requester, members[16]).operate("read_shared", members[16])
        await bench.wait_until(lambda: world.idle(), 4000, f"{label}: all to complete")
        world.homes[home].latency = latency
        await bench.cycles(4 * bench.half_delay + 40)
        grants = {e[3].txnid: e[0] for e in bench.events if e[1] == home and e[2] == "dat_in" and e[3].op == COMP_DATA}
        requests = {e[3].txnid: e[3].line for e in bench.events if e[1] == home and e[2] == "req_out"}
        granted = {requests[txnid]: stamp for txnid, stamp in grants.items() if txnid in requests}
        sent = backinvs(bench, home)
        bench.info(f"{label}: first upgrade granted at edge {min(granted.values()) if granted else None}, SnpBackInv "
                   f"{[(stamp, hex(line)) for stamp, line, _ in sent]}")
        if len(sent) != 1:
            bench.fail(f"{label}: expected exactly one SnpBackInv, saw {len(sent)}")
        for stamp, victim, _ in sent:
            if not granted or stamp <= min(granted.values()):
                bench.fail(f"{label}: SnpBackInv sent at edge {stamp} while every way of the set was busy")
            if victim not in granted or granted[victim] >= stamp:
                bench.fail(f"{label}: victim {victim:#x} still had its upgrade active when its SnpBackInv left at edge {stamp}")
        for line in members:
            agent = world.agent(requester, line)
            if agent.state.get(line, I) != I:
                if agent.data.get(line) != world.model.golden.get(line):
                    bench.fail(f"{label}: line {line:#x} holds a stale value")
                await bench.operate(requester, "evict", line)
    bench.probing = False
    await finish(bench, "test_backinv_busy_set")


# Back-invalidation holds on local snoops
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_backinv_holds_filter_miss(dut):
    lines = {home: set_lines(home, 0x2D1, 17) + [home_line(home, 0x2D2 + k) for k in range(8)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    await bench.wait_filter_cleared()
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        members = lines[home][:17]
        misses = lines[home][17:]
        label = f"filter-miss hold, home {home}, socket {requester}"
        await fill(bench, requester, members[:16])
        start_probe(bench)
        for line in members:
            world.agent(requester, line).snoop_delay = 40
        bench.info(f"{label}: read of a 17th line; the owner answers snoops 40 edges late")
        world.agent(requester, members[16]).operate("read_shared", members[16])
        await bench.wait_until(lambda: backinvs(bench, home), 1000, f"{label}: SnpBackInv")
        stamp, victim, header = backinvs(bench, home)[0]
        answered = {}
        world.homes[home]._snoop_cab(victim, SNP_UNIQUE, lambda: answered.setdefault(victim, bench.edge_now()))
        for line in misses:
            world.homes[home]._snoop_cab(line, SNP_SHARED, lambda line=line: answered.setdefault(line, bench.edge_now()))
        await bench.wait_until(lambda: len(answered) == 1 + len(misses) and world.idle(), 3000, f"{label}: snoops answered")
        await bench.cycles(8)
        for line in members:
            world.agent(requester, line).snoop_delay = 0
        reply = link_reply(bench, requester, header, stamp)
        snoop, answer = home_snoop_answer(bench, home, victim)
        bench.info(f"{label}: SnpBackInv of {victim:#x} sent edge {stamp}, its answer at the home edge {reply and reply[0]}, "
                   f"local SnpUnique edge {snoop and snoop[0]} answered edge {answer and answer[0]}")
        if answer is None or reply is None or answer[0] <= reply[0]:
            bench.fail(f"{label}: local SnpUnique of the victim answered at edge {answer and answer[0]}, not after the "
                       f"back-invalidation answer reached the home at edge {reply and reply[0]}")
        elif answer[3].op != SNP_RESP or answer[3].state != I:
            bench.fail(f"{label}: expected SnpResp I for the victim after its back-invalidation, saw {answer[3]}")
        worst = 0
        for line in misses:
            transfer, response = home_snoop_answer(bench, home, line)
            valid = first(bench.events, lambda e: e[1] == home and e[2] == "rsp_out_valid" and transfer is not None
                          and e[3]["txnid"] == transfer[3].txnid)
            latency = valid[0] - transfer[0] if valid and transfer else None
            worst = max(worst, latency or 0)
            if latency is None or latency > SNOOP_MISS_BOUND:
                bench.fail(f"{label}: filter-miss SnpShared of {line:#x} answered {latency} edges after its transfer, "
                           f"bound {SNOOP_MISS_BOUND}")
        bench.info(f"{label}: unheld filter misses answered within {worst} edges")
        for line in members:
            if world.agent(requester, line).state.get(line, I) != I:
                await bench.operate(requester, "evict", line)
    bench.probing = False
    await finish(bench, "test_backinv_holds_filter_miss")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_backinv_waits_for_local_snoop(dut):
    lines = {home: set_lines(home, 0x3E7, 17) for home in SOCKETS}
    bench = await new_bench(dut, half_delay=8, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    bench.probing = True
    for requester in SOCKETS:
        home = peer(requester)
        members = lines[home]
        label = f"back-invalidation behind local snoops, home {home}, socket {requester}"
        values = {}
        for line in members[:16]:
            _, values[line] = await modify(bench, requester, line)
        start_probe(bench)
        for line in members:
            world.agent(requester, line).snoop_delay = 100
        bench.info(f"{label}: SnpShared of all 16 modified lines with answers 100 edges late, then a 17th read")
        shared = {}
        for line in members[:16]:
            world.homes[home]._snoop_cab(line, SNP_SHARED, lambda line=line: shared.setdefault(line, bench.edge_now()))
        await bench.cycles(10)
        world.agent(requester, members[16]).operate("read_shared", members[16])
        unique = {}
        start = bench.edge_now()
        while len(unique) < 16:
            for line in list(shared):
                if line not in unique:
                    unique[line] = None
                    world.homes[home]._snoop_cab(line, SNP_UNIQUE, lambda line=line: unique.__setitem__(line, bench.edge_now()))
            await bench.cycles(1)
            if bench.edge_now() - start > 3000:
                bench.fail(f"{label}: cycle watchdog, {len(shared)} of 16 SnpShared answered after 3000 edges")
                bench.check(label)
        await bench.wait_until(lambda: all(unique.values()) and world.idle(), 4000, f"{label}: all to complete")
        await bench.cycles(4 * bench.half_delay + 40)
        for line in members:
            world.agent(requester, line).snoop_delay = 0
        sent = backinvs(bench, home)
        if len(sent) != 1:
            bench.fail(f"{label}: expected one SnpBackInv, saw {len(sent)}")
        for stamp, victim, header in sent:
            snoops = [e for e in bench.events if e[1] == home and e[2] == "snp_in" and e[3].line == victim]
            answers = [first(bench.events, lambda e: e[1] == home and e[2] in ("rsp_out", "dat_out")
                             and e[3].op in (SNP_RESP, SNP_RESP_DATA) and e[3].txnid == s[3].txnid and e[0] >= s[0]) for s in snoops]
            reply = link_reply(bench, requester, header, stamp)
            bench.info(f"{label}: victim {victim:#x}: SnpShared answered {answers[0] and (answers[0][0], answers[0][3].op)}, "
                       f"SnpBackInv sent edge {stamp}, answered at the home edge {reply and reply[0]}, SnpUnique answered "
                       f"{answers[-1] and (answers[-1][0], answers[-1][3].op)}")
            if len(snoops) != 2 or None in answers:
                bench.fail(f"{label}: expected the SnpShared and SnpUnique of the victim both answered, saw {len(snoops)} snoops")
                continue
            first_answer, second_answer = answers
            if stamp <= first_answer[0]:
                bench.fail(f"{label}: SnpBackInv of {victim:#x} sent at edge {stamp}, before the local SnpShared was answered "
                           f"at edge {first_answer[0]}")
            if first_answer[3].op != SNP_RESP_DATA or not first_answer[3].dirty or first_answer[3].data != values[victim]:
                bench.fail(f"{label}: the SnpShared of the victim expected SnpRespData dirty with its value, saw {first_answer[3]}")
            if snoops[1][0] < first_answer[0]:
                bench.fail(f"{label}: setup sent the SnpUnique before the SnpShared was answered")
            if reply is None or second_answer[0] <= reply[0]:
                bench.fail(f"{label}: the SnpUnique of the victim was answered at edge {second_answer[0]}, not after the "
                           f"back-invalidation answer at edge {reply and reply[0]}")
            if cab_writebacks_of(bench, home, victim):
                bench.fail(f"{label}: a CA-B WriteBack of the victim followed although the SnpShared took its dirty data")
        for line in members:
            if world.agent(requester, line).state.get(line, I) != I:
                await bench.operate(requester, "evict", line)
    bench.probing = False
    await finish(bench, "test_backinv_waits_for_local_snoop")


# Combined SnpResp held at a stalled output
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_snoop_answer_waits_at_output(dut):
    """Local-home snoops of shared lines get one combined SnpResp each while the home's RSP output stalls.

    The remote die answers clean lines SnpResp I without data, so every answer leaves through the combined
    SnpResp register, not the filter-miss path. The home's die_rsp_out_ready is low on about half the
    cycles, so an answer must wait at the output, and the next one must not repeat it.
    """
    requester, home = 1, 0
    members = [home_line(home, 0x5A0 + k) for k in range(12)]
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0, lines={home: members, requester: []})
    world = bench.world
    label = f"home {home}, lines shared by socket {requester}"
    await fill(bench, requester, members)
    for agent in world.dies[requester].agents:
        agent.clean_without_data = True
    bench.probing = True
    start_probe(bench)
    world.env.monitors[(home, "rsp_out")].stall = 0.5
    bench.info(f"{label}: home core reads {len(members)} lines unique with die_rsp_out of home {home} stalled half the time")
    for line in members:
        world.agent(home, line).operate("read_unique", line)
    await bench.wait_until(lambda: not any(world.agent(home, line).busy(line) for line in members), 4000,
                           f"{label}: the home core's reads")
    world.env.monitors[(home, "rsp_out")].stall = 0.0
    answers = [event for event in bench.events if event[1] == home and event[2] == "rsp_out" and event[3].op == SNP_RESP]
    waited = sum(1 for event in bench.events if event[1] == home and event[2] == "rsp_out_valid")
    bench.info(f"{label}: {len(answers)} SnpResp handshakes at home {home}, {waited} cycles with an RSP offered")
    if waited <= len(answers):
        bench.fail(f"{label}: setup did not make any SnpResp wait at the output")
    for line in members:
        snoop, answer = home_snoop_answer(bench, home, line)
        seen = answer[3] if answer else None
        repeats = [event for event in answers if snoop is not None and event[3].txnid == snoop[3].txnid]
        if snoop is None or seen is None or seen.op != SNP_RESP or seen.state != I or seen.err:
            bench.fail(f"{label}: line {line:#x}: expected one SnpResp I without err, saw {seen}")
        elif len(repeats) != 1:
            bench.fail(f"{label}: line {line:#x}: the snoop's SnpResp was taken {len(repeats)} times")
        if world.agent(requester, line).state.get(line, I) != I:
            bench.fail(f"{label}: socket {requester} still holds line {line:#x} after the SnpUnique")
        if world.agent(home, line).data.get(line) != world.model.golden.get(line, 0):
            bench.fail(f"{label}: home core read {world.agent(home, line).data.get(line)} for line {line:#x}, model "
                       f"golden {world.model.golden.get(line, 0):#x}")
    if len(answers) != len(members):
        bench.fail(f"{label}: {len(answers)} SnpResp handshakes for {len(members)} snoops")
    bench.probing = False
    await finish(bench, "test_snoop_answer_waits_at_output")


# Local snoop of a victim between its choice and its back-invalidation
async def victim_round(bench, probe, requester, members, offset):
    """One newcomer displaces the only way of its set that is not busy, and the local home snoops that
    victim offset edges after the newcomer's request reached the home (no snoop with offset None).

    Returns the edges from the newcomer's arrival to the SnpBackInv and the back-invalidation wake-ups.
    """
    world = bench.world
    home = peer(requester)
    victim, fills, newcomer = members[0], members[1:16], members[16]
    label = f"victim {victim:#x}, snoop {offset} edges after the newcomer's request"
    await fill(bench, requester, [victim] + fills)
    start_probe(bench)
    latency = world.homes[home].latency
    world.homes[home].latency = 120
    for line in fills:
        world.agent(requester, line).operate("read_unique", line)
    await bench.cycles(8)
    before = probe.cycles[(home, "busy_wake_due")]
    world.agent(requester, newcomer).operate("read_shared", newcomer)
    await bench.wait_until(lambda: first(bench.watches[requester].rx_headers, lambda h: h[1].opcode == fl.OP_READ_SHARED
                                         and h[1].addr == newcomer << LINE_SHIFT), 1000, f"{label}: newcomer at the home")
    arrival = bench.edge_now()
    answered = []
    if offset is not None:
        await bench.cycles(offset)
        world.homes[home]._snoop_cab(victim, SNP_SHARED, lambda: answered.append(bench.edge_now()))
    await bench.wait_until(lambda: (offset is None or answered) and world.idle(), 3000, f"{label}: every request")
    world.homes[home].latency = latency
    woken = probe.cycles[(home, "busy_wake_due")] - before
    snoop, answer = home_snoop_answer(bench, home, victim)
    sent = backinvs(bench, home)
    bench.info(f"{label}: SnpBackInv of {[hex(line) for _, line, _ in sent]} at edges {[stamp for stamp, _, _ in sent]} "
               f"(newcomer at edge {arrival}), snoop at edge {snoop and snoop[0]} answered "
               f"{answer and (answer[3].op, answer[3].state)} at edge {answer and answer[0]}, back-invalidation wake-ups {woken}")
    if [line for _, line, _ in sent] != [victim]:
        bench.fail(f"{label}: expected one SnpBackInv, of the victim, saw {[hex(line) for _, line, _ in sent]}")
    bench.check(label)
    for line in members:
        if world.agent(requester, line).state.get(line, I) != I:
            await bench.operate(requester, "evict", line)
    return (sent[0][0] - arrival if sent else None), woken


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_snoop_meets_victim_choice(dut):
    """A local-home snoop of the victim reaches the snoop engine around the cycle the victim is chosen.

    Upgrades keep 15 ways of the set busy, so the newcomer's allocation must take the one line left.
    A first round without a snoop measures when the SnpBackInv leaves. Later rounds snoop the victim
    at each offset in the 16 edges before that, one round per offset. A snoop looked up after the
    victim was chosen but before its back-invalidation takes a snoop-table entry finds no entry of
    the line to wait for, so it waits for the end of the back-invalidation itself. The checker counts
    those wake-ups, and some offset must produce one.
    """
    requester, home = 1, 0
    rounds = [set_lines(home, 0x640 + index, 17) for index in range(17)]
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0,
                            lines={home: [line for members in rounds for line in members], requester: []})
    probe = wake_probe(bench)
    bench.probing = True
    reference, _ = await victim_round(bench, probe, requester, rounds[0], None)
    if reference is None:
        bench.fail("the reference round sent no SnpBackInv")
        reference = 16
    offsets = [offset for offset in range(reference - 16, reference) if offset >= 0]
    wakes = {}
    for offset, members in zip(offsets, rounds[1:]):
        _, wakes[offset] = await victim_round(bench, probe, requester, members, offset)
    probe.stop()
    bench.info(f"SnpBackInv {reference} edges after the newcomer's arrival with no snoop; back-invalidation wake-ups "
               f"per snoop offset {wakes}")
    if not any(wakes.values()):
        bench.fail(f"no offset in {offsets[0]} to {offsets[-1]} made a snoop wait for the end of a back-invalidation")
    bench.probing = False
    await finish(bench, "test_snoop_meets_victim_choice")


TESTS = ["test_backinv_grant_unacked", "test_backinv_races_owner", "test_backinv_busy_set",
         "test_backinv_holds_filter_miss", "test_backinv_waits_for_local_snoop", "test_snoop_answer_waits_at_output",
         "test_snoop_meets_victim_choice"]


# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_backinv = bridge_2s_cases(
    __name__,
    TESTS,
)
