# Two-socket bridge register, error log and completion flag tests

import random
import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import crossing_snoop_first, handshakes, new_bench, peer  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.inject import starts  # noqa: E402
from tlm.bench2s import SOCKETS, Bench, home_line  # noqa: E402
from tlm.refmodel import COMP, COMP_DATA, EVICT, LINE_SHIFT, REQ_NAMES, SNP_UNIQUE, WRITE_BACK, E, M, S  # noqa: E402

# Offsets and fields from the APB registers section of the interface specification
ERR_KIND = 0x030
ERR_ADDR_LO = 0x034
ERR_ADDR_HI = 0x038
ERR_ID = 0x03C
ERR_STATUS = 0x040
ERR_VALID = 1 << 31
COUNTER_BASE = 0x080
RANGE_BASE = 0x100
RANGE_STRIDE = 16
RANGE_ENTRIES = 16
RANGE_WORDS = (("base low", 0x0, 0xFFFF_FFC0), ("base high", 0x4, 0x0000_FFFF),
               ("limit low", 0x8, 0xFFFF_FFC0), ("limit high", 0xC, 0x8300_FFFF))
KIND_CRC = 3
KIND_SEQUENCE = 4
KIND_REPLAY_TIMEOUT = 8
COUNTER_CRC = 0
COUNTER_SEQUENCE = 1
COUNTER_REPLAY = 2
COUNTER_REPLAY_TIMEOUT = 3
REPLAY_TIMER_RESET = 1024



def counter(index, link=0):
    return COUNTER_BASE + 4 * (4 * index + link)


def range_word(entry, offset):
    return RANGE_BASE + RANGE_STRIDE * entry + offset


# Range table
async def check_range_table(bench, socket, expected, what):
    apb = bench.apb[socket]
    wrong = []
    for entry in range(RANGE_ENTRIES):
        for name, offset, _ in RANGE_WORDS:
            seen = await apb.read(range_word(entry, offset))
            want = expected.get((entry, offset), 0)
            if seen != want:
                wrong.append(f"entry {entry} {name} ({range_word(entry, offset):#05x}) reads {seen:#010x}, expected {want:#010x}")
    for text in wrong:
        bench.fail(f"socket {socket} {what}: {text}")
    bench.info(f"socket {socket} {what}: {RANGE_ENTRIES * len(RANGE_WORDS)} range words read, {len(wrong)} wrong")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_range_table_registers(dut):
    bench = Bench(dut, 4)
    await bench.start()
    rng = random.Random(3)
    await bench.system_reset(seed=3)
    await bench.cycles(2)
    for socket in SOCKETS:
        await check_range_table(bench, socket, {}, "after reset")

    patterns = {"all ones": lambda entry, mask: 0xFFFF_FFFF, "random": lambda entry, mask: rng.getrandbits(32),
                "walking": lambda entry, mask: 1 << ((entry * 5 + mask) % 32)}
    for socket in SOCKETS:
        apb = bench.apb[socket]
        for label, pattern in patterns.items():
            expected = {}
            for entry in range(RANGE_ENTRIES):
                for index, (_, offset, mask) in enumerate(RANGE_WORDS):
                    value = pattern(entry, index)
                    await apb.write(range_word(entry, offset), value)
                    expected[(entry, offset)] = value & mask
            await check_range_table(bench, socket, expected, f"after writing {label} values")

        bench.info(f"socket {socket}: one entry written while the others hold zeros")
        for entry in range(RANGE_ENTRIES):
            for _, offset, _ in RANGE_WORDS:
                await apb.write(range_word(entry, offset), 0)
        await check_range_table(bench, socket, {}, "after writing zeros")
        chosen = 9
        expected = {}
        for _, offset, mask in RANGE_WORDS:
            value = rng.getrandbits(32)
            await apb.write(range_word(chosen, offset), value)
            expected[(chosen, offset)] = value & mask
        await check_range_table(bench, socket, expected, f"with only entry {chosen} written")
    bench.check("range table writes")

    bench.info("reset again: the range table must return to zero")
    await bench.bring_up(seed=4)
    programmed = {}
    for index, (base, limit, home) in enumerate(((0x100_0000, 0x1FF_FFC0, 0), (0x300_0000, 0x3FF_FFC0, 1))):
        programmed[(index, 0x0)] = base & 0xFFFF_FFC0
        programmed[(index, 0x4)] = base >> 32
        programmed[(index, 0x8)] = limit & 0xFFFF_FFC0
        programmed[(index, 0xC)] = (limit >> 32) | (home << 24) | ERR_VALID
    for socket in SOCKETS:
        await check_range_table(bench, socket, programmed, "after reset and programming entries 0 and 1")
    for requester in SOCKETS:
        line = bench.world.lines[peer(requester)][0]
        await bench.operate(requester, "read_shared", line)
        bench.expect_state(requester, line, (S,))
    await bench.drain()
    await bench.expect_no_errors()
    bench.check("test_range_table_registers")


