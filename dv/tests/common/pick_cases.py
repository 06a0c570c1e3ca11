"""Rotating-priority pick: exact order against a model and bounded waiting."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from bench import reset, start_clock

CYCLES = 6000


class PickModel:
    """Registered pick with a pointer that moves past every loaded winner."""

    def __init__(self, count, recheck):
        self.count = count
        self.recheck = recheck
        self.pointer = 0
        self.valid = False
        self.index = 0

    def step(self, request, take):
        held_gone = self.recheck and self.valid and not request[self.index]
        refill = (not self.valid) or take or held_gone
        open_request = list(request)
        if take:
            open_request[self.index] = False
        winner = None
        for offset in range(self.count):
            candidate = (self.pointer + offset) % self.count
            if open_request[candidate]:
                winner = candidate
                break
        # The pointer wraps to index 0 past the last requester
        if winner is not None and self.pointer > 0:
            above = [i for i in range(self.pointer, self.count) if open_request[i]]
            winner = above[0] if above else next(i for i in range(self.count) if open_request[i])
        load = refill and winner is not None
        if refill:
            self.valid = load
            if load:
                self.index = winner
                self.pointer = winner + 1
        return load, winner


@cocotb.test()
async def rotating_pick(dut):
    """Flag-style and level-style requesters, random takes, exact picks."""
    count = len(dut.request)
    recheck = int(os.environ.get("PICK_RECHECK", "0"))
    generator = random.Random(200 + count + recheck)
    start_clock(dut)
    dut.request.value = 0
    dut.take.value = 0
    await reset(dut)
    dut._log.info("%d requesters, recheck %d", count, recheck)

    model = PickModel(count, recheck)
    requests = [False] * count
    clear_next = None
    waited = [0] * count
    worst = 0
    loads = 0
    for index in range(CYCLES):
        await FallingEdge(dut.clk)

        # Level requests stay up until the cycle after their take, or drop at random with recheck
        if clear_next is not None:
            requests[clear_next] = False
            clear_next = None
        chance = 0.8 if (index // 1000) % 2 else 0.2
        for requester in range(count):
            if not requests[requester] and generator.random() < chance / max(1, count // 8):
                requests[requester] = True
            elif recheck and requests[requester] and generator.random() < 0.02:
                if not (model.valid and model.index == requester):
                    requests[requester] = False
                elif generator.random() < 0.5:
                    requests[requester] = False
        take = model.valid and requests[model.index] and generator.random() < 0.6
        dut.request.value = sum(1 << requester for requester in range(count) if requests[requester])
        dut.take.value = int(take)
        await ReadOnly()

        # Compare the held pick and the load with the model
        assert bool(dut.pick_valid.value) == model.valid, f"cycle {index}: pick_valid"
        if model.valid:
            seen = dut.pick_index.value.to_unsigned()
            assert seen == model.index, f"cycle {index}: pick {seen}, expected {model.index}"
        taken_index = model.index
        load, winner = model.step(requests, take)
        assert bool(dut.load.value) == load, f"cycle {index}: load {dut.load.value}, expected {load}"
        if load:
            seen = dut.load_index.value.to_unsigned()
            assert seen == winner, f"cycle {index}: load index {seen}, expected {winner}"
        if take:
            clear_next = taken_index

        # Every waiting requester is loaded within count - 1 other loads
        if load:
            loads += 1
            waited[winner] = 0
            for requester in range(count):
                if requests[requester] and requester != winner and requester != taken_index:
                    waited[requester] += 1
                    worst = max(worst, waited[requester])
                    assert waited[requester] <= count - 1, (
                        f"cycle {index}: requester {requester} passed over {waited[requester]} times"
                    )
        for requester in range(count):
            if not requests[requester]:
                waited[requester] = 0
        if (index + 1) % 2000 == 0:
            dut._log.info("cycle %d: %d loads, longest wait %d", index + 1, loads, worst)

    assert loads > CYCLES // 10, f"only {loads} loads in {CYCLES} cycles"
    dut._log.info("passed: %d loads, longest wait %d of at most %d", loads, worst, count - 1)
