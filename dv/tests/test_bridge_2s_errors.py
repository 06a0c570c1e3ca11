# Two-socket link messages that no state expects

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import new_bench, peer  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import ADVERTISED, CSR, SOCKETS, home_line  # noqa: E402
from tlm.inject import FlitEditor  # noqa: E402
from tlm.refmodel import COMP_ACK  # noqa: E402

PROTOCOL_COUNTER = CSR["CSR_CNT_BASE"] + 4 * (CSR["CNT_PROTOCOL"] * CSR["CNT_LINK_SLOTS"] + 0)
VALID = 1 << CSR["ERR_VALID_BIT"]
FREE_ENTRY = 5
UNGRANTED_ENTRY = 85


async def quiet_bench(dut, seed):
    lines = {home: [home_line(home, 0x600 + k) for k in range(16)] for home in SOCKETS}
    bench = await new_bench(dut, half_delay=4, seed=seed, stall=0.0, gap=0.0, lines=lines)
    bench.probing = True
    return bench, lines


async def traffic_after(bench, lines, label):
    """Reads and writebacks in both directions, each of which must complete."""
    for requester in SOCKETS:
        home = peer(requester)
        for line in lines[home][:4]:
            await bench.operate(requester, "read_unique", line)
            bench.world.agent(requester, line).store(line)
            await bench.operate(requester, "write_back", line)
    bench.info(f"{label}: reads and writebacks in both directions completed after the error")


async def expect_error(bench, socket, kind, label):
    apb = bench.apb[socket]
    status = await apb.read(CSR["CSR_ERR_STATUS"])
    captured = await apb.read(CSR["CSR_ERR_KIND"])
    counter = await apb.read(PROTOCOL_COUNTER)
    link = await bench.link_status(socket)
    bench.info(f"{label}: socket {socket} ERR_STATUS {status:#x}, ERR_KIND {captured:#010x}, PROTOCOL counter {counter}, "
               f"LINK_STATUS {link:#x}")
    if status != 1 << kind or captured != VALID | kind:
        bench.fail(f"{label}: socket {socket} expected error kind {kind} on link 0 alone (ERR_STATUS {1 << kind:#x}, "
                   f"ERR_KIND {VALID | kind:#x}), saw ERR_STATUS {status:#x}, ERR_KIND {captured:#x}")
    if counter != 1:
        bench.fail(f"{label}: socket {socket} PROTOCOL counter {counter}, expected 1")
    up = 1 << CSR["LINK_STATUS_UP_BIT"]
    watched = up | 1 << CSR["LINK_STATUS_DOWN_BIT"] | 1 << CSR["LINK_STATUS_REPLAY_WAIT_BIT"]
    if link & watched != up:
        bench.fail(f"{label}: socket {socket} LINK_STATUS {link:#x}, expected the link up with no replay wait")


def check_credits(bench, label):
    for watch in bench.watches:
        held = [watch.credit_in[c] - watch.used[c] for c in fl.CLASSES]
        bench.info(f"{label}: socket {watch.sender} holds credits {dict(zip(fl.CLASS_NAMES, held))}")
        for c in fl.CLASSES:
            if held[c] != ADVERTISED[c]:
                bench.fail(f"{label}: socket {watch.sender} holds {held[c]} {fl.CLASS_NAMES[c]} credits when idle, "
                           f"{ADVERTISED[c]} advertised")


async def expect_recovery(bench, lines, sender, kind, label):
    """The receiver logs kind alone, the sender nothing, and traffic both ways then completes with every credit back."""
    await expect_error(bench, peer(sender), kind, label)
    if await bench.error_status(sender):
        bench.fail(f"{label}: socket {sender} logged an error")
    await traffic_after(bench, lines, label)
    await bench.drain()
    check_credits(bench, label)
    bench.check(label)


