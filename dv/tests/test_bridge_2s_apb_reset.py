# Two-socket APB reset and undefined-bit tests

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from tlm.bench2s import SOCKETS, Bench  # noqa: E402

# Offsets, resets and defined fields from the APB registers section of the interface specification
SOCKET = 0x004
LINK_CTRL = 0x008
LINK_STATUS = 0x00C
REPLAY_TIMER = 0x010
REPLAY_LIMIT = 0x014
REQ_CREDIT_SPLIT = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
ERR_STATUS = 0x040
COUNTER_BASE = 0x080
COUNTER_WORDS = 24
RANGE_BASE = 0x100
RANGE_ENTRIES = 16
RANGE_STRIDE = 16
RANGE_WORDS = ((0x0, 0xFFFF_FFC0), (0x4, 0x0000_FFFF), (0x8, 0xFFFF_FFC0), (0xC, 0x8300_FFFF))
RESETS = {SOCKET: 0, LINK_CTRL: 0, REPLAY_TIMER: 1024, REPLAY_LIMIT: 8, REQ_CREDIT_SPLIT: 0x80, IRQ_ENABLE: 0}

# Internal reset ends at the second edge after rst_n rises, so the third is the first working edge
FIRST_WORKING_EDGE = 3
# This test's own limit for a transfer held across the release, as the specification gives none
COMPLETION_LIMIT = 16
HOLD_EDGES = 6


def counter_word(index):
    return COUNTER_BASE + 4 * index


def range_word(entry, offset):
    return RANGE_BASE + RANGE_STRIDE * entry + offset


def expected_after(register, written, before):
    """Read-back value of a writable register after a write, from the register table."""
    if register == SOCKET:
        return written & 0x3
    if register == LINK_CTRL:
        return before | (written & 0x1)
    if register == REPLAY_TIMER:
        return written & 0xFFFF
    if register == REPLAY_LIMIT:
        return written & 0xFF
    if register == REQ_CREDIT_SPLIT:
        fields = [(written >> shift) & 0xFF for shift in (0, 8, 16)]
        return before if sum(fields) > 128 else fields[0]
    if register == IRQ_ENABLE:
        return written & 0x7FE
    if register in (IRQ_STATUS, ERR_STATUS) or COUNTER_BASE <= register < COUNTER_BASE + 4 * COUNTER_WORDS:
        return 0
    for entry in range(RANGE_ENTRIES):
        for offset, mask in RANGE_WORDS:
            if register == range_word(entry, offset):
                return written & mask
    raise ValueError(f"no table entry for register {register:#05x}")


def write_error(register, written):
    """pslverr for a write to a writable register while every LINK_CTRL bit is clear."""
    if register == REQ_CREDIT_SPLIT:
        return sum((written >> shift) & 0xFF for shift in (0, 8, 16)) > 128
    return False


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_undefined_bits(dut):
    """Every writable register keeps only its defined fields: bits that a register does not define read as 0
    and ignore writes. All ones and then all zeros go to each register, each read back against the table.
    """
    bench = Bench(dut, 4)
    await bench.start()
    await bench.system_reset(seed=1)
    await bench.cycles(2)
    # REQ_CREDIT_SPLIT goes ahead of LINK_CTRL, which refuses its writes once set
    registers = [SOCKET, REPLAY_TIMER, REPLAY_LIMIT, REQ_CREDIT_SPLIT, IRQ_STATUS, IRQ_ENABLE, ERR_STATUS]
    registers += [counter_word(index) for index in range(COUNTER_WORDS)]
    registers += [range_word(entry, offset) for entry in range(RANGE_ENTRIES) for offset, _ in RANGE_WORDS]
    registers.append(LINK_CTRL)
    for socket in SOCKETS:
        apb = bench.apb[socket]
        wrong = []
        for register in registers:
            value = RESETS.get(register, 0)
            for written in (0xFFFF_FFFF, 0x0000_0000):
                await apb.write(register, written, expect_error=write_error(register, written))
                value = expected_after(register, written, value)
                seen = await apb.read(register)
                if seen != value:
                    wrong.append(f"{register:#05x} reads {seen:#010x} after a write of {written:#010x}, "
                                 f"expected {value:#010x}")

            # Restore the reset value so that the link later forms with the usual timer and split
            if register in RESETS and register != LINK_CTRL:
                await apb.write(register, RESETS[register])

            # Check undefined bits of a split that passes the sum check
            if register == REQ_CREDIT_SPLIT:
                await apb.write(REQ_CREDIT_SPLIT, 0xFF00_0040)
                seen = await apb.read(REQ_CREDIT_SPLIT)
                if seen != 0x40:
                    wrong.append(f"{REQ_CREDIT_SPLIT:#05x} reads {seen:#010x} after a write of 0xff000040, "
                                 f"expected 0x00000040")
                await apb.write(REQ_CREDIT_SPLIT, RESETS[REQ_CREDIT_SPLIT])
        for text in wrong:
            bench.fail(f"socket {socket}: {text}")
        bench.info(f"socket {socket}: {len(registers)} registers written with all ones and all zeros, "
                   f"{len(wrong)} read back wrong")
    bench.check("test_undefined_bits")


