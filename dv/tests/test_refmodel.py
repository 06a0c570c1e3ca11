# Reference model tests

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.tlm import scenarios  # noqa: E402
from dv.tlm.ideal import IdealSystem  # noqa: E402
from dv.tlm.refmodel import (COMP, COMP_ACK, COMP_DATA, EVICT, READ_SHARED, READ_UNIQUE,  # noqa: E402
                             SNP_BACK_INV, SNP_RESP, SNP_RESP_DATA, SNP_UNIQUE, WRITE_BACK, WRITE_DATA, E, I, M, S,
                             CoherenceError, Msg,
                             RangeMap, RefModel)

TIGHT = dict(lines_per_home=6, filter_sets=2, filter_ways=2)
ROOMY = dict(lines_per_home=32, filter_sets=8, filter_ways=8)


def report(text):
    print(f"[refmodel] {text}", flush=True)


def run_system(sockets, seed, config, operations=3000, faults=()):
    rate = 0.2 if config is TIGHT else 0.05
    system = IdealSystem(sockets, seed, faults=faults, **config)
    report(f"{sockets} sockets seed {seed} {config} faults {list(faults)}: {operations} operations")
    system.run_random(operations, rate)
    report(f"quiescent at cycle {system.sim.now}")
    return system


# Random traffic on the ideal system
@pytest.mark.parametrize("seed", [1, 2, 3, 4])
@pytest.mark.parametrize("config", [TIGHT, ROOMY], ids=["tight", "roomy"])
@pytest.mark.parametrize("sockets", [2, 4])
def test_random_traffic(sockets, config, seed):
    system = run_system(sockets, seed, config)
    stats = system.model.stats
    report(", ".join(f"{key} {value}" for key, value in sorted(stats.items()) if "." in key and "_" in key))
    assert stats["grant.ReadShared.S"] and stats["grant.ReadUnique.E"] and stats["grant.CleanUnique.E"]
    assert stats["store"] and stats["comp.WriteBack"] and stats["comp.Evict"]
    assert stats["home_snoop.SnpUnique.hit"] and stats["home_snoop.SnpUnique.miss"]
    assert stats["remote_snoop.SnpBackInv"] or config is ROOMY
    if sockets == 4:
        assert stats["remote_snoop.SnpUnique"] and stats["remote_snoop.SnpShared"]
        assert stats["grant.ReadShared.E"] + stats["grant.ReadShared.M"]
    assert not [key for key in stats if key.startswith("violation")]


def test_local_home_passing_dirty_data():
    system = IdealSystem(2, 5, pass_dirty=True, **TIGHT)
    system.run_random(3000)
    report(f"grants {[(key, value) for key, value in system.model.stats.items() if key.startswith('grant')]}")
    assert system.model.stats["grant.ReadUnique.M"] + system.model.stats["grant.CleanUnique.M"]


# Faults injected into the ideal system
FAULTS = [
    (4, "ignore_presence", TIGHT, 1, {"single_writer"}),
    (2, "skip_local_snoop", TIGHT, 1, {"single_writer", "inclusion"}),
    (2, "grant_e", TIGHT, 1, {"grant"}),
    (2, "no_backinv", TIGHT, 1, {"filter"}),
    (2, "no_grant_hold", TIGHT, 1, {"inclusion", "single_writer", "snoop", "filter", "store"}),
    (4, "no_grant_hold", TIGHT, 2, {"inclusion", "single_writer", "snoop", "filter", "store"}),
    (2, "drop_writeback", ROOMY, 1, {"home", "lost_write", "data"}),
    (4, "forward_e", TIGHT, 1, {"grant"}),
    (2, "present_stale", TIGHT, 1, {"data", "cab", "single_writer"}),
    (4, "present_stale", ROOMY, 1, {"data", "cab", "single_writer"}),
]
# Faults that their seed no longer provokes, with the reason
MISSED = {}


def fault_case(row):
    reason = MISSED.get((row[1], row[0]))
    marks = [pytest.mark.xfail(strict=True, raises=pytest.fail.Exception, reason=reason)] if reason else []
    return pytest.param(*row, marks=marks, id=f"{row[1]}-{row[0]}s")


@pytest.mark.parametrize("sockets,fault,config,seed,kinds", [fault_case(row) for row in FAULTS])
def test_fault_is_caught(sockets, fault, config, seed, kinds):
    with pytest.raises(CoherenceError) as caught:
        run_system(sockets, seed, config, faults=[fault])
    report(f"caught {caught.value}")
    assert caught.value.kind in kinds


