# Stress helpers

from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge

from .bench2s import CSR
from .refmodel import COMP, COMP_ACK, COMP_DATA, REQ_NAMES, SNP_RESP, SNP_RESP_DATA, E, I, M, S
from .replay import ReplayMeter

CRC_ERRORS = 1 << CSR["ERR_CRC"]
REPLAY_TIMEOUTS = 1 << CSR["ERR_REPLAY_TIMEOUT"]


def counter(name, link=0):
    return CSR["CSR_CNT_BASE"] + 4 * (CSR["CNT_LINK_SLOTS"] * CSR[name] + link)


def pressure_lines(home_line, homes, sets, filter_sets, per_set):
    """Lines of each home packed into a few filter sets, with more lines per set than the set has ways."""
    return {home: [home_line(home, index + filter_sets * k) for index in sets for k in range(per_set)]
            for home in homes}


class TransactionAges:
    """Every open transaction at the die ports, with its age; one open longer than limit fails the case.

    A die request is open from its req_in transfer to its Comp or CompData, a local-home snoop from
    snp_in to its answer, a CA-B request from req_out to the local home's CompData or Comp, and a
    snoop sent to the die from snp_out to the die's answer. The progress watchdog of the bench sees
    only that some handshake happens, so this one catches a single transaction that starves.
    """

    OPENS = {"req_in": "die request", "snp_in": "local-home snoop", "req_out": "CA-B request",
             "snp_out": "die snoop"}
    CLOSES = {("dat_out", COMP_DATA): "die request", ("rsp_out", COMP): "die request",
              ("rsp_out", SNP_RESP): "local-home snoop", ("dat_out", SNP_RESP_DATA): "local-home snoop",
              ("dat_in", COMP_DATA): "CA-B request", ("rsp_in", COMP): "CA-B request",
              ("rsp_in", SNP_RESP): "die snoop", ("dat_in", SNP_RESP_DATA): "die snoop"}

    def __init__(self, bench, limit):
        self.bench = bench
        self.limit = limit
        self.open = {}
        self.longest = {kind: (0, None) for kind in self.OPENS.values()}
        self.closed = {kind: 0 for kind in self.OPENS.values()}
        bench.listeners.append(self.observe)
        self.task = cocotb.start_soon(self.watch())

    def observe(self, edge, socket, channel, msg):
        kind = self.OPENS.get(channel)
        if kind is not None:
            self.open[(socket, kind, msg.txnid)] = (edge, msg)
            return
        kind = self.CLOSES.get((channel, msg.op))
        opened = self.open.pop((socket, kind, msg.txnid), None) if kind else None
        if opened is None:
            return
        age = edge - opened[0]
        self.closed[kind] += 1
        if age > self.longest[kind][0]:
            self.longest[kind] = (age, f"socket {socket} line {opened[1].line:#x} op {opened[1].op}")

    def forget(self, socket):
        """Drop the open work of a socket whose die is reset."""
        self.open = {key: value for key, value in self.open.items() if key[0] != socket}

    async def watch(self):
        while True:
            for _ in range(16):
                await RisingEdge(self.bench.clk)
            now = self.bench.edge_now()
            for (socket, kind, txnid), (edge, msg) in self.open.items():
                if now - edge > self.limit:
                    self.bench.fail(f"{kind} of socket {socket} (txnid {txnid}, line {msg.line:#x}, op {msg.op}) open "
                                    f"since edge {edge}, longer than the {self.limit}-edge transaction watchdog")
                    self.open.pop((socket, kind, txnid))
                    break

    def stop(self):
        self.task.cancel()
        self.bench.listeners.remove(self.observe)

    def report(self):
        return "; ".join(f"{kind}: {self.closed[kind]} closed, longest {age} edges ({where})"
                         for kind, (age, where) in self.longest.items())


def request_bound(loop, home):
    """Die request latency bound under load, from the Performance section of the interface specification."""
    return 5 * (loop + home + 48) + 640