# Bits that each register defines, from the register table: (offset, name, value written, read back).
# REQ_CREDIT_SPLIT is written while the link is disabled, with its three fields adding up to 128.
DEFINED_BITS = ((0x024, "IRQ_ENABLE", 0xFFFF_FFFF, 0x0000_07FE),
                (0x004, "SOCKET", 0xFFFF_FFFF, 0x0000_0003),
                (0x010, "REPLAY_TIMER", 0xFFFF_FFFF, 0x0000_FFFF),
                (0x014, "REPLAY_LIMIT", 0xFFFF_FFFF, 0x0000_00FF),
                (0x018, "REQ_CREDIT_SPLIT", 0xFF00_0080, 0x0000_0080),
                (0x020, "IRQ_STATUS", 0xFFFF_FFFF, 0x0000_0000),
                (0x040, "ERR_STATUS", 0xFFFF_FFFF, 0x0000_0000),
                (0x008, "LINK_CTRL", 0xFFFF_FFFF, 0x0000_0001))


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_register_defined_bits(dut):
    bench = Bench(dut, 4)
    await bench.start()
    await bench.system_reset(seed=5)
    await bench.cycles(2)
    for socket in SOCKETS:
        apb = bench.apb[socket]
        for offset, name, value, expected in DEFINED_BITS:
            before = await apb.read(offset)
            await apb.write(offset, value)
            seen = await apb.read(offset)
            bench.info(f"socket {socket} {name}: wrote {value:#010x} over {before:#010x}, reads {seen:#010x}")
            if seen != expected:
                bench.fail(f"socket {socket} {name} ({offset:#05x}): wrote {value:#010x}, reads {seen:#010x}, "
                           f"expected {expected:#010x} (bits the register does not define read 0)")
            if name not in ("IRQ_STATUS", "ERR_STATUS", "LINK_CTRL"):
                await apb.write(offset, before)
    bench.check("test_register_defined_bits")


# Error log for link errors
async def error_log(bench, socket):
    apb = bench.apb[socket]
    return {"status": await apb.read(ERR_STATUS), "kind": await apb.read(ERR_KIND),
            "addr": await apb.read(ERR_ADDR_LO) | (await apb.read(ERR_ADDR_HI)) << 32, "id": await apb.read(ERR_ID)}


def describe_log(log):
    return f"ERR_STATUS {log['status']:#x}, ERR_KIND {log['kind']:#010x}, ERR_ADDR {log['addr']:#x}, ERR_ID {log['id']:#x}"


async def check_first_link_error(bench, socket, kind, name):
    log = await error_log(bench, socket)
    expected = {"status": 1 << kind, "kind": ERR_VALID | (0 << 4) | kind, "addr": 0, "id": 0}
    bench.info(f"socket {socket} after the {name} error: {describe_log(log)}")
    if log != expected:
        bench.fail(f"socket {socket} first error {name} on link 0: expected {describe_log(expected)}, saw {describe_log(log)}")
    other = await error_log(bench, 1 - socket)
    if other["status"]:
        bench.fail(f"socket {1 - socket} logged {describe_log(other)} for a {name} error at the other socket")


async def clear_error_log(bench):
    for socket in SOCKETS:
        apb = bench.apb[socket]
        status = await apb.read(ERR_STATUS)
        await apb.write(ERR_STATUS, status)
        await apb.write(counter(COUNTER_CRC), 0)
        log = await error_log(bench, socket)
        if log["status"] or log["kind"] & ERR_VALID:
            bench.fail(f"socket {socket} error log not cleared by writing ERR_STATUS: {describe_log(log)}")


def carries_request(flit, index, cycle):
    found, _ = starts(flit.slots, 0)
    return flit.kind == fl.KIND_SEQ and any(header.cls == fl.REQ for _, header in found)


