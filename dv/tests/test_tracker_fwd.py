# Outbound tracker three-hop completion tests

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

import simbuild  # noqa: E402
from tlm import flit as fl  # noqa: E402

ROOT = simbuild.ROOT
LINKS = 3
HOME_LINK = 0
OWNER_LINK = 1
OTHER_LINK = 2
OWN_SOCKET = 0
ENTRIES = 128
# A line that no case requests
UNTRACKED_LINE = 0x2A5A5A5A5A5

# Die opcodes and states, as in mcb_defs.vh
DREQ_READ_SHARED = 0
DREQ_WRITE_BACK = 3
DDAT_WRITE_DATA = 2
DRSP_COMP_ACK = 2
DDAT_COMP_DATA = 0
STATE_I = 0
STATE_S = 1
STATE_M = 3

TESTS = ["test_fwd_data_first", "test_comp_first", "test_owner_link_down", "test_owner_down_before_comp",
         "test_other_links_down", "test_entry_reuse_race", "test_writeback_rate", "test_lost_comp_after_data",
         "test_lost_comp_held_until_data", "test_lost_comp_held_until_down"]


def link_socket(link):
    """Socket at the far end of a link, with link numbers skipping the own socket."""
    return link if link < OWN_SOCKET else link + 1


class Tracker:
    """Drives the tracker's inputs and records what it sends."""

    def __init__(self, dut):
        self.dut = dut
        self.req_headers = []
        self.rsp_headers = []
        self.die_data = []
        self.die_comps = []
        self.errors = []
        self.edge = 0
        self.req_edges = []
        self.req_lines = []

    def log(self, text):
        self.dut._log.info(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        idle = ["trk_req_valid", "trk_rsp_in_valid", "trk_dat_in_valid", "lrx_rsp_valid", "lrx_dat_valid",
                "lrx_snp_valid", "trk_req_opcode", "trk_req_addr", "trk_req_txnid", "trk_req_link",
                "trk_req_next_addr", "trk_req_next_wb", "trk_req_given", "trk_rsp_in_opcode",
                "trk_rsp_in_txnid", "trk_rsp_in_dbid", "trk_rsp_in_err", "trk_rsp_in_state", "trk_dat_in_opcode",
                "trk_dat_in_txnid", "trk_dat_in_dbid", "trk_dat_in_err",
                "trk_dat_in_state", "trk_dat_in_dirty", "trk_dat_in_data", "lrx_rsp_hdr", "lrx_rsp_link",
                "lrx_dat_hdr", "lrx_dat_data", "lrx_dat_link", "lrx_snp_hdr", "lrx_snp_link", "link_down",
                "cfg_socket_id", "trk_die_comp_valid", "trk_die_comp_dbid"]
        for name in idle:
            getattr(dut, name).value = 0
        for name in ("ltx_rsp_ready", "ltx_dat_ready", "trk_rsp_out_ready", "trk_dat_out_ready",
                     "trk_snp_out_ready"):
            getattr(dut, name).value = 1
        # Every link is UP and takes every request
        dut.ltx_req_ready.value = (1 << LINKS) - 1
        dut.link_up.value = (1 << LINKS) - 1
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.watch())
        await self.cycles(4)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def watch(self):
        # Every ready input is high, so a valid output is taken at the next edge
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.edge += 1
            req_valid = int(dut.ltx_req_valid.value)
            for link in range(LINKS):
                if req_valid >> link & 1:
                    header = int(dut.ltx_req_hdr.value) >> (128 * link) & ((1 << 128) - 1)
                    self.req_headers.append((fl.Header.decode(header), link))
                    self.req_edges.append(self.edge)
                    self.req_lines.append(int(dut.ltx_req_data.value) >> (512 * link) & ((1 << 512) - 1))
            if int(dut.ltx_rsp_valid.value):
                self.rsp_headers.append((fl.Header.decode(int(dut.ltx_rsp_hdr.value)), int(dut.ltx_rsp_link.value)))
            if int(dut.trk_dat_out_valid.value):
                self.die_data.append({name: int(getattr(dut, f"trk_dat_out_{name}").value)
                                      for name in ("opcode", "txnid", "dbid", "state", "err", "data")})
            if int(dut.trk_rsp_out_valid.value):
                self.die_comps.append(int(dut.trk_rsp_out_txnid.value))
            valid = int(dut.err_valid.value)
            if valid:
                kinds, ids, links = int(dut.err_kind.value), int(dut.err_id.value), int(dut.err_link.value)
                self.errors += [((kinds >> 4 * slot) & 0xF, (ids >> 10 * slot) & 0x3FF, (links >> 2 * slot) & 3)
                                for slot in range(valid.bit_length()) if valid >> slot & 1]

    async def offer(self, valid, ready, fields):
        """Hold one transfer on a valid/ready input until it is taken."""
        dut = self.dut
        await FallingEdge(dut.clk)
        for name, value in fields.items():
            getattr(dut, name).value = value
        getattr(dut, valid).value = 1
        for _ in range(50):
            await ReadOnly()
            taken = int(getattr(dut, ready).value)
            await RisingEdge(dut.clk)
            if taken:
                await FallingEdge(dut.clk)
                getattr(dut, valid).value = 0
                return
        raise AssertionError(f"{valid} not taken in 50 cycles")

    async def read(self, txnid, line, home=HOME_LINK, quiet=False):
        """Issue a ReadShared to a home and return its tracker entry."""
        sent = len(self.req_headers)
        await self.offer("trk_req_valid", "trk_req_ready", {
            "trk_req_opcode": DREQ_READ_SHARED, "trk_req_addr": line << 6, "trk_req_txnid": txnid,
            "trk_req_link": home})
        await self.until(lambda: len(self.req_headers) > sent, 20, "ReadShared on the link")
        header, link = self.req_headers[sent]
        assert header.opcode == fl.OP_READ_SHARED and link == home and header.addr == line << 6, \
            f"sent {header} on link {link}"
        if not quiet:
            self.log(f"read of line {line:#x} took tracker entry {header.txnid}")
        return header.txnid

    async def link_data(self, entry, state, data, link, fwd=1):
        header = fl.Header(opcode=fl.OP_COMP_DATA, state=state, fwd=fwd, src=2 if fwd else 1, txnid=entry)
        await self.offer("lrx_dat_valid", "lrx_dat_ready", {
            "lrx_dat_hdr": header.encode(), "lrx_dat_data": data, "lrx_dat_link": link})

    async def link_comp(self, entry, state, dbid, forwarder=OWNER_LINK, err=0):
        """The home's Comp after a forward, naming the forwarding socket; err marks the forwarder lost."""
        header = fl.Header(opcode=fl.OP_COMP, state=state, fwd=1, src=link_socket(HOME_LINK),
                           fwd_socket=link_socket(forwarder), txnid=entry, dbid=dbid, err=err)
        await self.offer("lrx_rsp_valid", "lrx_rsp_ready", {
            "lrx_rsp_hdr": header.encode(), "lrx_rsp_link": HOME_LINK})

    def expect_no_errors(self):
        assert not self.errors, f"errors logged (kind, id, link): {self.errors}"

    async def die_ack(self, entry):
        await self.offer("trk_rsp_in_valid", "trk_rsp_in_ready", {
            "trk_rsp_in_opcode": DRSP_COMP_ACK, "trk_rsp_in_txnid": entry})

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} not seen in {limit} cycles")

    def acks(self):
        return [(header.txnid, link) for header, link in self.rsp_headers if header.opcode == fl.OP_COMP_ACK]

    async def line_hit_for(self, line):
        """The tracker's same-line compare in the cycle after the fabric port announces the line as its next request.

        A request whose line is live goes into the same-line store rather than holding trk_req_ready low, so the
        compare itself is read.
        """
        await FallingEdge(self.dut.clk)
        self.dut.trk_req_next_addr.value = line << 6
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        hit = int(self.dut.u_wait.line_hit_q.value)
        await FallingEdge(self.dut.clk)
        self.dut.trk_req_next_addr.value = 0
        return hit

    async def line_held(self, line):
        """Whether the tracker would keep a die request for the line out of the entry table."""
        held = bool(await self.line_hit_for(line))
        # An untracked line must not match, so a match above comes from the line alone
        assert not await self.line_hit_for(UNTRACKED_LINE), "the same-line compare matches a line that no entry holds"
        self.log(f"line {line:#x} {'held' if held else 'not held'} at the REQ input")
        return held

    async def expect_die_data(self, txnid, state, err, data, entry):
        await self.until(lambda: self.die_data, 30, f"CompData to the die for txnid {txnid:#x}")
        beat = self.die_data.pop(0)
        expected = {"opcode": DDAT_COMP_DATA, "txnid": txnid, "dbid": entry, "state": state, "err": err, "data": data}
        assert beat == expected, f"die CompData {beat}, expected {expected}"
        self.log(f"die CompData for txnid {txnid:#x}: state {state}, err {err}")

    async def expect_no_ack(self, cycles):
        await self.cycles(cycles)
        assert not self.acks(), f"CompAck {self.acks()} sent before the entry had both answers"

    async def expect_ack(self, dbid, home=HOME_LINK, quiet=False):
        await self.until(lambda: self.acks(), 30, f"CompAck with txnid {dbid:#x}")
        await self.cycles(4)
        assert self.acks() == [(dbid, home)], f"CompAcks {self.acks()}, expected [({dbid:#x}, {home})]"
        if not quiet:
            self.log(f"CompAck to the home with txnid {dbid:#x}")
        self.rsp_headers.clear()