class RequestWaits:
    """Every die request of one socket from its req_in transfer to its Comp or CompData.

    Requests that took longer than bound(op) edges are kept, and judge() fails them in the order of
    their transfers, so a long run still reports its longest waits. With a bound of None the waits
    are only recorded. lines limits the record to some lines, and the longest wait is kept for every
    group (group(line), for example a filter set) and request kind.
    """

    def __init__(self, bench, socket, bound, group=lambda line: "all", lines=None, figure="the die request bound"):
        self.bench = bench
        self.socket = socket
        self.bound = (lambda op: bound) if isinstance(bound, int) else bound
        self.group = group
        self.lines = set(lines) if lines is not None else None
        self.figure = figure
        self.open = {}
        self.longest = {}
        self.late = []
        self.completed = Counter()
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket != self.socket:
            return
        if channel == "req_in":
            if self.lines is None or msg.line in self.lines:
                self.open[msg.txnid] = (edge, msg)
            return
        if (channel, msg.op) not in (("dat_out", COMP_DATA), ("rsp_out", COMP)) or msg.txnid not in self.open:
            return
        start, request = self.open.pop(msg.txnid)
        wait = edge - start
        key = (self.group(request.line), REQ_NAMES[request.op])
        self.completed[key[0]] += 1
        if wait > self.longest.get(key, (0,))[0]:
            self.longest[key] = (wait, request.line, msg.txnid, start)
        if self.bound is not None and wait > self.bound(request.op):
            self.late.append((start, request, msg.txnid, wait))

    def judge(self):
        """Fail every request that took longer than its bound or is still open past it."""
        now = self.bench.edge_now()
        overdue = [(start, request, txnid, None) for txnid, (start, request) in self.open.items()
                   if self.bound is not None and now - start > self.bound(request.op)]
        for start, request, txnid, wait in sorted(self.late + overdue, key=lambda item: item[0]):
            if wait is None:
                taken = f"is still open after {now - start} edges"
            else:
                taken = f"was answered after {wait} edges"
            self.bench.fail(f"{REQ_NAMES[request.op]} of line {request.line:#x} (txnid {txnid}) accepted at edge "
                            f"{start} {taken}, longer than {self.bound(request.op)} edges, {self.figure}")
        return len(self.late) + len(overdue)

    def worst(self, group=None):
        waits = [value for key, value in self.longest.items() if group in (None, key[0])]
        return max(waits, default=(0, None, None, None))

    def report(self):
        return "; ".join(f"{group} {kind} {wait} edges (line {line:#x}, txnid {txnid}, accepted at edge {start})"
                         for (group, kind), (wait, line, txnid, start) in sorted(self.longest.items()))

    def stop(self):
        self.bench.listeners.remove(self.observe)


class Corruption:
    """Single-bit flips at random on every link direction of a bench, each direction with its own seed."""

    def __init__(self, bench, seed, probability):
        self.bench = bench
        self.probability = probability
        self.meters = []
        for watch in bench.watches:
            direction_seed = seed * 1000 + 17 * watch.sender + watch.receiver + 1
            self.meters.append(ReplayMeter(watch, direction_seed, probability))
        bench.info(f"every link direction corrupts one flit in {round(1 / probability)}, PHY seeds "
                   f"{seed * 1000 + 1} plus 17 x sender + receiver")

    def stop(self):
        for meter in self.meters:
            meter.stop()

    def faults(self, receiver=None):
        return sum(len(meter.corrupted) for meter in self.meters if receiver in (None, meter.watch.receiver))

    async def check(self):
        """After the drain: every corrupted sequenced flit came again good, and the counters match the faults."""
        bench = self.bench
        for meter in self.meters:
            watch = meter.watch
            sender, receiver = watch.sender, watch.receiver
            rx_link, tx_link = getattr(watch, "rx_link", 0), getattr(watch, "tx_link", 0)
            for seq, (start, _) in meter.pending.items():
                bench.fail(f"link {watch.name}: seq {seq} corrupted at edge {start} never arrived good")
            crc = await bench.apb[receiver].read(counter("CNT_CRC", rx_link))
            sequence = await bench.apb[receiver].read(counter("CNT_SEQUENCE", rx_link))
            replays = await bench.apb[sender].read(counter("CNT_REPLAY", tx_link))
            timeouts = await bench.apb[sender].read(counter("CNT_REPLAY_TIMEOUT", tx_link))
            bench.info(f"link {watch.name}: {len(meter.corrupted)} flits corrupted in {meter.episodes} episodes, "
                       f"{len(meter.replays)} sequenced flits replayed; CRC {crc}, SEQUENCE {sequence} at socket "
                       f"{receiver}; REPLAY {replays}, REPLAY_TIMEOUT {timeouts} at socket {sender}")
            if crc != len(meter.corrupted):
                bench.fail(f"link {watch.name}: socket {receiver} counts {crc} bad CRCs, {len(meter.corrupted)} flits "
                           f"were corrupted")
            if sequence:
                bench.fail(f"link {watch.name}: socket {receiver} counts {sequence} sequence errors under corruption alone")
            if replays - timeouts != meter.requests:
                bench.fail(f"link {watch.name}: socket {sender} started {replays - timeouts} replays by request, "
                           f"socket {receiver} asked {meter.requests} times in {meter.episodes} error episodes")
        bench.check("replay counters")


