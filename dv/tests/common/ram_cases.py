"""Single-port RAM wrapper read-after-write."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from bench import CLOCK_NS

RANDOM_CYCLES = 6000


class RamBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.wdata)
        self.random = random.Random(seed)
        self.memory = {}
        self.expected = None
        self.reads = 0
        self.writes = 0

    async def cycle(self, op, addr=0, data=0):
        dut = self.dut
        await FallingEdge(dut.clk)

        # Read data from the last read, held since
        if self.expected is not None:
            seen = dut.rdata.value.to_unsigned()
            assert seen == self.expected, f"rdata {seen:#x}, expected {self.expected:#x}"

        dut.ce.value = int(op != "idle")
        dut.we.value = int(op == "write")
        dut.addr.value = addr
        dut.wdata.value = data
        if op == "write":
            self.memory[addr] = data
            self.writes += 1
        elif op == "read":
            self.expected = self.memory.get(addr)
            self.reads += 1


@cocotb.test()
async def read_after_write(dut):
    """Fill, then random reads, writes and idles with the read data held between reads."""
    depth = int(os.environ["RAM_DEPTH"])
    bench = RamBench(dut, seed=depth * 7 + len(dut.wdata))
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut._log.info("depth %d, width %d", depth, bench.width)

    # Fill every address, reading each back at once
    for addr in range(depth):
        await bench.cycle("write", addr, bench.random.getrandbits(bench.width))
        await bench.cycle("read", addr)
    dut._log.info("filled and read back %d addresses", depth)

    # Random mix, often reading the address just written
    last_write = 0
    for index in range(RANDOM_CYCLES):
        choice = bench.random.random()
        if choice < 0.35:
            last_write = bench.random.randrange(depth)
            await bench.cycle("write", last_write, bench.random.getrandbits(bench.width))
        elif choice < 0.5:
            await bench.cycle("read", last_write)
        elif choice < 0.85:
            await bench.cycle("read", bench.random.randrange(depth))
        else:
            await bench.cycle("idle", bench.random.randrange(depth))
        if (index + 1) % 2000 == 0:
            dut._log.info(
                "cycle %d: %d writes, %d reads checked", index + 1, bench.writes, bench.reads
            )

    await bench.cycle("idle")
    await bench.cycle("idle")
    dut._log.info("passed: %d writes, %d reads", bench.writes, bench.reads)
