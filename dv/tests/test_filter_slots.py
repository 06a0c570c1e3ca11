# Filter input slot tests

import os
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

import simbuild  # noqa: E402
from tlm.filter_model import (  # noqa: E402
    ALLOC,
    ALLOCATED,
    HIT,
    LINE_SHIFT,
    OP_NAMES,
    RELEASE,
    UPDATE,
    VICTIM,
    WAYS,
    FilterModel,
    status_name,
)

CLOCK_NS = 2.5

# Cycles a directed step may take before the case gives up
STEP_LIMIT = 200

# Snoop-engine updates clear presence and U, and set nothing
SNOOP_U_WRITE = 1
SNOOP_U_VALUE = 0


class SlotCheckError(AssertionError):
    pass


class Request:
    def __init__(self, op, line, tag, set_mask=0, clear_mask=0, unique_write=0, unique_value=0):
        self.op = op
        self.line = line
        self.tag = tag
        self.set_mask = set_mask
        self.clear_mask = clear_mask
        self.unique_write = unique_write
        self.unique_value = unique_value
        self.accepted = None
        self.answered = None
        self.answer = None

    def describe(self):
        return f"{OP_NAMES[self.op]} line {self.line:#x} tag {self.tag}"


class Update:
    def __init__(self, line, clear_mask):
        self.line = line
        self.clear_mask = clear_mask
        self.accepted = None
        self.issued = None

    def describe(self):
        return f"snoop-engine update line {self.line:#x} clear {self.clear_mask:b}"