async def expect_only_link_errors(bench, sockets, corrupted_into):
    """ERR_STATUS of each socket holds CRC (when its links were corrupted) and replay time-outs alone."""
    for socket in sockets:
        status = await bench.error_status(socket)
        allowed = REPLAY_TIMEOUTS | (CRC_ERRORS if corrupted_into(socket) else 0)
        if status & ~allowed:
            kind = await bench.apb[socket].read(CSR["CSR_ERR_KIND"])
            bench.fail(f"socket {socket} ERR_STATUS {status:#x} (ERR_KIND {kind:#x}) after traffic whose only faults "
                       f"were corrupted flits")
        if corrupted_into(socket) and not status & CRC_ERRORS:
            bench.fail(f"socket {socket} ERR_STATUS {status:#x}: corrupted flits reached it but no CRC error is set")


async def random_traffic(bench, agents, rng, edges, rate, what, report=2500, extra=None):
    """Let every agent take a random step with probability rate in each of edges cycles."""
    start = bench.edge_now()
    world = bench.world
    while bench.edge_now() < start + edges:
        for agent in agents:
            if rng.random() < rate:
                agent.random_step()
        await RisingEdge(bench.clk)
        bench.check(what)
        now = bench.edge_now() - start
        if now % report == 0:
            more = f", {extra()}" if extra else ""
            bench.info(f"{what}: {now} edges, {world.completed()} die requests completed{more}")



class OpenRequests:
    """One die that keeps a request open on every line it can, offering at most one new request a cycle.

    Each step sends one request for a line of lines that has none of its own: ReadShared, ReadUnique
    or CleanUnique for a line in I, ReadUnique, CleanUnique or Evict for a line in S, and Evict or a
    WriteBack for a line in E or M, stored to first unless it is evicted. A step is skipped while a
    request still waits for die_req_in, so the die never queues more than one. A line whose snoop
    answer is still on its way counts as busy, as its agent cannot send yet. At most one request per
    line keeps the die within its tracker's entries and REQ credits whenever lines holds no more
    lines than that.
    """

    CHOICES = {I: ("read_shared", "read_unique", "clean_unique"), S: ("read_unique", "clean_unique", "evict"),
               E: ("evict", "write_back"), M: ("write_back",)}

    def __init__(self, world, socket, lines, rng):
        self.world = world
        self.socket = socket
        self.lines = list(lines)
        self.rng = rng
        self.driver = world.env.drivers[(socket, "req_in")]
        self.sent = Counter()

    def random_step(self):
        if self.driver.queue:
            return
        world = self.world
        free = [line for line in self.lines if not world.agent(self.socket, line).busy(line)]
        if not free:
            return
        line = self.rng.choice(free)
        agent = world.agent(self.socket, line)
        name = self.rng.choice(self.CHOICES[agent.state.get(line, I)])
        if name == "write_back":
            agent.store(line)
        agent.operate(name, line)
        self.sent[name] += 1

    def open_lines(self):
        return sum(1 for line in self.lines if self.world.agent(self.socket, line).pending.get(line) is not None)


# Link loss
REPLAY_LIMIT_ERROR = 1 << CSR["ERR_REPLAY_LIMIT"]


async def set_replay(bench, sockets, timer, limit):
    """A short replay timer and limit, so that a cut link goes DOWN soon."""
    for socket in sockets:
        await bench.apb[socket].write(CSR["CSR_REPLAY_TIMER"], timer)
        await bench.apb[socket].write(CSR["CSR_REPLAY_LIMIT"], limit)