# The model fed by hand
def model_2s():
    span = 1 << 20
    return RefModel(2, RangeMap([(0, span - 1, 0), (span, 2 * span - 1, 1)]), filter_sets=1, filter_ways=1)


def grant(model, socket, line, txnid, op, state, dbid, data=0):
    model.observe(socket, "req_in", Msg(op, addr=line << 6, txnid=txnid))
    model.observe(socket, "dat_out", Msg(COMP_DATA, txnid=txnid, dbid=dbid, state=state, data=data))
    model.observe(socket, "rsp_in", Msg(COMP_ACK, txnid=dbid))


def test_response_without_request():
    model = model_2s()
    with pytest.raises(CoherenceError, match="no outstanding request"):
        model.observe(1, "dat_out", Msg(COMP_DATA, txnid=3, state=S))
    with pytest.raises(CoherenceError, match="no outstanding request"):
        model.observe(1, "rsp_out", Msg(COMP, txnid=3))


def test_two_exclusive_grants():
    model = RefModel(4, RangeMap([(0, (1 << 20) - 1, 0)]))
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    with pytest.raises(CoherenceError) as caught:
        grant(model, 2, 5, 1, READ_UNIQUE, E, 0)
    assert caught.value.kind == "single_writer"


def test_exclusive_grant_while_home_core_shares():
    model = model_2s()
    model.local_state(0, 5, S)
    with pytest.raises(CoherenceError) as caught:
        grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    assert caught.value.kind == "single_writer"


def test_stale_read_data():
    model = model_2s()
    model.preload(5, 0x1234)
    with pytest.raises(CoherenceError) as caught:
        grant(model, 1, 5, 1, READ_SHARED, S, 0, data=0x1233)
    assert caught.value.kind == "data"


def test_read_shared_granted_exclusive_in_2s():
    model = model_2s()
    with pytest.raises(CoherenceError) as caught:
        grant(model, 1, 5, 1, READ_SHARED, E, 0)
    assert caught.value.kind == "grant"


def writeback_in_flight_4s():
    """A 4S model in which socket 2 has written line 5 in M and sent a WriteBack that is still open."""
    model = RefModel(4, RangeMap([(0, (1 << 20) - 1, 0)]))
    grant(model, 2, 5, 1, READ_UNIQUE, E, 0)
    model.store(2, 5, 0x55)
    model.observe(2, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    model.observe(2, "dat_in", Msg(WRITE_DATA, txnid=2, dirty=1, data=0x55))
    return model


def test_read_shared_forwarded_from_open_writeback():
    model = writeback_in_flight_4s()

    # Forward the written-back line from socket 2's writeback buffer to socket 1 in M
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=3))
    model.observe(1, "dat_out", Msg(COMP_DATA, txnid=3, dbid=1, state=M, data=0x55))
    report(f"socket 1 granted M beside socket 2's open WriteBack: {dict(model.stats)}")
    assert model.stats["grant.ReadShared.M"] == 1


def test_read_shared_granted_m_after_writeback_completes():
    model = writeback_in_flight_4s()

    # Complete the WriteBack before the read, so no socket can hand over the line unique
    model.observe(2, "rsp_out", Msg(COMP, txnid=2))
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=3))
    with pytest.raises(CoherenceError) as caught:
        model.observe(1, "dat_out", Msg(COMP_DATA, txnid=3, dbid=1, state=M, data=0x55))
    report(f"caught {caught.value}")
    assert caught.value.kind == "grant"


