# Remote-sharer filter tests

import heapq
import os
import random
import sys
from collections import Counter, defaultdict, deque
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
    MISS,
    OP_NAMES,
    RELEASE,
    RETRY,
    UPDATE,
    VICTIM,
    WAYS,
    FilterModel,
    status_name,
)

CLOCK_NS = 2.5
LINE_BITS = 48 - LINE_SHIFT

# Cycles a request may wait for flt_req_ready or se_up_ready once the filter is ready
REQUEST_PATIENCE = 64

# Request tags, one busy mark each
TAGS = 256

# Failures kept before a test stops
ERROR_LIMIT = 6

# Cycles after reset from which every lookup must already miss
LOOKUP_READY_CYCLE = 4

# Interface specification, filter lookup pause: cycles with a lookup that a proxy request waits
# before a lookup-free cycle, and the write-buffer entries that later lookup-free cycles drain
LOOKUP_WAIT_MAX = 8
WRITE_BUFFER_DEPTH = 5
BANKS = 4

# Interface specification, filter operations of one set: cycles between two taken back to back
# with no lookup
SAME_SET_GAP_MAX = 2


class FilterCheckError(AssertionError):
    pass


class Op:
    __slots__ = (
        "port",
        "op",
        "line",
        "offset",
        "set_mask",
        "clear_mask",
        "unique_write",
        "unique_value",
        "mark",
        "unmark",
        "no_victim",
        "tag",
        "offered",
        "handshake",
        "decided",
        "status",
        "presence",
        "unique",
        "victim",
        "held",
    )

    def __init__(self, port, op, line, set_mask, clear_mask, unique_write, unique_value, offset):
        self.port = port
        self.op = op
        self.line = line
        self.offset = offset
        self.set_mask = set_mask
        self.clear_mask = clear_mask
        self.unique_write = unique_write
        self.unique_value = unique_value
        self.mark = 0
        self.unmark = 0
        self.no_victim = 0
        self.tag = None
        self.offered = None
        self.handshake = None
        self.decided = None
        self.status = None
        self.presence = None
        self.unique = None
        self.victim = None
        self.held = None

    @property
    def address(self):
        return (self.line << LINE_SHIFT) | self.offset

    def describe(self):
        name = "se_up" if self.port == "up" else OP_NAMES[self.op]
        text = f"{name} line {self.line:#x}"
        if self.port == "up" or self.op != ALLOC:
            text += f" clear {self.clear_mask:b} set {self.set_mask:b}"
            if self.unique_write:
                text += f" u<={self.unique_value}"
        else:
            text += f" set {self.set_mask:b}"
        if self.port == "proxy":
            text += f" tag {self.tag}"
        if self.handshake is not None:
            text += f" (accepted cycle {self.handshake})"
        return text


class Signal:
    """Cached handle that reads an integer and reports X or Z as None."""

    def __init__(self, handle):
        self.handle = handle

    def read(self):
        try:
            return int(self.handle.value)
        except ValueError:
            return None

    def write(self, value):
        self.handle.value = value


class FilterBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.random = random.Random(seed)
        self.sets = int(os.environ.get("FILTER_SETS", "16"))
        self.presence_width = len(dut.flt_req_set_mask)
        self.presence_mask = (1 << self.presence_width) - 1
        self.set_bits = self.sets.bit_length() - 1
        self.tag_bits = LINE_BITS - self.set_bits
        self.model = FilterModel(self.sets, self.presence_width)

        names = [
            "flt_req_valid", "flt_req_ready", "flt_req_op", "flt_req_addr", "flt_req_tag",
            "flt_req_set_mask", "flt_req_clear_mask", "flt_req_u_write", "flt_req_u_value",
            "flt_req_mark", "flt_req_unmark", "prx_victim_block", "flt_check_valid", "flt_check_tag",
            "flt_rsp_valid", "flt_rsp_tag", "flt_rsp_status", "flt_rsp_presence", "flt_rsp_u",
            "flt_rsp_victim_addr", "flt_rsp_victim_presence", "flt_rsp_victim_u",
            "se_lk_valid", "se_lk_addr", "flt_lk_hit", "flt_lk_presence", "flt_lk_u", "flt_lk_pause",
            "se_up_valid", "se_up_ready", "se_up_addr", "se_up_clear_mask", "se_up_set_mask",
            "se_up_u_write", "se_up_u_value", "drop_valid", "drop_link", "flt_free_valid", "flt_free_tag",
        ]  # fmt: skip
        self.pin = {name: Signal(getattr(dut, name)) for name in names}

        self.cycle = 0
        self.cycle_limit = 20000
        self.veto_tags = set()
        self.proxy_accepted_last = None
        self.veto_next = 0
        self.ready_cycle = None
        self.latency = None

        # Request tags as the proxy holds them: idle, holding a line, or waiting for a free pulse
        self.tag_pool = deque(range(TAGS))
        self.tag_line = {}
        self.line_holder = {}
        self.tag_alloc = {}
        self.freeing = set()
        self.free_queue = deque()
        self.pinned_frees = []
        self.free_noise = 0.0
        self.free_log = []
        self.free_cycles = []
        self.free_sequence = 0

        # Stimulus
        self.proxy_queue = deque()
        self.up_queue = deque()
        self.proxy_current = None
        self.up_current = None
        self.up_offered_last = None
        self.up_accepts = deque()
        self.proxy_rate = 1.0
        self.up_rate = 1.0
        self.lookup_queue = deque()
        self.lookup_source = None
        self.pause_last = 0
        self.lookup_wait = 0
        self.longest_lookup_wait = 0

        # Scoreboard
        self.outstanding = deque()
        self.pending = defaultdict(deque)
        self.history = defaultdict(list)
        self.history_base = {}
        self.last_accept = {}
        self.recent = deque()
        self.lookups = deque()
        self.lookup_checks = []
        self.directed = False
        self.handshakes = []
        self.errors = []
        self.stats = Counter()
        self.same_set_gaps = Counter()
        self.longest_wait = 0
        self.longest_wait_case = None
        self.cold_pools = {}
        self.trace = deque(maxlen=int(os.environ.get("FILTER_TRACE", "40")))

    # Addressing
    def line(self, index, tag):
        return (tag << self.set_bits) | index

    def index_of(self, line):
        return line % self.sets

    def fresh_tags(self, count, avoid=()):
        tags = set()
        while len(tags) < count:
            tag = self.random.getrandbits(self.tag_bits)
            if tag not in avoid:
                tags.add(tag)
        return sorted(tags, key=lambda _: self.random.random())

    def fresh_lines(self, index, count):
        used = {line >> self.set_bits for line in self.model.set_of(index).ways}
        return [self.line(index, tag) for tag in self.fresh_tags(count, used)]

    def info(self, text):
        self.log.info(text)

    # Failure record: stimulus, expected, seen
    def fail(self, stimulus, expected, seen, fatal=False):
        case = f"cycle {self.cycle}: {stimulus}; expected {expected}; seen {seen}"
        self.errors.append(case)
        self.log.error("FAIL %s", case)
        if fatal or len(self.errors) >= ERROR_LIMIT:
            self.dump_trace()
            raise FilterCheckError(f"{len(self.errors)} failures, first: {self.errors[0]}")

    def dump_trace(self):
        self.log.info("last %d cycles (cycle: proxy offered/accepted, update offered/accepted, lookup set, response)", len(self.trace))
        for row in self.trace:
            self.log.info("  %s", row)

    # Stimulus queues
    def request(self, op, line, set_mask=1, clear_mask=0, unique_write=0, unique_value=0, tag=None, mark=0, unmark=0,
                no_victim=0):
        item = Op("proxy", op, line, set_mask, clear_mask, unique_write, unique_value, self.random.getrandbits(6))
        item.mark = mark
        item.unmark = unmark
        item.no_victim = no_victim
        if op == ALLOC:
            if tag is None:
                tag = self.line_holder.get(line)
            if tag is None:
                tag = self.take_tag()
            self.hold(tag, line)
            self.tag_alloc[tag] = item
        elif op == RELEASE:
            if tag is None:
                tag = self.line_holder.get(line)
            if tag is None:
                tag = self.spare_tag()
            self.unhold(tag)
        elif tag is None:
            tag = self.random.randrange(TAGS)
        if mark:
            self.tag_alloc[tag] = item
        item.tag = tag
        self.proxy_queue.append(item)
        return item

    # Tag bookkeeping at issue time
    def hold(self, tag, line):
        if tag in self.freeing:
            raise FilterCheckError(f"test construction: tag {tag} reused before its free pulse")
        self.unhold(tag, to_pool=False)
        if tag in self.tag_pool:
            self.tag_pool.remove(tag)
        self.tag_line[tag] = line
        self.line_holder.setdefault(line, tag)

    def unhold(self, tag, to_pool=True):
        line = self.tag_line.pop(tag, None)
        if line is not None and self.line_holder.get(line) == tag:
            del self.line_holder[line]
            others = [other for other, held in self.tag_line.items() if held == line]
            if others:
                self.line_holder[line] = others[0]
        if to_pool and tag not in self.tag_pool and tag not in self.freeing:
            self.tag_pool.append(tag)

    def take_tag(self):
        if not self.tag_pool:
            # Every tag is held, so end the oldest hold with a RELEASE as the proxy would
            tag, line = next(iter(self.tag_line.items()))
            self.request(RELEASE, line, set_mask=0, tag=tag)
        return self.tag_pool.popleft()

    def spare_tag(self):
        return self.tag_pool[-1] if self.tag_pool else self.random.randrange(TAGS)

    def holder(self, line):
        return self.line_holder.get(line)

    def free(self, tag):
        """Queue a free pulse; the tag is reused only after the pulse."""
        self.unhold(tag, to_pool=False)
        if tag in self.tag_pool:
            self.tag_pool.remove(tag)
        self.freeing.add(tag)
        self.free_queue.append(tag)

    def free_line(self, line):
        tag = self.line_holder.get(line)
        if tag is None:
            raise FilterCheckError(f"test construction: line {line:#x} has no holder to free")
        self.free(tag)
        return tag

    def free_with(self, item, tag):
        """Pulse a free of tag in every cycle item is offered, the accepting cycle included."""
        self.unhold(tag, to_pool=False)
        if tag in self.tag_pool:
            self.tag_pool.remove(tag)
        self.freeing.add(tag)
        self.pinned_frees.append((item, tag))

    def sync_frees(self):
        """Bring the model's marks up to date once nothing is in flight."""
        if self.busy():
            raise FilterCheckError("test construction: marks synchronised while operations are in flight")
        self._apply_frees(self.cycle)

    def snoop_update(self, line, clear_mask=0, set_mask=0, unique_write=0, unique_value=0):
        item = Op("up", UPDATE, line, set_mask, clear_mask, unique_write, unique_value, self.random.getrandbits(6))
        self.up_queue.append(item)
        return item

    def lookup(self, line):
        self.lookup_queue.append(line)

    # Reset and start-up
    async def start(self, ready_limit=None):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.quiet_inputs()
        self.dut.rst_n.value = 0
        for _ in range(5):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.info(f"reset released; SETS {self.sets}, PRESENCE_W {self.presence_width}")
        await self.wait_ready(ready_limit)

    async def wait_ready(self, limit=None):
        # Probe with an UPDATE of an absent line, which must miss and change nothing
        limit = limit if limit is not None else 2 * self.sets + 64
        probe = self.request(UPDATE, self.line(0, (1 << self.tag_bits) - 1), set_mask=1)
        while self.ready_cycle is None:
            await self.step()
            if self.cycle > limit:
                self.fail(f"{probe.describe()} offered after reset", f"flt_req_ready high within {limit} cycles", "still low", fatal=True)
        await self.drain()
        self.expect(probe, MISS, "first request after reset")
        self.info(f"first request accepted in cycle {self.ready_cycle} after reset")

    def quiet_inputs(self):
        for name, pin in self.pin.items():
            if not name.startswith(("flt_rsp", "flt_lk", "flt_req_ready", "se_up_ready", "flt_check")):
                pin.write(0)

    # One clock cycle: drive at the falling edge, then sample settled values
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        cycle = self.cycle
        if cycle > self.cycle_limit:
            self.fail("test running", f"completion within {self.cycle_limit} cycles", "watchdog expired", fatal=True)

        self._drive_proxy(cycle)
        self._drive_update(cycle)
        offered_up = self.up_current
        lookup_line = self._drive_lookup(cycle)
        freed = self._drive_free(cycle)
        self.pin["prx_victim_block"].write(self.veto_next)

        await ReadOnly()
        # Veto the named tags' ALLOCs, and an ALLOC that asks for it, as the proxy does, one cycle
        # after the address stage
        checked = self.proxy_accepted_last
        self.veto_next = int(self.pin["flt_check_valid"].read() == 1 and (
            self.pin["flt_check_tag"].read() in self.veto_tags or
            (checked is not None and checked.no_victim and checked.tag == self.pin["flt_check_tag"].read())))
        self.proxy_accepted_last = None
        ready = self.pin["flt_req_ready"].read()
        up_ready = self.pin["se_up_ready"].read()
        pause = self.pin["flt_lk_pause"].read()
        if pause is None:
            self.fail("any cycle after reset", "flt_lk_pause 0 or 1", "X", fatal=True)
        if self.ready_cycle is None and ready == 1 and self.proxy_current is not None:
            self.ready_cycle = cycle
        self._sample_response(cycle)
        self._sample_lookup(cycle)
        accepted_proxy = self._accept(cycle, self.proxy_current, ready, "flt_req_ready")
        accepted_up = self._accept(cycle, self.up_current, up_ready, "se_up_ready")
        self._count_lookup_wait(cycle, accepted_proxy, lookup_line)
        self.pause_last = pause
        if accepted_proxy and accepted_up and self.index_of(self.proxy_current.line) == self.index_of(self.up_current.line):
            self.fail(
                f"{self.proxy_current.describe()} and {self.up_current.describe()} offered together",
                "one of them stalled, because the filter issues one operation a cycle",
                "both accepted in the same cycle",
            )
        self._trace(cycle, accepted_proxy, accepted_up, lookup_line, freed)
        if freed is not None and self.model.marks.get(freed) is not None:
            marked_set = self.index_of(self.model.marks[freed])
            if any(accepted and item is not None and self.index_of(item.line) == marked_set
                   for accepted, item in ((accepted_proxy, self.proxy_current), (accepted_up, self.up_current))):
                self.stats["frees_with_same_set_handshake"] += 1
        if accepted_proxy:
            self.proxy_accepted_last = self.proxy_current
            self._handshake(self.proxy_current, cycle)
            self._release_pinned(self.proxy_current)
            self.proxy_current = None
        if accepted_up:
            self._handshake(self.up_current, cycle)
            self.up_current = None
        if lookup_line is not None:
            self.lookups.append((cycle, lookup_line, self.directed))
        self._check_lookups()
        self._check_progress(cycle)
        self.up_offered_last = offered_up

    def _count_lookup_wait(self, cycle, accepted, lookup_line):
        # Cycles with a lookup while the proxy request waits, until a cycle without one
        item = self.proxy_current
        if item is None or accepted or lookup_line is None or self.ready_cycle is None:
            self.lookup_wait = 0
            return
        self.lookup_wait += 1
        self.stats["proxy_cycles_behind_lookups"] += 1
        self.longest_lookup_wait = max(self.longest_lookup_wait, self.lookup_wait)
        if self.lookup_wait > LOOKUP_WAIT_MAX:
            self.fail(
                f"{item.describe()} offered from cycle {item.offered} under lookups",
                f"a lookup-free cycle after at most {LOOKUP_WAIT_MAX} cycles with a lookup",
                f"{self.lookup_wait} cycles with a lookup in a row",
            )

    def _trace(self, cycle, accepted_proxy, accepted_up, lookup_line, freed):
        proxy, update = self.proxy_current, self.up_current
        row = f"{cycle}: "
        row += f"req set {self.index_of(proxy.line)} {'acc' if accepted_proxy else 'wait'}" if proxy else "req -"
        row += f", up set {self.index_of(update.line)} {'acc' if accepted_up else 'wait'}" if update else ", up -"
        row += f", lk set {self.index_of(lookup_line)}" if lookup_line is not None else ", lk -"
        row += f", free {freed}" if freed is not None else ", free -"
        if self.pin["flt_rsp_valid"].read():
            row += ", rsp"
        if self.pause_last:
            row += ", after pause"
        self.trace.append(row)

    def _drive_proxy(self, cycle):
        if self.proxy_current is None and self.proxy_queue and self.random.random() < self.proxy_rate:
            item = self.proxy_queue.popleft()
            item.offered = cycle
            self.proxy_current = item
        item = self.proxy_current
        pin = self.pin
        pin["flt_req_valid"].write(int(item is not None))
        if item is not None:
            pin["flt_req_op"].write(item.op)
            pin["flt_req_addr"].write(item.address)
            pin["flt_req_tag"].write(item.tag)
            pin["flt_req_set_mask"].write(item.set_mask & self.presence_mask)
            pin["flt_req_clear_mask"].write(item.clear_mask & self.presence_mask)
            pin["flt_req_u_write"].write(item.unique_write)
            pin["flt_req_u_value"].write(item.unique_value)
            pin["flt_req_mark"].write(item.mark)
            pin["flt_req_unmark"].write(item.unmark)

    def _drive_update(self, cycle):
        if self.up_current is None and self.up_queue and self.random.random() < self.up_rate:
            item = self.up_queue.popleft()
            item.offered = cycle
            self.up_current = item
        item = self.up_current
        pin = self.pin
        pin["se_up_valid"].write(int(item is not None))
        if item is not None:
            pin["se_up_addr"].write(item.address)
            pin["se_up_clear_mask"].write(item.clear_mask & self.presence_mask)
            pin["se_up_set_mask"].write(item.set_mask & self.presence_mask)
            pin["se_up_u_write"].write(item.unique_write)
            pin["se_up_u_value"].write(item.unique_value)

    def _free_safe(self, tag, cycle):
        # Skip a free of a mark still being taken, or in the compare cycle of an operation on the
        # marked set, where either order is legal
        item = self.tag_alloc.get(tag)
        if item is not None and item.status is None:
            return False
        line = self.model.marks.get(tag)
        if line is None:
            return True
        previous = self.last_accept.get(self.index_of(line))
        window = (self.latency or 2) - 1
        return previous is None or previous[0] < cycle - window

    def _drive_free(self, cycle):
        tag = None
        self.pinned_frees = [(item, pinned) for item, pinned in self.pinned_frees if item.handshake is None]
        for item, pinned in self.pinned_frees:
            if item is self.proxy_current:
                tag = pinned
                break
        if tag is None:
            for position, candidate in enumerate(list(self.free_queue)[:8]):
                if self._free_safe(candidate, cycle):
                    tag = candidate
                    del self.free_queue[position]
                    break
        if tag is None and self.free_noise and self.random.random() < self.free_noise:
            idle = [candidate for candidate in list(self.tag_pool)[:16] if self._free_safe(candidate, cycle)]
            if idle:
                tag = self.random.choice(idle)
                self.stats["frees_idle_tag"] += 1
        self.pin["flt_free_valid"].write(int(tag is not None))
        self.pin["flt_free_tag"].write(tag if tag is not None else 0)
        if tag is not None:
            self.free_sequence += 1
            heapq.heappush(self.free_log, (cycle, self.free_sequence, tag))
            self.free_cycles.append(cycle)
            self.stats["frees"] += 1
            if tag in self.freeing and not any(pinned == tag for item, pinned in self.pinned_frees):
                self.freeing.discard(tag)
                self.tag_pool.append(tag)
        return tag

    def _release_pinned(self, item):
        for pinned_item, tag in self.pinned_frees:
            if pinned_item is item:
                self.freeing.discard(tag)
                if item.op == ALLOC and item.tag == tag:
                    self.hold(tag, item.line)
                elif tag not in self.tag_pool and tag not in self.tag_line:
                    self.tag_pool.append(tag)

    def _apply_frees(self, until):
        # A free pulse is seen by every operation accepted in its cycle or later
        while self.free_log and self.free_log[0][0] <= until:
            _, _, tag = heapq.heappop(self.free_log)
            if self.model.free(tag) is not None:
                self.stats["frees_clearing"] += 1

    def _drive_lookup(self, cycle):
        line = None
        if self.pause_last:
            # Hold back the lookup in the cycle after a pause, as the snoop engine does
            if self.lookup_queue or self.lookup_source is not None:
                self.stats["lookups_held_back"] += 1
        elif self.lookup_queue:
            line = self.lookup_queue.popleft()
            self.directed = True
        elif self.lookup_source is not None:
            line = self.lookup_source(self, cycle)
            self.directed = False
        self.pin["se_lk_valid"].write(int(line is not None))
        if line is not None:
            self.pin["se_lk_addr"].write((line << LINE_SHIFT) | self.random.getrandbits(6))
        return line

    def _accept(self, cycle, item, ready, name):
        if item is None:
            return False
        if ready is None:
            self.fail(f"{item.describe()} offered", f"{name} 0 or 1", "X", fatal=True)
        if ready == 1:
            return True
        if self.ready_cycle is not None:
            wait = cycle - max(item.offered, self.ready_cycle)
            if wait > self.longest_wait:
                self.longest_wait = wait
                self.longest_wait_case = (item.describe(), name, cycle)
            if wait > REQUEST_PATIENCE:
                self.fail(
                    f"{item.describe()} offered from cycle {item.offered}",
                    f"accepted within {REQUEST_PATIENCE} cycles",
                    f"{name} low",
                    fatal=True,
                )
        return False

    def _handshake(self, item, cycle):
        item.handshake = cycle
        index = self.index_of(item.line)
        self.stats["accepted_" + item.port] += 1
        self.handshakes.append((cycle, item.port))
        previous = self.last_accept.get(index)
        if previous is not None:
            gap = cycle - previous[0]
            if gap < 8:
                self.same_set_gaps[gap] += 1
        self.last_accept[index] = (cycle, item)
        self.recent.append((cycle, index, item.line))
        while self.recent and self.recent[0][0] < cycle - 8:
            self.recent.popleft()
        self.pending[index].append(item)
        if item.port == "proxy":
            self.outstanding.append(item)
        else:
            self.up_accepts.append((cycle, item))
            while self.up_accepts and self.up_accepts[0][0] < cycle - 8:
                self.up_accepts.popleft()
            self._apply_ready(index)

    # Proxy responses
    def _sample_response(self, cycle):
        valid = self.pin["flt_rsp_valid"].read()
        if valid is None:
            self.fail("any cycle after reset", "flt_rsp_valid 0 or 1", "X", fatal=True)
        if self.outstanding and self.latency is not None and cycle - self.outstanding[0].handshake > self.latency and not valid:
            item = self.outstanding[0]
            self.fail(item.describe(), f"response {self.latency} cycles after the handshake", "no response", fatal=True)
        if not valid:
            return
        if not self.outstanding:
            self.fail("no request outstanding", "flt_rsp_valid low", "a response", fatal=True)
        item = self.outstanding.popleft()
        pin = self.pin
        tag = pin["flt_rsp_tag"].read()
        if tag != item.tag:
            self.fail(item.describe(), f"response tag {item.tag} (oldest request)", f"tag {tag}", fatal=True)
        latency = cycle - item.handshake
        if self.latency is None:
            self.latency = latency
            self.info(f"response latency {latency} cycles after the request handshake")
        elif latency != self.latency:
            self.fail(item.describe(), f"response {self.latency} cycles after the handshake", f"{latency} cycles")
        item.decided = cycle
        # Updates taken after the request and before its compare cycle, and the one offered in
        # the compare cycle, are shown in the answer as if issued first
        item.held = [update for accepted, update in self.up_accepts if item.handshake < accepted < cycle - 1]
        if self.up_offered_last is not None:
            item.held.append(self.up_offered_last)
        item.status = pin["flt_rsp_status"].read()
        item.presence = pin["flt_rsp_presence"].read()
        item.unique = pin["flt_rsp_u"].read()
        if item.op == ALLOC and item.status == VICTIM:
            victim_address = pin["flt_rsp_victim_addr"].read()
            item.victim = (
                None if victim_address is None else victim_address >> LINE_SHIFT,
                pin["flt_rsp_victim_presence"].read(),
                pin["flt_rsp_victim_u"].read(),
            )
        index = self.index_of(item.line)
        if not self.pending[index] or self.pending[index][0] is not item:
            self.fail(item.describe(), "every earlier operation on its set applied first", "out of order response", fatal=True)
        self._apply_ready(index)
        for other in [other for other, queue in self.pending.items() if queue and other != index]:
            self._apply_ready(other)

    def _apply_ready(self, index):
        # Apply operations of one set in handshake order; proxy ones need their response
        queue = self.pending[index]
        while queue:
            item = queue[0]
            if item.port == "proxy" and item.status is None:
                return
            # Mark changes are global, so an update waits for every earlier proxy decision
            if item.port == "up" and self.outstanding and self.outstanding[0].handshake < item.handshake:
                return
            queue.popleft()
            self._apply_frees(item.handshake)
            if item.port == "proxy":
                self._apply_proxy(item)
            else:
                was_valid = self.model.lookup(item.line)[0]
                self.model.update(item.line, item.clear_mask, item.set_mask, item.unique_write, item.unique_value)
                self.stats["se_up"] += 1
                if was_valid and not self.model.lookup(item.line)[0]:
                    self.stats["invalidated"] += 1
            self._record(index, item)

    def _record(self, index, item):
        decided = item.decided if item.decided is not None else item.handshake + (self.latency or 2)
        history = self.history[index]
        history.append((item.handshake, decided, self.model.snapshot(index), item))
        if len(history) > 48:
            self.history_base[index] = history.pop(0)[2]

    def _apply_proxy(self, item):
        model = self.model
        line = item.line
        name = OP_NAMES[item.op]
        before = model.describe_set(line)
        if item.op == ALLOC:
            predicted = model.predict_alloc(line, item.no_victim)
        else:
            hit, presence, unique = model.lookup(line)
            predicted = None
        stimulus = f"{item.describe()}, set {self.index_of(line)} before: {before}"

        if item.op == ALLOC:
            expected = self._shown(item, line, predicted.status, predicted.presence, predicted.unique)
            self.stats[f"{name}_{status_name(ALLOC, predicted.status)}"] += 1
            seen = (item.status, item.presence, item.unique)
            if seen != expected:
                self.fail(
                    stimulus,
                    f"status {status_name(ALLOC, expected[0])} presence {expected[1]:b} u {expected[2]}",
                    f"status {status_name(ALLOC, item.status) if item.status is not None else 'X'} "
                    f"presence {item.presence} u {item.unique}",
                )
            if predicted.status == VICTIM and item.status == VICTIM:
                victim_line, victim_presence, victim_unique = item.victim
                if victim_line is None:
                    self.fail(stimulus, "a victim address", "X", fatal=True)
                faults = model.victim_faults(line, victim_line)
                if faults:
                    self.fail(stimulus, f"a victim among eligible ways {[hex(x) for x in predicted.eligible]}", "; ".join(faults))
                way = model.set_of(line).ways.get(victim_line)
                shown = None if way is None else self._shown(item, victim_line, VICTIM, way.presence, way.unique)
                if way is not None and (victim_presence, victim_unique) != shown[1:]:
                    self.fail(
                        stimulus,
                        f"victim {victim_line:#x} presence {shown[1]:b} u {shown[2]}",
                        f"victim presence {victim_presence} u {victim_unique}",
                    )
                if way is not None:
                    model.alloc(line, item.set_mask, item.tag, victim_line)
                    self.stats["victims_checked"] += 1
                    if len(predicted.eligible) == WAYS:
                        self.stats["victims_all_eligible"] += 1
            elif predicted.status == item.status:
                model.alloc(line, item.set_mask, item.tag, no_victim=item.no_victim)
            return

        expected_status = HIT if hit else MISS
        self.stats[f"{name}_{status_name(UPDATE, expected_status)}"] += 1
        expected = self._shown(item, line, expected_status, presence, unique)
        seen = (item.status, item.presence, item.unique)
        if seen != expected:
            self.fail(
                stimulus,
                f"status {status_name(UPDATE, expected_status)} presence {expected[1]:b} u {expected[2]}",
                f"status {item.status} presence {item.presence} u {item.unique}",
            )
        was_valid = hit
        # A mark is taken only when the answer shows presence
        held_clears_all = presence != 0 and expected[1] == 0
        model.update(line, item.clear_mask, item.set_mask, item.unique_write, item.unique_value,
                     release=item.op == RELEASE, tag=item.tag, mark=item.mark and not held_clears_all,
                     unmark=item.unmark)
        if was_valid and not model.lookup(line)[0]:
            self.stats["invalidated"] += 1

    def _shown(self, item, line, status, presence, unique):
        # Leave out the clears of the updates of the line taken after the request
        for held in item.held or ():
            if held.line != line:
                continue
            self.stats["answers_with_offered_update"] += 1
            if held.handshake is not None and held.handshake < item.decided - 1:
                self.stats["answers_with_issued_update"] += 1
            presence &= ~held.clear_mask & self.presence_mask
            if held.unique_write and not held.unique_value:
                unique = 0
        return status, presence, unique

    # Snoop lookups: compared against every set state the timing allows
    def _sample_lookup(self, cycle):
        if not self.lookups or self.lookups[0][0] != cycle - 2:
            while self.lookups and self.lookups[0][0] < cycle - 2:
                self.lookups.popleft()
            return
        issued, line, directed = self.lookups.popleft()
        hit = self.pin["flt_lk_hit"].read()
        presence = self.pin["flt_lk_presence"].read()
        unique = self.pin["flt_lk_u"].read()
        self.lookup_checks.append((issued, line, hit, presence, unique, directed))

    def _check_lookups(self):
        remaining = []
        for check in self.lookup_checks:
            issued, line = check[0], check[1]
            queue = self.pending[self.index_of(line)]
            if any(item.handshake <= issued for item in queue):
                remaining.append(check)
            else:
                self._judge_lookup(*check[:5])
        self.lookup_checks = remaining

    def _judge_lookup(self, issued, line, hit, presence, unique):
        # Every write decided before the lookup's compare cycle must show, none accepted after it may
        index = self.index_of(line)
        history = self.history[index]
        first = -1
        last = -1
        for position, (handshake, decided, _, _) in enumerate(history):
            if decided <= issued + 1:
                first = position
            if handshake <= issued:
                last = position
        base = self.history_base.get(index, {})
        candidates = [(history[position][2], history[position][3]) if position >= 0 else (base, None)
                      for position in range(first, last + 1)]

        self.stats["lookups"] += 1
        if len(candidates) > 1:
            self.stats["lookups_in_window"] += 1
        in_flight = any(handshake <= issued < decided for handshake, decided, _, _ in history)
        if in_flight:
            self.stats["lookups_under_rmw"] += 1
        # A write that had to be bypassed: decided in the lookup's read or compare cycle and changing the line
        if first >= 0 and history[first][1] >= issued:
            newest = history[first][2].get(line)
            older = (history[first - 1][2] if first > 0 else base).get(line)
            if newest != older:
                self.stats["lookups_needing_bypass"] += 1

        if hit is None or (hit and (presence is None or unique is None)):
            self.fail(
                f"lookup of line {line:#x} in cycle {issued}",
                "flt_lk_* resolved 2 cycles later",
                f"hit {hit} presence {presence} u {unique}",
            )
            return
        for snapshot, _ in candidates:
            entry = snapshot.get(line)
            if entry is None and not hit:
                self.stats["lookup_miss"] += 1
                return
            if entry is not None and hit and (presence, unique) == entry:
                self.stats["lookup_hit"] += 1
                return
        wanted = []
        for snapshot, item in candidates:
            entry = snapshot.get(line)
            after = f" after {item.describe()}" if item is not None else ""
            wanted.append(("miss" if entry is None else f"hit presence {entry[0]:b} u {entry[1]}") + after)
        self.fail(
            f"lookup of line {line:#x} (set {index}) in cycle {issued}",
            " or ".join(wanted),
            "miss" if not hit else f"hit presence {presence:b} u {unique}",
        )

    def _check_progress(self, cycle):
        if self.latency is None and self.outstanding and cycle - self.outstanding[0].handshake > 32:
            self.fail(self.outstanding[0].describe(), "a response", "none within 32 cycles", fatal=True)

    # Running
    def busy(self):
        # Continuous lookups are judged as the test goes on; only queued ones hold a drain
        directed = any(entry[2] for entry in self.lookups) or any(check[5] for check in self.lookup_checks)
        return bool(
            self.proxy_queue or self.up_queue or self.proxy_current or self.up_current
            or self.outstanding or self.lookup_queue or directed or any(self.pending.values())
            or self.free_queue
        )

    async def drain(self, limit=None):
        # Allow a full read-modify-write turn per queued operation
        if limit is None:
            limit = 200 + 12 * (len(self.proxy_queue) + len(self.up_queue))
        start = self.cycle
        while self.busy():
            await self.step()
            if self.cycle - start > limit:
                state = (
                    f"{len(self.proxy_queue)} proxy and {len(self.up_queue)} update requests queued, "
                    f"offered {self.proxy_current.describe() if self.proxy_current else 'none'} / "
                    f"{self.up_current.describe() if self.up_current else 'none'}, {len(self.outstanding)} outstanding, "
                    f"{sum(len(queue) for queue in self.pending.values())} unapplied"
                )
                self.fail("queued operations", f"all done within {limit} cycles", f"still busy: {state}", fatal=True)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self):
        source = self.lookup_source
        self.lookup_source = None
        await self.drain()
        await self.run(4)
        self._apply_frees(self.cycle)
        if self.lookups or self.lookup_checks:
            left = len(self.lookups) + len(self.lookup_checks)
            self.fail("lookups after the last operation", "every lookup judged", f"{left} left", fatal=True)
        self.lookup_source = source

    def expect(self, item, status, what):
        if item.status != status:
            self.fail(
                f"{what}: {item.describe()}",
                f"status {status_name(item.op, status)}",
                f"status {status_name(item.op, item.status) if item.status is not None else 'none'}",
            )

    def expect_lookup_now(self, line, hit, presence=None):
        """Compare the model with the scenario the test meant to build."""
        model_hit, model_presence, _ = self.model.lookup(line)
        if model_hit != hit or (presence is not None and model_presence != presence):
            raise FilterCheckError(f"test construction: line {line:#x} model hit {model_hit} presence {model_presence:b}")
        self.lookup(line)

    def finish(self, minimums=None):
        gaps = ", ".join(f"{gap}:{count}" for gap, count in sorted(self.same_set_gaps.items()))
        self.info(f"done at cycle {self.cycle}; stats {dict(sorted(self.stats.items()))}")
        self.info(f"same-set accept gaps {gaps or 'none'}; longest request wait {self.longest_wait} cycles")
        self.info(f"longest proxy wait behind lookups {self.longest_lookup_wait} cycles")
        if self.longest_wait_case:
            self.info("longest wait: %s, %s low until cycle %d" % self.longest_wait_case)
        for name, least in (minimums or {}).items():
            if self.stats[name] < least:
                self.fail("coverage", f"{name} at least {least}", f"{self.stats[name]}")
        if self.errors:
            raise FilterCheckError(f"{len(self.errors)} failures, first: {self.errors[0]}")