def pattern(seed):
    return sum(((seed * 0x9E3779B1 + word) & 0xFFFFFFFF) << (32 * word) for word in range(16))


@cocotb.test()
async def test_fwd_data_first(dut):
    bench = Tracker(dut)
    await bench.start()
    line = 0x1234
    entry = await bench.read(0x15, line)
    await bench.link_data(entry, STATE_S, pattern(1), OWNER_LINK)
    await bench.expect_die_data(0x15, STATE_S, 0, pattern(1), entry)
    await bench.die_ack(entry)
    await bench.expect_no_ack(20)
    assert await bench.line_held(line), "the entry retired on the die's CompAck before the home's Comp"
    await bench.link_comp(entry, STATE_S, 0x2A)
    await bench.expect_ack(0x2A)
    assert not await bench.line_held(line), "the entry did not retire on the home's Comp"
    assert not bench.die_comps, f"a read's Comp reached the die: {bench.die_comps}"
    bench.expect_no_errors()


@cocotb.test()
async def test_comp_first(dut):
    bench = Tracker(dut)
    await bench.start()
    line = 0x2345
    entry = await bench.read(0x26, line)
    await bench.link_comp(entry, STATE_M, 0x3B)
    await bench.cycles(20)
    assert not bench.die_data and not bench.die_comps, "the die got an answer before the forwarded data"
    await bench.link_data(entry, STATE_M, pattern(2), OWNER_LINK)
    await bench.expect_die_data(0x26, STATE_M, 0, pattern(2), entry)
    await bench.expect_no_ack(10)
    await bench.die_ack(entry)
    await bench.expect_ack(0x3B)
    assert not await bench.line_held(line), "the entry did not retire on the die's CompAck"
    bench.expect_no_errors()


