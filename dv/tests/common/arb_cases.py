"""Round-robin arbiter fairness and grant order."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from bench import reset, start_clock

CYCLES = 5000


@cocotb.test()
async def round_robin(dut):
    """Held requests, random advance: exact round-robin order and bounded waiting."""
    count = len(dut.req)
    generator = random.Random(100 + count)
    start_clock(dut)
    dut.req.value = 0
    dut.advance.value = 0
    await reset(dut)
    dut._log.info("%d requesters", count)

    requests = [False] * count
    waited = [0] * count
    worst = 0
    pointer = 0
    taken = 0
    for index in range(CYCLES):
        await FallingEdge(dut.clk)

        # Requests stay up until taken
        chance = 0.9 if (index // 1000) % 2 else 0.3
        for requester in range(count):
            if not requests[requester] and generator.random() < chance:
                requests[requester] = True
        advance = generator.random() < 0.7
        dut.req.value = sum(1 << requester for requester in range(count) if requests[requester])
        dut.advance.value = int(advance)
        await ReadOnly()
        grant = dut.grant.value.to_unsigned()

        # Expected winner: first requester from the pointer on
        winner = None
        for offset in range(count):
            candidate = (pointer + offset) % count
            if requests[candidate]:
                winner = candidate
                break
        expected = 0 if winner is None else 1 << winner
        assert grant == expected, f"cycle {index}: grant {grant:#x}, expected {expected:#x}"

        # Move the pointer and track waiting
        if advance and winner is not None:
            pointer = (winner + 1) % count
            requests[winner] = False
            waited[winner] = 0
            taken += 1
            for requester in range(count):
                if requests[requester] and requester != winner:
                    waited[requester] += 1
                    worst = max(worst, waited[requester])
                    assert waited[requester] <= count - 1, (
                        f"cycle {index}: requester {requester} passed over {waited[requester]} times"
                    )
        if (index + 1) % 1000 == 0:
            dut._log.info("cycle %d: %d grants taken, longest wait %d", index + 1, taken, worst)

    dut._log.info("passed: %d grants, longest wait %d of at most %d", taken, worst, count - 1)