async def read_with_fault(bench, requester, line, action, what, follow=None):
    """Read a line homed on the peer while the PHY applies action to the flit carrying the request."""
    channel = bench.watches[requester].channel
    channel.log.clear()
    channel.keep_log = True
    channel.add_rule(carries_request, action)
    agent = bench.world.agent(requester, line)
    agent.operate("read_shared", line)
    if follow is not None:
        await bench.cycles(30)
        bench.world.agent(requester, follow).operate("read_shared", follow)
    await bench.wait_until(lambda: bench.world.idle(), 4 * REPLAY_TIMER_RESET, what)
    channel.keep_log = False
    if channel.rules:
        bench.fail(f"{what}: the PHY found no sequenced flit carrying the request")
    faulty = [record for record in channel.log if record.corrupted or record.dropped]
    if faulty:
        seq = fl.Flit.decode(faulty[0].flit).seq
        copy = [record for record in channel.log if record.index > faulty[0].index and not record.corrupted
                and not record.dropped and fl.Flit.decode(record.flit).kind == fl.KIND_SEQ and fl.Flit.decode(record.flit).seq == seq]
        bench.info(f"{what}: flit seq {seq} faulted at the receiver at edge {faulty[0].cycle_out}, good copy there at edge "
                   f"{copy[0].cycle_out if copy else None}")
    bench.expect_state(requester, line, (S,))


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_link_error_log(dut):
    bench = await new_bench(dut, half_delay=4, stall=0.0, gap=0.0)
    lines = bench.world.lines[1]
    for socket in SOCKETS:
        log = await error_log(bench, socket)
        if log["status"] or log["kind"]:
            bench.fail(f"socket {socket} error log not clear after bring-up: {describe_log(log)}")
    bench.check("error log after bring-up")

    bench.info("CRC: corrupt the flit carrying a ReadShared from socket 0, the first error since reset")
    await read_with_fault(bench, 0, lines[0], "corrupt", "read across a corrupted flit")
    await check_first_link_error(bench, 1, KIND_CRC, "CRC")
    crc = await bench.apb[1].read(counter(COUNTER_CRC))
    replays = await bench.apb[0].read(counter(COUNTER_REPLAY))
    bench.info(f"CRC counter at socket 1 {crc}, REPLAY counter at socket 0 {replays}")
    if crc != 1 or replays < 1:
        bench.fail(f"CRC error: expected CRC counter 1 at socket 1 and a replay at socket 0, saw {crc} and {replays}")
    await clear_error_log(bench)

    bench.info("SEQUENCE: drop the flit carrying a ReadShared from socket 0 and send another one behind it")
    await read_with_fault(bench, 0, lines[1], "drop", "read across a dropped flit", follow=lines[2])
    await check_first_link_error(bench, 1, KIND_SEQUENCE, "SEQUENCE")
    await clear_error_log(bench)

    bench.info("REPLAY_TIMEOUT: drop the only flit of a burst, so only the replay timer recovers it")
    start = bench.edge_now()
    await read_with_fault(bench, 0, lines[3], "drop", "read recovered by the replay timer")
    took = bench.edge_now() - start
    bench.info(f"read recovered {took} edges after it was issued (REPLAY_TIMER {REPLAY_TIMER_RESET})")
    await check_first_link_error(bench, 0, KIND_REPLAY_TIMEOUT, "REPLAY_TIMEOUT")
    timeouts = await bench.apb[0].read(counter(COUNTER_REPLAY_TIMEOUT))
    if timeouts != 1:
        bench.fail(f"REPLAY_TIMEOUT counter at socket 0 reads {timeouts}, expected 1")
    await clear_error_log(bench)
    for counter_index in (COUNTER_REPLAY, COUNTER_REPLAY_TIMEOUT, COUNTER_SEQUENCE):
        for socket in SOCKETS:
            await bench.apb[socket].write(counter(counter_index), 0)
    await bench.drain()
    await bench.expect_no_errors()
    bench.check("test_link_error_log")


# Error flag of normal completions
class CompletionLog:
    """Every die completion of the run, by the kind of request it answers."""

    def __init__(self, bench):
        self.bench = bench
        self.kinds = {}

    def collect(self, label):
        bench = self.bench
        requests = {}
        for stamp, socket, channel, msg in bench.events:
            if channel == "req_in":
                requests[(socket, msg.txnid)] = msg
            elif channel in ("rsp_out", "dat_out") and msg.op in ((COMP,) if channel == "rsp_out" else (COMP_DATA,)):
                request = requests.pop((socket, msg.txnid), None)
                if request is None:
                    continue
                kind = label if label and request.op in (WRITE_BACK, EVICT) else REQ_NAMES[request.op]
                self.kinds.setdefault(kind, []).append((stamp, socket, request, msg))
                if msg.err:
                    bench.fail(f"socket {socket} {kind} of line {request.line:#x} (txnid {request.txnid}) completed at edge "
                               f"{stamp} with err 1: {msg}")
        bench.events.clear()


