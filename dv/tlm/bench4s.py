# Four-socket bridge bench

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from . import flit as fl
from .agents import TXNIDS, CachingAgent, LocalHome
from .bench2s import (CSR, DIE_READY, DIE_VALID, FILTER_CLEAR_EDGES, FILTER_SETS, PERIOD_PS, AddressMap, Apb, Bench,
                      BenchEnv, DieAgents, LinkWatch, Ports, World)
from .refmodel import DEFS, LINE_SHIFT, RefModel

SOCKETS = (0, 1, 2, 3)
LINKS = 3
FLIT_MASK = (1 << fl.FLIT_W) - 1

# Address map: one range per home socket with an unmapped hole after each
HOME_RANGES = tuple((0x100_0000 + 0x200_0000 * home, 0x1FF_FFC0 + 0x200_0000 * home, home) for home in SOCKETS)
HOLE_BASE = 0x200_0000
DEFAULT_SPLIT = (DEFS["REQ_CREDITS_4S_LINK0"], DEFS["REQ_CREDITS_4S_LINK1"], DEFS["REQ_CREDITS_4S_LINK2"])


def link_of(socket, other):
    """The link of `socket` that faces `other`: the k-th other socket in ascending ID order."""
    return other if other < socket else other - 1


def peer_of(socket, link):
    """The socket behind link `link` of `socket`."""
    return link if link < socket else link + 1


def home_line(home, index):
    return (HOME_RANGES[home][0] >> LINE_SHIFT) + index


def hole_line(index):
    return (HOLE_BASE >> LINE_SHIFT) + index


def split_word(split):
    return split[0] | (split[1] << 8) | (split[2] << 16)


class LinkWatch4(LinkWatch):
    """One link direction of the 4S mesh, with the REQ size that the receiver advertises on it."""

    def __init__(self, bench, sender, receiver, delay):
        super().__init__(bench, sender, receiver, delay)
        self.channel.rng = random.Random(17 + 4 * sender + receiver)
        self.tx_link = link_of(sender, receiver)
        self.rx_link = link_of(receiver, sender)

    def advertised(self):
        split = self.bench.split[self.receiver]
        return (split[self.rx_link], DEFS["SNP_CREDITS"], DEFS["RSP_CREDITS"], DEFS["DAT_CREDITS"])

    def check_drained(self):
        advertised = self.advertised()
        for c in fl.CLASSES:
            if self.sent[c]:
                stamp, message = self.sent[c][0]
                self.fail(f"{len(self.sent[c])} {fl.CLASS_NAMES[c]} messages never accepted, first {message.describe()} sent at edge {stamp}")
            held = self.credit_in[c] - self.used[c]
            if held != advertised[c]:
                self.fail(f"socket {self.sender} holds {held} {fl.CLASS_NAMES[c]} credits on its link {self.tx_link} at "
                          f"quiescence, socket {self.receiver} advertises {advertised[c]}")


class World4(World):
    """The dies of the four sockets: caching agents, local homes and the reference model."""

    def __init__(self, bench, seed, agents_per_socket=1, lines_per_home=8, stall=0.3, gap=0.3,
                 home_latency=40, pass_dirty=(False,) * 4, lines=None, filter_sets=FILTER_SETS):
        self.bench = bench
        self.rng = random.Random(seed)
        self.model = RefModel(len(SOCKETS), bench.address_map, filter_sets)
        self.env = BenchEnv(bench, self.model, self.rng)
        self.lines = lines or {home: [home_line(home, k) for k in range(lines_per_home)] for home in SOCKETS}
        for home in SOCKETS:
            self.lines.setdefault(home, [])
        every_line = [line for home in SOCKETS for line in self.lines[home]]
        self.homes = {}
        self.dies = {}
        share = (TXNIDS - 1) // agents_per_socket
        for socket in SOCKETS:
            memory = {line: self.rng.getrandbits(512) for line in self.lines[socket]}
            for line, value in memory.items():
                self.model.preload(line, value)
            home = LocalHome(self.env, socket, self.model, self.rng, home_latency, pass_dirty[socket], memory)
            agents = []
            for index in range(agents_per_socket):
                owned = [line for line in every_line if line % agents_per_socket == index]
                agents.append(CachingAgent(self.env, socket, self.model, self.rng, bench.address_map, home, owned,
                                           txnids=(index * share, (index + 1) * share)))
            self.homes[socket] = home
            self.dies[socket] = DieAgents(agents)
            self.env.attach(socket, self.dies[socket], home)
        self.set_pressure(stall, gap)
        self.env.start()

    def describe(self):
        lines = []
        for socket in SOCKETS:
            for agent in self.dies[socket].agents:
                if not agent.idle():
                    pending = {f"{line:#x}": op for line, op in agent.pending.items()}
                    lines.append(f"socket {socket} agent pending {pending} snooping {[hex(x) for x in agent.snooping]}")
            home = self.homes[socket]
            if not home.idle():
                lines.append(f"home {socket}: active {[hex(x) for x in home.active]} snoops {list(home.snoops)} "
                             f"grants {home.grants} writebacks {home.cab_writebacks}")
        model = self.model
        for name in ("requests", "acks", "die_snoops", "cab_requests", "cab_acks", "home_snoops"):
            table = getattr(model, name)
            if table:
                lines.append(f"model {name}: {len(table)} open, first {next(iter(table.items()))}")
        for (socket, channel), driver in self.env.drivers.items():
            if driver.busy:
                lines.append(f"socket {socket} {channel} driver holds {len(driver.queue) + (driver.current is not None)} beats")
        return "; ".join(lines) or "nothing open"