class HeldWrite:
    """One APB write driven edge by edge across a reset release, held until apb_pready completes it."""

    def __init__(self, bench, socket, register, value, setup_edge):
        self.bench = bench
        self.socket = socket
        self.ports = bench.ports[socket]
        self.register = register
        self.value = value
        self.setup_edge = setup_edge
        self.done_edge = None
        self.early = []

    def drive(self, edge):
        """Inputs for the edge numbered `edge` relative to the first edge after rst_n rises (1)."""
        ports = self.ports
        if self.done_edge is not None or edge < self.setup_edge:
            self.bench.apb[self.socket].idle()
            return
        ports.apb_psel.value = 1
        ports.apb_penable.value = int(edge > self.setup_edge)
        ports.apb_pwrite.value = 1
        ports.apb_paddr.value = self.register
        ports.apb_pwdata.value = self.value

    def sample(self, edge):
        ports = self.ports
        if self.done_edge is not None or edge <= self.setup_edge:
            return
        if int(ports.apb_pready.value):
            self.done_edge = edge
            if edge < FIRST_WORKING_EDGE:
                self.early.append(edge)


async def write_across_release(bench, setup_edge, writes):
    """Hold both sockets in reset, release them and run the writes; edges count from the first edge after release."""
    for socket in SOCKETS:
        bench.apb[socket].idle()
        bench.apb[socket].busy = True
        bench.assert_reset(socket)
    held = [HeldWrite(bench, socket, register, value, setup_edge) for socket, register, value in writes]
    edge = -HOLD_EDGES
    while edge <= COMPLETION_LIMIT:
        # Release between the edges numbered 0 and 1
        if edge == 1:
            for socket in SOCKETS:
                bench.release(socket)
        for write in held:
            write.drive(edge)
        await ReadOnly()
        for write in held:
            write.sample(edge)
        await RisingEdge(bench.clk)
        if all(write.done_edge is not None for write in held):
            break
        edge += 1
    for socket in SOCKETS:
        bench.apb[socket].idle()
        bench.apb[socket].busy = False
    await RisingEdge(bench.clk)
    return held