def cut_link(bench, first, second):
    """Drop every flit between two sockets in both directions; each side then goes DOWN by its replay limit."""
    for watch in bench.watches:
        if {watch.sender, watch.receiver} == {first, second}:
            watch.channel.drop_probability = 1.0
    bench.lose_link(first, second)
    bench.info(f"link between sockets {first} and {second} cut: every flit in both directions is dropped")
    return bench.edge_now()


async def wait_down(bench, socket, mask, limit, what):
    """Poll LINK_STATUS until the DOWN bit in mask is set; returns the edge of the read that saw it."""
    start = bench.edge_now()
    while True:
        status = await bench.link_status(socket)
        if status & mask:
            bench.info(f"{what}: socket {socket} LINK_STATUS {status:#x} at edge {bench.edge_now()}")
            return bench.edge_now()
        if bench.edge_now() - start > limit:
            bench.fail(f"{what}: socket {socket} link not DOWN after {limit} edges, LINK_STATUS {status:#x}")
            bench.check(what)
        await bench.cycles(8)


class DieLog:
    """Die requests of one socket and their completions, and its answers to local-home snoops."""

    def __init__(self, bench, socket):
        self.bench = bench
        self.socket = socket
        self.requests = {}
        self.completed = []
        self.snoops = {}
        self.answered = []
        self.beats = []
        bench.listeners.append(self.observe)

    def observe(self, edge, socket, channel, msg):
        if socket != self.socket:
            return
        self.beats.append((edge, channel, msg))
        if channel == "req_in":
            self.requests[msg.txnid] = (edge, msg)
        elif (channel, msg.op) in (("dat_out", COMP_DATA), ("rsp_out", COMP)) and msg.txnid in self.requests:
            accepted, request = self.requests.pop(msg.txnid)
            self.completed.append((accepted, edge, request, msg))
        elif channel == "snp_in":
            self.snoops[msg.txnid] = (edge, msg)
        elif (channel, msg.op) in (("rsp_out", SNP_RESP), ("dat_out", SNP_RESP_DATA)) and msg.txnid in self.snoops:
            issued, snoop = self.snoops.pop(msg.txnid)
            self.answered.append((issued, edge, snoop, msg))

    def completion(self, line):
        found = [entry for entry in self.completed if entry[2].line == line]
        return found[-1] if found else None

    def answer(self, line):
        found = [entry for entry in self.answered if entry[2].line == line]
        return found[-1] if found else None

    def seen(self, channel, op, after=0):
        return [(edge, msg) for edge, name, msg in self.beats if name == channel and msg.op == op and edge > after]

    def stop(self):
        self.bench.listeners.remove(self.observe)


async def expect_link_loss_errors(bench, socket, counter_links):
    """ERR_STATUS holds REPLAY_LIMIT and at most replay time-outs besides, and no protocol error is counted."""
    status = await bench.error_status(socket)
    if status & ~(REPLAY_LIMIT_ERROR | REPLAY_TIMEOUTS) or not status & REPLAY_LIMIT_ERROR:
        kind = await bench.apb[socket].read(CSR["CSR_ERR_KIND"])
        bench.fail(f"socket {socket} ERR_STATUS {status:#x} (ERR_KIND {kind:#x}): expected REPLAY_LIMIT and at most "
                   f"REPLAY_TIMEOUT besides, as answers from or to the lost socket are dropped without an error report")
    for link in counter_links:
        protocol = await bench.apb[socket].read(counter("CNT_PROTOCOL", link))
        if protocol:
            bench.fail(f"socket {socket} PROTOCOL counter of link {link} reads {protocol} after the link loss")
    bench.info(f"socket {socket} ERR_STATUS {status:#x}")


def held_modified(world, socket):
    """Lines that socket's die holds modified, whose only up-to-date copy a link loss takes away."""
    return {line for (holder, line), state in world.model.view.items() if holder == socket and state == M}