@cocotb.test()
async def test_owner_link_down(dut):
    bench = Tracker(dut)
    await bench.start()
    line, other = 0x3456, 0x4567
    entry = await bench.read(0x37, line)
    waiting = await bench.read(0x38, other)
    await bench.link_comp(entry, STATE_S, 0x4C)
    await bench.cycles(10)
    assert not bench.die_data, "a read completed before any link went DOWN"
    dut.link_down.value = 1 << OWNER_LINK
    bench.log(f"link {OWNER_LINK} DOWN")
    await bench.expect_die_data(0x37, STATE_I, 1, 0, entry)
    await bench.die_ack(entry)
    await bench.expect_ack(0x4C)
    await bench.cycles(20)
    assert not bench.die_data, "a read without the home's Comp completed although its home link is up"
    await bench.link_data(waiting, STATE_S, pattern(3), HOME_LINK, fwd=0)
    await bench.expect_die_data(0x38, STATE_S, 0, pattern(3), waiting)
    await bench.die_ack(waiting)
    await bench.expect_ack(0)
    bench.expect_no_errors()


@cocotb.test()
async def test_owner_down_before_comp(dut):
    bench = Tracker(dut)
    await bench.start()
    line = 0x5678
    entry = await bench.read(0x41, line)
    dut.link_down.value = 1 << OWNER_LINK
    bench.log(f"link {OWNER_LINK} DOWN before the home's Comp")
    await bench.cycles(20)
    assert not bench.die_data, "a read without the home's Comp completed although its home link is up"
    await bench.link_comp(entry, STATE_S, 0x5D)
    await bench.expect_die_data(0x41, STATE_I, 1, 0, entry)
    await bench.die_ack(entry)
    await bench.expect_ack(0x5D)
    assert not await bench.line_held(line), "the entry did not retire on the die's CompAck"
    bench.log("forwarded CompData arrives on the DOWN link")
    await bench.link_data(entry, STATE_S, pattern(5), OWNER_LINK)
    await bench.cycles(20)
    assert not bench.die_data, f"data from a DOWN link reached the die: {bench.die_data}"
    bench.expect_no_errors()