def cab_writeback_open_4s():
    """A 4S model in which home 0 granted CA-B line 5 in E for socket 2, which wrote it and sent a WriteBack."""
    model = RefModel(4, RangeMap([(0, (1 << 20) - 1, 0)]))
    model.observe(2, "req_in", Msg(READ_UNIQUE, addr=5 << 6, txnid=1))
    model.observe(0, "req_out", Msg(READ_UNIQUE, addr=5 << 6, txnid=3))
    model.observe(0, "dat_in", Msg(COMP_DATA, txnid=3, dbid=9, state=E))
    model.observe(0, "rsp_out", Msg(COMP_ACK, txnid=9))
    model.observe(2, "dat_out", Msg(COMP_DATA, txnid=1, dbid=0, state=E))
    model.observe(2, "rsp_in", Msg(COMP_ACK, txnid=0))
    model.store(2, 5, 0x55)
    model.observe(2, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    model.observe(2, "dat_in", Msg(WRITE_DATA, txnid=2, dirty=1, data=0x55))
    return model


def test_cab_writeback_before_local_snoop():
    model = cab_writeback_open_4s()

    # Present the WriteBack, then answer the local snoop after the home's Comp
    model.observe(0, "req_out", Msg(WRITE_BACK, addr=5 << 6, txnid=4))
    model.observe(0, "dat_out", Msg(WRITE_DATA, txnid=4, dirty=1, data=0x55))
    model.home_write(0, 5, 0x55)
    model.observe(0, "rsp_in", Msg(COMP, txnid=4))
    model.observe(0, "snp_in", Msg(SNP_UNIQUE, addr=5 << 6, txnid=7))
    model.observe(0, "rsp_out", Msg(SNP_RESP, txnid=7, state=I))
    model.observe(2, "rsp_out", Msg(COMP, txnid=2))
    model.check_quiescent()


def test_cab_writeback_after_local_snoop():
    model = cab_writeback_open_4s()

    # Answer the local snoop with the WriteBack's data, then present the WriteBack
    model.observe(0, "snp_in", Msg(SNP_BACK_INV, addr=5 << 6, txnid=7))
    model.observe(0, "dat_out", Msg(SNP_RESP_DATA, txnid=7, state=I, dirty=1, data=0x55))
    with pytest.raises(CoherenceError) as caught:
        model.observe(0, "req_out", Msg(WRITE_BACK, addr=5 << 6, txnid=4))
    report(f"caught {caught.value}")
    assert caught.value.kind == "cab"


def test_clean_grant_of_dirty_line():
    model = model_2s()
    model.local_state(0, 5, E)
    model.store(0, 5, 0x99)
    model.local_state(0, 5, I)
    with pytest.raises(CoherenceError) as caught:
        grant(model, 1, 5, 1, READ_UNIQUE, E, 0, data=0x99)
    assert caught.value.kind == "grant"


def test_snoop_answer_must_follow_remote_holders():
    model = model_2s()
    grant(model, 1, 5, 1, READ_SHARED, S, 0)
    model.observe(0, "snp_in", Msg(SNP_UNIQUE, addr=5 << 6, txnid=7))
    with pytest.raises(CoherenceError) as caught:
        model.observe(0, "rsp_out", Msg(SNP_RESP, txnid=7, state=I))
    assert caught.value.kind == "inclusion"


def test_filter_capacity():
    model = model_2s()
    grant(model, 1, 4, 1, READ_SHARED, S, 0)
    with pytest.raises(CoherenceError) as caught:
        grant(model, 1, 6, 2, READ_SHARED, S, 1)
    assert caught.value.kind == "filter"


def test_error_completion_only_after_link_down():
    model = model_2s()
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=1))
    with pytest.raises(CoherenceError, match="completed with error"):
        model.observe(1, "dat_out", Msg(COMP_DATA, txnid=1, dbid=0, state=I, err=1))
    model = model_2s()
    model.link_down(0, 1)
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=1))
    model.observe(1, "dat_out", Msg(COMP_DATA, txnid=1, dbid=0, state=I, err=1))
    model.observe(1, "rsp_in", Msg(COMP_ACK, txnid=0))
    model.check_quiescent()


def test_error_completion_after_forwarder_lost():
    model = RefModel(4, RangeMap([(0, (1 << 20) - 1, 0)]))
    grant(model, 2, 5, 1, READ_UNIQUE, E, 0)

    # Socket 3 never held the line, so losing it gives socket 1's read no error completion
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=4))
    model.link_down(1, 3)
    with pytest.raises(CoherenceError, match="completed with error"):
        model.observe(1, "dat_out", Msg(COMP_DATA, txnid=4, dbid=1, state=I, err=1))

    # Socket 2 holds the line in E and may forward it, so its lost link to socket 1 ends the read with err
    model = RefModel(4, RangeMap([(0, (1 << 20) - 1, 0)]))
    grant(model, 2, 5, 1, READ_UNIQUE, E, 0)
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=4))
    model.link_down(1, 2)
    model.observe(1, "dat_out", Msg(COMP_DATA, txnid=4, dbid=1, state=I, err=1))
    model.observe(1, "rsp_in", Msg(COMP_ACK, txnid=1))
    report(f"error completion after the forwarder's link was lost: {dict(model.stats)}")
    assert model.stats["error_completion"] == 1