async def edges(bench, count):
    """Wait without stopping at earlier failures, so that every setup edge of the sweep is reported."""
    for _ in range(count):
        await RisingEdge(bench.clk)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_transfer_in_reset(dut):
    """No APB transfer completes while the block is in reset. A write whose setup or access cycle falls while
    rst_n is low, or at the first two edges after it rises, is held (apb_pready low) until the reset has ended
    and then takes effect. The setup edge is swept from deep in reset to after the synchronizer.
    """
    bench = Bench(dut, 4)
    await bench.start()
    plan = [(SOCKET, 0x2), (REPLAY_LIMIT, 0x33), (range_word(3, 0x4), 0x1234), (REPLAY_TIMER, 0x0777)]
    lost = []
    for setup_edge in range(-4, 4):
        register, value = plan[(setup_edge + 4) % len(plan)]
        writes = [(socket, register, value + socket) for socket in SOCKETS]
        held = await write_across_release(bench, setup_edge, writes)
        await edges(bench, 2)
        for write in held:
            seen = await bench.apb[write.socket].read(register)
            label = (f"socket {write.socket} write {register:#05x} = {write.value:#x}, setup at edge {setup_edge} "
                     f"(1 is the first edge after rst_n rises)")
            bench.info(f"{label}: completed at edge {write.done_edge}, reads back {seen:#x}")
            problems = []
            if write.done_edge is None:
                problems.append(f"apb_pready never rose within {COMPLETION_LIMIT} edges of the release")
            elif write.early:
                problems.append(f"completed at edge {write.done_edge}, while the block was still in reset (first "
                                f"working edge {FIRST_WORKING_EDGE})")
            if seen != write.value:
                lost.append(setup_edge)
                problems.append(f"reads back {seen:#x}, so the write did not take effect")
            if problems:
                bench.fail(f"{label}: {', and '.join(problems)}")
    bench.info(f"writes lost at setup edges {sorted(set(lost))}")

    # Enable both links across the release, which must then come up
    bench.info("LINK_CTRL written on both sockets with its setup at the first edge after release")
    await write_across_release(bench, 1, [(socket, LINK_CTRL, 1) for socket in SOCKETS])
    await edges(bench, 400)
    for socket in SOCKETS:
        status = await bench.apb[socket].read(LINK_STATUS)
        bench.info(f"socket {socket} LINK_STATUS {status:#x} 400 edges after the LINK_CTRL write")
        if not status & 1:
            bench.fail(f"socket {socket}: link not up after LINK_CTRL was written across the release "
                       f"(LINK_STATUS {status:#x})")
    bench.check("test_transfer_in_reset")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_access_cut_by_reset(dut):
    """An access cycle under way when rst_n falls on one bridge alone is held through the reset, completes at the
    first working edge and takes effect."""
    bench = Bench(dut, 4)
    await bench.start()
    for socket in SOCKETS:
        bench.release(socket)
    await edges(bench, 8)
    socket = 0
    apb = bench.apb[socket]
    ports = bench.ports[socket]
    apb.busy = True

    # Drive the setup cycle of a LINK_CTRL write
    bench.info(f"socket {socket}: LINK_CTRL write with rst_n falling in its access cycle")
    ports.apb_psel.value = 1
    ports.apb_penable.value = 0
    ports.apb_pwrite.value = 1
    ports.apb_paddr.value = LINK_CTRL
    ports.apb_pwdata.value = 1
    await RisingEdge(bench.clk)

    # Start the access cycle and reset this bridge alone before its first edge
    ports.apb_penable.value = 1
    bench.assert_reset(socket)
    for edge in range(HOLD_EDGES):
        await ReadOnly()
        if int(ports.apb_pready.value):
            bench.fail(f"socket {socket}: apb_pready high {edge} edges into the reset")
        await RisingEdge(bench.clk)

    # Release and count the edges to completion
    bench.release(socket)
    done_edge = None
    slverr = None
    for edge in range(1, COMPLETION_LIMIT + 1):
        await ReadOnly()
        if int(ports.apb_pready.value):
            done_edge = edge
            slverr = int(ports.apb_pslverr.value)
            await RisingEdge(bench.clk)
            break
        await RisingEdge(bench.clk)
    apb.idle()
    apb.busy = False
    bench.info(f"socket {socket}: write completed at edge {done_edge} after the release, pslverr {slverr}")
    if done_edge != FIRST_WORKING_EDGE:
        bench.fail(f"socket {socket}: write completed at edge {done_edge}, {FIRST_WORKING_EDGE} expected")
    if slverr:
        bench.fail(f"socket {socket}: write completed with pslverr")

    # Check that the write took effect on the reset registers
    await edges(bench, 2)
    link_ctrl = await apb.read(LINK_CTRL)
    socket_id = await apb.read(SOCKET)
    bench.info(f"socket {socket}: LINK_CTRL {link_ctrl:#x}, SOCKET {socket_id:#x} after the release")
    if link_ctrl != 1:
        bench.fail(f"socket {socket}: LINK_CTRL reads {link_ctrl:#x}, so the held write did not take effect")
    if socket_id != RESETS[SOCKET]:
        bench.fail(f"socket {socket}: SOCKET reads {socket_id:#x}, {RESETS[SOCKET]:#x} after reset expected")
    bench.check("test_access_cut_by_reset")


TEST_NAMES = ["test_undefined_bits", "test_transfer_in_reset", "test_access_cut_by_reset"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_apb_reset = bridge_2s_cases(__name__, TEST_NAMES)