class SlotBench:
    """Drives mcb_filter_top cycle by cycle and predicts every answer from the filter model.

    The model takes a snoop-engine update when the update port takes it, and a proxy operation
    when it is answered. That is the order the specification gives the proxy: an answer shows
    every update the port took before the answer's cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.sets = int(os.environ.get("FILTER_SETS", "16"))
        self.presence_width = len(dut.flt_req_set_mask)
        self.model = FilterModel(self.sets, self.presence_width)
        self.cycle = 0
        self.proxy_queue = deque()
        self.up_queue = deque()
        self.proxy_current = None
        self.up_current = None
        self.outstanding = deque()
        self.answers = []
        self.up_full_cycles = set()
        self.errors = []

    def line(self, index, tag):
        return (tag << (self.sets.bit_length() - 1)) | index

    def fail(self, stimulus, expected, seen):
        text = f"cycle {self.cycle}: {stimulus}: expected {expected}, seen {seen}"
        self.log.error(text)
        self.errors.append(text)

    def request(self, op, line, tag, **fields):
        item = Request(op, line, tag, **fields)
        self.proxy_queue.append(item)
        return item

    def update(self, line, clear_mask):
        item = Update(line, clear_mask)
        self.up_queue.append(item)
        return item

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("flt_req_valid", "flt_req_op", "flt_req_addr", "flt_req_tag", "flt_req_set_mask",
                     "flt_req_clear_mask", "flt_req_u_write", "flt_req_u_value", "flt_req_mark", "flt_req_unmark",
                     "prx_victim_block", "flt_free_valid", "flt_free_tag", "se_lk_valid", "se_lk_addr",
                     "se_up_valid", "se_up_addr", "se_up_clear_mask", "se_up_set_mask", "se_up_u_write",
                     "se_up_u_value", "drop_valid", "drop_link"):
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        for _ in range(5):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.log.info(f"reset released; SETS {self.sets}, PRESENCE_W {self.presence_width}")

        # Wait for the table clear to end
        for _ in range(2 * self.sets + 64):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.flt_req_ready.value) == 1:
                break
        else:
            raise SlotCheckError("flt_req_ready never rose after reset")
        self.log.info("filter ready")

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut

        # Offer the next proxy operation and update
        if self.proxy_current is None and self.proxy_queue:
            self.proxy_current = self.proxy_queue.popleft()
        if self.up_current is None and self.up_queue:
            self.up_current = self.up_queue.popleft()
        item = self.proxy_current
        dut.flt_req_valid.value = int(item is not None)
        if item is not None:
            dut.flt_req_op.value = item.op
            dut.flt_req_addr.value = item.line << LINE_SHIFT
            dut.flt_req_tag.value = item.tag
            dut.flt_req_set_mask.value = item.set_mask
            dut.flt_req_clear_mask.value = item.clear_mask
            dut.flt_req_u_write.value = item.unique_write
            dut.flt_req_u_value.value = item.unique_value
        update = self.up_current
        dut.se_up_valid.value = int(update is not None)
        if update is not None:
            dut.se_up_addr.value = update.line << LINE_SHIFT
            dut.se_up_clear_mask.value = update.clear_mask
            dut.se_up_set_mask.value = 0
            dut.se_up_u_write.value = SNOOP_U_WRITE
            dut.se_up_u_value.value = SNOOP_U_VALUE

        await ReadOnly()
        up_ready = int(dut.se_up_ready.value)
        if up_ready == 0:
            self.up_full_cycles.add(self.cycle)

        # Answers first, so an update taken in this cycle is not yet shown
        if int(dut.flt_rsp_valid.value) == 1:
            self._answer()
        if item is not None and int(dut.flt_req_ready.value) == 1:
            item.accepted = self.cycle
            self.outstanding.append(item)
            self.proxy_current = None
            self.log.info(f"cycle {self.cycle}: {item.describe()} accepted")
        if update is not None and up_ready == 1:
            update.accepted = self.cycle
            self.model.update(update.line, update.clear_mask, 0, SNOOP_U_WRITE, SNOOP_U_VALUE)
            self.up_current = None
            self.log.info(f"cycle {self.cycle}: {update.describe()} taken by the update port")

    def _answer(self):
        dut = self.dut
        if not self.outstanding:
            raise SlotCheckError(f"cycle {self.cycle}: an answer with no operation outstanding")
        item = self.outstanding.popleft()
        tag = int(dut.flt_rsp_tag.value)
        if tag != item.tag:
            raise SlotCheckError(f"cycle {self.cycle}: answer tag {tag}, oldest operation {item.describe()}")
        item.answered = self.cycle
        status = int(dut.flt_rsp_status.value)
        presence = int(dut.flt_rsp_presence.value)
        unique = int(dut.flt_rsp_u.value)
        victim = None
        if item.op == ALLOC and status == VICTIM:
            victim = (int(dut.flt_rsp_victim_addr.value) >> LINE_SHIFT, int(dut.flt_rsp_victim_presence.value),
                      int(dut.flt_rsp_victim_u.value))
        item.answer = (status, presence, unique, victim)
        stimulus = f"{item.describe()} answered, set before: {self.model.describe_set(item.line)}"
        self.log.info(f"cycle {self.cycle}: {item.describe()} answered status {status_name(item.op, status)} "
                      f"presence {presence:b} u {unique}" + (f" victim {victim[0]:#x} p{victim[1]:b} u{victim[2]}"
                                                             if victim else ""))

        # Predict from the model, then apply the operation to it
        if item.op == ALLOC:
            predicted = self.model.predict_alloc(item.line)
            expected = (predicted.status, predicted.presence, predicted.unique)
            if predicted.status == VICTIM:
                if victim is None:
                    self.fail(stimulus, "a victim", f"status {status_name(ALLOC, status)}")
                    return
                way = self.model.set_of(item.line).ways.get(victim[0])
                if way is None or victim[0] not in predicted.eligible:
                    self.fail(stimulus, f"a victim among {[hex(x) for x in predicted.eligible]}", f"{victim[0]:#x}")
                    return
                if (victim[1], victim[2]) != (way.presence, way.unique):
                    self.fail(stimulus, f"victim {victim[0]:#x} presence {way.presence:b} u {way.unique}",
                              f"victim presence {victim[1]:b} u {victim[2]}")
                self.model.alloc(item.line, item.set_mask, item.tag, victim_line=victim[0])
            else:
                self.model.alloc(item.line, item.set_mask, item.tag)
        else:
            hit, known_presence, known_unique = self.model.lookup(item.line)
            expected = (HIT if hit else 1, known_presence, known_unique)
            self.model.update(item.line, item.clear_mask, item.set_mask, item.unique_write, item.unique_value,
                              release=item.op == RELEASE, tag=item.tag)
        if (status, presence, unique) != expected:
            self.fail(stimulus, f"status {status_name(item.op, expected[0])} presence {expected[1]:b} u {expected[2]}",
                      f"status {status_name(item.op, status)} presence {presence:b} u {unique}")

    async def settle(self):
        start = self.cycle
        while self.proxy_current or self.proxy_queue or self.up_current or self.up_queue or self.outstanding:
            await self.step()
            if self.cycle - start > STEP_LIMIT:
                raise SlotCheckError(f"operations still open {STEP_LIMIT} cycles after cycle {start}")
        for _ in range(8):
            await self.step()

    async def check_contents(self, lines):
        """Look every line up on the snoop port and compare with the model."""
        dut = self.dut
        for line in lines:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            dut.se_lk_valid.value = 1
            dut.se_lk_addr.value = line << LINE_SHIFT
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            dut.se_lk_valid.value = 0
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            seen = (int(dut.flt_lk_hit.value), int(dut.flt_lk_presence.value), int(dut.flt_lk_u.value))
            hit, presence, unique = self.model.lookup(line)
            expected = (int(hit), presence, unique)
            if seen != expected:
                self.fail(f"lookup of line {line:#x} after the case", f"hit {expected[0]} presence {expected[1]:b} "
                          f"u {expected[2]}", f"hit {seen[0]} presence {seen[1]:b} u {seen[2]}")
        self.log.info(f"contents of {len(lines)} lines checked against the model")

    def require_held(self, item, update):
        """The case proves something only if the update was taken before the answer and after the
        operation, or waited in its slot over the answer."""
        if update.accepted is None or item.answered is None:
            raise SlotCheckError(f"{item.describe()} or {update.describe()} never completed")
        compare = item.answered - 1
        waited = update.accepted <= compare and compare in self.up_full_cycles
        behind = item.accepted < update.accepted <= compare
        if not (waited or behind):
            raise SlotCheckError(f"stimulus missed the race: {update.describe()} taken in cycle {update.accepted}, "
                                 f"{item.describe()} accepted in cycle {item.accepted} and answered in cycle "
                                 f"{item.answered}, update slot full in "
                                 f"cycles {sorted(c for c in self.up_full_cycles if c >= update.accepted)[:6]}")
        where = "waited in the update slot" if waited else "was taken behind it"
        self.log.info(f"{update.describe()} {where} when {item.describe()} was compared (cycle {compare})")

    def finish(self):
        if self.errors:
            raise SlotCheckError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")
        self.log.info("every answer matched the model")


async def settle_line(bench, line, tag, presence, unique):
    """Install a line with the given presence and U, and leave it unmarked."""
    bench.request(ALLOC, line, tag, set_mask=presence)
    bench.request(RELEASE, line, tag, unique_write=1, unique_value=unique)
    await bench.settle()
    if bench.model.lookup(line) != (True, presence, unique):
        raise SlotCheckError(f"line {line:#x} not installed as p{presence:b} u{unique}: {bench.model.lookup(line)}")


@cocotb.test()
async def test_held_update_lookup(dut):
    """A read lookup issued before a snoop-engine update of its line, answered after the update is taken."""
    bench = SlotBench(dut)
    await bench.start()
    line = bench.line(3, 0x41)
    await settle_line(bench, line, 1, 0b011, 1)

    # Offer the update once the lookup is taken, so it is taken before the lookup's answer
    lookup = bench.request(UPDATE, line, 2)
    while lookup.accepted is None:
        await bench.step()
    update = bench.update(line, 0b010)
    await bench.settle()
    bench.require_held(lookup, update)
    await bench.check_contents([line])
    bench.finish()


@cocotb.test()
async def test_held_update_alloc(dut):
    """An allocation hit issued before a snoop-engine update of its line, answered after the update is taken."""
    bench = SlotBench(dut)
    await bench.start()
    line = bench.line(5, 0x52)
    await settle_line(bench, line, 1, 0b011, 1)

    alloc = bench.request(ALLOC, line, 2, set_mask=0b100)
    while alloc.accepted is None:
        await bench.step()
    update = bench.update(line, 0b001)
    await bench.settle()
    bench.require_held(alloc, update)
    await bench.check_contents([line])
    bench.finish()


@cocotb.test()
async def test_held_update_back_to_back(dut):
    """A lookup and an allocation of one line back to back, with the line's update taken between them."""
    bench = SlotBench(dut)
    await bench.start()
    line = bench.line(6, 0x63)
    other = bench.line(6, 0x64)
    await settle_line(bench, line, 1, 0b111, 1)
    await settle_line(bench, other, 2, 0b001, 0)

    # The second operation waits in the proxy slot behind the first, and the update beside it
    lookup = bench.request(UPDATE, line, 3)
    alloc = bench.request(ALLOC, line, 4, set_mask=0b000)
    while lookup.accepted is None:
        await bench.step()
    update = bench.update(line, 0b110)
    await bench.settle()
    bench.require_held(lookup, update)
    if alloc.answered <= update.accepted:
        raise SlotCheckError(f"{alloc.describe()} answered in cycle {alloc.answered}, before the update was taken")
    await bench.check_contents([line, other])
    bench.finish()