@cocotb.test()
async def test_other_links_down(dut):
    bench = Tracker(dut)
    await bench.start()
    line = 0x6789
    entry = await bench.read(0x52, line)
    await bench.link_comp(entry, STATE_S, 0x6E)
    dut.link_down.value = 1 << OTHER_LINK
    bench.log(f"link {OTHER_LINK} DOWN, not the forwarder's")
    await bench.cycles(20)
    assert not bench.die_data, "a read completed when a link other than its forwarder's went DOWN"
    dut.link_down.value = (1 << OTHER_LINK) | (1 << HOME_LINK)
    bench.log(f"home link {HOME_LINK} DOWN after the home's Comp")
    await bench.cycles(20)
    assert not bench.die_data, "a read with the home's Comp completed while its forwarder's link is up"
    await bench.link_data(entry, STATE_S, pattern(4), OWNER_LINK)
    await bench.expect_die_data(0x52, STATE_S, 0, pattern(4), entry)
    await bench.die_ack(entry)
    await bench.expect_ack(0x6E)
    assert not await bench.line_held(line), "the entry did not retire on the die's CompAck"
    bench.expect_no_errors()


async def read_from_home(bench, txnid, line, seed):
    """A read to the home on OTHER_LINK, answered by that home's CompData."""
    entry = await bench.read(txnid, line, home=OTHER_LINK, quiet=True)
    await bench.link_data(entry, STATE_S, pattern(seed), OTHER_LINK, fwd=0)
    await bench.expect_die_data(txnid, STATE_S, 0, pattern(seed), entry)
    await bench.die_ack(entry)
    await bench.expect_ack(0, home=OTHER_LINK, quiet=True)
    return entry


