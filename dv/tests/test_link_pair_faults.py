# Link pair replays with several faults

import copy
import sys
from pathlib import Path

import cocotb
import pytest

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

import simbuild  # noqa: E402
from test_link_pair import (  # noqa: E402
    LinkCheckError,
    explain_replay,
    link_pair_build,
    new_env,
    set_consumers,
    set_traffic,
    start_clock,
)
from tlm import flit as fl  # noqa: E402

HALF = 50
LOOP = 2 * HALF
BOUND = LOOP + 12
REPLAY_TIMER = 1024

# Cycles after F in which the second fault is swept
SPAN = 2 * LOOP + 20

# Traffic of the steady shape and of the bursts
RATES = {fl.REQ: 0.5, fl.DAT: 0.4}


class Shape:
    """A traffic shape around the corrupted flit F, which is always an A->B sequenced flit."""

    name = ""

    def __init__(self, env):
        self.env = env

    async def prepare(self):
        pass

    def first_rule(self, target):
        """Rule on the A->B channel that picks F and notes its seq and send cycle in target."""
        env = self.env

        def rule(flit, index, cycle):
            if "cycle" in target or flit.kind != fl.KIND_SEQ or flit.seq != env.ab.next_new:
                return False
            if not self.is_first(flit):
                return False
            target.update(cycle=cycle, seq=flit.seq)
            return True
        return rule

    def is_first(self, flit):
        return any(flit.slots)

    def begin(self):
        pass

    async def finish(self):
        pass


class QuietIntoBurst(Shape):
    """Idle flits only, then a burst from A whose first sequenced flit is F."""

    name = "quiet into burst"

    async def prepare(self):
        self.env.stop_traffic()
        await self.env.quiesce(settle=LOOP + 60)

    def is_first(self, flit):
        return True

    def begin(self):
        set_traffic(self.env, RATES, sides="a", budget=110)

    async def finish(self):
        self.env.stop_traffic()
        await self.env.quiesce(settle=LOOP + 60)


class Steady(Shape):
    """Sequenced traffic both ways, F any A flit with slots."""

    name = "steady"

    async def prepare(self):
        set_traffic(self.env, RATES)


class BurstIntoQuiet(Shape):
    """A short burst from A whose last sequenced flit is F, then idle flits."""

    name = "burst into quiet"

    async def prepare(self):
        self.env.stop_traffic()
        await self.env.quiesce(settle=LOOP + 60)

    def is_first(self, flit):
        # F completes every message A has taken and A has nothing more to send
        env = self.env
        if any(source.busy for source in env.a.sources):
            return False
        messages, _, _ = copy.deepcopy(env.ab.unpacker).feed(flit.slots)
        return len(messages) == sum(len(queue) for queue in env.ab.offered)

    def begin(self):
        set_traffic(self.env, RATES, sides="a", budget=20)

    async def finish(self):
        self.env.stop_traffic()
        await self.env.quiesce(settle=LOOP + 60)


class FullRate(Steady):
    """Steady traffic both ways, with A offering at full rate so that it sends a new sequenced flit nearly every
    cycle."""

    name = "full rate"

    async def prepare(self):
        set_traffic(self.env, RATES)
        set_traffic(self.env, {fl.REQ: 1.0, fl.DAT: 1.0}, sides="a")


class AnySequenced(Shape):
    """Traffic as it runs, F any new A sequenced flit."""

    name = "running"

    def is_first(self, flit):
        return True