class Bench4(Bench):
    """Four bridge instances fully connected by twelve PHY channels, with APB, reset and link checks.

    watches[(sender, receiver)] is one link direction; the 2S helpers that walk bench.watches see
    them as a list in watch_list.
    """

    def __init__(self, dut, half_delay=4, split=None):
        self.dut = dut
        self.clk = dut.clk
        self.log = dut._log
        self.ports = {socket: Ports(dut, f"s{socket}_") for socket in SOCKETS}
        self.address_map = AddressMap(HOME_RANGES)
        self.errors = []
        self.probing = False
        self.events = []
        self.listeners = []
        # REQ credits each socket advertises per link once its links come up
        self.split = {socket: tuple(split or DEFAULT_SPLIT) for socket in SOCKETS}
        self.watch = {}
        for sender in SOCKETS:
            for receiver in SOCKETS:
                if sender != receiver:
                    self.watch[(sender, receiver)] = LinkWatch4(self, sender, receiver, half_delay)
        for (sender, receiver), watch in self.watch.items():
            watch.opposite = self.watch[(receiver, sender)]
        self.watches = list(self.watch.values())
        self.half_delay = half_delay
        self.in_reset = {socket: True for socket in SOCKETS}
        self.release_edge = {socket: None for socket in SOCKETS}
        self.ready_rise = {}
        self.progress = 0
        self.watchdog = 4000
        self.world = None
        self.clock_start = 0
        self.apb = {}

    # Start
    async def start(self):
        ports = self.ports
        for socket in SOCKETS:
            ports[socket].rst_n.value = 1
            ports[socket].phy_rx_valid.value = 0
            ports[socket].phy_rx_flit.value = 0
            for name in DIE_READY:
                getattr(ports[socket], f"die_{name}_valid").value = 0
            for name in DIE_VALID:
                getattr(ports[socket], f"die_{name}_ready").value = 0
            self.apb[socket] = Apb(self, socket)
        self.clk.value = 0
        # Drop every reset after time 0 and before the first clock edge, as in the 2S bench
        await Timer(1, unit="ns")
        for socket in SOCKETS:
            ports[socket].rst_n.value = 0
        await Timer(1, unit="ns")
        self.clock_start = get_sim_time(unit="ps")
        cocotb.start_soon(Clock(self.clk, PERIOD_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(self.loop())
        await RisingEdge(self.clk)

    def assert_reset(self, socket):
        self.ports[socket].rst_n.value = 0
        self.in_reset[socket] = True
        self.release_edge[socket] = None
        for watch in self.watches:
            if socket in (watch.sender, watch.receiver):
                watch.reset()

    # Per-cycle work
    async def loop(self):
        last_valid = dict.fromkeys(SOCKETS, 0)
        while True:
            await RisingEdge(self.clk)
            stamp = self.edge_now() + 1
            presented = []
            rx_valid = dict.fromkeys(SOCKETS, 0)
            rx_flit = dict.fromkeys(SOCKETS, 0)
            for watch in self.watches:
                valid, value = watch.channel.pop(stamp)
                if valid:
                    rx_valid[watch.receiver] |= 1 << watch.rx_link
                    rx_flit[watch.receiver] |= value << (fl.FLIT_W * watch.rx_link)
                presented.append((valid, value))
            for socket in SOCKETS:
                rx = self.ports[socket]
                if last_valid[socket] != rx_valid[socket]:
                    rx.phy_rx_valid.value = rx_valid[socket]
                    last_valid[socket] = rx_valid[socket]
                if rx_valid[socket]:
                    rx.phy_rx_flit.value = rx_flit[socket]
            await ReadOnly()
            sent = {}
            for socket in SOCKETS:
                tx = self.ports[socket]
                valid = int(tx.phy_tx_valid.value)
                flits = int(tx.phy_tx_flit.value) if valid else 0
                for link in range(LINKS):
                    bit = (valid >> link) & 1
                    sent[(socket, link)] = (bit, (flits >> (fl.FLIT_W * link)) & FLIT_MASK if bit else 0)
                self.check_reset(socket, stamp, valid)
                if self.probing:
                    self.probe(socket, stamp)
            for watch in self.watches:
                valid, value = sent[(watch.sender, watch.tx_link)]
                watch.transmit(stamp, valid, value)
                watch.channel.push(stamp, valid, value)
            for watch, (valid, value) in zip(self.watches, presented):
                watch.receive(stamp, valid, value)
            self.check_watchdog(stamp)

    def check_reset(self, socket, stamp, tx_valid):
        ports = self.ports[socket]
        release = self.release_edge[socket]
        every = (1 << LINKS) - 1
        if self.in_reset[socket] or stamp <= release + 2:
            if tx_valid:
                self.fail(f"socket {socket} phy_tx_valid {tx_valid:#05b} at edge {stamp} while in reset (released after edge {release})")
            for name in DIE_READY:
                if int(getattr(ports, f"die_{name}_ready").value):
                    self.fail(f"socket {socket} die_{name}_ready high at edge {stamp} while in reset (released after edge {release})")
            return
        if stamp >= release + 4 and tx_valid != every:
            self.fail(f"socket {socket} phy_tx_valid {tx_valid:#05b} at edge {stamp}, {stamp - release} edges after reset release")
        rise = self.ready_rise[socket]
        if len(rise) < len(DIE_READY):
            for name in DIE_READY:
                if name not in rise and int(getattr(ports, f"die_{name}_ready").value):
                    rise[name] = stamp - release

    # Bring-up
    async def program(self, socket, enable=True, split=None):
        apb = self.apb[socket]
        await apb.write(CSR["CSR_SOCKET"], socket)
        for index, (base, limit, home) in enumerate(HOME_RANGES):
            offset = CSR["CSR_RANGE_BASE"] + CSR["CSR_RANGE_STRIDE"] * index
            await apb.write(offset + CSR["RANGE_BASE_LO"], base & 0xFFFF_FFC0)
            await apb.write(offset + CSR["RANGE_BASE_HI"], (base >> 32) & 0xFFFF)
            await apb.write(offset + CSR["RANGE_LIMIT_LO"], limit & 0xFFFF_FFC0)
            await apb.write(offset + CSR["RANGE_LIMIT_HI"], ((limit >> 32) & 0xFFFF) | (home << CSR["RANGE_HOME_LSB"])
                            | (1 << CSR["RANGE_VALID_BIT"]))
        if split is not None:
            await apb.write(CSR["CSR_REQ_CREDIT_SPLIT"], split_word(split))
            self.split[socket] = tuple(split)
        seen = await apb.read(CSR["CSR_SOCKET"])
        if seen != socket | 0x100:
            self.fail(f"socket {socket} SOCKET reads {seen:#x} after writing {socket}, expected {socket | 0x100:#x} (4S build bit set)")
        if enable:
            await apb.write(CSR["CSR_LINK_CTRL"], (1 << LINKS) - 1)

    async def program_both(self, splits=None):
        splits = splits or {}
        tasks = [cocotb.start_soon(self.program(socket, split=splits.get(socket))) for socket in SOCKETS]
        for task in tasks:
            await task
        self.address_map.load()
        self.check("programming")

    async def wait_link_up(self, limit=3000):
        start = self.edge_now()
        every = sum(1 << (4 * link) for link in range(LINKS))
        while True:
            status = [await self.link_status(socket) for socket in SOCKETS]
            if all(value & every == every for value in status):
                return self.edge_now() - start
            if any(value & (every << 1) for value in status):
                self.fail(f"a link went DOWN during bring-up, LINK_STATUS {[hex(value) for value in status]}")
            if self.edge_now() - start > limit:
                self.fail(f"links not up after {limit} edges, LINK_STATUS {[hex(value) for value in status]}")
            self.check("link bring-up")
            await self.cycles(8)

    async def bring_up(self, world_options=None, seed=1, settle=None, splits=None):
        """Reset the four bridges, program them, form the six links and attach a fresh die world."""
        await self.system_reset(seed=seed, world_options=world_options)
        for socket in SOCKETS:
            status = await self.link_status(socket)
            if status:
                self.fail(f"socket {socket} LINK_STATUS {status:#x} before LINK_CTRL is set, expected 0")
        self.info("programming SOCKET, range table and LINK_CTRL on every socket")
        await self.program_both(splits)
        took = await self.wait_link_up()
        self.info(f"all six links up {took} edges after programming")
        await self.cycles(settle if settle is not None else 4 * self.half_delay + 60)

    async def system_reset(self, seed=1, world_options=None, hold=8, stagger=0, first=0):
        """Reset the four bridges and dies together, releasing socket `first` stagger edges ahead of the rest."""
        if self.world is not None:
            self.world.stop()
            self.world = None
        for socket in SOCKETS:
            self.apb[socket].idle()
            self.apb[socket].busy = False
            self.assert_reset(socket)
        self.address_map.clear()
        await self.cycles(hold)
        self.world = World4(self, seed, **(world_options or {}))
        self.progress = self.edge_now()
        self.release(first)
        if stagger:
            await self.cycles(stagger)
        for socket in SOCKETS:
            if socket != first:
                self.release(socket)
        await self.cycles(2)

    def hold_credits(self, sender, cls, receiver=None):
        """Keep in the PHY every credit of one class that sender returns (to receiver, or to every peer)."""
        for watch in self.watches:
            if watch.sender == sender and receiver in (None, watch.receiver):
                watch.channel.hold_credits(cls)

    async def give_credits(self, sender, cls, count=None, kick=None, limit=2000, receiver=None):
        """Pass banked credits on, as Bench.give_credits, on sender's link to receiver (or every link)."""
        channels = [watch.channel for watch in self.watches if watch.sender == sender and receiver in (None, watch.receiver)]
        for channel in channels:
            channel.release_credits(cls, count)
        if count is None:
            owed = lambda: sum(channel.bank[cls] for channel in channels)  # noqa: E731
        else:
            owed = lambda: sum(channel.allowance[cls] for channel in channels)  # noqa: E731
        start = last = self.edge_now()
        while owed():
            await self.cycles(1)
            if self.edge_now() - start > limit:
                self.fail(f"banked {fl.CLASS_NAMES[cls]} credits of socket {sender} not passed on after {limit} edges")
                self.check("credit release")
            if owed() and self.edge_now() - last > 2 * self.half_delay + 10 and kick is not None:
                await kick()
                last = self.edge_now()

    def reset_one(self, socket):
        """Reset one bridge and its die as reset_alone does, dropping its APB transfer first."""
        self.apb[socket].idle()
        self.apb[socket].busy = False
        return self.reset_alone(socket)

    async def rejoin(self, socket, hold):
        """Release a socket reset by reset_one after hold edges and enable its links, so that its init
        flits take its peers' links DOWN."""
        await self.cycles(hold)
        self.release(socket)
        await self.apb[socket].write(CSR["CSR_LINK_CTRL"], (1 << LINKS) - 1)

    async def wait_filter_cleared(self):
        end = max(self.release_edge[socket] for socket in SOCKETS) + 2 + FILTER_CLEAR_EDGES
        if self.edge_now() <= end:
            self.info(f"waiting for the filter clearing window to end at edge {end}")
            await self.cycles(end + 1 - self.edge_now())

    async def expect_no_errors(self):
        every = sum(1 << (4 * link) for link in range(LINKS))
        for socket in SOCKETS:
            status = await self.error_status(socket)
            if status:
                kind = await self.apb[socket].read(CSR["CSR_ERR_KIND"])
                address = await self.apb[socket].read(CSR["CSR_ERR_ADDR_LO"])
                self.fail(f"socket {socket} ERR_STATUS {status:#x} after clean traffic (ERR_KIND {kind:#x}, ERR_ADDR_LO {address:#x})")
            link = await self.link_status(socket)
            if link & 0xBBB != every:
                self.fail(f"socket {socket} LINK_STATUS {link:#x} after clean traffic: expected every link up, none down or waiting")

