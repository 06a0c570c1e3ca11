"""CRC-32 matrix against zlib."""

import random
import zlib

import cocotb
from cocotb.triggers import Timer

BODY_BYTES = 68
BODY_BITS = BODY_BYTES * 8
SLOT_MASK = ((1 << BODY_BITS) - 1) ^ 0xFFFFFFFF
ZERO_CRC = zlib.crc32(bytes(BODY_BYTES))
RANDOM_BODIES = 2500


def reference(value):
    return zlib.crc32(value.to_bytes(BODY_BYTES, "little"))


async def check_body(dut, value):
    dut.body.value = value
    await Timer(1, unit="ns")
    expected = reference(value)
    crc = dut.crc.value.to_unsigned()
    slots_part = dut.slots_part.value.to_unsigned()
    ctrl_part = dut.ctrl_part.value.to_unsigned()

    # Full CRC
    assert crc == expected, f"body {value:#x}: crc {crc:08x}, zlib {expected:08x}"

    # Each part alone is the CRC of the body with the other field zero
    slots_expected = reference(value & SLOT_MASK) ^ ZERO_CRC
    ctrl_expected = reference(value & 0xFFFFFFFF) ^ ZERO_CRC
    assert slots_part == slots_expected, f"body {value:#x}: slot part {slots_part:08x}"
    assert ctrl_part == ctrl_expected, f"body {value:#x}: control part {ctrl_part:08x}"

    # Split identity
    assert slots_part ^ ctrl_part ^ ZERO_CRC == crc, f"body {value:#x}: split identity fails"


@cocotb.test()
async def crc_fixed_bodies(dut):
    """All-zero, all-one and single-bit bodies."""
    dut._log.info("checking all-zero and all-one bodies")
    await check_body(dut, 0)
    await check_body(dut, (1 << BODY_BITS) - 1)

    dut._log.info("checking %d single-bit bodies", BODY_BITS)
    for bit in range(BODY_BITS):
        await check_body(dut, 1 << bit)


@cocotb.test()
async def crc_random_bodies(dut):
    """Random bodies against zlib.crc32 and the split identity."""
    generator = random.Random(0x5EED_C0C0)
    for index in range(RANDOM_BODIES):
        await check_body(dut, generator.getrandbits(BODY_BITS))
        if (index + 1) % 500 == 0:
            dut._log.info("checked %d of %d random bodies", index + 1, RANDOM_BODIES)