def test_home_phase_after_forward_is_caught():
    model = RefModel(4, RangeMap([(0, (1 << 20) - 1, 0)]))
    grant(model, 2, 5, 1, READ_UNIQUE, E, 0)

    # Socket 1's read is answered by socket 2's forward, so a later CA-B read of the line serves no read
    model.observe(1, "req_in", Msg(READ_SHARED, addr=5 << 6, txnid=4))
    model.observe(2, "snp_out", Msg(SNP_UNIQUE, addr=5 << 6, txnid=2))
    model.observe(2, "dat_in", Msg(SNP_RESP_DATA, txnid=2, state=I, data=0))
    model.observe(1, "dat_out", Msg(COMP_DATA, txnid=4, dbid=1, state=E, data=0))
    with pytest.raises(CoherenceError, match="no remote read outstanding"):
        model.observe(0, "req_out", Msg(READ_SHARED, addr=5 << 6, txnid=9))


def test_decode_error_completion():
    model = model_2s()
    model.observe(1, "req_in", Msg(READ_SHARED, addr=1 << 40, txnid=2))
    model.observe(1, "dat_out", Msg(COMP_DATA, txnid=2, dbid=1023, state=I, err=1))
    model.observe(1, "rsp_in", Msg(COMP_ACK, txnid=1023))
    model.observe(1, "req_in", Msg(EVICT, addr=(1 << 20) + 64, txnid=3))
    model.observe(1, "rsp_out", Msg(COMP, txnid=3, dbid=1023, err=1))
    model.check_quiescent()
    model.observe(1, "req_in", Msg(READ_SHARED, addr=1 << 40, txnid=4))
    with pytest.raises(CoherenceError, match="without error"):
        model.observe(1, "dat_out", Msg(COMP_DATA, txnid=4, dbid=1023, state=S))


def test_writeback_completion_needs_its_data():
    model = model_2s()
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    model.store(1, 5, 0x77)
    model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    with pytest.raises(CoherenceError, match="before its WriteData"):
        model.observe(1, "rsp_out", Msg(COMP, txnid=2))


def test_lost_write_at_quiescence():
    model = model_2s()
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    model.store(1, 5, 0x77)
    model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    model.observe(1, "dat_in", Msg(2, txnid=2, dirty=1, data=0x77))
    model.observe(1, "rsp_out", Msg(COMP, txnid=2))
    with pytest.raises(CoherenceError) as caught:
        model.check_quiescent()
    assert caught.value.kind == "lost_write"



def given_beat_model(answer_first):
    """Socket 1 writes back line 5 and answers a snoop of it with the WriteBack's data, before or after the REQ."""
    model = model_2s()
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    model.store(1, 5, 0x77)
    model.observe(1, "snp_out", Msg(SNP_UNIQUE, addr=5 << 6, txnid=9))
    if answer_first:
        model.observe(1, "dat_in", Msg(SNP_RESP_DATA, txnid=9, state=I, dirty=1, data=0x77))
        model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    else:
        model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
        model.observe(1, "dat_in", Msg(SNP_RESP_DATA, txnid=9, state=I, dirty=1, data=0x77))
    return model


@pytest.mark.parametrize("answer_first", [True, False], ids=["answer-before-req", "answer-after-req"])
def test_given_beat_carries_no_data(answer_first):
    model = given_beat_model(answer_first)
    report(f"answer {'before' if answer_first else 'after'} the WriteBack's REQ, beat with dirty = 0 and other data")
    model.observe(1, "dat_in", Msg(WRITE_DATA, txnid=2, dirty=0, data=0x55))
    model.observe(1, "rsp_out", Msg(COMP, txnid=2))
    # Write the answer's data at the home, which is the only copy it gets
    model.home_write(0, 5, 0x77)
    model.check_quiescent()


@pytest.mark.parametrize("answer_first", [True, False], ids=["answer-before-req", "answer-after-req"])
def test_given_beat_marked_dirty(answer_first):
    model = given_beat_model(answer_first)
    with pytest.raises(CoherenceError, match="expected 0") as caught:
        model.observe(1, "dat_in", Msg(WRITE_DATA, txnid=2, dirty=1, data=0x77))
    report(f"caught {caught.value}")
    assert caught.value.kind == "mesh"