@cocotb.test()
async def test_held_update_victim(dut):
    """An allocation whose only eligible victim has a snoop-engine update waiting in the slot."""
    bench = SlotBench(dut)
    await bench.start()
    index = 9
    lines = [bench.line(index, 0x70 + number) for number in range(WAYS)]

    # Fill the set and keep every way but the first marked
    for number, line in enumerate(lines):
        bench.request(ALLOC, line, 10 + number, set_mask=0b011)
    await bench.settle()
    victim = lines[0]
    bench.request(RELEASE, victim, 10, unique_write=1, unique_value=1)
    await bench.settle()
    if bench.model.predict_alloc(bench.line(index, 0x90)).eligible != (victim,):
        raise SlotCheckError(f"set {index} does not leave {victim:#x} the only eligible way")

    newcomer = bench.line(index, 0x90)
    alloc = bench.request(ALLOC, newcomer, 40, set_mask=0b100)
    while alloc.accepted is None:
        await bench.step()
    update = bench.update(victim, 0b010)
    await bench.settle()
    bench.require_held(alloc, update)
    if alloc.answer[0] != VICTIM:
        raise SlotCheckError(f"{alloc.describe()} answered {status_name(ALLOC, alloc.answer[0])}, not VICTIM")
    await bench.check_contents([newcomer] + lines[1:])
    bench.finish()


