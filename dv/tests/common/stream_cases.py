"""FIFO and skid buffer against a Python queue."""

import cocotb

from bench import StreamBench, drain, reset, run_random_traffic, start_clock

TRAFFIC_CYCLES = 3500
RESET_CYCLE = 2750
STREAM_WARMUP = 4


def shape(dut):
    width = len(dut.in_data)
    depth = 1 << (len(dut.count) - 1) if hasattr(dut, "count") else None
    return width, depth


async def start(dut, seed):
    width, depth = shape(dut)
    bench = StreamBench(dut, width, depth, seed)
    start_clock(dut)
    bench.clear()
    await reset(dut)
    dut._log.info("width %d, depth %s", width, depth if depth else "2 (skid)")
    return bench


async def stream_window(bench, cycles, label):
    # Both sides always active, so an item must leave every cycle after the warm-up
    missed = []
    for index in range(cycles):
        _, popped = await bench.cycle(1.0, 1.0)
        if index >= STREAM_WARMUP and not popped:
            missed.append(index)
    assert not missed, f"{label}: no item out in cycles {missed[:10]} of the window"


@cocotb.test()
async def random_traffic_with_reset(dut):
    """Random valid and ready, one reset in mid-traffic, then a full drain."""
    bench = await start(dut, seed=11)
    await run_random_traffic(bench, RESET_CYCLE, dut._log, "before reset")

    # The phase before the reset fills the buffer
    dut._log.info("reset with %d items held", len(bench.queue))
    assert bench.queue, "reset came with nothing held"
    bench.clear()
    await reset(dut)
    assert not bool(dut.out_valid.value), "output valid after reset"

    await run_random_traffic(bench, TRAFFIC_CYCLES, dut._log, "after reset")
    await drain(bench, 4 * (bench.depth or 2) + 16)
    dut._log.info(
        "passed: %d items in, %d out, %d dropped by the reset",
        bench.pushed,
        bench.popped,
        bench.dropped,
    )
    assert bench.pushed == bench.popped + bench.dropped


@cocotb.test()
async def full_throughput(dut):
    """One push and one pop every cycle from empty, from full and after stalls."""
    bench = await start(dut, seed=23)
    depth = bench.depth or 2

    dut._log.info("streaming from empty")
    await stream_window(bench, 300, "from empty")

    dut._log.info("filling, then streaming from full")
    for _ in range(2 * depth + 8):
        await bench.cycle(1.0, 0.0)
    assert len(bench.queue) == depth, f"held {len(bench.queue)} of {depth}"
    await stream_window(bench, 300, "from full")

    # Stalls of every length up to past the depth
    for stall in range(1, depth + 6):
        for _ in range(stall):
            await bench.cycle(1.0, 0.0)
        await stream_window(bench, 2 * depth + 12, f"after a {stall}-cycle stall")
    dut._log.info("stall lengths 1 to %d passed", depth + 5)

    await drain(bench, 4 * depth + 16)
    dut._log.info("passed: %d items in, %d out", bench.pushed, bench.popped)