class GapThenPair(QuietIntoBurst):
    """Quiet link into a burst whose first two sequenced flits e and F go back to back after an idle flit. F and the
    idle flit are corrupted, so the receiver asks, leaves the wait on e and asks again one cycle later."""

    name = "idle, e, F"

    def first_rule(self, target):
        env = self.env
        channel = env.ab.channel

        def rule(flit, index, cycle):
            if "cycle" in target or flit.kind != fl.KIND_SEQ or flit.seq != env.ab.next_new:
                return False
            if len(channel.log) < 2 or len(channel.line) < 2:
                return False
            idle, first = channel.log[-2], channel.log[-1]
            if (first.cycle_in != cycle - 1 or idle.cycle_in != cycle - 2 or idle.corrupted
                    or fl.Flit.decode(idle.flit).kind != fl.KIND_IDLE
                    or fl.Flit.decode(first.flit).kind != fl.KIND_SEQ):
                return False

            # Corrupt the idle flit still on the wire
            idle.flipped = channel._positions()
            idle.delivered = fl.flip_bits(idle.flit, idle.flipped)
            when, valid, _ = channel.line[-2]
            channel.line[-2] = (when, valid, idle.delivered)
            target.update(cycle=cycle, seq=flit.seq)
            return True
        return rule


def offset_rule(target, offset):
    """Rule for the flit sent `offset` cycles after F."""
    return lambda flit, index, cycle: "cycle" in target and cycle == target["cycle"] + offset


def sequenced_rule(target, span):
    """Rule for the first A->B sequenced flit sent from span[0] to span[1] cycles after F."""
    def rule(flit, index, cycle):
        return ("cycle" in target and span[0] <= cycle - target["cycle"] <= span[1]
                and flit.kind == fl.KIND_SEQ and flit.seq != target["seq"])
    return rule


def carrier_rule(target, offset):
    """Rule for the B->A flit sent `offset` cycles after F, which must carry a replay request to be taken."""
    def rule(flit, index, cycle):
        return "cycle" in target and cycle == target["cycle"] + offset and flit.flag == 1
    return rule


def copy_rule(target, numbers):
    """Rule for the replayed copies of F whose numbers (1 for the first) are given."""
    seen = {"copies": 0}

    def rule(flit, index, cycle):
        if "seq" not in target or flit.kind != fl.KIND_SEQ or flit.seq != target["seq"] or cycle == target["cycle"]:
            return False
        seen["copies"] += 1
        return seen["copies"] in numbers
    return rule


def describe(places):
    """Places as text; a value may be "n" for a swept place."""
    names = {
        "ab": "A->B @+{}",
        "ba": "B->A @+{}",
        "copy": "copy {}",
        "before": "A->B {} before the burst",
        "seq": "A->B sequenced @+{0[0]}..{0[1]}",
        "pass": "A->B sequenced and good @+{0[0]}..{0[1]}",
        "carrier": "B->A request @+{}",
    }
    return " + ".join(names[kind].format(value) for kind, value in places)


async def settle_receivers(env, limit):
    """Wait until neither receiver waits. A receiver that waits for a flit not yet sent gets one message from its
    peer, because the wait otherwise lasts until the next burst and would change the next point."""
    nudged = set()
    start = env.cycle
    while True:
        waiting = [direction for direction in (env.ab, env.ba) if direction.rx.waiting]
        if not waiting:
            return
        for direction in waiting:
            if direction.rx.expected == direction.next_new and direction.name not in nudged:
                source = direction.sender.sources[fl.RSP]
                source.queue.append(source.make())
                nudged.add(direction.name)
        if env.cycle - start > limit:
            env.error(f"receivers still waiting {limit} cycles after the faults: "
                      f"{[direction.name for direction in waiting]}")
            return
        await env.cycles(1)


