"""One-entry input slot against a Python model."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from bench import reset, start_clock

TRAFFIC_CYCLES = 4000
RESET_CYCLE = 3000


class SlotBench:
    """Drives the slot on the falling edge and checks every output once the inputs have settled.

    The model keeps the item held in the slot and the item offered at the input. An offered item
    is taken when the slot is empty and no hold is raised, passes straight out when the consumer
    is ready, and is otherwise kept. The output is the held item first.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.in_data)
        self.random = random.Random(seed)
        self.held = None
        self.offered = None
        self.taken = []
        self.sent = []
        self.passed = 0

    def clear(self):
        self.held = None
        self.offered = None
        self.dut.in_valid.value = 0
        self.dut.in_hold.value = 0
        self.dut.out_ready.value = 0

    async def cycle(self, offer_chance, hold_chance, ready_chance):
        dut = self.dut
        await FallingEdge(dut.clk)
        if self.offered is None and self.random.random() < offer_chance:
            self.offered = self.random.getrandbits(self.width)
        hold = self.random.random() < hold_chance
        ready = self.random.random() < ready_chance
        dut.in_valid.value = int(self.offered is not None)
        if self.offered is not None:
            dut.in_data.value = self.offered
        dut.in_hold.value = int(hold)
        dut.out_ready.value = int(ready)
        await ReadOnly()

        # Outputs the model expects in this cycle
        in_ready = self.held is None and not hold
        passing = self.offered if (self.held is None and not hold) else None
        head = self.held if self.held is not None else passing
        assert int(dut.in_ready.value) == int(in_ready), f"in_ready {int(dut.in_ready.value)}, model {int(in_ready)}"
        assert int(dut.out_valid.value) == int(head is not None), \
            f"out_valid {int(dut.out_valid.value)}, model {int(head is not None)}"
        if head is not None:
            seen = dut.out_data.value.to_unsigned()
            assert seen == head, f"out_data {seen:#x}, model {head:#x}"

        # Handshakes at the coming edge
        if passing is not None:
            self.taken.append(passing)
            self.offered = None
        if head is not None and ready:
            self.sent.append(head)
            if self.held is not None:
                self.held = None
            else:
                self.passed += 1
                passing = None
        if passing is not None:
            self.held = passing


async def start(dut, seed):
    bench = SlotBench(dut, seed)
    start_clock(dut)
    bench.clear()
    await reset(dut)
    return bench


async def random_run(bench, cycles, log, label):
    rates = [(0.9, 0.0, 0.9), (0.9, 0.3, 0.5), (1.0, 0.0, 1.0), (0.5, 0.5, 0.2), (1.0, 0.1, 0.1), (0.2, 0.0, 1.0)]
    for index in range(cycles):
        if index % 500 == 0:
            offer, hold, ready = rates[(index // 500) % len(rates)]
            log.info("%s: cycle %d, offer %.1f hold %.1f ready %.1f, %d taken, %d sent",
                     label, index, offer, hold, ready, len(bench.taken), len(bench.sent))
        await bench.cycle(offer, hold, ready)


@cocotb.test()
async def random_traffic_with_reset(dut):
    """Random offers, holds and readies, a reset with an item held, then a drain."""
    bench = await start(dut, seed=31)
    await random_run(bench, RESET_CYCLE, dut._log, "before reset")
    while bench.held is None:
        await bench.cycle(1.0, 0.0, 0.0)
    dut._log.info("reset with an item held")
    bench.taken = bench.taken[:len(bench.sent)]
    await FallingEdge(dut.clk)
    bench.clear()
    await reset(dut)
    await ReadOnly()
    assert not int(dut.out_valid.value), "output valid after reset"
    assert int(dut.in_ready.value), "input not ready after reset"

    await random_run(bench, TRAFFIC_CYCLES, dut._log, "after reset")
    for _ in range(4):
        await bench.cycle(0.0, 0.0, 1.0)
    assert bench.held is None and bench.offered is None, "items left after the drain"
    assert bench.sent == bench.taken, "items out differ from items in, in order"
    dut._log.info("passed: %d items, %d passed straight through", len(bench.sent), bench.passed)


@cocotb.test()
async def pass_through_rate(dut):
    """With no hold and a ready consumer, an item goes through in its own cycle, every cycle."""
    bench = await start(dut, seed=37)
    for _ in range(200):
        await bench.cycle(1.0, 0.0, 1.0)
    assert bench.passed == 200, f"{bench.passed} of 200 items passed in their own cycle"

    # One refused cycle keeps one item, and the next item waits behind it for one cycle only
    await bench.cycle(1.0, 0.0, 0.0)
    assert bench.held is not None, "the refused item was not kept"
    before = len(bench.sent)
    for _ in range(10):
        await bench.cycle(1.0, 0.0, 1.0)
    assert len(bench.sent) - before == 10, f"{len(bench.sent) - before} items out in 10 ready cycles"
    assert bench.sent == bench.taken[:len(bench.sent)]
    dut._log.info("passed: %d items, %d straight through", len(bench.sent), bench.passed)
