"""Reset synchronizer assertion and release."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from bench import CLOCK_NS


@cocotb.test()
async def assert_and_release(dut):
    """Output falls without a clock edge and rises on the second edge after release."""

    def released(trial):
        # Check the data copy against the reset output
        value = int(dut.rst_n_out.value)
        assert int(dut.release_out.value) == value, f"trial {trial}: release copy differs from the reset"
        return value

    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n_in.value = 0
    await ClockCycles(dut.clk, 3)
    assert released(-1) == 0, "output released while the input is low"

    for trial in range(20):
        # Release between edges
        await FallingEdge(dut.clk)
        await Timer(100 * (trial % 10) + 100, unit="ps")
        dut.rst_n_in.value = 1
        await RisingEdge(dut.clk)
        await Timer(100, unit="ps")
        assert released(trial) == 0, f"trial {trial}: released after one edge"
        await RisingEdge(dut.clk)
        await Timer(100, unit="ps")
        assert released(trial) == 1, f"trial {trial}: not released after two edges"
        await ClockCycles(dut.clk, 1 + trial % 3)

        # Assert between edges, with no edge needed
        await FallingEdge(dut.clk)
        await Timer(300, unit="ps")
        dut.rst_n_in.value = 0
        await Timer(100, unit="ps")
        assert released(trial) == 0, f"trial {trial}: assertion waited for a clock"
        await ClockCycles(dut.clk, 1 + trial % 2)
    dut._log.info("passed: 20 assert and release trials")
