# Held local-home grants against a stalled die RSP output

import cocotb
from cocotb.triggers import RisingEdge

from .refmodel import COMP_ACK, DEFS, S

PROXY_ENTRIES = DEFS["PROXY_ENTRIES"]
CHOICES = ("first", "last", "spread")


def chosen_reads(held, count, choice, rng):
    """txnids of count held reads: the lowest, the highest or a seeded spread."""
    ids = sorted(txnid for _, _, txnid in held)
    if choice == "first":
        return ids[:count]
    if choice == "last":
        return ids[-count:]
    return sorted(rng.sample(ids, count))


class IdReuse:
    """How soon each CA-B txnid of one home comes back on die_req_out after the CompAck that frees it.

    A listener sees a beat before the local home does, so the home's grant table still names the
    read that a CompAck acknowledges.
    """

    def __init__(self, bench, home):
        self.bench = bench
        self.home = home
        self.freed = {}
        self.requests = 0
        self.acks = 0
        self.reused = 0
        self.shortest = None
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket != self.home:
            return
        local = self.bench.world.homes[self.home]
        if channel == "rsp_out" and msg.op == COMP_ACK:
            self.acks += 1
            use = local.grant_uses.get(msg.txnid)
            if use is not None:
                self.freed[use.txnid] = edge
        elif channel == "req_out":
            self.requests += 1
            freed = self.freed.pop(msg.txnid, None)
            if freed is not None:
                self.reused += 1
                gap = edge - freed
                self.shortest = gap if self.shortest is None else min(self.shortest, gap)

    def report(self):
        return (f"home {self.home}: {self.requests} CA-B requests, {self.acks} CompAcks, {self.reused} reads took "
                f"the ID of an acknowledged read, shortest gap {self.shortest} edges from a CompAck to its ID's next "
                f"request")

    def stop(self):
        self.bench.listeners.remove(self.observe)


class StallBursts:
    """Drops the ready of die outputs for random stretches, between stretches of ordinary backpressure."""

    def __init__(self, bench, outputs, rng, closed=(8, 80), opened=(20, 200), stall=0.2):
        self.bench = bench
        self.outputs = list(outputs)
        self.rng = rng
        self.closed = closed
        self.opened = opened
        self.stall = stall
        self.bursts = 0
        self.tasks = [cocotb.start_soon(self.run(key)) for key in self.outputs]

    async def run(self, key):
        monitor = self.bench.world.env.monitors[key]
        while True:
            monitor.stall = self.stall
            for _ in range(self.rng.randint(*self.opened)):
                await RisingEdge(self.bench.clk)
            monitor.stall = 1.0
            self.bursts += 1
            for _ in range(self.rng.randint(*self.closed)):
                await RisingEdge(self.bench.clk)

    def stop(self):
        for task in self.tasks:
            task.cancel()
        for key in self.outputs:
            self.bench.world.env.monitors[key].stall = self.stall


async def held_grant_round(bench, home, sources, more, lines, grants, choice, rng, early, label, limit=6000):
    """Fill the home's proxy with held reads, grant a few with die_rsp_out_ready low, and send more reads.

    sources and more list (socket, count) of ReadShared requests of fresh lines from next(lines). The
    local home holds every CA-B read. Once the reads of sources all wait there, die_rsp_out_ready of
    the home goes low and grants of the held reads are released by choice. The further reads follow.
    With early, every other held read is granted before die_rsp_out_ready rises, otherwise after.
    The local home checks every CA-B ID on the way. Returns the reads as (socket, line).
    """
    world = bench.world
    local = world.homes[home]
    output = world.env.monitors[(home, "rsp_out")]
    settle = 4 * bench.half_delay + 200

    # Fill every proxy entry with a held read
    local.hold_grants()
    first = [(socket, next(lines)) for socket, count in sources for _ in range(count)]
    for socket, line in first:
        world.agent(socket, line).operate("read_shared", line)
    await bench.wait_until(lambda: len(local.held_reads()) == len(first), limit,
                           f"{label}: {len(first)} CA-B reads held at the local home")
    held = local.held_reads()
    ids = sorted(txnid for _, _, txnid in held)
    if len(first) == PROXY_ENTRIES and ids != list(range(PROXY_ENTRIES)):
        bench.fail(f"{label}: {len(first)} CA-B reads carry txnids {ids}, every proxy entry 0 to "
                   f"{PROXY_ENTRIES - 1} once expected")
    bench.info(f"{label}: {len(first)} CA-B reads held at the local home of socket {home}")

    # Grant a few with die_rsp_out_ready low
    output.stall = 1.0
    await bench.cycles(2)
    granted = local.release_grants(set(chosen_reads(held, grants, choice, rng)))
    granted_lines = {line for line, _, _ in granted}
    bench.info(f"{label}: die_rsp_out_ready low; grants of txnids {sorted(txnid for _, _, txnid in granted)}")
    owners = [(socket, line) for socket, line in first if line in granted_lines]
    await bench.wait_until(lambda: not any(world.agent(socket, line).busy(line) for socket, line in owners), limit,
                           f"{label}: the {grants} granted reads at their requesters")
    await bench.cycles(settle)

    # Send more reads while the CompAcks wait
    later = [(socket, next(lines)) for socket, count in more for _ in range(count)]
    for socket, line in later:
        world.agent(socket, line).operate("read_shared", line)
    bench.info(f"{label}: {len(later)} more reads sent while {grants} CompAcks wait for die_rsp_out")
    await bench.cycles(settle)

    # Grant the rest before or after die_rsp_out_ready rises
    if early:
        local.release_grants()
        bench.info(f"{label}: every other held read granted with die_rsp_out_ready still low")
        await bench.cycles(settle)
    output.stall = 0.0
    bench.info(f"{label}: die_rsp_out_ready high")
    if not early:
        await bench.cycles(settle // 2)
        local.release_grants()
        bench.info(f"{label}: every other held read granted")

    # Check every read's completion and data
    reads = first + later
    await bench.wait_until(world.idle, limit, f"{label}: every read to complete")
    for socket, line in reads:
        agent = world.agent(socket, line)
        expected = world.model.golden.get(line, 0)
        if agent.state.get(line) != S or agent.data.get(line) != expected:
            bench.fail(f"{label}: socket {socket} read line {line:#x}: state {agent.state.get(line)} data "
                       f"{agent.data.get(line, 0):#x}, S with {expected:#x} expected")
    if local.cab_ids:
        bench.fail(f"{label}: CA-B IDs still in use after every read completed: {sorted(local.cab_ids)}")
    bench.check(label)
    bench.info(f"{label}: {len(reads)} reads completed with the home's data")
    return reads
