# Two-socket writeback-buffer answers that wait past a link-down

import sys
from pathlib import Path

import cocotb

DV_DIR = Path(__file__).resolve().parents[1]
for _path in (str(DV_DIR), str(DV_DIR / "tests")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

from simbuild import bridge_2s_cases  # noqa: E402
from test_bridge_2s import link_headers, modify, start_probe  # noqa: E402
from tlm import flit as fl  # noqa: E402
from tlm.bench2s import CSR, Bench, home_line  # noqa: E402
from tlm.refmodel import COMP_DATA, DEFS, READ_SHARED, SNP_SHARED, SNP_UNIQUE, WRITE_BACK, WRITE_DATA  # noqa: E402
from tlm.stress import (DieLog, cut_link, expect_answer, expect_error_completions,  # noqa: E402
                        expect_link_loss_errors, home_snoop, set_replay, settle, wait_down)

HOME, REQUESTER = 0, 1
HALF_DELAY = 8
REPLAY_TIMER, REPLAY_LIMIT = 200, 2
LINK_DOWN = 1 << CSR["LINK_STATUS_DOWN_BIT"]
TRACKER_ENTRIES = DEFS["TRACKER_ENTRIES"]
# Four answers fill the link's DAT queue and a fifth waits at the buffer's output, so the rest
# wait in the remote-snoop table for their buffer reads
WRITEBACKS = 12
FIRST_SET = 0x100


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_buffer_answers_over_link_down(dut):
    """Snoops answered from the writeback buffer still wait for their reads when the link goes DOWN.

    The requester holds twelve lines in M and writes them back with their WriteData beats held at
    the die. The home snoops every line, and each snoop meets its WriteBack in the tracker and
    waits for the beat. The beats then go in, but the requester has no DAT credit, so the buffer
    answers back up and most snoops wait for their buffer reads. The link is then cut. Every
    WriteBack completes with err = 1 on the die while snoops still wait to read its buffer, and each
    entry must stay out of use until its buffer has been read. Afterwards the die reads as many
    lines as the tracker has entries with every CompAck held, which needs every entry back.
    """
    written = [home_line(HOME, FIRST_SET + k) for k in range(WRITEBACKS)]
    probe, late = home_line(HOME, 0x200), home_line(HOME, 0x201)
    fills = [home_line(HOME, 0x800 + k) for k in range(TRACKER_ENTRIES)]
    bench = Bench(dut, HALF_DELAY)
    await bench.start()
    bench.hold_credits(HOME, fl.DAT)
    bench.info(f"bring-up with every DAT credit returned by socket {HOME} held, L = {2 * HALF_DELAY}")
    await bench.bring_up(world_options={"lines": {HOME: written + fills + [probe, late], REQUESTER: []}, "stall": 0.0, "gap": 0.0})
    await set_replay(bench, (HOME, REQUESTER), REPLAY_TIMER, REPLAY_LIMIT)
    world = bench.world
    log = DieLog(bench, REQUESTER)
    home_log = DieLog(bench, HOME)

    # Take the lines modified, and a line for the home to snoop after the cut
    bench.info(f"socket {REQUESTER} takes {WRITEBACKS} lines of socket {HOME} in M and line {probe:#x} shared")
    for line in written:
        await modify(bench, REQUESTER, line)
    await bench.operate(REQUESTER, "read_shared", probe)
    bench.probing = True
    start_probe(bench)

    # Write them back with the beats held at the die
    beats = world.env.drivers[(REQUESTER, "dat_in")]
    beats.gap = 1.0
    bench.info(f"socket {REQUESTER} writes the lines back, holding every WriteData beat")
    for line in written:
        world.agent(REQUESTER, line).operate("write_back", line)
    await bench.wait_until(lambda: len(log.seen("req_in", WRITE_BACK)) == WRITEBACKS, 500, "the WriteBacks taken")

    # Snoop every line from the home, so that each snoop waits for its WriteBack's beat
    bench.info(f"the local home of socket {HOME} snoops every line")
    answers = {line: home_snoop(bench, HOME, line, SNP_UNIQUE) for line in written}
    await bench.wait_until(lambda: len(link_headers(bench, HOME, (fl.OP_SNP_UNIQUE,))) == WRITEBACKS, 1000,
                           f"the snoops sent to socket {REQUESTER}")
    await bench.cycles(4 * HALF_DELAY + 20)

    # Let the beats in; the buffer answers cannot leave without DAT credit
    bench.info("the WriteData beats go in")
    beats.gap = 0.0
    await bench.wait_until(lambda: len(log.seen("dat_in", WRITE_DATA)) == WRITEBACKS, 500, "the WriteData beats")
    await bench.wait_until(lambda: len(link_headers(bench, REQUESTER, (fl.OP_WRITE_BACK,))) == WRITEBACKS, 1000,
                           "the WriteBacks sent")
    await bench.cycles(4 * HALF_DELAY + 100)
    sent = link_headers(bench, REQUESTER, (fl.OP_SNP_RESP, fl.OP_SNP_RESP_DATA))
    if sent:
        bench.fail(f"socket {REQUESTER} sent {len(sent)} snoop answers without DAT credit, first {sent[0][1]}")
    if any(answers.values()):
        bench.fail(f"local-home snoops answered before the cut: {[hex(k) for k, v in answers.items() if v]}")
    bench.check("setup")
    bench.info(f"every snoop waits at socket {REQUESTER} for its buffer answer")

    # Cut the link, and give each side a flit to replay so that both reach their replay limits. The
    # WriteBacks then complete on the die while buffer reads still wait.
    cut = cut_link(bench, HOME, REQUESTER)
    probed = home_snoop(bench, HOME, probe, SNP_SHARED)
    world.agent(REQUESTER, late).operate("read_shared", late)
    down = await wait_down(bench, REQUESTER, LINK_DOWN, 6000, "replay limit at the requester")
    await wait_down(bench, HOME, LINK_DOWN, 6000, "replay limit at the home")
    await bench.wait_until(lambda: all(answers.values()) and probed and not any(
        world.agent(REQUESTER, line).busy(line) for line in written + [late]), 2000,
        "the snoops, the WriteBacks and the late read to complete")
    expect_error_completions(bench, log, written + [late], cut)
    for line in written + [probe]:
        expect_answer(bench, home_log, line, cut, 1, "snoop after the cut")
    bench.check("completions after the cut")
    bench.info(f"every WriteBack completed with err = 1 after the link went DOWN at edge {down}")

    # Read as many lines as there are entries, every CompAck held, so each entry must be free
    acks = world.env.drivers[(REQUESTER, "rsp_in")]
    acks.gap = 1.0
    bench.info(f"socket {REQUESTER} reads {TRACKER_ENTRIES} lines with every CompAck held")
    taken = len(log.seen("req_in", READ_SHARED, cut))
    completed = len(log.seen("dat_out", COMP_DATA, cut))
    for line in fills:
        world.agent(REQUESTER, line).operate("read_shared", line)
    await bench.wait_until(lambda: len(log.seen("req_in", READ_SHARED, cut)) == taken + TRACKER_ENTRIES, 3000,
                           "every read taken into a tracker entry")
    await bench.wait_until(lambda: len(log.seen("dat_out", COMP_DATA, cut)) == completed + TRACKER_ENTRIES, 1000,
                           "every read's error completion")
    acks.gap = 0.0
    expect_error_completions(bench, log, fills, cut)

    await settle(bench, set(written), 4000)
    for socket in (HOME, REQUESTER):
        await expect_link_loss_errors(bench, socket, (0,))
    bench.check("test_buffer_answers_over_link_down")


TEST_NAMES = ["test_buffer_answers_over_link_down"]

# One pytest case per cocotb test, each run from the shared 2S build
test_bridge_2s_wb_buffer_down = bridge_2s_cases(__name__, TEST_NAMES)