async def run_point(env, shape, places):
    """Corrupt F and the flits at places, and check every corrupted copy and the replay timers."""
    label = f"{shape.name}, F + {describe(places)}"

    # Drop the records of earlier points, which every copy measurement would scan again
    for direction in (env.ab, env.ba):
        direction.channel.log.clear()

    errors = len(env.errors)
    since = env.cycle
    timeouts = {name: env.sides[name].stats["replay_timeout"] for name in "ab"}
    target = {}

    # Corrupt flits sent the given numbers of cycles before the shape begins
    lead = max((value for kind, value in places if kind == "before"), default=0)
    start = env.cycle + 1 + lead
    for kind, value in places:
        if kind == "before":
            env.ab.channel.add_rule(lambda flit, index, cycle, when=start - value: cycle == when)
    await env.cycles(lead)

    env.ab.channel.add_rule(shape.first_rule(target))

    # Place the copy rule ahead of the offset rules so that it counts every copy of F
    numbers = {value for kind, value in places if kind == "copy"}
    if numbers:
        env.ab.channel.add_rule(copy_rule(target, numbers), count=len(numbers))
    for kind, value in places:
        if kind in ("ab", "ba"):
            channel = env.ba.channel if kind == "ba" else env.ab.channel
            channel.add_rule(offset_rule(target, value))
        elif kind == "seq":
            env.ab.channel.add_rule(sequenced_rule(target, value))
        elif kind == "pass":
            env.ab.channel.add_rule(sequenced_rule(target, value), action=lambda value: value)
        elif kind == "carrier":
            env.ba.channel.add_rule(carrier_rule(target, value))
    shape.begin()
    await env.wait_until(lambda: "cycle" in target, 3000, f"{label}: flit F")
    await env.cycles(SPAN + 2)

    # Give the copies of F time to come, by the replay timer if need be
    limit = env.cycle + 2 * REPLAY_TIMER + 4 * LOOP
    while env.ab.channel.rules and env.cycle < limit:
        await env.cycles(1)
    unused = len(env.ab.channel.rules) + len(env.ba.channel.rules)
    if unused:
        env.error(f"{label}: {unused} faults were not placed")
    for direction in (env.ab, env.ba):
        direction.channel.clear_faults()
    await settle_receivers(env, 2 * REPLAY_TIMER + 4 * LOOP)
    await env.cycles(LOOP + 40)

    # Check every corrupted copy that its receiver still needed
    found_first = False
    copies = []
    for direction in (env.ab, env.ba):
        for cycle_out, seq, took, again in env.copy_times(direction):
            if cycle_out < since:
                continue
            copies.append(f"{direction.name} seq {seq} {took}")
            if direction is env.ab and seq == target["seq"] and cycle_out == target["cycle"] + HALF:
                found_first = True
            if took is None:
                env.error(f"{label}: {direction.name} seq {seq} corrupted at cycle {cycle_out} was never sent again")
            elif took > BOUND:
                explain_replay(env, direction, cycle_out, cycle_out + took)
                env.error(f"{label}: {direction.name} seq {seq} corrupted at cycle {cycle_out}, next copy after "
                          f"{took} cycles, bound {BOUND}")
    if not found_first:
        env.error(f"{label}: F (seq {target['seq']}) was not seen corrupted at B")
    for name in "ab":
        side = env.sides[name]
        if side.stats["replay_timeout"] != timeouts[name]:
            env.error(f"{label}: {side.upper} replayed by timer, every replay must come from a request")
    await shape.finish()
    failed = len(env.errors) > errors
    env.info(f"point {label}: {'FAILED' if failed else 'passed'}, F sent at cycle {target['cycle']}, "
             f"B's loop in the model {env.ab.rx.loop.value}, "
             f"next copies {', '.join(copies)}")
    return failed


def ranges(values):
    """Sorted integers as compact ranges, for example 3-5, 9."""
    groups = []
    for value in sorted(values):
        if groups and value == groups[-1][1] + 1:
            groups[-1][1] = value
        else:
            groups.append([value, value])
    return ", ".join(str(low) if low == high else f"{low}-{high}" for low, high in groups)


async def sweep(dut, seed, points, label):
    """Run every point of a sweep on one link, then fail with the points that broke a check."""
    await start_clock(dut)
    env = await new_env(dut, seed, half_delay=HALF, replay_timer=REPLAY_TIMER)
    await env.link_up(400)
    set_consumers(env, ready=1.0, lifetime=(1, 20))
    failed = []
    for number, (key, shape_class, places) in enumerate(points):
        shape = shape_class(env)
        await shape.prepare()
        if await run_point(env, shape, places):
            failed.append(key)
        if number % 20 == 19:
            env.info(f"{label}: {number + 1} of {len(points)} points run, {len(failed)} failed")
    env.stop_traffic()
    await env.quiesce()
    errors = len(env.errors)
    env.counters_match()
    env.credits_conserved()
    env.info(f"stats A {env.a.stats} B {env.b.stats}")
    later = len(env.errors) - errors
    if failed:
        raise LinkCheckError(f"{label}: {len(failed)} of {len(points)} points fail at {listing(failed)}"
                             + (f", and {later} checks after the sweep" if later else ""))
    env.check(label)