def any_mask(bench, allow_zero=False):
    low = 0 if allow_zero else 1
    return bench.random.randint(low, bench.presence_mask)


async def fill_idle(bench, index, count=WAYS):
    """Allocate and release count new lines in one set."""
    lines = bench.fresh_lines(index, count)
    for line in lines:
        bench.request(ALLOC, line, set_mask=any_mask(bench))
        bench.request(RELEASE, line, set_mask=0, clear_mask=0)
    await bench.drain()
    return lines


# Tests
@cocotb.test()
async def test_reset_state(dut):
    """Every lookup and request misses after reset, whatever the RAMs held."""
    bench = FilterBench(dut, seed=11)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench.quiet_inputs()
    dut.rst_n.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.info("reset released; looking up random lines from cycle %d" % LOOKUP_READY_CYCLE)

    probe = [bench.line(bench.random.randrange(bench.sets), bench.random.getrandbits(bench.tag_bits)) for _ in range(64)]
    probe += [bench.line(index, 0) for index in range(min(bench.sets, 256))]
    bench.lookup_source = lambda b, cycle: probe[cycle % len(probe)] if cycle >= LOOKUP_READY_CYCLE else None
    await bench.wait_ready()
    await bench.run(max(200, len(probe)))

    bench.info("updates and releases of absent lines")
    for line in probe[:32]:
        bench.request(bench.random.choice((UPDATE, RELEASE)), line, set_mask=any_mask(bench), clear_mask=any_mask(bench))
    await bench.drain()
    bench.lookup_source = None
    bench.info("first allocation in every probed set")
    for index in range(min(bench.sets, 32)):
        bench.request(ALLOC, bench.line(index, 1), set_mask=1)
    await bench.drain()
    bench.finish({"lookup_miss": 200, "UPDATE_MISS": 1, "RELEASE_MISS": 1, "ALLOC_ALLOCATED": min(bench.sets, 32)})