def test_beat_marked_given_without_answer():
    model = model_2s()
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    model.store(1, 5, 0x77)
    model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    with pytest.raises(CoherenceError, match="expected 1") as caught:
        model.observe(1, "dat_in", Msg(WRITE_DATA, txnid=2, dirty=0, data=0x77))
    report(f"caught {caught.value}")
    model = model_2s()
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    model.store(1, 5, 0x77)
    model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    with pytest.raises(CoherenceError, match="not the modified line"):
        model.observe(1, "dat_in", Msg(WRITE_DATA, txnid=2, dirty=1, data=0x55))


@pytest.mark.parametrize("state", [I, M], ids=["state-I", "state-M"])
def test_beat_state_ignored(state):
    report(f"a WriteData beat's state {state} is unused, so only dirty says whether the data was given")
    model = given_beat_model(True)
    model.observe(1, "dat_in", Msg(WRITE_DATA, txnid=2, state=state, dirty=0, data=0x77))
    model.observe(1, "rsp_out", Msg(COMP, txnid=2))
    model.home_write(0, 5, 0x77)
    model.check_quiescent()
    model = model_2s()
    grant(model, 1, 5, 1, READ_UNIQUE, E, 0)
    model.store(1, 5, 0x77)
    model.observe(1, "req_in", Msg(WRITE_BACK, addr=5 << 6, txnid=2))
    model.observe(1, "dat_in", Msg(WRITE_DATA, txnid=2, state=state, dirty=1, data=0x77))


