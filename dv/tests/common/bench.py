"""Clock, reset and stream helpers shared by the common-library tests."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_NS = 2.5


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


async def reset(dut, cycles=3):
    # Assert away from the clock edge and release on a falling edge
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles, rising=False)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


class StreamBench:
    """Drives a valid/ready stream and checks it against a Python queue.

    Inputs are driven and outputs sampled on the falling edge, where every
    registered output is settled, so a handshake seen there happens on the
    following rising edge.
    """

    def __init__(self, dut, width, depth=None, seed=1):
        self.dut = dut
        self.width = width
        self.depth = depth
        self.random = random.Random(seed)
        self.queue = collections.deque()
        self.pending = None
        self.pushed = 0
        self.popped = 0
        self.dropped = 0

    def clear(self):
        self.dropped += len(self.queue)
        self.queue.clear()
        self.pending = None
        self.dut.in_valid.value = 0
        self.dut.out_ready.value = 0

    async def cycle(self, push_chance, pop_chance):
        dut = self.dut
        await FallingEdge(dut.clk)

        # Occupancy against the model
        if self.depth is not None:
            count = dut.count.value.to_unsigned()
            assert count == len(self.queue), f"count {count}, model {len(self.queue)}"

        # Offer an item, holding a refused one
        if self.pending is None and self.random.random() < push_chance:
            self.pending = self.random.getrandbits(self.width)
        dut.in_valid.value = int(self.pending is not None)
        if self.pending is not None:
            dut.in_data.value = self.pending
        ready = self.random.random() < pop_chance
        dut.out_ready.value = int(ready)

        # Score the handshakes of the coming edge
        popped = ready and bool(dut.out_valid.value)
        pushed = self.pending is not None and bool(dut.in_ready.value)
        if popped:
            assert self.queue, "output valid while the model is empty"
            expected = self.queue.popleft()
            seen = dut.out_data.value.to_unsigned()
            assert seen == expected, f"item {self.popped}: seen {seen:#x}, expected {expected:#x}"
            self.popped += 1
        if pushed:
            self.queue.append(self.pending)
            self.pending = None
            self.pushed += 1
        return pushed, popped


async def run_random_traffic(bench, cycles, log, label):
    # Random valid and ready with changing rates
    rates = [(0.9, 0.9), (0.5, 0.9), (0.9, 0.4), (0.3, 0.3), (1.0, 1.0), (1.0, 0.1), (0.1, 1.0)]
    for index in range(cycles):
        if index % 500 == 0:
            push_chance, pop_chance = rates[(index // 500) % len(rates)]
            log.info(
                "%s: cycle %d, push %.1f pop %.1f, %d in, %d out",
                label,
                index,
                push_chance,
                pop_chance,
                bench.pushed,
                bench.popped,
            )
        await bench.cycle(push_chance, pop_chance)


async def drain(bench, limit):
    # Pop everything left, then check nothing remains
    for _ in range(limit):
        if not bench.queue:
            break
        await bench.cycle(0.0, 1.0)
    assert not bench.queue, f"{len(bench.queue)} items never came out"
    await bench.cycle(0.0, 1.0)
    assert not bool(bench.dut.out_valid.value), "output valid after the last item"