@cocotb.test()
async def test_fill_set(dut):
    bench = FilterBench(dut, seed=21)
    await bench.start()
    index = 5 % bench.sets

    bench.info("fill set with 16 allocations, each released")
    lines = await fill_idle(bench, index)
    for line in lines:
        bench.expect_lookup_now(line, True)
    await bench.drain()

    bench.info("allocation hit sets presence and busy")
    touched = lines[3]
    hit = bench.request(ALLOC, touched, set_mask=bench.presence_mask)
    bench.request(RELEASE, touched, set_mask=0)
    await bench.drain()
    bench.expect(hit, HIT, "allocation of a present line")

    bench.info("seventeenth line takes a victim")
    newcomer = bench.fresh_lines(index, 1)[0]
    victim = bench.request(ALLOC, newcomer, set_mask=1)
    await bench.drain()
    bench.expect(victim, VICTIM, "miss in a full idle set")
    if victim.victim is not None:
        bench.lookup(victim.victim[0])
    bench.expect_lookup_now(newcomer, True, 1)
    await bench.drain()

    bench.info("reserved line keeps its way with presence 0")
    bench.request(UPDATE, newcomer, clear_mask=bench.presence_mask, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(newcomer, True, 0)
    await bench.drain()

    bench.info("release of the empty reserved line frees its way")
    bench.request(RELEASE, newcomer, clear_mask=0, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(newcomer, False)
    again = bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=1)
    await bench.drain()
    bench.expect(again, ALLOCATED, "miss after a way was freed")

    bench.info("back-to-back fill of a second set")
    second = (index + 3) % bench.sets
    for line in bench.fresh_lines(second, WAYS):
        bench.request(ALLOC, line, set_mask=any_mask(bench))
    await bench.drain()
    overflow = bench.request(ALLOC, bench.fresh_lines(second, 1)[0])
    await bench.drain()
    bench.expect(overflow, RETRY, "miss in a set of 16 busy ways")
    bench.finish({"ALLOC_ALLOCATED": 2 * WAYS + 1, "victims_checked": 1, "ALLOC_RETRY": 1, "invalidated": 1})


@cocotb.test()
async def test_victim_choice(dut):
    bench = FilterBench(dut, seed=31)
    await bench.start()
    rounds = 150
    sets = [index % bench.sets for index in (1, 6, 11)]
    for index in sets:
        await fill_idle(bench, index)
    bench.info(f"{rounds} victim rounds over sets {sets}")
    for number in range(rounds):
        index = bench.random.choice(sets)
        ways = list(bench.model.set_of(index).ways.values())
        # Touch a few lines, the last one kept as touched, optionally leave some ways busy
        if number % 3 == 0:
            for way in bench.random.sample(ways, bench.random.randint(1, 6)):
                bench.request(ALLOC, way.line, set_mask=0)
                bench.request(RELEASE, way.line, set_mask=0)
        touched = bench.random.choice(ways).line
        busy = []
        if number % 3 == 1:
            busy = [way.line for way in ways if way.line != touched and bench.random.random() < 0.6]
        elif number % 3 == 2:
            busy = [way.line for way in ways if way.line != touched]
        bench.request(ALLOC, touched, set_mask=any_mask(bench))
        if number % 5 != 4 or busy:
            bench.request(RELEASE, touched, set_mask=0)
        for line in busy:
            bench.request(ALLOC, line, set_mask=0)
        newcomer = bench.fresh_lines(index, 1)[0]
        miss = bench.request(ALLOC, newcomer, set_mask=any_mask(bench))
        await bench.drain()
        bench.expect(miss, VICTIM, "miss in a full set with an eligible way")
        bench.request(RELEASE, newcomer, set_mask=0)
        for line in busy:
            bench.request(RELEASE, line, set_mask=0)
        if number % 5 == 4 and not busy:
            bench.request(RELEASE, touched, set_mask=0)
        await bench.drain()
        if number % 25 == 0:
            bench.info(f"round {number}: {bench.stats['victims_checked']} victims checked")
    bench.finish({"victims_checked": rounds, "victims_all_eligible": rounds // 5})


@cocotb.test()
async def test_retry_all_busy(dut):
    bench = FilterBench(dut, seed=41)
    await bench.start()
    index = 9 % bench.sets

    bench.info("every way busy: RETRY writes nothing")
    lines = bench.fresh_lines(index, WAYS)
    for line in lines:
        bench.request(ALLOC, line, set_mask=1)
    await bench.drain()
    newcomer = bench.fresh_lines(index, 1)[0]
    retry = bench.request(ALLOC, newcomer, set_mask=1)
    await bench.drain()
    bench.expect(retry, RETRY, "all ways busy")
    bench.expect_lookup_now(newcomer, False)
    bench.request(UPDATE, newcomer, set_mask=1)
    await bench.drain()

    bench.info("one way released: it is the victim even when touched last")
    bench.request(ALLOC, lines[7], set_mask=1)
    bench.request(RELEASE, lines[7], set_mask=0)
    only = bench.request(ALLOC, newcomer, set_mask=1)
    await bench.drain()
    bench.expect(only, VICTIM, "one eligible way")
    if only.victim and only.victim[0] != lines[7]:
        bench.fail(only.describe(), f"victim {lines[7]:#x}, the only eligible way", f"victim {only.victim[0]:#x}")

    bench.info("every way busy or reserved")
    for line in lines:
        bench.request(RELEASE, line, set_mask=0)
    await bench.drain()
    reserved = []
    for _ in range(WAYS):
        line = bench.fresh_lines(index, 1)[0]
        item = bench.request(ALLOC, line, set_mask=1)
        await bench.drain()
        if item.status == VICTIM:
            reserved.append(line)
    retry_reserved = bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=1)
    await bench.drain()
    bench.expect(retry_reserved, RETRY, "all ways reserved")

    bench.info("mixed busy and reserved ways")
    for line in reserved[:6]:
        bench.request(RELEASE, line, set_mask=0)
    for line in reserved[:6]:
        bench.request(ALLOC, line, set_mask=1)
    mixed = bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=1)
    await bench.drain()
    bench.expect(mixed, RETRY, "ways busy or reserved")
    bench.request(RELEASE, reserved[2], set_mask=0)
    freed = bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=1)
    await bench.drain()
    bench.expect(freed, VICTIM, "one way released among busy and reserved")
    bench.finish({"ALLOC_RETRY": 4, "victims_checked": WAYS + 1})