# Directed scenarios
BUILT_IN = [
    """
name: writeback_crosses_local_snoop_snoop_first
build: 2S
description: Socket 1 writes back a modified line while the home core's ReadUnique snoops it.
steps:
  - {at: 0, socket: 1, op: read_unique, line: [0, 0]}
  - {at: 400, socket: 1, op: store, line: [0, 0]}
  - {at: 500, socket: 0, op: read_unique, line: [0, 0]}
  - {at: 540, socket: 1, op: write_back, line: [0, 0]}
expect:
  - {socket: 0, line: [0, 0], state: E}
  - {socket: 1, line: [0, 0], state: I}
""",
    """
name: writeback_crosses_local_snoop_writeback_first
build: 2S
description: The WriteBack reaches the home bridge first and waits there while its REQ link is slow.
steps:
  - {at: 0, socket: 1, op: read_unique, line: [0, 0]}
  - {at: 400, socket: 1, op: store, line: [0, 0]}
  - {at: 500, socket: 1, op: write_back, line: [0, 0]}
  - {at: 520, socket: 0, op: read_unique, line: [0, 0]}
expect:
  - {socket: 0, line: [0, 0], state: E}
""",
    """
name: clean_unique_race_4s
build: 4S
description: Two sockets sharing a line race CleanUnique; the loser gets CompData.
steps:
  - {at: 0, socket: 1, op: read_shared, line: [0, 1]}
  - {at: 0, socket: 2, op: read_shared, line: [0, 1]}
  - {at: 600, socket: 1, op: clean_unique, line: [0, 1]}
  - {at: 600, socket: 2, op: clean_unique, line: [0, 1]}
expect:
  - {socket: 1, line: [0, 1], state: [I, E]}
  - {socket: 2, line: [0, 1], state: [I, E]}
""",
    """
name: snoop_between_forwarded_data_and_comp_4s
build: 4S
description: A third socket's ReadUnique meets socket 2 between its forwarded CompData and the home's Comp.
steps:
  - {at: 0, socket: 1, op: read_unique, line: [0, 2]}
  - {at: 400, socket: 1, op: store, line: [0, 2]}
  - {at: 450, op: stall, from: 0, to: 2, class: rsp, cycles: 300}
  - {at: 450, socket: 2, op: read_unique, line: [0, 2]}
  - {at: 560, socket: 3, op: read_unique, line: [0, 2]}
expect:
  - {socket: 3, line: [0, 2], state: M}
  - {socket: 2, line: [0, 2], state: I}
  - {socket: 1, line: [0, 2], state: I}
""",
    """
name: backinv_races_owner_request
build: 2S
options: {filter_sets: 1, filter_ways: 1}
description: A back-invalidation of line A meets a new request for A from its owner.
steps:
  - {at: 0, socket: 1, op: read_shared, line: [0, 0]}
  - {at: 400, socket: 1, op: read_shared, line: [0, 1]}
  - {at: 420, socket: 1, op: clean_unique, line: [0, 0]}
expect:
  - {socket: 1, line: [0, 0], state: [E, I]}
""",
    """
name: remote_read_of_locally_modified_line
build: 2S
description: The home core modifies a line, socket 1 reads it shared and evicts it, the home core reads it again.
steps:
  - {at: 0, socket: 0, op: read_unique, line: [0, 3]}
  - {at: 200, socket: 0, op: store, line: [0, 3]}
  - {at: 300, socket: 1, op: read_shared, line: [0, 3]}
  - {at: 700, socket: 1, op: evict, line: [0, 3]}
  - {at: 800, socket: 0, op: read_shared, line: [0, 3]}
expect:
  - {socket: 0, line: [0, 3], state: [S, E]}
""",
    """
name: lost_forwarder_counts_as_forwarded_4s
build: 4S
description: >
  Socket 2 holds the line in E and forwards it to socket 1's ReadShared, and is lost while its SnpResp
  waits. The home grants socket 1 by Comp with no home phase, and the home core's read, whose SnpShared
  waited behind the remote phase, completes.
steps:
  - {at: 0, socket: 2, op: read_unique, line: [0, 0]}
  - {at: 400, op: stall, from: 2, to: 0, class: rsp, cycles: 2000}
  - {at: 400, socket: 1, op: read_shared, line: [0, 0]}
  - {at: 530, socket: 0, op: read_shared, line: [0, 0]}
  - {at: 700, op: lose, socket: 2}
expect:
  - {socket: 1, line: [0, 0], state: S}
  - {socket: 0, line: [0, 0], state: S}
""",
    """
name: lost_forwarder_answering_i_is_caught
build: 4S
faults: [lost_forwarder_answers_i]
description: >
  As lost_forwarder_counts_as_forwarded_4s, with the lost forwarder counted as having answered I. The
  home phase then presents a CA-B read for a read that already has the forwarded line.
steps:
  - {at: 0, socket: 2, op: read_unique, line: [0, 0]}
  - {at: 400, op: stall, from: 2, to: 0, class: rsp, cycles: 2000}
  - {at: 400, socket: 1, op: read_shared, line: [0, 0]}
  - {at: 530, socket: 0, op: read_shared, line: [0, 0]}
  - {at: 700, op: lose, socket: 2}
expect:
  - {violation: cab}
""",
    """
name: lost_forwarder_before_its_data_4s
build: 4S
description: >
  Socket 2 is lost with both its forwarded CompData and its SnpResp still waiting. The home's Comp names
  socket 2, so socket 1's read completes with err = 1 and the home core's read completes.
steps:
  - {at: 0, socket: 2, op: read_unique, line: [0, 0]}
  - {at: 400, op: stall, from: 2, to: 0, class: rsp, cycles: 2000}
  - {at: 400, op: stall, from: 2, to: 1, class: dat, cycles: 2000}
  - {at: 400, socket: 1, op: read_shared, line: [0, 0]}
  - {at: 530, socket: 0, op: read_shared, line: [0, 0]}
  - {at: 700, op: lose, socket: 2}
expect:
  - {socket: 1, line: [0, 0], state: I}
  - {socket: 0, line: [0, 0], state: E}
""",
    """
name: exclusive_grant_to_two_sockets_is_caught
build: 4S
faults: [ignore_presence]
description: With the presence check removed the bridge grants E to two sockets.
steps:
  - {at: 0, socket: 1, op: read_unique, line: [0, 0]}
  - {at: 400, socket: 2, op: read_unique, line: [0, 0]}
expect:
  - {violation: single_writer}
""",
]


def play(scenario):
    options = {**TIGHT, **scenario.options}
    system = IdealSystem(scenario.sockets, options.pop("seed", 1), faults=scenario.faults, **options)
    report(f"scenario {scenario.name} ({scenario.build}): {len(scenario.steps)} steps")
    violation = scenarios.run(scenario, system)
    problems = scenarios.check(scenario, system, violation)
    report(f"scenario {scenario.name}: {'; '.join(problems) or 'as expected'}")
    return problems


@pytest.mark.parametrize("text", BUILT_IN, ids=[scenarios.load_text(text).name for text in BUILT_IN])
def test_built_in_scenario(text):
    assert play(scenarios.load_text(text)) == []


def test_case_files():
    paths = sorted(scenarios.CASES_DIR.glob("*.yaml"))
    report(f"{len(paths)} case files in {scenarios.CASES_DIR.name}")
    problems = []
    for path in paths:
        scenario = scenarios.parse(scenarios.yaml.safe_load(path.read_text()), path.name)
        if scenario.executable:
            problems += [f"{path.name}: {problem}" for problem in play(scenario)]
        else:
            report(f"{path.name}: steps in prose, schema checked only")
    assert problems == []