def listing(keys):
    """Failed points: sweep offsets as ranges, or each group of named points with its swept offsets."""
    if all(isinstance(key, int) for key in keys):
        return ranges(keys)
    groups = {}
    for name, offset in keys:
        groups.setdefault(name, []).append(offset)
    return "; ".join(name if offsets == [None] else f"{name} at n = {ranges(offsets)}"
                     for name, offsets in groups.items())


def second_fault(shape_class, direction):
    first = 1 if direction == "ab" else 0
    return [(offset, shape_class, [(direction, offset)]) for offset in range(first, SPAN + 1)]


def three_faults(*groups):
    """Named points of three faults. Each group gives a shape, the fixed places and the kind and offsets of its swept
    place."""
    points = []
    for shape_class, fixed, kind, offsets in groups:
        name = f"{shape_class.name}, F + {describe(list(fixed) + ([(kind, 'n')] if kind else []))}"
        for offset in offsets:
            places = list(fixed) + ([(kind, offset)] if kind else [])
            points.append(((name, offset), shape_class, places))
    return points


# Tests
@cocotb.test()
async def test_quiet_burst_forward(dut):
    """Quiet link into a burst: F is the burst's first flit, and a second A->B flit is corrupted."""
    await sweep(dut, 3101, second_fault(QuietIntoBurst, "ab"), "quiet into burst, second fault A->B")


@cocotb.test()
async def test_quiet_burst_reverse(dut):
    """Quiet link into a burst: F is the burst's first flit, and a B->A flit is corrupted."""
    await sweep(dut, 3102, second_fault(QuietIntoBurst, "ba"), "quiet into burst, second fault B->A")


@cocotb.test()
async def test_steady_forward(dut):
    """Steady traffic both ways: F and a second A->B flit are corrupted."""
    await sweep(dut, 3201, second_fault(Steady, "ab"), "steady, second fault A->B")


@cocotb.test()
async def test_steady_reverse(dut):
    """Steady traffic both ways: F and a B->A flit are corrupted."""
    await sweep(dut, 3202, second_fault(Steady, "ba"), "steady, second fault B->A")


@cocotb.test()
async def test_burst_quiet_forward(dut):
    """A burst into a quiet link: F is the burst's last flit, and a second A->B flit is corrupted."""
    await sweep(dut, 3301, second_fault(BurstIntoQuiet, "ab"), "burst into quiet, second fault A->B")


@cocotb.test()
async def test_burst_quiet_reverse(dut):
    """A burst into a quiet link: F is the burst's last flit, and a B->A flit is corrupted."""
    await sweep(dut, 3302, second_fault(BurstIntoQuiet, "ba"), "burst into quiet, second fault B->A")


# A B->A flit sent 0 to 15 cycles after F reaches B, around the one flit that carries B's first request when F and
# the flit after it both arrive corrupted
CARRIERS = range(HALF, HALF + 16)


@cocotb.test()
async def test_three_single_carrier(dut):
    """F and the A->B flit after it are corrupted, and so is one B->A flit around B's first request.

    The requirement (every copy within L + 12, no replay by the timer) is the expectation here.
    """
    await sweep(dut, 3401, three_faults(
        (Steady, [("ab", 1)], "ba", CARRIERS),
        (QuietIntoBurst, [("ab", 1)], "ba", CARRIERS),
        (BurstIntoQuiet, [("ab", 1)], "ba", CARRIERS),
    ), "three faults, F + 1 and a request carrier")


