# Four-socket remote reads that meet a local-home snoop of a line with a WriteBack in the die

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import HOME, SNOOP_OPCODES, die_events, name, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import BenchError  # noqa: E402
from tlm.bench4s import SOCKETS, home_line  # noqa: E402
from tlm.refmodel import COMP_DATA, LINE_SHIFT, STATE_NAMES, E, I, M  # noqa: E402

REQUESTS = {"read_shared": fl.OP_READ_SHARED, "read_unique": fl.OP_READ_UNIQUE}
ANSWERS = (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)


def snoops_after_invalid(bench, owner, line):
    """Snoops of the line sent to owner after owner first answered one of them with state I.

    owner holds a WriteBack in its die and asks for nothing more, so an answer with state I clears
    its presence for good, and the home must not snoop it again.
    """
    snoops = sent(bench, HOME, owner, SNOOP_OPCODES, line)
    answers = sent(bench, owner, HOME, ANSWERS)
    for stamp, header in snoops:
        answer = first(answers, lambda item: item[1].txnid == header.txnid, stamp)
        if answer is not None and answer[1].state == I:
            return answer[0], [(when, h.opcode, h.fwd) for when, h in snoops if when > answer[0]]
    return None, []


def log_line(bench, line):
    """Log the die handshakes and link headers of the steps probed so far that name the line."""
    for stamp, socket, channel, msg in bench.events:
        if hasattr(msg, "op") and msg.line == line:
            bench.log.info(f"edge {stamp}: socket {socket} {channel} opcode {msg.op} txnid {msg.txnid}")
    headers = sorted((stamp, sender, receiver, header) for (sender, receiver), watch in bench.watch.items()
                     for stamp, header in watch.tx_headers)
    for stamp, sender, receiver, header in headers:
        if header.addr >> LINE_SHIFT == line or header.opcode in (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA, fl.OP_COMP,
                                                                    fl.OP_COMP_DATA):
            bench.log.info(f"edge {stamp}: link {sender}->{receiver} opcode {header.opcode} txnid {header.txnid} "
                           f"dbid {header.dbid} state {STATE_NAMES.get(header.state)} dirty {header.dirty} "
                           f"fwd {header.fwd} fwd socket {header.fwd_socket} addr {header.addr:#x}")


async def writeback_meets_local_snoop(dut, test_name, first_line, request, offsets):
    """One step per offset and line: socket 1 owns the line in M and issues a WriteBack that its die
    holds back, the home core's ReadUnique makes the local home snoop CA-B, and socket 2's read of the
    line is issued offset edges after the core's request."""
    owner, reader = 1, 2
    lines = {HOME: [home_line(HOME, first_line + k) for k in range(len(offsets))]}
    bench = await protocol_bench(dut, lines=lines)
    world = bench.world
    requests = world.env.drivers[(owner, "req_in")]
    outcomes = {}

    for offset, line in zip(offsets, lines[HOME]):
        label = f"line {line:#x}, socket {reader} {request} {offset} edges after the home core's ReadUnique"
        await bench.operate(owner, "read_unique", line)
        await bench.operate(owner, "store", line)
        await bench.cycles(4 * bench.half_delay + 20)
        bench.info(f"{label}: socket {owner} holds M and its die holds back a WriteBack of the line")
        start_probe(bench)

        try:
            # Keep the WriteBack in the die, which then answers every snoop from its writeback buffer
            requests.gap = 1.0
            owner_agent = world.agent(owner, line)
            owner_agent.operate("write_back", line)
            core = world.agent(HOME, line)
            core.operate("read_unique", line)
            await bench.cycles(offset)
            reader_agent = world.agent(reader, line)
            reader_agent.operate(request, line)
            await bench.wait_until(lambda: not core.busy(line) and not reader_agent.busy(line), 3000,
                                   f"{label}: the core's and socket {reader}'s reads to complete")
            requests.gap = 0.0
            await bench.wait_until(world.idle, 3000, f"{label}: socket {owner}'s WriteBack to complete")
            await bench.cycles(4 * bench.half_delay + 40)

            # Socket 2's grant and every snoop of the owner
            issued = first(sent(bench, reader, HOME, (REQUESTS[request],), line), lambda item: True)
            data = first(die_events(bench, reader, "dat_out", lambda m: m.op == COMP_DATA), lambda item: True)
            if issued is None or data is None:
                bench.fail(f"{label}: socket {reader}'s {request} left no trace on its link or die port")
                bench.check(label)
            answered, late = snoops_after_invalid(bench, owner, line)
            snooped = [(stamp, h.opcode, h.fwd) for stamp, h in sent(bench, HOME, owner, SNOOP_OPCODES, line)]
            outcomes[offset] = (answered, len(snooped), name(data[3].state))
            bench.info(f"{label}: socket {owner} snooped {snooped}, first answered I at edge {answered}; socket {reader} "
                       f"granted {name(data[3].state)} at edge {data[0]}; home core holds "
                       f"{name(core.state.get(line, I))}")
            if answered is None:
                bench.fail(f"{label}: socket {owner} never answered a snoop of the line with I")
            elif late:
                bench.fail(f"{label}: socket {owner} answered I at edge {answered}, which clears its presence, and was "
                           f"snooped again at {late}")
            holders = [socket for socket in SOCKETS if socket != HOME and bench.state_of(socket, line) in (E, M)]
            if holders and core.state.get(line, I) != I:
                bench.fail(f"{label}: sockets {holders} hold the line unique while the home core holds "
                           f"{name(core.state.get(line, I))}")
            bench.check(label)
        except BenchError:
            log_line(bench, line)
            raise
    bench.info(f"outcomes per offset (owner's first I answer, snoops of the owner, grant to socket {reader}): "
               f"{outcomes}")
    await finish(bench, test_name)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_local_snoop_beside_active_read(dut):
    """A local-home snoop clears the presence of a socket it leaves in I while another socket's read is active.

    Only the requester of an active read keeps its presence through a local snoop's answers. Socket 1
    answers the local SnpUnique with I from its writeback buffer, so socket 2's ReadShared must not
    snoop it afterwards. If it did, socket 1 would hand its WriteBack's data to socket 2 a second
    time, beside the home core's grant. Socket 2's ReadShared is issued 0 to 36 edges after the home
    core's ReadUnique, so it becomes active before, during and after the local snoop's lookup.
    """
    await writeback_meets_local_snoop(dut, "test_local_snoop_beside_active_read", 0x400, "read_shared",
                                      list(range(0, 39, 3)))


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_remote_phase_after_local_snoop(dut):
    """A remote phase decided before a local-home snoop's filter update leaves out the sockets that snoop cleared.

    Socket 2's ReadUnique can read presence and U = 1 for socket 1 and then wait in the snoop table
    while the local SnpUnique takes socket 1's writeback-buffer data to the local home. The phase
    must then drop socket 1, end with no data and run the home phase. Snooping socket 1 again would
    return the same dirty data and grant M beside the home core. Socket 2's ReadUnique is issued 1
    to 37 edges after the home core's ReadUnique.
    """
    await writeback_meets_local_snoop(dut, "test_remote_phase_after_local_snoop", 0x440, "read_unique",
                                      list(range(1, 40, 3)))


TEST_NAMES = ["test_local_snoop_beside_active_read", "test_remote_phase_after_local_snoop"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_u_order = bridge_4s_cases(__name__, TEST_NAMES)