@cocotb.test()
async def test_entry_reuse_race(dut):
    bench = Tracker(dut)
    await bench.start()
    entries = ENTRIES
    line = 0x7890
    entry = await bench.read(0x63, line)
    # Let the ReadShared leave while the link is up
    await bench.cycles(4)
    dut.link_down.value = 1 << HOME_LINK
    bench.log(f"home link {HOME_LINK} DOWN before the home's Comp or any data")
    await bench.expect_die_data(0x63, STATE_I, 1, 0, entry)
    await bench.die_ack(entry)
    # The CompAck for the DOWN home is discarded by its transmitter, so it is not checked
    await bench.cycles(4)
    bench.rsp_headers.clear()
    assert not await bench.line_held(line), "the entry still holds its line after the die's CompAck"

    # Run more reads than there are entries while the forward is still owed
    used = []
    for k in range(entries + 8):
        used.append(await read_from_home(bench, 0x100 + k, 0x10000 + k, 100 + k))
    assert entry not in used, f"entry {entry} was reused while a forwarded CompData for it could still arrive"
    assert len(set(used)) == entries - 1, f"{len(set(used))} entries used, expected every other entry"
    bench.log(f"{len(used)} reads used {len(set(used))} entries, none of them entry {entry}")

    # The late forward is dropped and frees the entry
    await bench.link_data(entry, STATE_S, pattern(6), OWNER_LINK)
    await bench.cycles(20)
    assert not bench.die_data, f"a late forwarded CompData reached the die: {bench.die_data}"
    bench.expect_no_errors()
    for k in range(entries):
        if await read_from_home(bench, 0x200 + k, 0x20000 + k, 300 + k) == entry:
            bench.log(f"entry {entry} reused after {k + 1} reads, with its own data")
            break
    else:
        raise AssertionError(f"entry {entry} was not reused after its late forward arrived")
    bench.expect_no_errors()


@cocotb.test()
async def test_lost_comp_after_data(dut):
    """A Comp with err after the forwarded CompData: the read completes as after any forward."""
    bench = Tracker(dut)
    await bench.start()
    line = 0x8901
    entry = await bench.read(0x74, line)
    await bench.link_data(entry, STATE_S, pattern(7), OWNER_LINK)
    await bench.expect_die_data(0x74, STATE_S, 0, pattern(7), entry)
    await bench.link_comp(entry, STATE_S, 0x7F, err=1)
    await bench.cycles(10)
    assert not bench.die_data, f"the die got a second CompData after the Comp with err: {bench.die_data}"
    await bench.die_ack(entry)
    await bench.expect_ack(0x7F)
    assert not await bench.line_held(line), "the entry did not retire on the die's CompAck"
    bench.expect_no_errors()


async def lost_comp_first(bench, txnid, line, dbid):
    """A Comp with err before any data ends the read at once, and the die's CompAck reaches the home."""
    entry = await bench.read(txnid, line)
    await bench.link_comp(entry, STATE_S, dbid, err=1)
    await bench.expect_die_data(txnid, STATE_I, 1, 0, entry)
    await bench.die_ack(entry)
    await bench.expect_ack(dbid)
    assert not await bench.line_held(line), "the entry still holds its line after the die's CompAck"
    return entry


async def reads_skip(bench, entry, base):
    """Run more reads than there are entries; none may take the held entry."""
    used = []
    for k in range(ENTRIES + 8):
        used.append(await read_from_home(bench, base + k, (base << 4) + k, base + k))
    assert entry not in used, f"entry {entry} was reused while a forwarded CompData for it could still arrive"
    assert len(set(used)) == ENTRIES - 1, f"{len(set(used))} entries used, expected every other entry"
    bench.log(f"{len(used)} reads used {len(set(used))} entries, none of them entry {entry}")


async def reused(bench, entry, base):
    for k in range(ENTRIES):
        if await read_from_home(bench, base + k, (base << 4) + k, base + k) == entry:
            bench.log(f"entry {entry} reused after {k + 1} reads")
            return
    raise AssertionError(f"entry {entry} was not reused after its hold ended")


@cocotb.test()
async def test_lost_comp_held_until_data(dut):
    """A Comp with err before the data: the entry is held until the late forward arrives and is discarded."""
    bench = Tracker(dut)
    await bench.start()
    entry = await lost_comp_first(bench, 0x85, 0x9012, 0x1A)
    await reads_skip(bench, entry, 0x100)
    bench.log("the late forwarded CompData arrives while the forwarder's link is up")
    await bench.link_data(entry, STATE_S, pattern(8), OWNER_LINK)
    await bench.cycles(20)
    assert not bench.die_data, f"a late forwarded CompData reached the die: {bench.die_data}"
    await reused(bench, entry, 0x200)
    bench.expect_no_errors()