@cocotb.test()
async def test_three_burst_end(dut):
    """F is the last flit of a burst, and two more A->B flits are corrupted in the wait: both replayed copies, or an
    idle flit and the first replayed copy.

    With no flit after F the waiting receiver can ask again only on a bad CRC. The requirement (every copy within
    L + 12, no replay by the timer) is the expectation here.
    """
    await sweep(dut, 3402, three_faults(
        (BurstIntoQuiet, [("copy", 1), ("copy", 2)], None, [None]),
        (BurstIntoQuiet, [("copy", 1)], "ab", range(1, 9)),
    ), "three faults at a burst end")


@cocotb.test()
async def test_three_quiet_wait(dut):
    """Two idle A->B flits are corrupted on a quiet link, and then F, the first flit of the next burst.

    The first idle flit starts a wait that no replay can end, and the second asks again within it. The requirement
    (every copy within L + 12, no replay by the timer) is the expectation here.
    """
    await sweep(dut, 3403, three_faults(
        (QuietIntoBurst, [("before", 400)], "before", (350, 300, 250, 200, 150, 130, 120, 110, 100, 50, 8, 1)),
    ), "three faults, two idle flits before a burst")


# A B->A flit sent 0 to 13 cycles after B asks for F again, when the first replayed copy of F is corrupted
SECOND_CARRIERS = range(LOOP + HALF + 8, LOOP + HALF + 22)


@cocotb.test()
async def test_three_recovered(dut):
    """Three-fault points that the receiver's requests recover.

    Both replayed copies of F, or the flit after F and the first replayed copy, are corrupted where later sequenced
    flits let the receiver ask again. F and the two flits after it are corrupted in each shape. The first replayed copy
    of F and one B->A flit around the first carrier of the next request are corrupted in steady traffic and at the end
    of a burst.
    """
    await sweep(dut, 3404, three_faults(
        (Steady, [("copy", 1), ("copy", 2)], None, [None]),
        (Steady, [("ab", 1), ("copy", 1)], None, [None]),
        (QuietIntoBurst, [("copy", 1), ("copy", 2)], None, [None]),
        (QuietIntoBurst, [("ab", 1), ("copy", 1)], None, [None]),
        (Steady, [("ab", 1), ("ab", 2)], None, [None]),
        (QuietIntoBurst, [("ab", 1), ("ab", 2)], None, [None]),
        (BurstIntoQuiet, [("ab", 1), ("ab", 2)], None, [None]),
        (Steady, [("copy", 1)], "ba", SECOND_CARRIERS),
        (BurstIntoQuiet, [("copy", 1)], "ba", SECOND_CARRIERS),
    ), "three faults, recovered by request")


@cocotb.test()
async def test_retoggle_before_replay(dut):
    """A flit that A sent before it served B's request arrives R after the request and must not ask again.
    The first three flits that carry the request are corrupted, so the replay arrives R + 3 after the request, and a
    flit sent just before the one at R is corrupted. A restart at R would resend it only about 2R after it arrived.

    Every copy must come within L + 12 of its corrupted copy, and no replay may come from the timer.
    """
    await sweep(dut, 3501, [
        ("pre-replay flit at R", FullRate, [("carrier", HALF + 3), ("carrier", HALF + 4), ("carrier", HALF + 5),
                                             ("seq", (LOOP + 7, LOOP + 8)), ("pass", (LOOP + 9, LOOP + 9))]),
    ], "flit sent before the replay, R after the request")


@cocotb.test()
async def test_short_wait_epoch(dut):
    """B asks on a corrupted idle flit, leaves the wait on the next flit and asks again on the one after.

    Both B->A flits that follow the first request are corrupted. Every copy must come within L + 12 of its corrupted
    copy, and no replay may come from the timer.
    """
    await sweep(dut, 3502, [
        ("two waits one cycle apart", GapThenPair, [("ba", HALF + 1), ("ba", HALF + 2)]),
    ], "second wait right after a short one")


