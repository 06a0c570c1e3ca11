# Four-socket local snoop after a remote phase emptied a WriteBack's sender

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_4s_cases  # noqa: E402
from test_bridge_4s import finish, first, start_probe  # noqa: E402
from test_bridge_4s_protocol import HOME, die_events, modify, name, protocol_bench, sent  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench4s import home_line  # noqa: E402
from tlm.refmodel import COMP_DATA, SNP_RESP, SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, I  # noqa: E402

READER, WRITER = 1, 2
HOME_LATENCY = 4
# The WriteBack follows the ReadShared by 18 edges, so it reaches the writer's tracker before the home's snoop
WRITE_BACK_DELAY = 18
OFFSETS = list(range(0, 64, 3))


async def settle(bench, predicate, limit, what):
    """Wait for predicate, or for a check to fail, and then for the link traffic to pass, without raising.

    The events of a step that breaks a rule are then still reported before the failure is raised.
    """
    start = bench.edge_now()
    while not predicate() and not bench.errors:
        if bench.edge_now() - start > limit:
            bench.fail(f"timed out after {limit} edges waiting for {what}")
        await RisingEdge(bench.clk)
    for _ in range(4 * bench.half_delay + 40):
        await RisingEdge(bench.clk)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_local_snoop_after_writeback_taken(dut):
    """A local-home snoop after a remote phase took a WriteBack's data snoops the new holder.

    The holds table answers a local-home snoop from an unpresented proxy WriteBack only while its
    sender is still present. Socket 2 holds X in M from a home-phase grant. Socket 1's ReadShared
    finds it with U = 1, and the forwarding SnpUnique is answered from socket 2's writeback
    buffer, so socket 2 is no longer present and its WriteBack, waiting at the home, is stale.
    The home core's ReadUnique is issued 0 to 63 edges after that SnpUnique left the home, so its
    SnpUnique to CA-B falls before, into and after the window in which the WriteBack waits. At
    every offset socket 1, present and held in the grant table until its CompAck, must be
    snooped, no answer may come from socket 2's line buffer, and no CA-B WriteBack may follow.
    """
    lines = {HOME: [home_line(HOME, 0x480 + k) for k in range(len(OFFSETS))]}
    bench = await protocol_bench(dut, lines=lines, home_latency=HOME_LATENCY)
    world = bench.world
    outcomes = {}

    for offset, line in zip(OFFSETS, lines[HOME]):
        label = f"line {line:#x}, local ReadUnique {offset} edges after the forwarding SnpUnique"
        core = world.agent(HOME, line)
        value = await modify(bench, WRITER, line)
        await bench.cycles(4 * bench.half_delay + 20)
        bench.info(f"{label}: socket {WRITER} holds M; socket {READER} ReadShared, socket {WRITER} WriteBack "
                   f"{WRITE_BACK_DELAY} edges later")
        start_probe(bench)
        begin = bench.edge_now()
        world.agent(READER, line).operate("read_shared", line)
        await bench.cycles(WRITE_BACK_DELAY)
        world.agent(WRITER, line).operate("write_back", line)

        # Time the home core's ReadUnique from the remote phase's snoop
        await bench.wait_until(lambda: sent(bench, HOME, WRITER, (fl.OP_SNP_UNIQUE,), line), 1000,
                               f"{label}: the forwarding SnpUnique to socket {WRITER}")
        forward = sent(bench, HOME, WRITER, (fl.OP_SNP_UNIQUE,), line)[0]
        await bench.cycles(max(0, offset - (bench.edge_now() - forward[0])))
        core.operate("read_unique", line)
        await settle(bench, world.idle, 3000, f"{label}: every request to complete")

        # Collect the remote phase, the local snoop and its answer
        answer = first(sent(bench, WRITER, HOME, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA)),
                       lambda item: item[1].txnid == forward[1].txnid)
        snoop = first(die_events(bench, HOME, "snp_in", lambda m: m.line == line and m.op == SNP_UNIQUE, begin),
                      lambda event: True)
        replies = [] if snoop is None else (
            die_events(bench, HOME, "rsp_out", lambda m: m.op == SNP_RESP and m.txnid == snoop[3].txnid, snoop[0])
            + die_events(bench, HOME, "dat_out", lambda m: m.op == SNP_RESP_DATA and m.txnid == snoop[3].txnid, snoop[0]))
        reply = min(replies, key=lambda event: event[0]) if replies else None
        to_reader = sent(bench, HOME, READER, (fl.OP_SNP_UNIQUE,), line, after=snoop[0] if snoop else begin)
        to_writer = sent(bench, HOME, WRITER, (fl.OP_SNP_UNIQUE,), line, after=snoop[0] if snoop else begin)
        reader_data = first(die_events(bench, READER, "dat_out", lambda m: m.op == COMP_DATA), lambda e: True)
        writebacks = die_events(bench, HOME, "req_out", lambda m: m.op == WRITE_BACK and m.line == line)
        outcome = "no reply"
        if reply is not None:
            outcome = "reader snooped" if to_reader and to_reader[0][0] < reply[0] else "answered without the reader"
        outcomes[offset] = outcome
        bench.info(f"{label}: socket {WRITER} answered the forward with "
                   f"{answer and (answer[1].opcode, name(answer[1].state), answer[1].dirty, answer[1].fwd)} at edge "
                   f"{answer and answer[0]}; socket {READER} granted {reader_data and name(reader_data[3].state)} at edge "
                   f"{reader_data and reader_data[0]}; local SnpUnique taken at edge {snoop and snoop[0]}, answered "
                   f"{reply and (reply[3].op, name(reply[3].state), reply[3].dirty)} at edge {reply and reply[0]}; "
                   f"home snooped socket {READER} at {[stamp for stamp, _ in to_reader]} and socket {WRITER} at "
                   f"{[stamp for stamp, _ in to_writer]}; CA-B WriteBacks {[event[0] for event in writebacks]}")

        # Check the single writer and where the data came from
        if answer is None or answer[1].opcode != fl.OP_SNP_RESP or not answer[1].fwd:
            bench.fail(f"{label}: setup: socket {WRITER} did not forward from its writeback buffer")
        elif snoop is None or reply is None:
            bench.fail(f"{label}: the home core's ReadUnique sent no answered SnpUnique to CA-B")
        elif outcome != "reader snooped":
            bench.fail(f"{label}: the local SnpUnique was answered {reply[3].op} (state {name(reply[3].state)}, dirty "
                       f"{reply[3].dirty}) at edge {reply[0]} without a snoop of socket {READER}, which holds the line "
                       f"from the remote phase")
        if writebacks:
            bench.fail(f"{label}: socket {WRITER}'s WriteBack reached the local home at edge {writebacks[0][0]} after "
                       f"its data went to socket {READER}")
        if core.state.get(line, I) == I or core.data.get(line) != value:
            bench.fail(f"{label}: the home core holds {name(core.state.get(line, I))} without socket {WRITER}'s value")
        bench.expect_state(READER, line, (I,))
        bench.check(label)
    bench.info(f"outcomes per offset: {outcomes}")
    await finish(bench, "test_local_snoop_after_writeback_taken")


TEST_NAMES = ["test_local_snoop_after_writeback_taken"]

# One pytest case per cocotb test, each run from the shared 4S build
test_bridge_4s_wb_emptied = bridge_4s_cases(
    __name__,
    TEST_NAMES,
    known_failures={
        "test_local_snoop_after_writeback_taken": "after socket 2 answered the forwarding SnpUnique from its writeback "
        "buffer, the local SnpUnique is answered SnpRespData from socket 2's waiting WriteBack and socket 1, which holds "
        "the line in M, is not snooped",
    },
)