@cocotb.test()
async def test_lost_comp_held_until_down(dut):
    """A Comp with err before the data: the entry is held until the link to the named socket goes DOWN."""
    bench = Tracker(dut)
    await bench.start()
    entry = await lost_comp_first(bench, 0x96, 0xA123, 0x2B)
    await reads_skip(bench, entry, 0x100)
    bench.log(f"link {OWNER_LINK} of the named socket DOWN")
    bench.dut.link_down.value = 1 << OWNER_LINK
    await bench.cycles(4)
    await reused(bench, entry, 0x200)
    bench.expect_no_errors()


async def stream(dut, valid, ready, beats, cycle_fields):
    """Offer one transfer a cycle from a list of field sets, each held until taken."""
    taken = 0
    await FallingEdge(dut.clk)
    while taken < beats:
        for name, value in cycle_fields(taken).items():
            getattr(dut, name).value = value
        getattr(dut, valid).value = 1
        await ReadOnly()
        accepted = int(getattr(dut, ready).value)
        await FallingEdge(dut.clk)
        taken += accepted
    getattr(dut, valid).value = 0


@cocotb.test()
async def test_writeback_rate(dut):
    bench = Tracker(dut)
    await bench.start()
    count = 96
    bench.log(f"{count} WriteBacks to link {HOME_LINK}, each beat one cycle behind its request")

    def request(k):
        return {"trk_req_opcode": DREQ_WRITE_BACK, "trk_req_addr": (0x40000 + k) << 6, "trk_req_txnid": 0x200 + k,
                "trk_req_link": HOME_LINK}

    def beat(k):
        return {"trk_dat_in_opcode": DDAT_WRITE_DATA, "trk_dat_in_txnid": 0x200 + k, "trk_dat_in_dirty": 1,
                "trk_dat_in_data": pattern(k)}

    requests = cocotb.start_soon(stream(dut, "trk_req_valid", "trk_req_ready", count, request))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    beats = cocotb.start_soon(stream(dut, "trk_dat_in_valid", "trk_dat_in_ready", count, beat))
    await bench.until(lambda: len(bench.req_headers) >= count, 20 * count, f"{count} WriteBacks on the link")
    await requests
    await beats
    for k, (header, link) in enumerate(bench.req_headers):
        assert header.opcode == fl.OP_WRITE_BACK and link == HOME_LINK and header.addr == (0x40000 + k) << 6, \
            f"WriteBack {k}: {header} on link {link}"
        assert bench.req_lines[k] == pattern(k), f"WriteBack {k} carries the wrong line"
    span = bench.req_edges[-1] - bench.req_edges[0] + 1
    gaps = sorted({b - a for a, b in zip(bench.req_edges, bench.req_edges[1:])})
    bench.log(f"{count} WriteBacks left in {span} cycles, {count / span:.3f} a cycle, gaps {gaps}")
    assert span == count, f"the WriteBacks took {span} cycles with a beat every cycle and the link always ready"


def tracker_sources():
    sources = sorted((ROOT / "rtl" / "common").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "rtl" / "tracker").glob("*.v"))
    sources += [ROOT / "dv" / "sva" / name for name in
                ("mcb_sva_start.sv", "mcb_fifo_sva.sv", "mcb_skid_sva.sv", "mcb_out_tracker_sva.sv",
                 "mcb_out_tracker_wait_sva.sv")]
    return sources


@pytest.mark.parametrize("name", TESTS)
def test_tracker_fwd(name):
    build = simbuild.build("tracker_4s", "mcb_out_tracker", tracker_sources(), parameters={"NUM_LINKS": LINKS})
    simbuild.run(build, "test_tracker_fwd", name)