async def settle(bench, lost_lines, limit):
    """Wait until every transaction has completed, then check quiescence without the lost lines' values."""
    world = bench.world
    for _ in range(2):
        await bench.wait_until(world.idle, limit, "every transaction to complete")
        await bench.cycles(4 * bench.half_delay + 80)
    world.settle_lost(lost_lines, homes=())
    world.model.check_quiescent()


def check_silent(bench, sender, receiver, down):
    """No flit but idle flits with ack 0 and no flags left sender towards receiver after edge down."""
    for watch in bench.watches:
        if (watch.sender, watch.receiver) == (sender, receiver):
            if watch.live_edge is not None and watch.live_edge > down:
                bench.fail(f"socket {sender} sent a sequenced or flagged flit to socket {receiver} at edge "
                           f"{watch.live_edge}, after its link was seen DOWN at edge {down}")
            bench.info(f"link {watch.name}: last sequenced or flagged flit at edge {watch.live_edge}, DOWN seen at "
                       f"edge {down}")


def home_snoop(bench, home, line, op):
    """Let the local home of socket home snoop CA-B for line; the returned list gets the edge of the answer."""
    done = []
    bench.world.homes[home]._snoop_cab(line, op, lambda: done.append(bench.edge_now()))
    return done


def expect_answer(bench, log, line, after, err, what):
    """The last local-home snoop of line was answered SnpResp I after edge after, with err as given."""
    answer = log.answer(line)
    if answer is None or answer[1] <= after:
        bench.fail(f"{what}: local-home snoop of line {line:#x} answered at edge {answer and answer[1]}, expected after "
                   f"edge {after}")
    elif (answer[3].op, answer[3].state, answer[3].err) != (SNP_RESP, I, err):
        bench.fail(f"{what}: local-home snoop of line {line:#x}: expected SnpResp I with err = {err}, saw {answer[3]}")


def expect_error_completions(bench, log, lines, cut):
    """Each line's last die request at log's socket completed with err = 1 after edge cut."""
    for line in lines:
        entry = log.completion(line)
        if entry is None or entry[1] <= cut or not entry[3].err:
            bench.fail(f"socket {log.socket} transaction on line {line:#x}: expected an error completion after the cut "
                       f"at edge {cut}, saw {entry and (entry[1], entry[3])}")


def expect_finished_at_home(bench, home_log, down, reads, written):
    """Every read that waited at the local home was granted and acknowledged after DOWN, and every
    WriteBack's data (written maps line to value) is in the home's memory."""
    home = home_log.socket
    grants = home_log.seen("dat_in", COMP_DATA, down)
    acks = home_log.seen("rsp_out", COMP_ACK, down)
    bench.info(f"home {home} granted {len(grants)} CA-B reads after DOWN and took {len(acks)} CA-B CompAcks")
    if len(grants) != len(reads) or len(acks) != len(reads):
        bench.fail(f"home {home} granted {len(grants)} CA-B reads and took {len(acks)} CompAcks after the link went "
                   f"DOWN, {len(reads)} reads were waiting")
    memory = bench.world.homes[home].memory
    for line, value in written.items():
        if memory[line] != value:
            bench.fail(f"WriteBack of line {line:#x} from the lost socket did not reach the memory of home {home}")


async def pulse_ready(bench, monitor, pulses, gap=3):
    """Raise a die output's ready for one cycle in every gap + 1, pulses times, then leave it high."""
    for _ in range(pulses):
        monitor.stall = 0.0
        await bench.cycles(1)
        monitor.stall = 1.0
        await bench.cycles(gap)
    monitor.stall = 0.0


async def finish_random(bench, ages, corruption, every_link_up):
    """Drain the random traffic, then check ages, replays, counters and error registers."""
    corruption.stop()
    bench.info("corruption stopped; draining")
    await bench.drain()
    ages.stop()
    await corruption.check()
    await expect_only_link_errors(bench, bench.ports, corruption.faults)
    for socket in bench.ports:
        link = await bench.link_status(socket)
        if not every_link_up(link):
            bench.fail(f"socket {socket} LINK_STATUS {link:#x} after the traffic: expected every link up, none down "
                       f"or waiting for a replay")
    bench.info(f"ages: {ages.report()}")
    if not bench.world.model.stats["remote_snoop.SnpBackInv"]:
        bench.fail("no back-invalidation reached a die, so the crowded sets were never full")