@cocotb.test()
async def test_update_taken_after_answer(dut):
    """An update taken after an answer leaves that answer alone and shows in the next one."""
    bench = SlotBench(dut)
    await bench.start()
    line = bench.line(2, 0x33)
    await settle_line(bench, line, 1, 0b101, 1)
    lookup = bench.request(UPDATE, line, 2)
    while lookup.answered is None:
        await bench.step()
    bench.update(line, 0b100)
    lookup_after = bench.request(UPDATE, line, 3)
    await bench.settle()
    if lookup.answer[1:3] != (0b101, 1) or lookup_after.answer[1:3] != (0b001, 0):
        raise SlotCheckError(f"answers {lookup.answer} and {lookup_after.answer}")
    await bench.check_contents([line])
    bench.finish()


# Pytest entry: one build per configuration, one simulator run per test
ROOT = DV_DIR.parent

TEST_NAMES = [
    "test_held_update_lookup",
    "test_held_update_alloc",
    "test_held_update_back_to_back",
    "test_held_update_victim",
    "test_update_taken_after_answer",
]
CONFIGS = {
    "sets16_p3": dict(SETS=16, PRESENCE_W=3),
}
# Cases that fail on the design today, as listed in the README's known issues
KNOWN_FAILURES = {}
CASES = [
    pytest.param(config, name, simbuild.known_failure_of(name, 1, KNOWN_FAILURES), id=f"{config}-{name}")
    for config in CONFIGS for name in TEST_NAMES
]


def slot_sources():
    sources = sorted((ROOT / "rtl" / "common").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "filter").glob("*.v"))
    sources.append(ROOT / "dv" / "sva" / "mcb_sva_start.sv")
    sources.append(ROOT / "dv" / "sva" / "mcb_filter_sva.sv")
    sources.append(ROOT / "dv" / "sva" / "mcb_slot_sva.sv")
    return sources


def build(config):
    return simbuild.build(f"filter_slots_{config}", "mcb_filter_top", slot_sources(), parameters=CONFIGS[config])


def test_names_complete():
    """Every cocotb test of the module is in the case list."""
    defined = {name for name in globals() if name.startswith("test_held") or name.startswith("test_update")}
    assert defined == set(TEST_NAMES), defined ^ set(TEST_NAMES)


@pytest.mark.parametrize("config,name,known_failure", CASES)
def test_filter_slots(config, name, known_failure):
    simbuild.run(build(config), "test_filter_slots", name, extra_env={"FILTER_SETS": str(CONFIGS[config]["SETS"])},
                 known_failure=known_failure)