@cocotb.test()
async def test_loop_after_replayed_probe(dut):
    """B's first sequenced flit is corrupted, so its round trip contains a replay, and so is the B flit that opens
    the next round trip. A new A->B flit and its first replayed copy are then corrupted, and
    B must ask for that copy again within L + 12.
    """
    await start_clock(dut)
    env = await new_env(dut, 3503, half_delay=HALF, replay_timer=REPLAY_TIMER)
    await env.link_up(400)
    set_consumers(env, ready=1.0, lifetime=(1, 20))

    # Corrupt B's first sequenced flit, and the flit that opens the next round trip after it
    probe = {}

    def first_sequenced(flit, index, cycle):
        if "cycle" in probe or flit.kind != fl.KIND_SEQ:
            return False
        probe.update(cycle=cycle, seq=flit.seq)
        return True

    # The model of B's loop tells which new flit opens the next round trip
    loop = env.ab.rx.loop

    def later_new(flit, index, cycle):
        return (flit.kind == fl.KIND_SEQ and flit.seq == env.ba.next_new and loop.at(cycle) is not None
                and loop.probe is None and cycle >= loop.free)
    env.ba.channel.add_rule(first_sequenced)
    env.ba.channel.add_rule(later_new)
    set_traffic(env, RATES)
    await env.wait_until(lambda: "cycle" in probe, 3000, "B's first sequenced flit")
    env.info(f"B's first sequenced flit (seq {probe['seq']}) corrupted at cycle {probe['cycle']}")

    # Report the loop that the model measures for B's receiver as it changes
    async def report_loop():
        last = None
        while True:
            await env.cycles(1)
            loop = env.ab.rx.loop.value
            if loop != last:
                env.info(f"loop of B's receiver in the model now {loop}")
                last = loop
    watcher = cocotb.start_soon(report_loop())

    # Corrupt A's first new flit after its credit advertisement, sent once B's replayed first flit gives it credits
    await env.cycles(LOOP + 50 - (env.cycle - probe["cycle"]))
    failed = await run_point(env, AnySequenced(env), [("copy", 1)])
    watcher.cancel()
    env.stop_traffic()
    await env.quiesce()
    env.counters_match()
    env.credits_conserved()
    if failed:
        raise LinkCheckError("a replayed copy corrupted after a replayed round trip missed its bound")
    env.check("loop after a replayed probe")


# Runner entry
TEST_NAMES = [
    "test_quiet_burst_forward",
    "test_quiet_burst_reverse",
    "test_steady_forward",
    "test_steady_reverse",
    "test_burst_quiet_forward",
    "test_burst_quiet_reverse",
    "test_three_single_carrier",
    "test_three_burst_end",
    "test_three_quiet_wait",
    "test_three_recovered",
    "test_retoggle_before_replay",
    "test_short_wait_epoch",
    "test_loop_after_replayed_probe",
]


# Cases that fail on the design today, each with the failure it must end in
KNOWN_FAILURES = {
    "test_three_recovered": simbuild.KnownFailure(
        "at the end of a burst the first replayed copy of F arrives corrupted R edges after the request, where a bad "
        "CRC may still be a flit sent before the replay, so the receiver asks only at R + 3; with the first flit of "
        "that request lost the next copy comes after L + 13 cycles, against L + 12",
        r"ERROR .* burst into quiet, F \+ copy 1 \+ B->A @\+165: A->B seq 103 corrupted at cycle 17144, next copy "
        r"after 113 cycles, bound 112$"),
}


def test_names_complete():
    """Every cocotb test of the module has its own pytest case."""
    defined = [name for name in globals() if name.startswith("test_") and name not in PYTEST_ONLY]
    assert sorted(defined) == sorted(TEST_NAMES), set(defined) ^ set(TEST_NAMES)


# Run each test in its own simulator so that an assertion stop fails only that test
@pytest.mark.parametrize("name,known_failure", [pytest.param(name, simbuild.known_failure_of(name, 1, KNOWN_FAILURES),
                                                             id=name) for name in TEST_NAMES])
def test_link_pair_faults(name, known_failure):
    simbuild.run(link_pair_build(), Path(__file__).stem, name, known_failure=known_failure)


PYTEST_ONLY = ("test_names_complete", "test_link_pair_faults")