async def stale_evict(bench, requester, line):
    """The local home snoops CA-B while the requester's Evict of the line is in flight, so the Evict is stale."""
    world = bench.world
    home = peer(requester)
    address = line << LINE_SHIFT
    await bench.operate(requester, "read_shared", line)
    agent = world.agent(requester, line)
    core = world.agent(home, line)
    for watch in bench.watches:
        watch.tx_headers.clear()
        watch.rx_headers.clear()
    bench.events.clear()
    snoops = handshakes(bench, home, "snp_in", SNP_UNIQUE)
    core.operate("read_unique", line)
    await bench.wait_until(lambda: handshakes(bench, home, "snp_in", SNP_UNIQUE) > snoops, 1000, "the home snoop")
    agent.operate("evict", line)
    await bench.wait_until(lambda: not agent.busy(line) and not core.busy(line), 3000, "the Evict and the home read")
    await bench.cycles(8)
    sent = [stamp for stamp, header in bench.watches[home].tx_headers if header.opcode == fl.OP_SNP_UNIQUE and header.addr == address]
    evict = [stamp for stamp, header in bench.watches[requester].rx_headers if header.opcode == fl.OP_EVICT and header.addr == address]
    answer = [stamp for stamp, header in bench.watches[requester].rx_headers
              if header.opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)]
    die = [event for event in bench.events if event[1] == requester and event[2] == "snp_out" and event[3].line == line]
    bench.info(f"stale Evict of line {line:#x}: SnpUnique sent at edge {sent}, Evict at the home at {evict}, "
               f"snoop answer at the home at {answer}, die snoops {len(die)}")
    if not sent or not evict or not answer or not sent[0] < evict[0] < answer[0]:
        bench.fail(f"stale Evict of line {line:#x} by socket {requester}: the Evict did not reach the home while its snoop "
                   f"was out (snoop {sent}, Evict {evict}, answer {answer})")
    if die:
        bench.fail(f"stale Evict of line {line:#x}: the die of socket {requester} was snooped although its Evict was in flight")
    return evict


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_completion_error_flag(dut):
    lines = {home: [home_line(home, 0x40 + k) for k in range(16)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=16, stall=0.0, gap=0.0, lines=lines)
    world = bench.world
    bench.probing = True
    completions = CompletionLog(bench)
    for requester in SOCKETS:
        home = peer(requester)
        pool = list(lines[home])
        bench.info(f"socket {requester}: ReadShared, ReadUnique, CleanUnique, WriteBack and Evict of lines homed on {home}")
        line = pool.pop()
        await bench.operate(requester, "read_shared", line)
        await bench.operate(requester, "evict", line)
        line = pool.pop()
        await bench.operate(requester, "read_unique", line)
        await bench.operate(requester, "store", line)
        await bench.operate(requester, "write_back", line)
        line = pool.pop()
        await bench.operate(requester, "read_shared", line)
        await bench.operate(requester, "clean_unique", line)
        bench.expect_state(requester, line, (E, M))
        await bench.operate(requester, "evict", line)
        line = pool.pop()
        await bench.operate(requester, "read_unique", line)
        await bench.operate(requester, "evict", line)
        completions.collect(None)

        bench.info(f"socket {requester}: stale WriteBack, crossed by a snoop of the local home")
        await crossing_snoop_first(bench, requester, pool.pop(), hold_beat=False)
        completions.collect("stale WriteBack")
        bench.info(f"socket {requester}: stale Evict, crossed by a snoop of the local home")
        await stale_evict(bench, requester, pool.pop())
        completions.collect("stale Evict")
        bench.check(f"completions of socket {requester}")

    wanted = ("ReadShared", "ReadUnique", "CleanUnique", "WriteBack", "Evict", "stale WriteBack", "stale Evict")
    counts = {kind: len(completions.kinds.get(kind, [])) for kind in wanted}
    bench.info(f"completions seen with err clear, by kind: {counts}")
    for kind in wanted:
        if not completions.kinds.get(kind):
            bench.fail(f"no {kind} completion was seen, so its error flag was not checked")
        else:
            missing = set(SOCKETS) - {socket for _, socket, _, _ in completions.kinds[kind]}
            if missing:
                bench.fail(f"no {kind} completion was seen at socket {sorted(missing)}")
    bench.probing = False
    await bench.drain()
    await bench.expect_no_errors()
    bench.check("test_completion_error_flag")


TEST_NAMES = ["test_range_table_registers", "test_register_defined_bits", "test_link_error_log", "test_completion_error_flag"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_registers = bridge_2s_cases(__name__, TEST_NAMES)