async def inject_unexpected(bench, lines, sender, header, label):
    """Inject one RSP message from sender and take the credit its drop returns off the receiver's returns.

    A read from the sender makes the flits that carry both edits.
    """
    receiver = peer(sender)
    opposite = FlitEditor(bench, receiver)
    opposite.credit(fl.RSP, -1, after=bench.edge_now())
    towards = FlitEditor(bench, sender)
    towards.inject(header.encode(), after=bench.edge_now())
    kick = lines[receiver][15]
    bench.world.agent(sender, kick).operate("read_shared", kick)
    await bench.wait_until(lambda: not towards.pending(), 2000, f"{label}: a flit to carry the injected message")
    injected_at = bench.edge_now()
    await bench.wait_until(lambda: not opposite.pending(), 2000, f"{label}: an RSP credit return to lower")
    await bench.cycles(4 * bench.half_delay + 20)
    return injected_at


# Completion for a free tracker entry
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_response_for_free_entry(dut):
    bench, lines = await quiet_bench(dut, 51)
    sender, receiver = 0, 1
    label = "Comp for a free entry"
    bench.info(f"{label}: socket {sender} sends Comp with txnid {FREE_ENTRY} while socket {receiver} has no request out")
    header = fl.Header(opcode=fl.OP_COMP, src=sender, txnid=FREE_ENTRY, dbid=FREE_ENTRY)
    injected_at = await inject_unexpected(bench, lines, sender, header, label)
    delivered = [e for e in bench.events if e[0] >= injected_at and e[1] == receiver and e[2] in ("rsp_out", "dat_out")]
    if delivered:
        bench.fail(f"{label}: socket {receiver} passed {[(e[2], e[3].op) for e in delivered]} to its die")
    await expect_recovery(bench, lines, sender, CSR["ERR_PROTOCOL"], label)


# CompAck for a proxy entry with no grant
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_compack_without_grant(dut):
    bench, lines = await quiet_bench(dut, 53)
    sender, receiver = 1, 0
    label = "CompAck with no grant"
    bench.info(f"{label}: socket {sender} sends CompAck with txnid {UNGRANTED_ENTRY} while socket {receiver} has no grant")
    header = fl.Header(opcode=fl.OP_COMP_ACK, src=sender, txnid=UNGRANTED_ENTRY)
    injected_at = await inject_unexpected(bench, lines, sender, header, label)
    acks = [e for e in bench.events if e[0] >= injected_at and e[1] == receiver and e[2] == "rsp_out"
            and e[3].op == COMP_ACK]
    if acks:
        bench.fail(f"{label}: socket {receiver} sent {len(acks)} CompAck to its local home")
    await expect_recovery(bench, lines, sender, CSR["ERR_PROTOCOL"], label)


# Credit return above the class size
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_credit_above_advertised(dut):
    bench, lines = await quiet_bench(dut, 57)
    sender, receiver = 0, 1
    label = "credit return above the class size"
    await bench.drain()
    bench.info(f"{label}: socket {sender} returns one RSP credit more while socket {receiver} holds all "
               f"{ADVERTISED[fl.RSP]}; a read from socket {receiver} carries it")
    towards = FlitEditor(bench, sender)
    bench.watches[receiver].over_returns[fl.RSP] = 1
    towards.credit(fl.RSP, +1, after=bench.edge_now())
    bench.world.agent(receiver, lines[sender][8]).operate("read_shared", lines[sender][8])
    await bench.wait_until(lambda: not towards.pending(), 2000, f"{label}: a flit to carry the credit")
    await bench.drain()
    if bench.watches[receiver].over_returns[fl.RSP]:
        bench.fail(f"{label}: the reference receiver never saw the raised credit return")

    # The link keeps working after the dropped return
    await expect_recovery(bench, lines, sender, CSR["ERR_CREDIT"], label)


TEST_NAMES = ["test_response_for_free_entry", "test_compack_without_grant", "test_credit_above_advertised"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_errors = bridge_2s_cases(__name__, TEST_NAMES)
