"""Held-grant merge: per-source order, stable payload and round-robin fairness."""

import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from bench import reset, start_clock

CYCLES = 5000
WIDTH = 16


@cocotb.test()
async def merge_streams(dut):
    """Random sources and output backpressure against per-source queues."""
    count = len(dut.in_valid)
    generator = random.Random(300 + count)
    start_clock(dut)
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    await reset(dut)
    dut._log.info("%d sources", count)

    pending = [None] * count
    sent = [collections.deque() for _ in range(count)]
    waited = [0] * count
    shown = None
    taken = 0
    worst = 0
    for index in range(CYCLES):
        await FallingEdge(dut.clk)

        # Sources hold an item until it is taken
        chance = 0.9 if (index // 1000) % 2 else 0.4
        for source in range(count):
            if pending[source] is None and generator.random() < chance:
                pending[source] = (source << 12) | generator.getrandbits(12)
        ready = generator.random() < (0.3 if (index // 700) % 2 else 0.9)
        dut.in_valid.value = sum(1 << s for s in range(count) if pending[s] is not None)
        dut.in_data.value = sum((pending[s] or 0) << (s * WIDTH) for s in range(count))
        dut.out_ready.value = int(ready)
        await ReadOnly()

        valid = bool(dut.out_valid.value)
        assert valid == any(p is not None for p in pending), f"cycle {index}: out_valid"
        if shown is not None:
            assert valid, f"cycle {index}: a shown item was withdrawn"
            assert dut.out_data.value.to_unsigned() == shown, f"cycle {index}: payload changed"
        if not valid:
            shown = None
            continue
        data = dut.out_data.value.to_unsigned()
        source = dut.out_source.value.to_unsigned()
        assert pending[source] == data, f"cycle {index}: source {source} shows {data:#x}"
        in_ready = dut.in_ready.value.to_unsigned()
        assert in_ready == ((1 << source) if ready else 0), f"cycle {index}: in_ready {in_ready:#x}"

        # Score the handshake and the waits of the others
        if ready:
            sent[source].append(data)
            pending[source] = None
            shown = None
            taken += 1
            waited[source] = 0
            for other in range(count):
                if pending[other] is not None and other != source:
                    waited[other] += 1
                    worst = max(worst, waited[other])
                    assert waited[other] <= count - 1, f"cycle {index}: source {other} passed over"
        else:
            shown = data

    assert taken > CYCLES // 4, f"only {taken} items in {CYCLES} cycles"
    dut._log.info("passed: %d items, longest wait %d of at most %d", taken, worst, count - 1)