@cocotb.test()
async def test_release_reserved(dut):
    bench = FilterBench(dut, seed=51)
    await bench.start()
    index = 2 % bench.sets
    lines = await fill_idle(bench, index)

    bench.info("victim way is reserved until released")
    newcomer = bench.fresh_lines(index, 1)[0]
    first = bench.request(ALLOC, newcomer, set_mask=1)
    await bench.drain()
    bench.expect(first, VICTIM, "miss in a full idle set")
    for line in lines:
        if bench.model.lookup(line)[0]:
            bench.request(ALLOC, line, set_mask=0)
    blocked = bench.request(ALLOC, bench.fresh_lines(index, 1)[0])
    await bench.drain()
    bench.expect(blocked, RETRY, "others busy, new line reserved")

    bench.info("update does not clear reserved")
    bench.request(UPDATE, newcomer, clear_mask=0, set_mask=bench.presence_mask)
    still = bench.request(ALLOC, bench.fresh_lines(index, 1)[0])
    await bench.drain()
    bench.expect(still, RETRY, "reserved line after UPDATE")

    bench.info("release makes the reserved way the only victim")
    bench.request(RELEASE, newcomer, clear_mask=0, set_mask=0)
    taken = bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=1)
    await bench.drain()
    bench.expect(taken, VICTIM, "released line is eligible")
    if taken.victim and taken.victim[0] != newcomer:
        bench.fail(taken.describe(), f"victim {newcomer:#x}", f"victim {taken.victim[0]:#x}")
    bench.lookup(newcomer)

    bench.info("release with presence 0 invalidates a reserved way")
    replacement = taken.line
    bench.request(RELEASE, replacement, clear_mask=bench.presence_mask, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(replacement, False)
    free = bench.request(ALLOC, bench.fresh_lines(index, 1)[0])
    await bench.drain()
    bench.expect(free, ALLOCATED, "way freed by RELEASE")
    bench.finish({"victims_checked": 2, "invalidated": 1})


@cocotb.test()
async def test_invalidate_on_zero(dut):
    bench = FilterBench(dut, seed=61)
    await bench.start()
    index = 12 % bench.sets
    lines = await fill_idle(bench, index)

    bench.info("idle line: UPDATE to presence 0 invalidates")
    line = lines[0]
    presence = bench.model.lookup(line)[1]
    bench.request(UPDATE, line, clear_mask=presence, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(line, False)
    refill = bench.request(ALLOC, bench.fresh_lines(index, 1)[0])
    bench.request(RELEASE, refill.line, set_mask=0)
    await bench.drain()
    bench.expect(refill, ALLOCATED, "way freed by UPDATE")

    bench.info("busy line: UPDATE to presence 0 keeps the way, RELEASE frees it")
    line = lines[1]
    bench.request(ALLOC, line, set_mask=0)
    bench.request(UPDATE, line, clear_mask=bench.presence_mask, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(line, True, 0)
    full = bench.request(ALLOC, bench.fresh_lines(index, 1)[0])
    await bench.drain()
    bench.expect(full, VICTIM, "busy empty way still valid")
    bench.request(RELEASE, full.line, set_mask=0)
    bench.request(RELEASE, line, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(line, False)

    bench.info("snoop-engine update to presence 0 invalidates")
    line = lines[2] if bench.model.lookup(lines[2])[0] else lines[3]
    bench.snoop_update(line, clear_mask=bench.presence_mask)
    await bench.drain()
    bench.expect_lookup_now(line, False)

    bench.info("set mask applied after clear mask")
    line = next(candidate for candidate in lines if bench.model.lookup(candidate)[0])
    bench.request(UPDATE, line, clear_mask=bench.presence_mask, set_mask=1)
    await bench.drain()
    bench.expect_lookup_now(line, True, 1)
    await bench.drain()
    bench.finish({"invalidated": 3, "victims_checked": 1})


@cocotb.test()
async def test_unique_bit(dut):
    bench = FilterBench(dut, seed=71)
    await bench.start()
    if bench.presence_width < 2:
        bench.fail("PRESENCE_W 1 build", "a build with the U bit", "no U bit", fatal=True)
    index = 4 % bench.sets
    lines = await fill_idle(bench, index, 6)
    line = lines[0]

    bench.info("U written by UPDATE and kept by updates without a write")
    bench.request(UPDATE, line, set_mask=2, unique_write=1, unique_value=1)
    keep = bench.request(UPDATE, line, set_mask=4)
    await bench.drain()
    if keep.unique != 1:
        bench.fail(keep.describe(), "u 1 before the operation", f"u {keep.unique}")
    bench.expect_lookup_now(line, True)

    bench.info("allocation hit keeps U")
    bench.request(ALLOC, line, set_mask=1)
    bench.request(RELEASE, line, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(line, True)

    bench.info("U cleared by the snoop-engine update and by RELEASE")
    bench.snoop_update(line, clear_mask=0, set_mask=0, unique_write=1, unique_value=0)
    await bench.drain()
    bench.expect_lookup_now(line, True)
    other = lines[1]
    bench.request(UPDATE, other, unique_write=1, unique_value=1)
    bench.request(RELEASE, other, unique_write=1, unique_value=0, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(other, True)

    bench.info("victim returns its U")
    for candidate in lines:
        bench.request(UPDATE, candidate, unique_write=1, unique_value=1)
    await fill_idle(bench, index, WAYS - len(lines))
    for _ in range(4):
        miss = bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=2)
        bench.request(RELEASE, miss.line, set_mask=0)
        await bench.drain()
    bench.info("random U traffic")
    for _ in range(300):
        if not bench.model.set_of(index).ways:
            bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=any_mask(bench))
            await bench.drain()
        candidate = bench.random.choice(list(bench.model.set_of(index).ways))
        if bench.random.random() < 0.5:
            bench.snoop_update(candidate, clear_mask=any_mask(bench, True), set_mask=any_mask(bench, True),
                               unique_write=bench.random.getrandbits(1), unique_value=bench.random.getrandbits(1))
        else:
            bench.request(bench.random.choice((UPDATE, RELEASE)), candidate, clear_mask=any_mask(bench, True),
                          set_mask=any_mask(bench), unique_write=bench.random.getrandbits(1),
                          unique_value=bench.random.getrandbits(1))
        bench.lookup(candidate)
        if len(bench.model.set_of(index).ways) < WAYS:
            bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=any_mask(bench))
        await bench.drain()
    bench.finish({"victims_checked": 4, "lookup_hit": 100})


async def fill_busy(bench, index, count=WAYS):
    """Allocate count new lines in one set and keep each marked by its own tag."""
    lines = bench.fresh_lines(index, count)
    for line in lines:
        bench.request(ALLOC, line, set_mask=1)
    await bench.drain()
    return lines


def intend(bench, line, status, eligible=None):
    """Check that the scenario built so far is the one the test means, before the design is asked."""
    bench.sync_frees()
    outcome = bench.model.predict_alloc(line)
    if outcome.status != status or (eligible is not None and set(outcome.eligible) != set(eligible)):
        raise FilterCheckError(
            f"test construction: ALLOC of {line:#x} predicted {status_name(ALLOC, outcome.status)} "
            f"eligible {[hex(way) for way in outcome.eligible]}, meant {status_name(ALLOC, status)}"
        )


def expect_victim(bench, item, line):
    bench.expect(item, VICTIM, "one eligible way")
    if item.victim is not None and item.victim[0] != line:
        bench.fail(item.describe(), f"victim {line:#x}, the only eligible way", f"victim {item.victim[0]:#x}")


@cocotb.test()
async def test_free_victim(dut):
    bench = FilterBench(dut, seed=121)
    await bench.start()
    index = 13 % bench.sets
    lines = await fill_busy(bench, index)

    bench.info("every way marked: RETRY")
    newcomer = bench.fresh_lines(index, 1)[0]
    intend(bench, newcomer, RETRY)
    retry = bench.request(ALLOC, newcomer)
    await bench.drain()
    bench.expect(retry, RETRY, "every way marked")

    bench.info("free of one tag makes its way the only victim")
    bench.free_line(lines[5])
    await bench.drain()
    intend(bench, newcomer, VICTIM, [lines[5]])
    again = bench.request(ALLOC, newcomer)
    await bench.drain()
    expect_victim(bench, again, lines[5])

    bench.info("a way marked by two tags stays busy until both are cleared")
    second = bench.take_tag()
    bench.request(ALLOC, lines[6], set_mask=0, tag=second)
    first = bench.holder(lines[6])
    bench.free(first)
    await bench.drain()
    probe = bench.fresh_lines(index, 1)[0]
    intend(bench, probe, RETRY)
    blocked = bench.request(ALLOC, probe)
    await bench.drain()
    bench.expect(blocked, RETRY, "way still marked by its second tag")
    bench.free(second)
    await bench.drain()
    intend(bench, probe, VICTIM, [lines[6]])
    taken = bench.request(ALLOC, probe)
    await bench.drain()
    expect_victim(bench, taken, lines[6])

    bench.info("RELEASE with another tag leaves the mark, RELEASE with the holder clears it")
    other = bench.spare_tag()
    bench.request(RELEASE, lines[8], set_mask=0, tag=other)
    await bench.drain()
    probe = bench.fresh_lines(index, 1)[0]
    intend(bench, probe, RETRY)
    blocked = bench.request(ALLOC, probe)
    await bench.drain()
    bench.expect(blocked, RETRY, "RELEASE by a tag that marks nothing")
    bench.request(RELEASE, lines[8], set_mask=0)
    await bench.drain()
    taken = bench.request(ALLOC, probe)
    await bench.drain()
    expect_victim(bench, taken, lines[8])

    bench.info("UPDATE with the holder's tag leaves the mark")
    bench.request(UPDATE, lines[11], set_mask=1, tag=bench.holder(lines[11]))
    await bench.drain()
    probe = bench.fresh_lines(index, 1)[0]
    intend(bench, probe, RETRY)
    blocked = bench.request(ALLOC, probe)
    await bench.drain()
    bench.expect(blocked, RETRY, "UPDATE never clears a mark")

    bench.info("a free keeps an empty way valid, and the way is a victim with presence 0")
    bench.request(UPDATE, lines[9], clear_mask=bench.presence_mask, set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(lines[9], True, 0)
    bench.free_line(lines[9])
    await bench.drain()
    bench.expect_lookup_now(lines[9], True, 0)
    await bench.drain()
    intend(bench, probe, VICTIM, [lines[9]])
    taken = bench.request(ALLOC, probe)
    await bench.drain()
    expect_victim(bench, taken, lines[9])
    if taken.victim is not None and taken.victim[1] != 0:
        bench.fail(taken.describe(), "victim presence 0", f"victim presence {taken.victim[1]}")

    bench.info("an UPDATE after the free invalidates the empty way")
    bench.request(UPDATE, lines[10], clear_mask=bench.presence_mask, set_mask=0)
    bench.free_line(lines[10])
    await bench.drain()
    bench.request(UPDATE, lines[10], set_mask=0)
    await bench.drain()
    bench.expect_lookup_now(lines[10], False)
    await bench.drain()
    refill = bench.request(ALLOC, bench.fresh_lines(index, 1)[0])
    await bench.drain()
    bench.expect(refill, ALLOCATED, "way invalidated after its free")
    bench.finish({"frees_clearing": 5, "victims_checked": 4, "ALLOC_RETRY": 4, "invalidated": 1})


@cocotb.test()
async def test_alloc_replaces_mark(dut):
    bench = FilterBench(dut, seed=131)
    await bench.start()
    index = 14 % bench.sets
    other = (index + 1) % bench.sets
    lines = await fill_busy(bench, index)

    bench.info("ALLOC of a line in another set with a marked tag frees the old way")
    moved = bench.holder(lines[2])
    elsewhere = bench.request(ALLOC, bench.fresh_lines(other, 1)[0], tag=moved)
    await bench.drain()
    bench.expect(elsewhere, ALLOCATED, "line in an empty set")
    newcomer = bench.fresh_lines(index, 1)[0]
    intend(bench, newcomer, VICTIM, [lines[2]])
    taken = bench.request(ALLOC, newcomer)
    await bench.drain()
    expect_victim(bench, taken, lines[2])

    bench.info("ALLOC hit in the same set with a marked tag moves the mark")
    moved = bench.holder(lines[4])
    hit = bench.request(ALLOC, lines[7], set_mask=0, tag=moved)
    await bench.drain()
    bench.expect(hit, HIT, "line already valid")
    newcomer = bench.fresh_lines(index, 1)[0]
    intend(bench, newcomer, VICTIM, [lines[4]])
    taken = bench.request(ALLOC, newcomer)
    await bench.drain()
    expect_victim(bench, taken, lines[4])

    bench.info("replacement decided in the cycle before the next ALLOC's compare")
    moved = bench.holder(lines[9])
    first = bench.request(ALLOC, bench.fresh_lines(other, 1)[0], tag=moved)
    newcomer = bench.fresh_lines(index, 1)[0]
    second = bench.request(ALLOC, newcomer)
    await bench.drain()
    bench.info(f"replacing ALLOC accepted in cycle {first.handshake}, ALLOC of the set in cycle {second.handshake}")
    if second.handshake - first.handshake != 1:
        bench.fail("two ALLOCs to different sets offered back to back", "accepted in consecutive cycles",
                   f"{second.handshake - first.handshake} cycles apart")
    expect_victim(bench, second, lines[9])

    bench.info("replaced mark on a way that another tag still marks")
    moved = bench.holder(lines[11])
    extra = bench.take_tag()
    bench.request(ALLOC, lines[11], set_mask=0, tag=extra)
    bench.request(ALLOC, bench.fresh_lines(other, 1)[0], tag=moved)
    await bench.drain()
    probe = bench.fresh_lines(index, 1)[0]
    intend(bench, probe, RETRY)
    blocked = bench.request(ALLOC, probe)
    await bench.drain()
    bench.expect(blocked, RETRY, "way still marked by its second tag")

    bench.info("RELEASE in another set by a marked tag, back to back with the retry")
    moved = bench.holder(lines[13])
    outside = next(line for line in bench.model.set_of(other).ways if bench.model.lookup(line)[1])
    release = bench.request(RELEASE, outside, set_mask=0, tag=moved)
    retried = bench.request(ALLOC, probe)
    await bench.drain()
    bench.info(f"RELEASE accepted in cycle {release.handshake}, retry in cycle {retried.handshake}")
    if retried.handshake - release.handshake != 1:
        bench.fail("RELEASE and ALLOC to different sets offered back to back", "accepted in consecutive cycles",
                   f"{retried.handshake - release.handshake} cycles apart")
    expect_victim(bench, retried, lines[13])
    bench.finish({"victims_checked": 4, "ALLOC_RETRY": 1})


@cocotb.test()
async def test_update_marks(dut):
    bench = FilterBench(dut, seed=171)
    await bench.start()
    index = 5 % bench.sets
    other = (index + 1) % bench.sets
    lines = await fill_idle(bench, index)

    bench.info("marking UPDATEs on 15 ways leave the 16th as the only victim")
    marks = {}
    for line in lines[:15]:
        tag = bench.take_tag()
        bench.hold(tag, line)
        marks[line] = tag
        bench.request(UPDATE, line, set_mask=0, tag=tag, mark=1)
    await bench.drain()
    newcomer = bench.fresh_lines(index, 1)[0]
    intend(bench, newcomer, VICTIM, [lines[15]])
    taken = bench.request(ALLOC, newcomer)
    await bench.drain()
    expect_victim(bench, taken, lines[15])

    bench.info("an unmarking UPDATE ends one mark, and an ALLOC refused a victim answers RETRY")
    bench.request(UPDATE, lines[4], set_mask=0, tag=marks[lines[4]], unmark=1)
    bench.unhold(marks[lines[4]])
    await bench.drain()
    second = bench.fresh_lines(index, 1)[0]
    intend(bench, second, VICTIM, [lines[4]])
    refused = bench.request(ALLOC, second, no_victim=1)
    bench.veto_tags.add(refused.tag)
    await bench.drain()
    bench.veto_tags.clear()
    bench.expect(refused, RETRY, "ALLOC refused a victim")
    taken = bench.request(ALLOC, second)
    await bench.drain()
    expect_victim(bench, taken, lines[4])

    bench.info("a marking UPDATE of a way with no presence clears the way and marks nothing")
    empty = bench.fresh_lines(other, 1)[0]
    bench.request(ALLOC, empty, set_mask=1)
    bench.request(UPDATE, empty, set_mask=0, clear_mask=1)
    await bench.drain()
    bench.free_line(empty)
    await bench.drain()
    tag = bench.take_tag()
    bench.request(UPDATE, empty, set_mask=0, tag=tag, mark=1)
    await bench.drain()
    bench.expect_lookup_now(empty, False)
    filler = await fill_idle(bench, other)
    bench.info(f"set {other} refilled with {len(filler)} idle lines after the cleared way")
    bench.finish({"victims_checked": 2, "ALLOC_RETRY": 1})


@cocotb.test()
async def test_free_same_cycle(dut):
    bench = FilterBench(dut, seed=141)
    await bench.start()
    index = 3 % bench.sets
    lines = await fill_busy(bench, index)
    spare = list(lines)

    for lead in (0, 1, 2):
        freed = spare.pop(0)
        tag = bench.holder(freed)
        newcomer = bench.fresh_lines(index, 1)[0]
        bench.info(f"free pulsed {lead} cycles before the ALLOC of the set is accepted")
        if lead == 0:
            item = bench.request(ALLOC, newcomer)
            bench.free_with(item, tag)
        else:
            bench.free(tag)
            for _ in range(lead):
                await bench.step()
            item = bench.request(ALLOC, newcomer)
        await bench.drain()
        if item.handshake - lead not in bench.free_cycles:
            bench.fail(f"free of tag {tag} then {item.describe()}", f"free pulse {lead} cycles before the handshake",
                       f"pulses in cycles {bench.free_cycles[-3:]}")
        expect_victim(bench, item, freed)

    bench.info("free and ALLOC of the same tag in one cycle: the new mark stays")
    kept = spare.pop(0)
    bench.request(RELEASE, kept, set_mask=0)
    await bench.drain()
    freed = spare.pop(0)
    tag = bench.holder(freed)
    item = bench.request(ALLOC, kept, set_mask=0, tag=tag)
    bench.free_with(item, tag)
    await bench.drain()
    if item.handshake not in bench.free_cycles:
        bench.fail(item.describe(), "free pulse in the handshake cycle", f"pulses in cycles {bench.free_cycles[-3:]}")
    bench.expect(item, HIT, "line already valid")
    newcomer = bench.fresh_lines(index, 1)[0]
    intend(bench, newcomer, VICTIM, [freed])
    taken = bench.request(ALLOC, newcomer)
    await bench.drain()
    expect_victim(bench, taken, freed)
    probe = bench.fresh_lines(index, 1)[0]
    intend(bench, probe, RETRY)
    blocked = bench.request(ALLOC, probe)
    await bench.drain()
    bench.expect(blocked, RETRY, "mark set by the ALLOC after the free")

    bench.info("free of a way in the cycle an ALLOC to another set is accepted, then that set's ALLOC")
    freed = spare.pop(0)
    tag = bench.holder(freed)
    newcomer = bench.fresh_lines(index, 1)[0]
    intend(bench, newcomer, RETRY)
    item = bench.request(ALLOC, bench.fresh_lines((index + 1) % bench.sets, 1)[0])
    bench.free_with(item, tag)
    follower = bench.request(ALLOC, newcomer)
    await bench.drain()
    bench.info(f"free in cycle {item.handshake}, ALLOC of the set accepted in cycle {follower.handshake}")
    expect_victim(bench, follower, freed)

    bench.info("free in the cycle of an UPDATE that empties the marked way: the way is invalidated")
    emptied = spare.pop(0)
    tag = bench.holder(emptied)
    item = bench.request(UPDATE, emptied, clear_mask=bench.presence_mask, set_mask=0)
    bench.free_with(item, tag)
    await bench.drain()
    bench.expect_lookup_now(emptied, False)
    await bench.drain()

    bench.info("free in the cycle of a RELEASE by another tag that empties the marked way")
    emptied = spare.pop(0)
    tag = bench.holder(emptied)
    item = bench.request(RELEASE, emptied, clear_mask=bench.presence_mask, set_mask=0, tag=bench.spare_tag())
    bench.free_with(item, tag)
    await bench.drain()
    bench.expect_lookup_now(emptied, False)
    await bench.drain()

    bench.finish({"victims_checked": 5, "invalidated": 2, "ALLOC_RETRY": 1})


@cocotb.test()
async def test_retry_marked_reserved(dut):
    bench = FilterBench(dut, seed=151)
    await bench.start()
    index = 8 % bench.sets
    lines = await fill_busy(bench, index)

    bench.info("half the ways reserved for new lines with their marks freed, half marked")
    newcomers = []
    for line in lines[:8]:
        bench.request(RELEASE, line, set_mask=0)
        await bench.drain()
        newcomer = bench.fresh_lines(index, 1)[0]
        bench.request(ALLOC, newcomer)
        await bench.drain()
        newcomers.append(newcomer)
        bench.free_line(newcomer)
    await bench.drain()
    bench.sync_frees()
    for line in newcomers:
        if bench.model.busy(line) or not bench.model.set_of(line).ways.get(line, None):
            raise FilterCheckError(f"test construction: {line:#x} should be reserved and unmarked")

    waiting = bench.fresh_lines(index, 1)[0]
    intend(bench, waiting, RETRY)
    first = bench.request(ALLOC, waiting)
    await bench.drain()
    bench.expect(first, RETRY, "every way marked or reserved")

    bench.info("free of an idle tag changes nothing")
    bench.free(bench.spare_tag())
    await bench.drain()
    second = bench.request(ALLOC, waiting)
    await bench.drain()
    bench.expect(second, RETRY, "every way marked or reserved after an idle free")

    bench.info("free of a marked way, then the retry takes it")
    bench.free_line(lines[12])
    await bench.drain()
    intend(bench, waiting, VICTIM, [lines[12]])
    third = bench.request(ALLOC, waiting)
    await bench.drain()
    expect_victim(bench, third, lines[12])

    bench.info("RELEASE of a reserved way by an idle tag, then the next retry takes it")
    waiting = bench.fresh_lines(index, 1)[0]
    intend(bench, waiting, RETRY)
    blocked = bench.request(ALLOC, waiting)
    await bench.drain()
    bench.expect(blocked, RETRY, "every way marked or reserved")
    bench.request(RELEASE, newcomers[3], set_mask=0, tag=bench.spare_tag())
    await bench.drain()
    intend(bench, waiting, VICTIM, [newcomers[3]])
    retried = bench.request(ALLOC, waiting)
    await bench.drain()
    expect_victim(bench, retried, newcomers[3])
    bench.finish({"ALLOC_RETRY": 3, "victims_checked": 10, "frees_clearing": 9})


@cocotb.test()
async def test_throughput_with_frees(dut):
    bench = FilterBench(dut, seed=161)
    await bench.start()
    groups = 16
    full = [index % bench.sets for index in range(8)]

    bench.info(f"mark every way of sets {full}")
    for index in full:
        await fill_busy(bench, index)
    held = list(bench.tag_line)
    bench.random.shuffle(held)

    for round_number in range(3):
        bench.info(f"round {round_number}: 64 requests back to back while the free port pulses every cycle")
        for tag in held[:40]:
            bench.free(tag)
        held = held[40:]
        bench.free_noise = 1.0
        bench.handshakes.clear()
        start = len(bench.free_cycles)
        for number in range(64):
            index = (number + round_number) % groups % bench.sets
            ways = list(bench.model.set_of(index).ways)
            if number % 4 == 3 and ways:
                bench.request(UPDATE, bench.random.choice(ways), set_mask=1)
            else:
                bench.request(ALLOC, bench.fresh_lines(index, 1)[0], set_mask=1)
        await bench.drain()
        bench.free_noise = 0.0
        cycles = [cycle for cycle, port in bench.handshakes if port == "proxy"]
        span = cycles[-1] - cycles[0] + 1
        pulses = sum(1 for cycle in bench.free_cycles[start:] if cycles[0] <= cycle <= cycles[-1])
        bench.info(f"round {round_number}: {len(cycles)} requests in {span} cycles, free pulses in {pulses} of them")
        if span != len(cycles):
            bench.fail(f"round {round_number}: {len(cycles)} requests to rotating sets with frees every cycle",
                       f"{len(cycles)} accepted in {len(cycles)} cycles", f"{span} cycles")
        if pulses != span:
            raise FilterCheckError(f"test construction: free port pulsed in {pulses} of {span} cycles")
        held += [tag for tag in bench.tag_line if tag not in held]
    bench.finish({"frees_clearing": 100, "victims_checked": 20})


def recent_target(bench, cycle, miss_chance=0.15):
    """Pick a line in a set whose read-modify-write may still be open, or a random one."""
    recent = [entry for entry in bench.recent if entry[0] >= cycle - 5]
    if recent and bench.random.random() > 0.2:
        _, index, line = bench.random.choice(recent[-4:])
        roll = bench.random.random()
        if roll < 0.45:
            return line
        ways = list(bench.model.set_of(index).ways)
        if ways and roll < 1 - miss_chance:
            return bench.random.choice(ways)
        return bench.line(index, bench.random.getrandbits(bench.tag_bits))
    index = bench.random.randrange(bench.sets)
    ways = list(bench.model.set_of(index).ways)
    return bench.random.choice(ways) if ways else bench.line(index, 7)


def traffic_op(bench, pools, hot_chance=0.8, hold=False, frees=0.0):
    """One random proxy operation; with hold set, transactions are allocated and not released.

    With frees above zero, some transactions end on the free port instead, and
    some allocations take a second tag for a line that already has one.
    """
    if frees and bench.tag_line and bench.random.random() < frees:
        bench.free(bench.random.choice(list(bench.tag_line)))
    if bench.random.random() < hot_chance:
        index = bench.random.choice(list(pools))
        line = bench.random.choice(pools[index])
    else:
        index = bench.random.randrange(bench.sets)
        cold = bench.cold_pools.setdefault(index, [bench.line(index, tag) for tag in bench.fresh_tags(20)])
        line = bench.random.choice(cold)
    held = [way for way in bench.model.set_of(index).ways.values() if bench.model.busy(way.line) or way.reserved]
    roll = bench.random.random()
    if roll < (0.75 if hold else 0.45):
        tag = None
        if frees and bench.holder(line) is not None and bench.random.random() < 0.3:
            tag = bench.take_tag()
        return bench.request(ALLOC, line, set_mask=any_mask(bench, bench.random.random() < 0.05), tag=tag)
    if roll < 0.80 and held and not hold:
        way = bench.random.choice(held)
        unique = bench.presence_width > 1 and bench.random.random() < 0.5
        return bench.request(RELEASE, way.line, clear_mask=any_mask(bench, True) if bench.random.random() < 0.1 else 0,
                             set_mask=any_mask(bench, True), unique_write=int(unique),
                             unique_value=bench.random.getrandbits(1))
    unique = bench.presence_width > 1 and bench.random.random() < 0.3
    return bench.request(UPDATE if hold else bench.random.choice((UPDATE, RELEASE)), line,
                         clear_mask=any_mask(bench, True) if bench.random.random() < 0.3 else 0,
                         set_mask=any_mask(bench, True) if bench.random.random() < 0.5 else 0,
                         unique_write=int(unique), unique_value=bench.random.getrandbits(1))


def up_op(bench, pools):
    """One random snoop-engine update, mostly to a line the set holds."""
    index = bench.random.choice(list(pools))
    ways = list(bench.model.set_of(index).ways)
    line = bench.random.choice(ways) if ways and bench.random.random() < 0.8 else bench.random.choice(pools[index])
    unique = bench.presence_width > 1 and bench.random.random() < 0.4
    return bench.snoop_update(line, clear_mask=any_mask(bench, True), set_mask=any_mask(bench, True) if bench.random.random() < 0.3 else 0,
                              unique_write=int(unique), unique_value=bench.random.getrandbits(1))


def make_pools(bench, sets):
    return {index: [bench.line(index, tag) for tag in bench.fresh_tags(28)] for index in sets}


@cocotb.test()
async def test_lookup_bypass(dut):
    """Lookups every cycle into sets with a read-modify-write in flight."""
    bench = FilterBench(dut, seed=81)
    await bench.start()

    bench.info("directed: one line looked up around each write to it, then in every cycle")
    index = 6 % bench.sets
    line = bench.fresh_lines(index, 1)[0]
    waiting = []

    # Leave every other cycle free until the write is accepted, because a lookup in every cycle holds the bank
    def around_write(b, cycle):
        if waiting and waiting[-1].handshake is None and cycle % 2:
            return None
        return line

    bench.lookup_source = around_write
    steps = [
        ("ALLOC of an absent line", lambda: bench.request(ALLOC, line, set_mask=1)),
        ("UPDATE setting presence", lambda: bench.request(UPDATE, line, set_mask=bench.presence_mask)),
        ("snoop-engine update clearing presence", lambda: bench.snoop_update(line, clear_mask=bench.presence_mask)),
        ("RELEASE invalidating the empty way", lambda: bench.request(RELEASE, line, set_mask=0)),
    ]
    for label, issue in steps:
        await bench.run(4)
        before = bench.model.lookup(line)
        item = issue()
        waiting.append(item)
        while item.handshake is None or bench.cycle < item.handshake + 6:
            await bench.step()
        await bench.drain()
        after = bench.model.lookup(line)
        bench.info(
            f"{label}: (hit, presence, u) {before} -> {after}, accepted in cycle {item.handshake}, "
            f"so every lookup from cycle {item.handshake + bench.latency - 1} on must show it"
        )
    bench.lookup_source = None
    await bench.settle()

    pools = make_pools(bench, [index % bench.sets for index in (0, 1, 2, 3, 4, 8)])
    bench.lookup_source = recent_target
    bench.info("back-to-back proxy operations with a lookup in every cycle")
    for block in range(30):
        for _ in range(40):
            traffic_op(bench, pools, hot_chance=0.9)
            if bench.random.random() < 0.3:
                up_op(bench, pools)
        await bench.drain()
        if block % 10 == 0:
            bench.info(f"block {block}: {bench.stats['lookups']} lookups, {bench.stats['lookups_under_rmw']} under read-modify-write")
    bench.info("one set only, operations back to back")
    single = {3 % bench.sets: pools[3 % bench.sets]}
    for _ in range(200):
        traffic_op(bench, single, hot_chance=1.0)
    await bench.drain()
    bench.lookup_source = None
    await bench.settle()
    bench.finish({"lookups": 2000, "lookups_under_rmw": 500, "lookups_needing_bypass": 50, "victims_checked": 20})


@cocotb.test()
async def test_stall_same_set(dut):
    bench = FilterBench(dut, seed=91)
    await bench.start()
    index = 7 % bench.sets

    bench.info("dependent operations on one line, offered back to back")
    line = bench.fresh_lines(index, 1)[0]
    chain = [
        bench.request(ALLOC, line, set_mask=1),
        bench.request(ALLOC, line, set_mask=bench.presence_mask),
        bench.request(UPDATE, line, clear_mask=bench.presence_mask, set_mask=0),
        bench.request(RELEASE, line, set_mask=0),
        bench.request(UPDATE, line, set_mask=1),
        bench.request(ALLOC, line, set_mask=1),
    ]
    await bench.drain()
    for item, status in zip(chain, (ALLOCATED, HIT, HIT, HIT, MISS, ALLOCATED)):
        bench.expect(item, status, "same-line chain")

    bench.info("fill to a victim with every request back to back")
    for other in bench.fresh_lines(index, WAYS):
        bench.request(ALLOC, other, set_mask=1)
        bench.request(RELEASE, other, set_mask=0)
    await bench.drain()

    bench.info("alternating two sets, then three")
    second = (index + 1) % bench.sets
    third = (index + 2) % bench.sets
    pools = make_pools(bench, [index, second])
    for _ in range(300):
        traffic_op(bench, pools, hot_chance=1.0)
    await bench.drain()
    pools = make_pools(bench, [index, second, third])
    for _ in range(300):
        traffic_op(bench, pools, hot_chance=1.0)
    await bench.drain()
    gaps = dict(sorted(bench.same_set_gaps.items()))
    bench.info(f"same-set accept gaps {gaps}")
    bench.finish({"victims_checked": 5})


@cocotb.test()
async def test_throughput(dut):
    bench = FilterBench(dut, seed=101)
    await bench.start()
    burst = 64

    async def measure(label, lines):
        bench.handshakes.clear()
        for number, line in enumerate(lines):
            bench.request((ALLOC, UPDATE, RELEASE)[number % 3], line, set_mask=1)
        await bench.drain()
        cycles = [cycle for cycle, port in bench.handshakes if port == "proxy"]
        span = cycles[-1] - cycles[0] + 1
        rate = len(cycles) / span
        bench.info(f"{label}: {len(cycles)} requests accepted in {span} cycles, {rate:.3f} per cycle")
        if span != len(cycles):
            bench.fail(
                f"{label}: {burst} requests to different sets offered back to back",
                f"{burst} accepted in {burst} cycles",
                f"{span} cycles",
            )

    consecutive = [bench.line(number % bench.sets, 5 + number // bench.sets) for number in range(burst)]
    await measure("consecutive sets", consecutive)
    picks = []
    for _ in range(burst):
        choices = [index for index in range(bench.sets) if index not in picks[-8:]]
        picks.append(bench.random.choice(choices))
    await measure("random sets, none repeated within 8", [bench.line(index, bench.random.getrandbits(bench.tag_bits)) for index in picks])
    await measure("consecutive sets again, now hits", consecutive)

    bench.info("same bursts with snoop lookups in every cycle (rate reported, not bounded)")
    bench.lookup_source = recent_target
    bench.handshakes.clear()
    for number in range(burst):
        bench.request(ALLOC, bench.line(number % bench.sets, 900 + number), set_mask=1)
    await bench.drain()
    cycles = [cycle for cycle, port in bench.handshakes if port == "proxy"]
    bench.info(f"with lookups: {len(cycles)} requests in {cycles[-1] - cycles[0] + 1} cycles")
    bench.lookup_source = None
    await bench.settle()

    bench.info(f"a lookup in every cycle to the request's own set, which must wait at most {LOOKUP_WAIT_MAX} cycles")
    target = bench.line(3 % bench.sets, 4242)
    start = bench.cycle
    held = bench.request(ALLOC, target, set_mask=1)
    bench.lookup_source = lambda b, cycle: target if cycle - start < 48 else None
    while held.handshake is None and bench.cycle - start < 60:
        await bench.step()
    bench.lookup_source = None
    await bench.drain()
    bench.info(f"request offered in cycle {held.offered} accepted in cycle {held.handshake} under lookups until cycle {start + 47}")
    if held.handshake is None or held.handshake - held.offered > LOOKUP_WAIT_MAX:
        bench.fail(f"{held.describe()} offered in cycle {held.offered} under a lookup in every cycle",
                   f"accepted within {LOOKUP_WAIT_MAX} cycles", f"accepted in cycle {held.handshake}")
    bench.finish({"ALLOC_ALLOCATED": 20, "lookups_held_back": 1})


@cocotb.test()
async def test_lookup_pause(dut):
    """A lookup in every cycle to one bank, held back after each pause, against waiting proxy operations."""
    bench = FilterBench(dut, seed=171)
    await bench.start()
    bank = 2
    sets = [index for index in range(bench.sets) if index % BANKS == bank][:4]
    pools = make_pools(bench, sets)
    for index in sets:
        await fill_idle(bench, index, 6)

    def same_bank(b, cycle):
        recent = [entry for entry in b.recent if entry[0] >= cycle - 5]
        roll = b.random.random()
        if recent and roll < 0.4:
            return b.random.choice(recent[-4:])[2]
        index = b.random.choice(sets)
        ways = list(b.model.set_of(index).ways)
        if ways and roll < 0.85:
            return b.random.choice(ways)
        return b.line(index, b.random.getrandbits(b.tag_bits))

    def check_waits(label, items, bound):
        waits = [item.handshake - item.offered for item in items]
        held = sum(1 for wait in waits if wait > 0)
        bench.info(f"{label}: {len(items)} requests, {held} held by lookups, longest wait {max(waits)} cycles (bound {bound})")
        for item, wait in zip(items, waits):
            if wait > bound:
                bench.fail(f"{label}: {item.describe()} offered in cycle {item.offered} under a same-bank lookup in every cycle",
                           f"accepted within {bound} cycles", f"{wait} cycles")
        return held

    bench.lookup_source = same_bank
    bench.info(f"bank {bank}, sets {sets}: UPDATEs of absent lines, which write nothing")
    items = [bench.request(UPDATE, bench.fresh_lines(bench.random.choice(sets), 1)[0], set_mask=1,
                           clear_mask=bench.random.getrandbits(1)) for _ in range(40)]
    await bench.drain()
    bench.stats["held_no_write"] += check_waits("no writes", items, LOOKUP_WAIT_MAX)

    # Each later lookup-free cycle drains one write of the bank, and at most the buffer's depth is pending
    bound = LOOKUP_WAIT_MAX + WRITE_BUFFER_DEPTH * (LOOKUP_WAIT_MAX + 1)
    bench.info("proxy operations that write the bank, the only requester")
    bench.handshakes.clear()
    for _ in range(150):
        traffic_op(bench, pools, hot_chance=1.0)
    queued = list(bench.proxy_queue)
    await bench.drain(limit=200 + (bound + 1) * len(queued))
    bench.stats["held_writing"] += check_waits("writes", queued, bound)

    bench.lookup_source = None
    await bench.settle()
    bench.finish({"held_no_write": 30, "held_writing": 100, "lookups": 1500, "lookups_held_back": 40,
                  "lookups_under_rmw": 100, "victims_checked": 5})


@cocotb.test()
async def test_lookup_pause_updates(dut):
    """Snoop-engine updates and proxy operations to one bank under a lookup in every cycle to it."""
    bench = FilterBench(dut, seed=181)
    await bench.start()
    bank = 1
    sets = [index for index in range(bench.sets) if index % BANKS == bank][:4]
    pools = make_pools(bench, sets)
    for index in sets:
        await fill_idle(bench, index, 6)

    def same_bank(b, cycle):
        index = b.random.choice(sets)
        ways = list(b.model.set_of(index).ways)
        if ways and b.random.random() < 0.85:
            return b.random.choice(ways)
        return b.line(index, b.random.getrandbits(b.tag_bits))

    # Every request, an update included, must be taken within the bench's patience
    bench.lookup_source = same_bank
    bench.info(f"bank {bank}, sets {sets}: proxy operations and snoop-engine updates, both ports busy")
    for _ in range(150):
        traffic_op(bench, pools, hot_chance=1.0)
        if bench.random.random() < 0.5:
            up_op(bench, pools)
    await bench.drain(limit=200 + 64 * (len(bench.proxy_queue) + len(bench.up_queue)))
    bench.lookup_source = None
    await bench.settle()
    bench.finish({"lookups": 1000, "lookups_held_back": 20, "se_up": 40})


@cocotb.test()
async def test_snoop_update_port(dut):
    bench = FilterBench(dut, seed=111)
    await bench.start()
    index = 10 % bench.sets
    lines = await fill_idle(bench, index, 8)

    bench.info("snoop-engine updates alone")
    for line in lines[:4]:
        bench.snoop_update(line, clear_mask=0, set_mask=bench.presence_mask)
        bench.lookup(line)
    await bench.drain()
    for line in lines[:4]:
        bench.expect_lookup_now(line, True, bench.presence_mask)
    await bench.drain()
    bench.snoop_update(bench.fresh_lines(index, 1)[0], set_mask=1)
    await bench.drain()

    bench.info("both ports on one set every cycle")
    pools = {index: lines + bench.fresh_lines(index, 12)}
    for _ in range(400):
        traffic_op(bench, pools, hot_chance=1.0)
        up_op(bench, pools)
    await bench.drain()

    bench.info("both ports on different sets every cycle")
    other = (index + 1) % bench.sets
    proxy_pools = {index: pools[index]}
    up_pools = make_pools(bench, [other])
    await fill_idle(bench, other, 10)
    bench.handshakes.clear()
    for _ in range(200):
        traffic_op(bench, proxy_pools, hot_chance=1.0)
        up_op(bench, up_pools)
    await bench.drain()
    ports = Counter(port for _, port in bench.handshakes)
    span = bench.handshakes[-1][0] - bench.handshakes[0][0] + 1
    bench.info(f"different sets: {ports['proxy']} proxy and {ports['up']} snoop-engine updates in {span} cycles")

    bench.info("random readiness on both ports")
    bench.proxy_rate = 0.5
    bench.up_rate = 0.5
    bench.lookup_source = recent_target
    pools[other] = up_pools[other]
    for _ in range(600):
        traffic_op(bench, pools, hot_chance=1.0)
        if bench.random.random() < 0.7:
            up_op(bench, pools)
    await bench.drain()
    bench.lookup_source = None
    bench.finish({"se_up": 900, "accepted_up": 900})


async def random_mixed(dut, seed, cycles):
    bench = FilterBench(dut, seed=seed)
    bench.cycle_limit = cycles * 3
    await bench.start()
    hot = sorted({bench.random.randrange(bench.sets) for _ in range(4)})
    pools = make_pools(bench, hot)
    bench.lookup_source = lambda b, cycle: recent_target(b, cycle) if b.random.random() < b.lookup_rate else None
    bench.lookup_rate = 0.6
    bench.free_noise = 0.1
    bench.info(f"seed {seed}: {cycles} cycles over hot sets {hot} and random sets, with free pulses")
    # Proxy rate, update rate, lookup rate, transactions held
    rates = [(1.0, 0.5, 0.6, False), (0.6, 0.9, 1.0, True), (0.3, 0.3, 0.2, False), (1.0, 1.0, 1.0, True),
             (0.8, 0.1, 0.5, False), (0.9, 0.6, 0.8, False)]
    start = bench.cycle
    while bench.cycle - start < cycles:
        phase = (bench.cycle - start) // 250
        bench.proxy_rate, bench.up_rate, bench.lookup_rate, hold = rates[phase % len(rates)]
        if (bench.cycle - start) % 1000 == 0:
            bench.info(f"cycle {bench.cycle - start}: {dict(sorted(bench.stats.items()))}")
        while len(bench.proxy_queue) < 4:
            traffic_op(bench, pools, hot_chance=0.75, hold=hold, frees=0.15)
        while len(bench.up_queue) < 2 and bench.random.random() < 0.4:
            up_op(bench, pools)
        await bench.step()
    bench.proxy_queue.clear()
    bench.up_queue.clear()
    bench.lookup_source = None
    await bench.settle()
    bench.finish({"victims_checked": 20, "ALLOC_RETRY": 3, "ALLOC_HIT": 50, "ALLOC_ALLOCATED": 50, "invalidated": 20,
                  "lookups_under_rmw": 200, "se_up": 200, "frees_clearing": 100})


def same_set_op(bench, index, pool, marked):
    """One proxy operation of one set: ALLOC, UPDATE, RELEASE, a marking or an unmarking UPDATE."""
    model = bench.model
    ways = list(model.set_of(index).ways.values())
    roll = bench.random.random()
    if roll < 0.12 and ways:
        line = bench.random.choice(ways).line
        tag = bench.take_tag()
        bench.hold(tag, line)
        marked.append(tag)
        return bench.request(UPDATE, line, set_mask=0, tag=tag, mark=1)
    if roll < 0.22 and marked:
        tag = marked.pop(bench.random.randrange(len(marked)))
        line = bench.tag_line.get(tag, bench.random.choice(pool))
        item = bench.request(UPDATE, line, clear_mask=any_mask(bench, True), set_mask=0, tag=tag, unmark=1)
        bench.unhold(tag)
        return item
    if roll < 0.27:
        return bench.request(ALLOC, bench.random.choice(pool), set_mask=any_mask(bench), no_victim=1)
    return traffic_op(bench, {index: pool}, hot_chance=1.0, frees=0.1)


@cocotb.test()
async def test_same_set_back_to_back(dut):
    """Operations of one set back to back, alone and between snoop-engine updates and lookups."""
    bench = FilterBench(dut, seed=191)
    await bench.start()
    index = 9 % bench.sets
    pool = bench.fresh_lines(index, 24)
    marked = []
    longest_gap = 0
    taken = 0
    span = 0

    for block in range(6):
        bench.handshakes.clear()
        for _ in range(60):
            same_set_op(bench, index, pool, marked)
        await bench.drain()
        cycles = [cycle for cycle, port in bench.handshakes if port == "proxy"]
        gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        longest_gap = max([longest_gap] + gaps)
        taken += len(cycles)
        span += cycles[-1] - cycles[0] + 1
        bench.info(f"block {block}: {len(cycles)} operations of set {index} in {cycles[-1] - cycles[0] + 1} cycles, "
                   f"longest gap {max(gaps)}")
    bench.info(f"alone: {taken} operations in {span} cycles, {taken / span:.3f} a cycle, longest gap {longest_gap}")
    if longest_gap > SAME_SET_GAP_MAX:
        bench.fail(f"operations of set {index} offered back to back with no lookup",
                   f"one taken at least every {SAME_SET_GAP_MAX} cycles", f"a gap of {longest_gap} cycles")

    bench.info("the same stream between snoop-engine updates and lookups of the set")
    bench.lookup_source = lambda b, cycle: recent_target(b, cycle, miss_chance=0.05) if cycle % 2 == 0 else None
    for block in range(12):
        for _ in range(50):
            item = same_set_op(bench, index, pool, marked)
            if bench.random.random() < 0.5:
                # Update the line just operated on, so that some updates meet it in the pipeline
                update = up_op(bench, {index: pool})
                if bench.random.random() < 0.5:
                    update.line = item.line
        await bench.drain()
    bench.lookup_source = None
    await bench.settle()

    bench.info("proxy operations and snoop-engine updates of one line in turn, each update taken while the "
               "operation before it is read")
    for _ in range(4):
        lines = [way.line for way in bench.model.set_of(index).ways.values()]
        for line in bench.random.sample(lines, min(8, len(lines))):
            for _ in range(4):
                bench.request(UPDATE, line, set_mask=any_mask(bench))
                bench.snoop_update(line, clear_mask=any_mask(bench), set_mask=0)
        await bench.drain()
    bench.finish({"victims_checked": 20, "ALLOC_RETRY": 5, "ALLOC_HIT": 40, "invalidated": 10, "se_up": 200,
                  "answers_with_issued_update": 20, "lookups_needing_bypass": 20, "lookups": 400})


@cocotb.test()
async def test_random_seed1(dut):
    await random_mixed(dut, 1001, 4000)


@cocotb.test()
async def test_random_seed2(dut):
    await random_mixed(dut, 2002, 4000)


# Pytest entry: one build per configuration, one simulator run per test
ROOT = DV_DIR.parent

ALL_TESTS = [
    "test_reset_state",
    "test_fill_set",
    "test_victim_choice",
    "test_retry_all_busy",
    "test_release_reserved",
    "test_invalidate_on_zero",
    "test_lookup_bypass",
    "test_stall_same_set",
    "test_throughput",
    "test_snoop_update_port",
    "test_random_seed1",
    "test_random_seed2",
    "test_free_victim",
    "test_alloc_replaces_mark",
    "test_update_marks",
    "test_free_same_cycle",
    "test_retry_marked_reserved",
    "test_throughput_with_frees",
    "test_lookup_pause",
    "test_lookup_pause_updates",
    "test_same_set_back_to_back",
]
UNIQUE_TESTS = ["test_unique_bit"]
CONFIGS = {
    "sets16_p1": (dict(SETS=16, PRESENCE_W=1), ALL_TESTS),
    "sets16_p3": (dict(SETS=16, PRESENCE_W=3), ALL_TESTS + UNIQUE_TESTS),
    "sets4096_p1": (
        dict(SETS=4096, PRESENCE_W=1),
        ["test_reset_state", "test_fill_set", "test_victim_choice", "test_lookup_bypass", "test_throughput", "test_random_seed1",
         "test_free_victim", "test_throughput_with_frees", "test_lookup_pause"],
    ),
}
# Cases that fail on the design today, as listed in the README's known issues, each a
# simbuild.KnownFailure that names the failure it must end in
KNOWN_FAILURES = {}
CASES = [
    pytest.param(config, name, simbuild.known_failure_of(name, 1, KNOWN_FAILURES), id=f"{config}-{name}")
    for config, (_, names) in CONFIGS.items() for name in names
]
PYTEST_ONLY = {"test_filter", "test_names_complete", "test_model_victim_rules", "test_model_busy_marks"}


def filter_sources():
    sources = sorted((ROOT / "rtl" / "common").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "filter").glob("*.v"))
    sources.append(ROOT / "dv" / "sva" / "mcb_sva_start.sv")
    sources.append(ROOT / "dv" / "sva" / "mcb_filter_sva.sv")
    return sources


def build(config):
    """Build one configuration once for every worker."""
    return simbuild.build(f"filter_{config}", "mcb_filter", filter_sources(), parameters=CONFIGS[config][0])


def test_model_victim_rules():
    """The victim rules of the model flag each kind of illegal choice."""
    model = FilterModel(sets=4, presence_width=3)
    lines = [tag * 4 + 1 for tag in range(1, WAYS + 1)]
    for number, line in enumerate(lines):
        assert model.alloc(line, 1, number).status == ALLOCATED
        model.update(line, 0, 0, 0, 0, release=True, tag=number)
    print("filter model: full idle set, every way eligible")
    assert model.predict_alloc(99 * 4 + 1).status == VICTIM
    assert model.victim_faults(99 * 4 + 1, lines[-1]), "the way allocated last must not be chosen"
    assert not model.victim_faults(99 * 4 + 1, lines[0])
    assert model.victim_faults(99 * 4 + 1, 99 * 4 + 2), "a line of another set"
    assert model.victim_faults(99 * 4 + 1, 98 * 4 + 1), "a line that is not valid"
    assert model.victim_faults(99 * 4 + 1, lines[-4]), "one of the four ways touched last"
    assert not model.victim_faults(99 * 4 + 1, lines[-5])

    print("filter model: busy, reserved and the only eligible way")
    assert model.alloc(lines[3], 2, 40).status == HIT
    assert any("busy" in fault for fault in model.victim_faults(99 * 4 + 1, lines[3]))
    for number, line in enumerate(lines):
        if line != lines[5]:
            model.alloc(line, 0, 50 + number)
    model.update(lines[5], 0, 0, 0, 0, release=True, tag=5)
    assert model.alloc(lines[5], 0, 45).status == HIT
    model.update(lines[5], 0, 0, 0, 0, release=True, tag=45)
    assert not model.victim_faults(99 * 4 + 1, lines[5]), "the only eligible way may be the one touched last"
    outcome = model.alloc(99 * 4 + 1, 4, 99, victim_line=lines[5])
    assert outcome.status == VICTIM and model.lookup(lines[5])[0] is False
    assert any("reserved" in fault for fault in model.victim_faults(98 * 4 + 1, 99 * 4 + 1))
    assert model.predict_alloc(98 * 4 + 1).status == RETRY

    print("filter model: U, invalidation and RELEASE")
    assert model.update(99 * 4 + 1, 4, 0, 1, 1).status == HIT
    assert model.lookup(99 * 4 + 1) == (True, 0, 1), "busy and reserved keep an empty way"
    model.update(99 * 4 + 1, 0, 0, 0, 0, release=True, tag=99)
    assert model.lookup(99 * 4 + 1)[0] is False
    assert model.predict_alloc(98 * 4 + 1).status == ALLOCATED


def test_model_busy_marks():
    """Marks follow their tags: free, RELEASE by tag, replacement, and two marks on one way."""
    model = FilterModel(sets=4, presence_width=1)
    lines = [tag * 4 + 2 for tag in range(1, WAYS + 1)]
    for number, line in enumerate(lines):
        assert model.alloc(line, 1, number).status == ALLOCATED
    newcomer = 77 * 4 + 2
    print("filter model: every way marked, then one free")
    assert model.predict_alloc(newcomer).status == RETRY
    assert model.free(3) == lines[3]
    assert model.predict_alloc(newcomer).eligible == (lines[3],)
    assert model.free(3) is None, "a second free of the tag changes nothing"

    print("filter model: a second tag keeps the way busy")
    model.alloc(lines[3], 0, 200)
    model.alloc(lines[3], 0, 201)
    model.free(200)
    assert model.predict_alloc(newcomer).status == RETRY
    model.update(lines[3], 0, 0, 0, 0, release=True, tag=7)
    assert model.predict_alloc(newcomer).eligible == (lines[7],), "RELEASE clears its own tag's mark"
    assert model.busy(lines[3])

    print("filter model: replacement moves the mark")
    model.alloc(lines[9], 0, 201)
    assert set(model.predict_alloc(newcomer).eligible) == {lines[3], lines[7]}
    assert model.busy(lines[9])

    print("filter model: RETRY keeps the old mark, UPDATE never touches marks")
    model.alloc(lines[3], 0, 210)
    model.alloc(lines[7], 0, 211)
    assert model.alloc(newcomer, 1, 12).status == RETRY
    assert model.busy(lines[12]), "RETRY keeps the tag's earlier mark"
    model.update(lines[12], 1, 0, 0, 0, tag=12)
    assert model.lookup(lines[12]) == (True, 0, 0), "a marked way keeps presence 0"
    model.free(12)
    assert model.lookup(lines[12]) == (True, 0, 0), "a free alone never invalidates"
    model.update(lines[12], 0, 0, 0, 0)
    assert model.lookup(lines[12])[0] is False, "an UPDATE of the empty way after the free invalidates it"
    assert model.alloc(newcomer, 1, 12).status == ALLOCATED


def test_names_complete():
    """Every cocotb test of the module runs in at least one configuration."""
    defined = {name for name in globals() if name.startswith("test_") and name not in PYTEST_ONLY}
    listed = {name for _, names in CONFIGS.values() for name in names}
    assert defined == listed, defined ^ listed


# Run each test in its own simulator so that an assertion stop fails only that test
@pytest.mark.parametrize("config,name,known_failure", CASES)
def test_filter(config, name, known_failure):
    simbuild.run(build(config), "test_filter", name, extra_env={"FILTER_SETS": str(CONFIGS[config][0]["SETS"])},
                 known_failure=known_failure)
