# Maunder-CCB

Maunder-CCB is a cache-coherence bridge for two- and four-socket servers. For
lines homed on another socket it is the home that your local requesters talk
to, and it carries their requests over a 576-bit flit link to the home
socket's bridge. For lines homed on its own socket it is one caching agent
(CA-B) towards the local home node, standing for every remote socket, and it
keeps a 64K-entry inclusive filter of the local lines that remote sockets hold.

The RTL is Verilog-2005. The testbench is cocotb 2.1 on Verilator against a
Python transaction-level reference model. The specification is
`doc/interface.rst`; the design is described in `doc/architecture.rst`.

## Block diagram

```
             die side (mesh)                                 PHY side
  REQ/SNP/RSP/DAT in  REQ/SNP/RSP/DAT out
          |                  ^
  +-------v------------------+--------+
  | mcb_fabric_port                   |      +--------------+   flit, 1/cycle
  |  skids, range decode, merges      |<---->| mcb_link_tx  |----------------> phy_tx_flit[k]
  +--+-----------+-----------+--------+      |  queues, arb |
     |           |           |               |  packer, CRC |
  +--v--------+ +v---------+ +v------------+ |  replay buf  |
  | mcb_out_  | | mcb_in_  | | mcb_snoop_  | +--------------+
  | tracker   | | proxy    | | engine      |       ^ ack, credits, replay request
  | 128 + CAM | | 128 +    | | 64 entries  | +-----+--------+
  | remote    | | grant    | |             | | mcb_link_rx  |<---------------- phy_rx_flit[k]
  | snoops    | | table    | |             | |  CRC, seq,   |
  +-----------+ +----+-----+ +------+------+ |  unpack, bufs|
                     |              |        +--------------+
                  +--v--------------v--+        one tx/rx pair per link
                  | mcb_filter         |        (1 in 2S, 3 in 4S)
                  | 4096 sets x 16 ways|
                  +--------------------+
  mcb_csr: APB registers, range table, link control, error log, irq
```

## Builds

| Build | Top | Links | Filter | REQ credits per link |
|---|---|---|---|---|
| 2S | `mcb_bridge_2s` | 1 | 4,096 sets x 16 ways, 1 presence bit | 128 |
| 4S | `mcb_bridge_4s` | 3, fully connected | 4,096 sets x 16 ways, 3 presence bits and U | 43, 43, 42 (REQ_CREDIT_SPLIT) |

File lists are `rtl/mcb_2s.f` and `rtl/mcb_4s.f`. Include directories are
`rtl/include` and `rtl/common`.

## Running

| Command | What it does |
|---|---|
| `make lint test elab formal mutants` | The CI checks: Verilator `-Wall` and slang on both builds, slang on the bound checkers with both top-level testbenches, every test in `dv/tests` (one pytest worker per core), Yosys elaboration with no latch, loop, undriven or multiply driven net, the SymbiYosys proofs of the link layer and the outbound tracker, and the mutant rows marked for CI |
| `make model` | The two Murphi models with every configuration (outside CI, 300 s limit per run) |
| `make prove-m27` | The eqy equivalence run behind the waiver of mutant M27 (outside CI) |
| `make synth-unit UNIT=<module>` | Synthesis of one unit with the ASAP7 flow and OpenSTA at the slow corner, before placement |
| `make synth` | The same for the full build top (`SYN_TOP`, default `mcb_bridge_4s`) |
| `make pnr`, `make pnr-unit UNIT=<module>` | Layout of every unit of the 2S build at the layout sizes with the OpenROAD flow (ASAP7), checked for routing, router DRC and timing at both corners, then `make gates` (see Layout). `make pnr-summary` prints the table of the runs already made |
| `make mutants-draw`, `make mutants` | Draw mutant rows, and run the rows marked for CI |
| `make formal` | SymbiYosys proofs at reduced size: the outbound tracker never holds two entries for one line (k-induction, unbounded), and the link layer loses, duplicates and reorders nothing (bounded, 23 steps). In CI, about 2 minutes on 2 cores |
| `make formal-faults`, `make formal-cover` | Planted faults against those proofs (link and tracker), and the depth at which each cover point is reached |
| `make prove-m21`, `make prove-m30` | Yosys equivalence proofs behind mutants M21 and M30 (outside CI) |
| `python3 scripts/gen_csr_header.py` | Write the software register header `sw/mcb_csr.h` from `rtl/include/mcb_csr_map.vh` |

`.ci/run` installs what the checks use and runs them in order, printing the
time each takes. It installs make, g++, perl, coreutils and git with apt-get
when any is missing, and cocotb 2.1.0, pytest, pytest-xdist and PyYAML with
pip. It needs no home directory. Verilator 5.052, slang, Yosys, SymbiYosys and
yices must be on the PATH, and a missing one fails the run. Worker and job counts follow
`nproc`, and every build compiles its generated C++ files one by one over
the cores the run may use. The 2S testbench is built without module inlining
and with VPI access to the testbench top and a few checker signals only, which
halves its C++ and its simulation time (about 14 CPU-minutes to build). CI
time is given under Known issues.

Each testbench (the 2S and 4S top levels, the link pair, each filter configuration
and each common-module configuration)
is built once, by the first pytest worker that needs it, into
`build/sim/<name>`, and every worker runs its tests from that build, each in
its own folder under `build/sim/<name>.runs` with its own results file and log.
A build is keyed on its source list and contents, include folders, parameters
and options, so a changed source rebuilds it. A new top-level test file plugs
in with `test_bridge_2s_<topic> = bridge_2s_cases(__name__, TEST_NAMES)` from
`dv/tests/simbuild.py`. A test that fails on the design today is passed to it
as a known failure, `KnownFailure(reason, pattern)`. The pattern is a regular
expression that names the checker or assertion that ends the case and the point
it names (instance, line, time or edge), and it is searched in the first error
line of the case's `sim.log` and the failure messages of its `results.xml`. The
case is reported as an expected failure only when it ends that way, and it
fails the run when it ends in any other way or passes. A reason without a
pattern is refused. A seeded test lists its known failures per seed, so that
passing seeds run beside them as ordinary cases.

`make mutants` runs the rows marked ci against the test case named in each
row's test column (`file::case`). The rows of one testbench (the 2S top level,
the link pair or the filter) are written into one copy of the tree under
`build/mutants/<testbench>`, each behind a run-time selector. Every touched
module reads the plusarg `+mcb_mutant=<n>` into an integer once, and the
smallest expression in which a row's old and new text differ becomes
`(mcb_mutant_select == n) ? (new) : (old)`. The copy is built once, with
Verilator's default optimization and C++ `-O1`. Each distinct case first runs
with selector 0 and must pass, and each row then runs its case with its own
selector. Rows of other test files, and any row whose text cannot be guarded,
get their own copy, built with Verilator `-O0` and C++ `-O0`. Only a failing
test kills a row, and the testbench's cycle watchdog (a cocotb time-out) counts
as one. A build error, a wall-clock time-out or a failing selector-0 run is an
error, and a row whose old text is not at its named line stops the run before
any build. The rows are deliberate test bugs, kept in `dv/mutants/table.tsv`,
and are never written into the RTL itself.

## Features

Built and tested in this release:

- Die side: four valid/ready channels each way with skid registers, range decode against a 16-entry table, decode-error completion with the error flag, routing of RSP and DAT by opcode, and round-robin output merges that hold their grant while the output waits. A filter-miss answer never replaces an RSP message that the output skid has refused, and a WriteData beat stays offered once the DAT merge has shown it. The beat offered to the tracker's DAT input stays until the tracker takes it, with released WriteData first unless the channel head was refused in the cycle before.
- Outbound tracker: 128 entries with a same-line CAM that compares the line of the next die request in the fabric's REQ skid a cycle ahead, so `trk_req_ready` comes from registers, an 8-slot same-line store that takes a request other than a WriteBack whose line has a live entry or a stored request, so the requests behind it go on, and lets the oldest ready one enter 3 cycles after its line's entry retires (in arrival order within a line and age order over lines), with only a request past the 8 slots holding `die_req_in`, CompData and Comp in either order, forwarded data and Comp in either order with link-down completion of a read whose named forwarder is lost (4S) and completion with `err` at once on a Comp that marks its forwarder lost, no reuse of an entry that forwarded data can still reach, die and link CompAck, one REQ output per link with its own four-entry issue queue and two-entry WriteBack send queue, so a request or WriteBack for a link that is DISABLED, in INIT or without REQ credit waits without holding other links' traffic, at most 32 entries for the requests of a link that is not UP, a forwarding snoop whose forward link is not UP answered without forwarding, WriteBack with its data beat sent as soon as the data arrives once its link is UP or DOWN, Evict, and the 64-entry remote-snoop table per link (answered from the writeback buffer until the WriteBack's data is given away by that answer, by the home's Comp, by a WriteData beat with `dirty` = 0 or by a die SnpRespData for the line, which also marks a WriteBack still in the fabric port's REQ skid, held behind a partly answered request, or sent to the die). A WriteBack whose beat arrives with `dirty` = 0, because the die's snoop answer carried its data first, gets its Comp from the bridge and is not sent on the link, so no die answer waits for REQ progress. That Comp carries `err` = 1 when the WriteBack's link has gone DOWN by the time the Comp leaves the tracker. The `state` field of WriteData is unused, so a die that sends every beat with `dirty` = 1 and `state` = 0 is served as before. Every Comp from a link is taken in the cycle it is offered, and a WriteBack or Evict entry keeps the die's Comp while the die output is full and is held until the die takes it.
- Inbound proxy: 128 entries, each held with its ID until its CompAck and WriteData have been transferred to the die, one active transaction per line, filter allocation in parallel with the home phase in 2S, CleanUnique presented as ReadUnique, stale WriteBack and Evict, a WriteBack that clears its sender's presence only when offered on the die and can answer a local-home snoop until then, a local-home snoop whose I answer keeps the requester of an active read present only until that read's grant is decided, so a WriteBack that crossed a later snoop ends stale, back-invalidation with a CA-B WriteBack for a dirty victim, and the 128-entry grant-acknowledge table. Its CAM arrays are flops, and its free entries and grant indices are free-bit vectors with a rotating pick. Every entry keeps its victim's presence current by clearing the sockets that a leaving local-home snoop of the victim line cleared. In 4S a read's line is looked up in the filter in the cycle the read is accepted, beside its line CAM and entry allocation, and the decision is made on that answer, or on the allocation's answer when the lookup could not run: with no other remote holder the read goes to the local home at once, and otherwise a remote phase snoops the other holders (SnpShared to the lowest one, forwarding, or SnpUnique to all, forwarding when U is set), then sends Q a Comp naming the forwarder (with `err` when the home's link to it is DOWN), CompData(M) with dirty data that reached the home, or runs the home phase. U is written only by a grant's RELEASE, and a local-home snoop waits for an unanswered RELEASE of its line, keeping its place ahead of back-invalidations with the presence that the RELEASE leaves. A WriteBack's sender lookup marks its filter way busy until its presence clear, and the proxy vetoes the victim of an allocation whose set has another request that is active without its first filter answer, activating, or at its input stage, so no victim has an active transaction with filter operations to come. An allocation answered RETRY closes its set to reads, Evicts and WriteBacks until it has a way, the requests held on the set are woken when no refused allocation of it is left, and a woken request passes a later closing, so a refused allocation has a stated bound whatever requests of the set keep arriving.
- Remote-sharer filter: 4,096 sets of 16 ways in four banks of RAM macros with registered, replicated RAM controls, operations of one set taken back to back with the newest set word forwarded to the compare stage on registered selects and one write-buffer entry per set, pseudo-LRU victims among ways that are neither busy nor reserved, snoop lookups that never stall, busy marks per proxy transaction (a read's ALLOC or a WriteBack's marking lookup), a registered victim veto from the proxy that meets each allocation in the compare stage, and a lookup pause that bounds the wait of proxy operations, snoop-engine updates and link-drop sweep steps behind a lookup stream. One-entry input slots (`mcb_slot`, in `mcb_filter_top`) on the proxy and snoop-engine update ports make both readies registers. Every proxy answer (the line's presence and U, and an allocation victim's presence and U) leaves out what a snoop-engine update of that line, already taken by the update slot, clears.
- Snoop engine: 64 entries (8 reserved for back-invalidations and remote phases), the 4-cycle filter-miss answer on a path of its own into the die RSP output, the holds of the specification, gathering and the combined answer, an unpresented WriteBack taken only when no other present socket owes a CompAck for the line, a local-home snoop that clears the presence of every socket that answered I except one with an active read of the line, remote phases that wait for a passed local-home snoop of their line, read presence and U again as they enter the table or retry, snoop only the sockets still present and drop every socket that a later local snoop cleared, back-invalidations that leave out every socket a local snoop cleared after the victim was chosen, wherever they waited, and link-down (a lost socket counts as having answered I, or as having forwarded when a remote phase sent it a forwarding snoop that it had not answered, and local snoops that needed it are answered with the error flag).
- Every hold in the proxy and the snoop engine is released by the event that ends it (a freed line, a retired grant, an answered grant RELEASE, a finished back-invalidation, a local snoop leaving the snoop table, a freed busy mark), with no retry timer. Every entry picker is one common rotating-priority pick (`mcb_rr_pick`, a log-depth search from a held pointer). Proxy wake-ups compare the released line with the waiting entries, so only that line's entries wake.
- Link: 576-bit flits with CRC-32, per-class credits, receive buffers with room for every credit of each class (128 REQ, 64 SNP, 128 RSP, 128 DAT), so REQ and SNP from three links at full rate are never dropped, a snoop delivered only after every RSP message that arrived before it or in its flit has been taken, so it never overtakes an earlier Comp of its link, class arbitration with bounded SNP and RSP wait, slot packing across flits, a 128-flit replay buffer with go-back-N, a waiting receiver that asks again once the replay it asked for must have begun (a flit ahead from R + 2 and a bad CRC from R + 3 after its last request, with the replay loop R measured from the ack round trip), replay timer and limit, link enable, init handshake, peer-reset detection, and credit return for the messages of a malformed flit.
- APB registers (`apb_pready` held low through reset, and undefined bits read as 0): socket ID, range table, link control and status, replay timer and limit, REQ credit split, error log, counters and interrupt. Link messages that no state expects and credit returns above the class size are dropped and logged. The C header `sw/mcb_csr.h` gives software every offset and field; it is generated from the register map include, and a test checks it and the specification's register tables against that include.
- Unit boundaries: no combinational path runs from one unit through a second into a third except those listed under known issues, and a bound checker (`mcb_handshake_sva`, 36 instances in `mcb_bridge`) asserts that every valid between units stays raised with its data until ready.
- Testbenches: the 2S top level, a four-instance 4S top level (fully connected PHY models, the same agents, homes, golden memory, reference model and checkers), the link pair, the filter, the filter with its input slots, the tracker alone with three links, and the common modules. Random stress on fixed seeds runs on both top levels (the five 2S seeds and both 4S seeds run to their end) with lines crowded into two filter sets per home, so back-invalidations run all the time, with flit corruption on every link and random die backpressure (`test_bridge_2s_random.py`, `test_bridge_4s_random.py`), and link-loss cases cover a lost requester with transactions in the home's proxy and a back-invalidation whose victim a lost socket holds, on 2S and 4S. The local-home model follows every CA-B ID from its request until its CompAck, Comp and WriteData have been transferred, and fails a case whose request reuses an ID still in use or whose CompAck names no outstanding grant.
- Formal: the outbound tracker never holds two entries for one line (unbounded, 4 entries, 2 same-line store slots, 3 links), and the link layer loses, duplicates and reorders nothing through corruption and replay (bounded, 23 steps, 3-bit sequence numbers, 4-flit replay buffer). The assumptions and the CRC abstraction are listed under Formal proofs in `doc/architecture.rst`.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Link transmit, handshake to PHY flit, idle | 3 (of the 6-cycle REQ budget) | 3 cycles, every class | `make test` (`test_link_pair.py::test_latency`) |
| Link receive, PHY flit to class output, idle | 3 (of the 6-cycle CompData budget) | 3 cycles, every class | `make test` (`test_link_pair.py::test_latency`) |
| SNP and RSP wait with REQ and DAT at full rate from both sides, link pair | 16 cycles | 5 cycles at most | `make test` (`test_link_pair.py::test_full_rate`) |
| SNP and RSP wait at full rate, 2S top level, L = 16 | 16 cycles | CompAck 2, SNP 1, SnpResp 2 cycles at most | `make test` (`test_bridge_2s_fullrate.py::test_full_rate`) |
| Filter-miss answer at full rate, 2S top level | 4 cycles | 4 cycles at worst, 733 misses into sets under allocation | `make test` (`test_bridge_2s_fullrate.py::test_full_rate`) |
| Filter-miss answer into a set under read-modify-write, idle | 4 cycles | 4 cycles, 96 misses | `make test` (`test_bridge_2s_fullrate.py::test_snoop_miss_during_update`) |
| DAT lines per flit, lines alone | 0.8 ceiling | 0.800 | `make test` (`test_link_pair.py::test_full_rate`) |
| Replay, each corrupted copy of a flit to its next copy, L = 100, link pair | L + 12 = 112 | 112 cycles at worst over 30 replays (corrupted replayed copies included), 109 over the 23 single corrupted flits | `make test` (`test_link_pair.py::test_corruption`) |
| Replay at the 2S top level, one flit in 10,000 corrupted each way, L = 100 | L + 12 = 112 on every replay | 109 cycles on every replay (7 replays, 10,195 die requests) | `make test` (`test_bridge_2s_replay.py::test_replay_mixed`) |
| Corrupted replayed copies at the 2S top level, sequential reads, L = 100 | L + 12 = 112 per copy | 109 and 111 cycles with one and with two corrupted replayed copies, no timer replay | `make test` (`test_bridge_2s_replay.py::test_replay_copy_corrupted`, `test_bridge_2s_replay_repeat.py`) |
| Replay loop of one corrupted flit, L = 100, link pair | L + 9 = 109 | 109 cycles | `make test` (`test_link_pair.py::test_replay_compound`) |
| Replay after two corrupted replayed copies, two corrupted originals, or corrupted copies around a toggle, L = 100, link pair | L + 12 = 112 | 112 cycles at worst over 8 copies, 2 replays for the replayed copies and around the toggle, 1 for the originals | `make test` (`test_link_pair.py::test_replay_compound`) |
| Replay after two corrupted idle flits on a quiet link and a corrupted first flit of the next burst, or two corrupted originals with the first request flit lost, L = 100, link pair | L + 12 = 112 | 109 and 110 cycles, 1 replay each, no timer replay | `make test` (`test_link_pair.py::test_replay_quiet_wait`, `test_replay_request_single_carrier`) |
| Replay with a second corrupted flit anywhere in the 2L + 20 cycles after the first, either direction, on a quiet link into a burst, in steady traffic and at a burst end, L = 100, link pair | L + 12 = 112 per copy, no timer replay | every point of the six sweeps within the bound, no timer replay | `make test` (`test_link_pair_faults.py`, six sweep cases) |
| Replay with three corrupted flits, and the cases of a flit sent before a replay, a short wait and a replayed first round trip, L = 100, link pair | L + 12 = 112 per copy, no timer replay | within the bound at every point but one of 35 in `test_three_recovered`, which takes 113 cycles (see known issues) | `make test` (`test_link_pair_faults.py`) |
| Sequential remote reads under that corruption, L = 100, 40-cycle home | 0.68 lines a cycle | 0.7525 (8 replays in a 30,000-cycle window) | `make test` (`test_bridge_2s_replay.py::test_replay_seq_read`) |
| Filter proxy operations to different sets | 1 a cycle | 64 in 64 cycles | `make test` (`test_filter.py::test_throughput_with_frees`) |
| Filter proxy operations to one set, no lookup | 1 every other cycle | 360 in 360 cycles | `make test` (`test_filter.py::test_same_set_back_to_back`) |
| REQ accepted to its slot at the PHY, idle link, 2S | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| CompData flit to die DAT valid | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home side, remote REQ flit to die REQ valid, 2S | 6 cycles | 6 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home CompData to its flit at the PHY | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Filter-miss local snoop to die RSP valid, idle | 4 cycles | 4 | `make test` (`test_bridge_2s.py::test_local_snoop_miss`) |
| Sequential remote reads, L = 100, 40-cycle home, 10,000-cycle window | 0.72 lines a cycle | 0.776 | `make test` (`test_bridge_2s.py::test_seq_read_throughput`) |
| Die request in a crowded filter set, 4 CleanUniques crossing back-invalidations of their line, local home granting them in 50 cycles and the stream in 20, L = 2 | 5 (L + H + 48) + 640 = 1,140 cycles for the CleanUniques | 208 cycles at worst (123, 142, 191, 208; 497 on the version before), 295 over all 2,620 die requests of the stream | `make test` (`test_bridge_2s_crowded_wait.py::test_crowded_clean_unique`) |
| Longest die request of a stream into one crowded filter set, L = 2, local home answering in 20 cycles and granting the crossing CleanUniques or ReadUniques in 50 | 5 (L + H + 48) + 640 = 1,140 cycles | 276 cycles at worst over the mixed stream (265, 276, 252 on seeds 3, 4, 5; 730 before) and 317 over the WriteBack stream (273, 309, 317 on seeds 11, 12, 13; 674 before) | `make test` (`test_bridge_2s_crowded_sets.py::test_crowded_stream_waits`, `test_bridge_2s_crowded_writebacks.py`) |
| Two crowded sets, one under the mixed stream and one filled by single requests, L = 2, H = 20 | 1,140 cycles, and 780 for a read of the second set | 172, 195, 203 cycles in the first set and 109, 93, 96 in the second (seeds 5, 6, 7) | `make test` (`test_bridge_2s_crowded_sets.py::test_two_crowded_sets`) |
| Die request with a request open on each of 128 lines of one filter set, L = 16, H = 40, 8,000 cycles | 5 (L + H + 48) + 640 = 1,160 cycles | 1,041, 1,081 and 960 cycles on seeds 1, 2 and 3 (about 1,900 requests each) | `make test` (`test_bridge_2s_crowded_load.py`) |
| Longest die request under saturating traffic from both sockets, L = 16, 200-cycle home | 5 (L + H + 48) + 640 = 1,960 cycles | 1,076 cycles (CleanUnique) | `make test` (`test_bridge_2s_fairness.py::test_fairness_saturated`) |
| Local-home snoop held by a back-invalidation, SnpBackInv answer at the PHY to die answer | 13 cycles | 13 | `make test` (`test_bridge_2s_release.py::test_hold_release`) |
| WriteBack stream from one socket, L = 100, local home taking every WriteData beat in the cycle it is offered and offering its Comp 40 cycles after the WriteData transfer | none stated | 0.2527 lines a cycle, limited at the home, where the proxy presents WriteBacks about 4 cycles apart | `make test` (`test_bridge_2s_writeback_stream.py`) |
| WriteBacks sent by the tracker alone, data beat every cycle, link always ready | none stated | 96 in 96 cycles | `make test` (`test_tracker_fwd.py::test_writeback_rate`) |
| Reads from one socket whose cache evicts its oldest line once it holds 8, L = 100, 40-cycle home | none stated | 0.427 lines a cycle | `make test` (`test_bridge_2s_streaming.py::test_stream_reads_evicting`) |
| Reads into four full filter sets (one per bank), each back-invalidating one line, L = 100 | none stated | 0.226 lines a cycle | `make test` (`test_bridge_2s_streaming.py::test_stream_into_full_filter`) |
| Home side, remote REQ flit to die REQ valid, 4S, all 12 socket pairs | 8 cycles | 9 (missed, 12 before the lookup at accept) | `make test` (`test_bridge_4s.py::test_idle_latency`) |
| Sequential reads from one socket to one home, 4S, default credit split (43), L = 100, 40-cycle home | none stated for 4S | 0.249 lines a cycle | `make test` (`test_bridge_4s.py::test_seq_read_per_home`) |

Synthesis before placement, slow corner, ideal 2.5 ns clock, `make synth-unit UNIT=<module>` on the 2S parameters:

| Unit | Cells | RAM macros | Worst setup slack |
|---|---|---|---|
| `mcb_rr_pick`, 128 entries (`MCB_TOP_PARAMS="N 128"`) | 1,318 (3,036 before the log-depth search) | 0 | +911.8 ps (+621.6 ps before) |
| `mcb_out_tracker`, with the same-line store and the given-beat completion | 156,983 (130,398 on an earlier version) | 8 x fakeram7_128x64 | +618.5 ps (hold +16.9 ps, recovery -5,292.6 ps and removal +3,744.1 ps before placement) |
| `mcb_snoop_engine`, previous version | 102,117 | 19 x fakeram7_64x28 | +146.6 ps |
| `mcb_csr` | 10,517 | 0 | +896.1 ps (hold +35.3 ps, recovery -3,304.8 ps and removal +2,731.2 ps before placement, with its 1,750 flops on one unbuffered reset net) |
| `mcb_fabric_port`, without the given-WriteBack register and with the next request's WriteBack flag | 24,652 (29,167 before) | 0 | +526.3 ps (hold +55.4 ps) |
| `mcb_link_tx`, with snoops held behind earlier RSP messages | 49,836 (57,395 on an earlier version) | 9 x fakeram7_128x64 | +1034.1 ps (hold +67.7 ps) |
| `mcb_link_rx`, with snoops held behind earlier RSP messages | 83,824 (79,129 before that order, 60,788 with four-entry REQ and SNP queues) | 84 x fakeram7_64x28 | +586.4 ps (hold +52.4 ps, recovery +1,144.3 ps and removal +455.7 ps before placement) |
| `mcb_filter`, 4,096 sets | 90,792 | 256 x fakeram7_256x34 | +867.5 ps |
| `mcb_filter`, 256 sets (`MCB_TOP_PARAMS="SETS 256"`) | 76,784 | 88 x fakeram7_64x28 | +948.4 ps |
| `mcb_filter_top` (filter with its input slots), 256 sets, before the victim-presence mask | 80,088 | 88 x fakeram7_64x28 | +956.6 ps (hold +47.7 ps) |
| `mcb_filter_top`, 256 sets, with the waiting update applied to every proxy answer in the compare stage | 77,934 | 88 x fakeram7_64x28 | +961.9 ps (hold +47.7 ps) |
| `mcb_filter_top`, 256 sets, with the compare-stage forwarding | 88,792 | 88 x fakeram7_64x28 | +951.3 ps (hold +47.7 ps), register to register +1,417.0 ps, compare stage to the answer +1,333.4 ps |
| `mcb_out_tracker_wait`, the same-line store with the 128-entry line compare | 15,741 | 0 | +1110.8 ps (hold +35.3 ps) |
| `mcb_snoop_engine_table`, with the clears of leaving snoops applied to back-invalidations | 58,336 (58,392 before) | 0 | +1098.7 ps (+1079.6 ps before) |
| `mcb_snoop_engine_table`, 4S (`MCB_TOP_PARAMS="NUM_LINKS 3"`), with a lost forwarder counted as having forwarded | 71,064 | 0 | +1171.5 ps (hold +37.1 ps) |
| `mcb_in_proxy_fields`, with the victim presence kept current | 61,321 (54,263 before) | 0 | +1559.3 ps (+1661.6 ps before) |
| `mcb_fifo`, 548 bits, 4 deep (the proxy's CompData queue, `MCB_TOP_PARAMS="WIDTH 548 DEPTH 4"`) | 8,466 (11,338 with the shifted store) | 0 | +1700.8 ps (+1651.0 ps before) |

In the `mcb_filter_top` netlist `flt_req_ready` arrives 260.7 ps after the clock from the update slot's full flag, so the proxy's request pick no longer waits on the snoop engine's retry pick. The worst paths of the 4,096-set filter run from the RAM row select to `flt_lk_presence` (+867.5 ps), from `se_up_addr` to `flt_req_ready` (+871.8 ps) and from the RAM row select to `flt_lk_hit` (+894.1 ps). The tracker's worst path runs from `trk_dat_in_txnid` through the WriteData match to the WriteBack send queue (21 stages, +618.5 ps on this version). The snoop engine's figure is for the version before this one, and its worst path ends at the 19 enables of a line-buffer RAM column, driven unbuffered from `lrx_dat_hdr` (1.17 ns of the path is that fan-out, which placement buffers). The snoop engine as changed in this version, timed with the filter's answer arriving 1.1 ns after the clock, has +656.5 ps, and the fabric port +759.9 ps. The `mcb_filter` rows were measured on earlier versions and not run again. The newest `mcb_filter_top` row was synthesized with one presence bit, so its netlist has no U path, and its three worst paths are the lookup's (from `lk_set_s2` to `flt_lk_presence` and `flt_lk_hit`) and the proxy address into the write buffer, none of them through the compare of the waiting update. In the `mcb_fabric_port` netlist `trk_dat_in_txnid` arrives 574.5 ps after the clock. Every row but `mcb_csr`, `mcb_link_rx` and the newest `mcb_filter_top` row was timed with a minimum output delay of 50 ps, before it was set to 0, and without recovery and removal. The proxy alone was not synthesized as a unit on this version, and its figures come from the top below. `make synth` prints cells and area, RAM macros by type, setup, register-to-register and hold slack, recovery and removal slack (marked as before placement, where the reset is unbuffered, so only indicative), the worst three paths, the largest cell types and the cells per submodule (exact for kept modules, and estimated for logic flattened into its parent by charging it to the register it feeds). `make synth-time` times an existing netlist again.

A whole top is synthesized with its units kept as modules of their own (every module above about 1,000 NAND2 equivalents, 135 in the 2S top), so ABC maps each of them in its own run. The netlist is then timed as one design, including the paths between units. Slow corner, ideal 2.5 ns clock, `make synth` (4S) and `make synth SYN_TOP=mcb_bridge_2s` (2S, not run again on this version):

| Top | Cells | Area | RAM macros | Register-to-register WNS | Setup WNS and TNS, all endpoints | Hold WNS |
|---|---|---|---|---|---|---|
| 2S, an earlier version | 963,031 (102,824 registers and macros) | 237,904 um2 | 256 x fakeram7_256x34, 103 x fakeram7_64x28, 33 x fakeram7_128x64 | -79.3 ps | -81,485.3 ps, -87,930.5 ps over 265 endpoints | +54.9 ps |
| 2S, the version before that | 956,165 (102,427 registers and macros) | 237,016 um2 | as above | -68.4 ps | -79,241.5 ps, -82,062.3 ps over 169 endpoints | +54.9 ps |
| 4S, this version | 1,451,840 (175,475 registers and macros) | 342,142 um2 | 371 x fakeram7_128x64, 271 x fakeram7_64x28 | +45.1 ps | +45.1 ps, 0 over 0 endpoints | +54.9 ps |
| 4S, the version before the `apb_pready` flop and the pick change | 1,451,214 (175,474 registers and macros) | 342,190 um2 | 371 x fakeram7_128x64, 271 x fakeram7_64x28 | -133.9 ps | -112,860.9 ps, -141,579.0 ps over 446 endpoints | +54.9 ps |

The 4S run of this version meets 400 MHz at every endpoint before placement (`make synth`, Yosys 7,454 s and OpenSTA 302 s on a machine shared with layouts and CI). Its worst paths run from the fabric port's error unit (`u_fabric.u_die_in/u_error/early_release_q[0]`) into the tracker's remote-snoop credit counters (`u_tracker/u_rsnp/credit_pend_q`, +45.1 ps, 47 stages). In the run before, and in both 2S runs, the worst setup path was the synchronized reset to `apb_pready` (-112,860.9 ps in 4S), because `apb_pready` was the reset net itself, which drives every clear pin unbuffered before placement. It now comes from its own flop, an inverted copy of the synchronizer's last stage, so the reset net feeds clear pins only and is timed by recovery and removal, which stay indicative before placement. The register-to-register paths that missed in the run before (-133.9 ps from the filter's write-buffer compare through the snoop engine's filter-miss answer and the fabric port's RSP merge into the proxy's CompAck pick, -98.2 ps and -36.2 ps from the snoop engine's answer stage into the proxy's WriteData and held picks) ended in the search of a rotating pick, which no longer depends on the pick's take. The 2S top was not synthesized again on this version.

| Version | Slack | Stages | Start | End |
|---|---|---|---|---|
| this | -79.3 ps | 46 | `u_bridge.u_fabric.u_die_in/u_error/early_release_q[1]` | `u_bridge.u_tracker/u_rsnp/u_state/u_lb_pick/pick_index[3]` |
| this | -79.0 ps | 46 | `u_bridge.u_fabric.u_die_in/u_error/early_release_q[1]` | `u_bridge.u_tracker/u_rsnp/u_state/u_lb_pick/pick_index[1]` |
| before | -68.4 ps | 51 | `u_bridge.u_proxy/u_accept/s1_line_q[29]` | `u_bridge.u_proxy/u_state/ent_victim_sent_q[4]` |
| before | -68.0 ps | 51 | `u_bridge.u_proxy/u_accept/s1_line_q[29]` | `u_bridge.u_proxy/u_state/ent_victim_sent_q[20]` |

The path of this version runs from the fabric port's error unit through its die input (0.65 ns) into the tracker, through the WriteBack unit (1.97 ns) to the rotating line-buffer pick of the remote-snoop table, the family of the tracker's worst unit path from `trk_dat_in_txnid`. The path of the version before runs from the proxy's activation line through the grant table's line compare (`grant_hold`, 0.90 ns) and the activation decision into the request pick of the issue stage (2.21 ns) and the entry flags. The proxy changes of this version touch the second path only by one more term of the activation decision, and the two runs map the same units differently, so the difference between their worst paths is not attributed to that change. The earlier run of an older version missed by 91.6 ps on a path from the snoop engine's retry pick through `flt_req_ready` into the proxy's request pick, which the filter's input slots have since cut.

Cells of the 2S top by unit on this version: proxy 375,100, tracker 168,938, link 150,008, snoop engine 115,997, filter 106,785, fabric port 28,805, APB registers 13,739, routes 3,652. The largest parts of the proxy are its issue stage (78,865), state (61,676), fields (61,241) and activation stage (44,146, 36,214 before the closed filter set). Yosys took 43 min and OpenSTA 2 min on a machine loaded with other jobs (33 min and 3 min for the version before). The 4S run was stopped unfinished on an earlier version after 36 min (25 CPU-minutes of Yosys at 6.8 GB), in ABC mapping with 28 of its about 160 modules mapped, and was not run again.

Protocol models, `make model` (rumur, two threads, 300 s limit per run). Both models now release every hold by the event that ends it, as the RTL does, so a missed wake-up shows as a deadlock, and a copy of each with one wake-up removed was reported as a deadlock. `protocol_3s_backinv` was cut so that its third socket only reads line 1 shared (its header says what that leaves out). This run was made with the machine loaded by other jobs (load average 24 to 31):

| Run | States | Result within 300 s | With a longer limit |
|---|---|---|---|
| protocol_2s_shared | 2,966,184 | pass, 246 s | |
| protocol_2s_split | 3,280,000 when stopped | undecided | pass, 4,966,280 states in 453 s |
| protocol_3s | 441,176 | pass, 50 s | |
| protocol_3s_backinv | 1,184,760 | pass, 173 s | |
| pipeline_1r | 1,260,000 when stopped | undecided | pass, 3,157,424 states in 830 s |
| pipeline_2r | 1,470,000 when stopped | undecided | pass, 3,606,602 states in 892 s |

What each model leaves out is stated at the top of its file in `dv/protocol`, and the findings are in `doc/design_review.rst`.

Formal proofs, `make formal` (SymbiYosys, two jobs):

| Proof | Size | Engine | Result | Time |
|---|---|---|---|---|
| Outbound tracker: never two entries for one line | 4 entries, 2 same-line store slots, 3 links, 4 remote-snoop entries per link, 42-bit lines | k-induction, bitwuzla | proved, unbounded | 12 s |
| Link layer: nothing lost, duplicated or reordered | 3-bit sequence numbers, 4-flit replay buffer, 3 credits per class | bounded, yices | passes to depth 23 (steps 0 to 22) | 70 s |

The link proof reaches a replayed delivery at step 20, a second replay request from the waiting receiver at step 18, but no sequence wrap within its depth (`make formal-cover` reaches one wrap at step 30 and two at step 50). k-induction does not close on it, because the invariants that tie the replay buffer, the transmit queues and the unpacker to the scoreboard are not written. `make formal-faults` has 16 planted faults (8 link, 8 tracker, among them the tracker's limit of entries for a link that is not UP and a store release of a line that is still live). All 16 are caught on this version.

## Layout

`make pnr` lays out the 2S build with the stock OpenROAD flow scripts on the
ASAP7 PDK, from the same `syn/config.mk` and `syn/constraint.sdc` as `make
synth`. Every unit is laid out alone, because the whole 2S top is far larger
than a block that the flow can route here (963,031 cells at full size). The
units are the modules that `mcb_bridge` instantiates, each as a block of its
own with the 2.5 ns clock, the port delays and both corners of the SDC. The
link is laid out as its transmitter and its receiver, which are everything it
contains.

The layout build is the 2S bridge at reduced sizes, given once as
`MCB_PNR_PARAMS` in `syn/config.mk`. The filter keeps its 4,096 entries.

| Parameter | Full size | Layout size |
|---|---|---|
| FILTER_SETS x FILTER_WAYS | 4,096 x 16 | 256 x 16 |
| TRACKER_ENTRIES, RSNP_ENTRIES | 128, 64 | 16, 8 |
| PROXY_ENTRIES, GRANT_ENTRIES | 128, 128 | 16, 16 |
| SNOOP_ENTRIES, SNOOP_RESERVED | 64, 8 | 16, 4 |
| REQ_CREDITS_MAX, SNP_CREDITS, RSP_CREDITS, DAT_CREDITS | 128, 64, 128, 128 | 16, 8, 16, 16 |
| RSP_DEPTH, DAT_DEPTH | 128, 128 | 16, 16 |
| SEQ_W | 8 | 8 |

A unit gets exactly the parameters that `mcb_bridge_2s` at these sizes gives
it. `syn/pnr_check.py params` elaborates the top with slang, finds the
instances of the unit and passes their parameters to the flow, so the layouts
follow the parameter connections in `rtl/mcb_bridge.v`. A module with several
instances can be a unit only if they all have the same parameters, and one
layout then stands for them all. Each unit runs in its own work folder,
`$(BUILD)/pnr/<module>`, through the final report (`6_report`). The units
are listed in `MCB_PNR_UNITS`. `PNR_CORES` sets the threads of each run
(default `nproc`) and `PNR_WRAP` a command put before each run, such as a
job-slot wrapper. `make -j3 pnr` lays out three units at once.

Flow settings of the layout build (`MCB_PNR=1`):

| Setting | Value | Reason |
|---|---|---|
| CORE_UTILIZATION, PLACE_DENSITY_LB_ADDON | 40 %, 0.20 | routing room for the wide buses |
| DIE_AREA | 20 x 20 um for `mcb_reset_sync`, 70 x 70 um for the two route units | two flops fill no row, and the route units are mostly wiring between about 4,000 pins |
| PLACE_PINS_ARGS | pins one track apart | the wide buses of most units do not fit the die edge at two tracks |
| TNS_END_PERCENT, SETUP_SLACK_MARGIN, HOLD_SLACK_MARGIN | 100, 0, 20 ps | every violating endpoint is repaired, with hold margin left for routing |
| Hold repair budget (`syn/pnr_repair.tcl`) | 100 % of the instances | every flopped input bit needs hold buffers, because the 50 ps minimum input delay lies below the clock tree's insertion delay |

A unit passes only if all of these hold on the routed design:

- The global router reports no overflow and every signal net has a wire.
- The detailed router reports no DRC violation.
- Setup, hold, recovery and removal slack are all at least 0 at the slow (WC)
  and the fast (BC) corner, on the extracted parasitics of the final report.
  Recovery and removal are real checks here, because the clock tree and the
  reset are buffered.
- `check_setup` finds no unclocked register, unconstrained endpoint or loop.
- Every metric and report that these checks read exists and parses. A check
  that cannot run fails the unit.

The figures come from the flow's own metrics (`5_2_route.json`,
`6_report.json`, the congestion report in `5_1_grt.log`) and from
`syn/pnr_report.tcl`, which the flow runs at the end of its final report and
which writes the worst path of every check at each corner and the net counts
to `6_signoff.txt`. `make pnr` lays out every unit even when one fails,
prints one table (unit, cells, macros, area, setup and hold at each corner,
the worst recovery or removal slack, DRC violations, unrouted nets, runtime)
and fails if any unit missed. It then runs `make gates` from
`syn/gates.mk`, the gate-level test of the synthesized 2S netlist at the
layout sizes, and fails if that fails or is missing.

Results of `make pnr-unit UNIT=<module>`, slack in ps:

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | Recovery, removal | DRC | Unrouted | Runtime | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `mcb_reset_sync` | 14 | 0 | 5.0 | +1,797.5 | +74.5 | +1,904.3 | +34.1 | +28.8 | 0 | 0 | 318 s | pass |
| `mcb_bridge_events` | 472 | 0 | 24.1 | +1,384.3 | +36.2 * | +1,447.1 | +38.9 * | +41.0 | 0 | 0 | 328 s | pass |
| `mcb_bridge_rx_route` | 6,586 | 0 | 549.0 | +766.9 | +31.9 * | +1,142.7 | +32.8 * | +31.9 | 0 | 0 | 1,897 s | pass |
| `mcb_bridge_tx_route` | 3,213 | 0 | 312.8 | +826.5 | +32.0 * | +1,146.7 | +31.6 * | +31.6 | 0 | 0 | 1,589 s | pass |
| `mcb_csr` | 18,717 | 0 | 2,144.0 | +273.6 | +69.5 * | +892.1 | +35.6 * | +45.3 | 0 | 0 | 8,165 s | pass |

The hold figures marked * are the worst of hold and removal, because these
runs were made before the report separated the two checks. In the two route
units that worst path runs from `rst_n` to a reset pin. The worst setup path
of each of the route units and `mcb_bridge_events` runs from an input port to
an output port (in the receive route from `lrx_dat_hdr` to `se_lrx_dat_data`,
in the transmit route from `trk_ltx_dat_link` to `ltx_dat_data`), and that of
`mcb_csr` from `apb_paddr` to `apb_prdata`. The `mcb_csr` and
`mcb_reset_sync` runs were made on the version before `apb_pready` got its own
flop in the reset synchronizer. The runtimes were measured on a machine shared
with other jobs.

The other units did not finish a layout on this version. Every one of them
needs tens of thousands of hold buffers at the clock tree step, because each
flopped input bit must be delayed past the clock tree's insertion delay
against the 50 ps minimum input delay (`cts__design__instance__count__hold_buffer`
in `4_1_cts.json`):

| Unit | Instances after the clock tree | Hold buffers | Setup and hold WS after the clock tree | How far it got |
|---|---|---|---|---|
| `mcb_fabric_port` | 47,689 | 17,145 | +137.3 ps, +20.0 ps | its first detailed route was killed when the machine ran out of memory, and the second was still in its first pass (10,791 violations at 20 %) when this version was committed |
| `mcb_snoop_engine` | 52,487 | 19,362 | +422.6 ps, +20.0 ps | its first detailed route was killed when the machine ran out of memory, and the second run was stopped at global route to make room for other jobs |
| `mcb_link_rx` | 71,514 | 23,377 | +682.1 ps, +20.0 ps | stopped at global route to make room for other jobs |
| `mcb_link_tx` | 93,168 | 39,255 | +24.1 ps, +20.0 ps | stopped at global route to make room for other jobs |
| `mcb_out_tracker` | | 29,026 | | failed: detailed placement could not place its hold buffers at 40 % core utilization (DPL-0036) |

The stage figures are the flow's worst over both corners, not the sign-off
check. `mcb_filter_top` and `mcb_in_proxy` were not laid out. Synthesized at
the layout parameters (`make synth-unit`, before placement), `mcb_filter_top`
has 93,622 cells, `mcb_in_proxy` 63,324 and `mcb_link_tx` 55,097, all above
the 40,000 cells that one block should hold. They are still listed whole in
`MCB_PNR_UNITS`, because their sub-units are not settled in this version, so
`make pnr` fails on them. `make pnr` as a whole was not run, and none of the
layouts above was run again after the last change to the RTL, the flow
settings or the checker.

`make gates` synthesizes `mcb_bridge_2s` at the layout sizes with the flow
and config of `make synth` and simulates the netlist in Icarus with the ASAP7
cell models and the RAM macro models. The first run starts every register at
X, holds `rst_n` low for 8 cycles and checks that every valid and ready
output, `apb_pready`, `apb_pslverr`, `irq` and `phy_tx_valid` is 0 or 1 in
each of the 1,000 cycles after the internal reset ends. The second run joins
two netlist instances by their PHY ports and runs the top-level case
`test_writeback` against the reference model. The bound checkers are left
out of that run, because they bind into RTL modules that the netlist no
longer has. Measured with `make gates` on a loaded machine:

| Step | Result | Time |
|---|---|---|
| Netlist of `mcb_bridge_2s` at the layout sizes | 386,823 cells | 1,348 s |
| Start from X | the 12 control outputs known in every cycle, 684 of 1,292 data output bits still X | 61 s build, 197 s run |
| `test_writeback` on two netlist instances | pass, 807 clock edges, every model check clean | 134 s build, 315 s run |

A copy of the netlist with `die_dat_out_data[5]` inverted fails
`test_writeback` at edge 215, and one with `irq` forced to X fails the start
from X.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason. Failing tests run in CI as expected failures that must end in the failure recorded with them. This version is not a release: its 2S top missed 400 MHz by 79.3 ps before placement on the version before, one link-pair fault point takes L + 13 against the replay bound of L + 12, coverage is not built, and `make pnr` has not passed (see Layout).

Failing tests:

- `test_bridge_2s_victims.py::test_crowded_set_steady_reads`: one socket keeps requests open on 64 lines of one filter set with every die ready input high (L = 16, H = 40). Socket 1's ReadUnique of line 0x4d2b3, accepted at edge 191 in the opening burst, when every line's first request needs an allocation at once, is still open at the 1,160-cycle die request bound, which the case applies to every request. At the home its allocation waited from edge 208 to edge 1,054 for its first filter answer and was answered RETRY eight times before it was given a victim at edge 1,308 (a probe of the proxy in a copy of the case), so the request falls under the specification's exception for a refused allocation. Run with the watchdog raised (a copy of the case, not a CI run), the same stimulus closes 995 die requests in its 6,000 edges (547 on the version before), the longest after 1,223 cycles (1,345 before).
- `test_bridge_4s_lost_forwarder.py::test_reset_time_sweep`, point +50: socket 2 is reset 50 edges after socket 1's read, and its forwarded CompData reaches socket 1 but is taken after the home's Comp with `err` = 1, so the read completes with `err` = 1 and the forwarded line is dropped. This is the race of the `err` Comp listed below, and the other 15 points of the sweep pass.
- `test_bridge_2s_crowded_load.py::test_crowded_set_open_lines`, seed 2: one socket keeps a request open on each of 128 lines of one filter set of the home for 8,000 cycles with every die ready input high (L = 16, H = 40, the die answering each snoop 10 cycles after it arrives). Every die request ends within the 1,160-cycle bound on seeds 1, 2 and 3 (longest 1,041, 1,081 and 960 cycles over about 1,900 requests each), and seeds 1 and 3 pass. On seed 2 one SnpBackInv answer of the requester's die is transferred 23 edges after the snoop arrived, beyond the 20 the case allows. The die hands every answer over 10 edges after arrival, so the other 13 were spent in its `die_dat_in` or `die_rsp_in` queue or at the bridge's ready, which was not traced. On the version before, seed 1 failed the same way (22 edges) and seed 2 passed.
- `test_link_pair_faults.py::test_three_recovered`, one point of 35 (burst into quiet, F, its first replayed copy and a B to A flit 165 cycles after F): the first replayed copy of F arrives corrupted R edges after the request, where a bad CRC may still be a flit sent before the replay, so the receiver asks only at R + 3, and with the first flit of that request lost the next copy comes 113 cycles (L + 13) after the corrupted one at L = 100, against L + 12. The point passed before the receiver stopped asking on flits that can precede the replay, and the specification lists this case under its L + 15 exception.
- `test_bridge_4s.py::test_idle_latency`: the 4S home side takes 9 edges from the remote REQ flit to die REQ valid on all 12 socket pairs, against 8. The read's filter lookup is loaded into the proxy's filter request register at accept, and the filter registers its answer 2 edges after the handshake, after which the proxy's request register and the fabric output skid each add an edge. Reaching 8 needs a filter answer one edge sooner or a lookup started from the link receiver's REQ output, and the second would run from the link through the proxy into the filter in one cycle.
- `test_bridge_4s_protocol.py::test_model_backinv_after_snoop_of_writeback`: with every other way of V's set busy, socket 2's CompAck for V held and the local home's SnpUnique of V waiting, no SnpBackInv of V is sent, and the read that should choose V reaches the local home only after the fills end and the local snoop is answered. Why V is not eligible while the snoop is pending is not yet found.

Targets and checks not met or not measured:

- Recovery and removal of the synchronized reset are timed only before placement, where the reset is one unbuffered net to every flop, so the figures are only indicative (`mcb_csr`: recovery -3,304.8 ps). The synchronized reset of a full top was not timed on this version. `make pnr` checks recovery and removal of each placed unit, but only the units in the Layout table have finished.

- Of this version's changes the fabric port, both link units, the filter with its slots (256 sets) and the tracker's same-line store, and the tracker as a whole, were synthesized as units (see the unit table). The proxy's remote-phase socket drop (a line compare of every entry against a leaving local snoop), its victim veto and closed-set flags, the RELEASE flag in its snoop lookup CAM and the grant-decided term of its snoop-table home mask, and the snoop engine's per-socket presence spare have neither cell counts nor slack.
- 400 MHz on the 2S top: missed by 79.3 ps register to register before placement (`make synth SYN_TOP=mcb_bridge_2s`, see Measured results), on a path from the fabric port's error unit into the tracker's remote-snoop line-buffer pick, and by 68.4 ps on the version before this one, on a path from the proxy's activation stage through the grant table into its request pick. Neither path has been cut yet. The 2S top was not synthesized again on this version, whose 4S top meets 400 MHz before placement. The whole of `make pnr` was not run, and it fails on the units listed in the Layout part.
- `make pnr` fails. Five units pass their layout (`mcb_reset_sync`, `mcb_bridge_events`, both route units and `mcb_csr`), the gate-level check passes step by step, and the other units did not finish (see Layout). `mcb_out_tracker` fails at detailed placement after 29,026 hold buffers, `mcb_fabric_port`, `mcb_snoop_engine`, `mcb_link_rx` and `mcb_link_tx` met setup and hold after the clock tree step but were not routed to the end, and `mcb_filter_top` (93,622 cells) and `mcb_in_proxy` (63,324 cells) are above 40,000 cells at the layout sizes and have no sub-unit split yet. Each unit needs 17,000 to 39,000 hold buffers for its flopped inputs against the 50 ps minimum input delay, which is most of the layout's cells and runtime.
- No test covers SNP at full rate from three links.
- The fabric port's `trk_dat_in_txnid` arrived 574.5 ps after the clock in an earlier `mcb_fabric_port` netlist, later than the 500 ps input delay under which the tracker's worst path, which starts at `trk_dat_in_txnid` (+618.5 ps on this version), was timed. The arrival was not read again on this version, and the path across the two units is not timed.
- Requests for a link that is DISABLED or in INIT take at most 32 tracker entries, so they cannot fill the tracker. The same-line store behind them has 8 slots shared by all lines, so a ninth same-line request waiting for such a link holds `die_req_in` for every link until that link is UP or DOWN and a slot frees (`test_bridge_4s_link_wait_more.py::test_store_full_beside_disabled_link`).
- A local-home snoop that waits for a grant's RELEASE can wait while up to 255 proxy filter requests are taken (the bound the specification states), because the RELEASE takes its turn in the proxy's rotating filter pick. Giving such a RELEASE priority is not built.
- WriteBacks at the home: a WriteBack stream from one socket is far slower than sequential remote reads (see the WriteBack stream row under Measured results), because the proxy presents a WriteBack only into an empty die REQ path while no allocation is in flight. A redesign that clears the sender's presence at activation and presents WriteBacks between reads was reviewed (rows C1, C3 and C5 of `doc/design_review.rst`) and not merged, because those cases lose or duplicate a WriteBack's data.
- The proxy's size is not measured on this version. The common FIFO's store now takes 8,466 cells for the 548-bit CompData queue (11,338 before). The per-entry payload has not been moved into a register file.
- `make model`: three of the six runs do not finish within 300 s on a loaded machine and pass with a longer limit (see Measured results). They have not been timed on an idle machine.
- `make formal`: the link proof is bounded at 23 steps and reaches no sequence wrap within that depth, k-induction does not close on it, and it checks safety only. The CRC is replaced by a constant, which assumes that every corrupted flit fails its CRC, and the tracker proof relies on bitwuzla, because yices did not finish its induction step in 600 s. The tracker proof's base case at depth 10 does not reach a same-line request stored in the cycle its line's stored request takes an entry: a planted fault that drops that case (the new slot then follows no entry) leaves the proof undecided, with a failing induction step, rather than failing in the base case, so it is not a row of `dv/formal/faults.tsv`.
- `make coverage` is not built, so line, branch and cover-point figures are not known.
- A WriteBack completed at the bridge from a beat with `dirty` = 0 is tested on a DOWN link only with the link DOWN before the WriteBack arrives (`test_bridge_2s_wb_down.py`). A link that goes DOWN while the Comp waits in the tracker is not tested, and a Comp already in the die output register when the link goes DOWN keeps `err` = 0.
- The 36 handshake-stability assertions, the slot checker, the back-invalidation checker's `a_back_inv_recorded` and `a_answer_in_history`, the proxy checker's `a_victim_idle`, the filter checker's `a_req_mark_op`, `a_no_victim_aligned` and `a_no_victim_kept`, the tracker checker's `a_wbev_live_until_die_comp`, the three new U and RELEASE assertions, the link receiver checker's `a_rsp_offered` and `a_rsp_tag_window`, and the bridge checker's `a_lrx_rsp_wait` have not been shown to fire on a planted fault.
- CI time misses the half hour that CI aims at. `.ci/run` passed on a clean clone of this version with an empty HOME in 86 min 37 s and 9,209 CPU-seconds on two cores (`taskset -c 0,1`), with `make test` 476 passed and 6 expected failures that ended as recorded (63 min) and `make mutants` 27 rows killed with M27 surviving under its waiver (22 min). The same run on the other six cores of this 8-core machine, beside the first, passed in 45 min 12 s and 9,204 CPU-seconds (`make test` 24 min, `make mutants` 19 min). `make lint`, `make elab` and `make formal` passed in both. The commit that landed differs from the one CI ran only in this README.

Mutants and other weaknesses:

- Mutant rows: rows whose lines moved were moved with them, and M03 was rewritten for the FIFO's new store. M01 left the table because its line (the tracker's single REQ output) is gone, and M32 was drawn in its place with seed 2. M32 turns an OR over the links into an AND, which only a 4S top tells apart, so its case is a 4S one, and the mutant run now builds a 4S copy. M21 (the proxy entry's error flag at allocation) survives every test and `make prove-m21` proves it equivalent at 4 entries; it stays out of CI, not waived, because the table allows two waivers. M27 and M30 are waived: M27 is proved equivalent by eqy at WIDTH 72 and DEPTH 64 (`make prove-m27`, not run again after the FIFO's flop store was rewritten, which leaves its RAM branch unchanged), and M30 is proved equivalent by Yosys for both builds (`make prove-m30`, run again on this version's CSR). The guarded mutant copy itself is not linted, only each row against the unmutated tree.
- A proxy answer that shows a snoop-engine update still waiting in the filter's update slot is shown to matter on the filter with its slots only (`test_filter_slots.py`). At the 4S top level `test_bridge_4s_update_race.py` reaches the compare of a read's filter operation against the waiting update in 2 of its 24 steps, but it passes on the filter without the compare as well, so it does not show the fault at the ports. Which of the proxy's later checks hides the stale answer in those two steps was not traced. An allocation answered after the retire broadcast, which needs the update to wait in its slot for 4 cycles or more, is not reached by any top-level test.
- Unit boundaries that still break the rule: the snoop engine's lookup runs from the fabric port or the proxy through the snoop engine into the filter's admission (registering it would cost a cycle of the 4-cycle filter-miss answer), `se_req_ready` depends on the fabric port's SNP valid, the snoop-table check address runs combinationally from the link's REQ header through the proxy into the snoop engine, the enable of the proxy's 4S lookup register depends on the filter's ready, and several readies depend on the opcode or ID of what they take.
- A snoop-engine update waiting in the filter's slot is not seen by the snoop engine's own lookups until it is issued, so a later local-home snoop of the line can find presence that the update clears and send a snoop that was not needed.
- The snoop engine takes no proxy request in the cycle after a lookup pause, because a forwarding remote phase looks the filter up again at entry.
- In 4S, a tracker entry whose read was completed with the error flag when its home link went DOWN is kept out of use until its forwarded CompData arrives or every link is DOWN, so up to the reads outstanding on that link (43 of 128) stay held until reset if no forward was under way. The link forms again only after a reset, which frees them.
- A die snoop can wait one cycle in the fabric port's SNP input skid when the snoop engine gives the next cycle to a proxy request or retry, or when its table is full, and is then answered in 5 cycles. No test has measured it.
- The snoop engine's wake-up for a full take queue cannot happen (data returns 3 cycles after a take and at most one take happens a cycle, so its 4-entry queue holds 3 at most), so its assertion never fires.
- The fabric port's rotating error-report pick is covered only by `test_decode_error` and its checker; no test drives unused die opcodes.
- The end-to-end SVA of the link-pair testbench (`a_in_order`, `a_ack_sent`) and the assertions of the proxy's remote-phase checker have not been shown to fire on a planted fault in simulation. The formal link harness's versions of the first two catch their planted faults.
- `test_bridge_2s_malformed.py::test_malformed_second_of_class`, which lost one REQ credit after a malformed flit on the previous version, passes on this version (`make test`). The cause of that loss was never found, so whether it is gone or only no longer reached by the case is not known.
- The same-line store's simulation checker (`mcb_out_tracker_wait_sva`) asserts the five store properties of the tracker proof under the same names, and the tracker's checker asserts the proof's `a_link_share` and `a_link_count`. The store checker's `a_head_line_seen` is checked only while `trk_req_valid` is asserted, because the checker sees only the tracker's input, whereas the proof also checks a request held at the skid head for a full link or sent elsewhere. No test or mutant plants a fault in the same-line store or its link count. Faults 10, 15 and 16 of `dv/formal/faults.tsv`, and one fault for each of `a_store_order`, `a_store_follows_entry` and `a_store_entry_line`, were applied to a copy of the RTL and each fired its same-named assertion in a short tracker simulation. `a_link_share` has not been shown to fire in simulation.
- A snoop at a link receiver waits behind every RSP message that arrived before it on its link, CompAcks and SnpResps included, although only a Comp can change its decision, so a snoop behind a full RSP buffer can wait up to 5R + 3 cycles in 4S. The die request bound under load does not yet include this wait (design review row H3).
- A local-home snoop answered I by a socket whose read of the line was active at the home kept that socket present until the read's entry was freed, even after its grant was decided, so a WriteBack of that socket that crossed the snoop found its sender present and was presented to the local home with data the snoop had already taken. This version clears the socket once the grant is decided. The fault was seen only in the 2S stress with WriteBacks held on a closed filter set, which this version does. No directed test covers it: `test_bridge_2s_snoop_after_grant.py` sends the local snoop after the grant across the requester's WriteBack and passes, but it passes on the version before this change as well, so none of its points reaches the window in which that version kept the socket present. With that hold, the five 2S stress seeds and both 4S stress seeds run to their end.
- The link layer logs at most one protocol error and one credit error per flit, even when one flit overruns several buffers or classes.
- The transmitter's rule that a snoop never goes in a flit ahead of an earlier RSP message is tested in the link pair only. No top-level case holds a link's RSP credit long enough for a home's Comp to wait at the transmitter, and the formal link proof does not include the transmit checker's `a_snoop_behind_rsp`.
- The reference model accepts a CA-B read at a home while a remote read of its line is open, and it does not count how often each read is presented, so a read presented twice is not caught. The open reads of a die that is reset alone stay in the model, and each can be presented once after the reset, because the model does not see whether its REQ flit left before the reset.
- The port-level reference model sees a remote phase only through the die ports. When a forwarder is lost before its forwarded CompData leaves, a home phase that wrongly runs for the read still looks legal at the ports, so only the link-level checks of `test_bridge_4s_lost_forwarder.py` catch it. The model also accepts an error completion of a 4S read after the requester or the home loses its link to any socket that held or requested the line while the read was open, not only to the socket named as its forwarder.
- The reference model's fault case `test_refmodel.py::test_fault_is_caught[present_stale-2s]` no longer catches its fault on seed 1 and is kept as an expected failure. A WriteBack whose beat has `dirty` = 0 is completed at the requesting bridge, so fewer stale WriteBacks reach the home, and on that seed none of them carries data older than memory. The 4S case still catches it.
- A die that answered a remote snoop with its WriteBack's data keeps answering later snoops of the line SnpResp I until the WriteBack completes (mesh rule 6). The bridge relies on this for a WriteBack it does not yet hold, and no bridge check detects a die that answers with the data twice.
- The die request bound 5 (L + H + 48) + 640 of the performance table excepts a request whose filter allocation is answered RETRY or that is held on a closed filter set, because no design can keep it there for every L. A set's 16 ways serve at most 16 victim back-invalidations at once, each at least one link round trip L, so 128 allocations of one set take at least 8 L, which exceeds the bound once 3 L > 5 H + 880, for L above 360 with H = 40 (design review row L1). The filter takes operations of one set back to back, which keeps the 128-line case within the bound at L = 16. The specification bounds a refused allocation's wait by T_alloc = (w + 1) T_F + ⌈n / 16⌉ (B + T_F) (see Back-invalidation in `doc/interface.rst`), with one try T_F = 255 F + 3 and a way's hold B = 2 (L + H + 48) + T_F in 2S, and a held request by its set's opening and then its own allocation. That bound is far above the die request bound, and far above the waits measured, and no test drives a try to T_F. The exception also takes in a request at light load whose allocation is vetoed while another request of its set is in flight, which then has only that bound (design review row M1). Whether a request is excepted cannot be seen at the ports, so the tests apply the bound to every request (row M4). Two changes were built and measured on a branch and not kept: a hand-off of each freed way to one waiting allocation of its set (longest 1,291 in that case without the filter change and 1,197 with it, but sequential remote reads fell to 0.50 lines a cycle against 0.72), and waking held requests one at a time (2,045). The Evict's 16-edge Comp rule keeps its exception for an Evict held on a closed set, because the set hold is unchanged. The closed-set flags have no formal proof. In `test_crowded_clean_unique`, `a_closed_set_holds` fires when the set hold is planted out and `a_held_has_opening` when the wake at the opening is, and `a_wake_sets_woken` in its former form fired at offset 11 of `test_bridge_2s_closed_set_take.py` on this version's RTL, while `a_free_no_flags` and the other closed-set assertions have not been shown to fire on a planted fault.
- `test_bridge_2s_take_recheck.py::test_take_meets_recheck` sweeps the local snoop over 44 offsets from the victim read, and on this version the take meets the WriteBack's new sender lookup at offset 14, where the design without the skipped lookup stops at `a_free_after_grant`. The case cannot see that cycle at the ports, so a timing change could move the meeting out of the sweep without the case failing.
- The specification states the die request bound under load for 2S only. The 4S crowded-set case (`test_bridge_4s_crowded_wait.py`) applies 6 (L + H + 48) + 640 = 1,096 cycles to its watched CleanUnique, which now completes after 922 cycles (2,293 on the version before), while the longest request of its stream takes 2,254 cycles and has no bound. It applies the 2S bound with one round trip more for a remote phase, and requests of a line that several remote sockets use have no stated bound in either build, because the order among waiting entries of one line is free.
- A waiting link receiver asks again R + 2 (flit ahead) or R + 3 (bad CRC) after its last request, so a corrupted first replayed copy can take up to L + 15 to its next copy when the new request loses more flits than the last one did. The L + 12 bound also needs a measured round trip (the first is measured L + 4 after the first new sequenced flit whose round trip contains no replay start, and until then a lost replayed copy is recovered by the peer's replay timer), at most three request flits lost in a row, fewer than R data flits lost in a row, and at most REPLAY_LIMIT corrupted copies of one flit. More corrupted copies take the link DOWN. The new re-request rule is stated in the simulation checker of the link receiver only, not in the formal link harness.
- An APB access cycle under way when `rst_n` falls completes after the reset and takes effect, so a LINK_CTRL write cut by a reset of the bridge alone enables the link before SOCKET and the range table are programmed again. The specification tells software to avoid it.
- The proxy's WriteBack recheck after a victim choice is now redundant with the victim veto and is kept.
- The proxy holds an entry until its WriteData has been transferred on `die_dat_out`, for a local home that sends a WriteBack's Comp before it takes the data, which the specification allows. The testbench's local home always takes the data first, and the reference model rejects the other order, so no test exercises that part of the hold. No test stalls the link's RSP input with a Comp to a requester in the proxy's Comp pick either, so the pick's request kept until its take is not exercised where it matters.
- A forwarding snoop that has left the home's snoop engine counts as sent, even when its link drops it from the transmit queue as the forwarder's link goes DOWN, so the requester then gets a Comp with `err` = 1 although no snoop reached the wire. `test_bridge_4s_snoop_target_down.py` meets this at 4 of its offsets and accepts it, as the lost-forwarder rule allows.
- A Comp with fwd = 1 and `err` = 1 ends a 4S read that lacks its forwarded data at once, so forwarded data still in flight when that Comp arrives is discarded, and a dirty line forwarded that way is lost (the die sees `err` = 1). The home sets `err` whenever its link to the named socket is DOWN as the Comp leaves, which also covers a forwarder whose answer arrived just before its home link went DOWN, where the data is known to be on its way. `test_reset_time_sweep` reaches the first race at one point (see Failing tests).
- A local-home snoop of a line whose unpresented WriteBack comes from a socket whose link is DOWN, before the link-drop sweep has cleared that socket's presence, falls under both the link-down rule (an `err` answer, the lost socket counting as I) and the WriteBack row of the holds table (an answer from the proxy's line buffer). Read from the snoop engine, the design takes the WriteBack and sets `err` on the answer. No test covers the case, and the specification does not yet say which rule applies (design review row K3).
- A local-home snoop takes the unpresented WriteBack of the sender that the filter shows present, and the lowest entry of a link and the lowest link among present senders break ties that the protocol rules out (one request per line per link, and one present sender once the snoop passes its holds). A peer that breaks the rule is caught only by the simulation checkers (`a_one_writeback_per_link`, `a_take_one_sender`).
- The filter's five-entry write buffer is shared by its four banks, so writes of one bank held back by a lookup stream can fill it and hold off operations of a set in another bank, whose back-to-back rate then falls below one every other cycle. This is not measured.
- A cut link is seen only through the replay timer, which runs only while flits are unacknowledged, so a side with nothing unacknowledged does not see the cut, and its outstanding reads wait with no stated bound.
- A message dropped from a malformed flit leaves its transaction or snoop open until reset. A dropped CompAck also keeps its grant in the home bridge's grant table, so later snoops of that line to the sender and the sender's later requests of the line wait until reset as well. `test_bridge_2s_malformed.py` finds the line of a dropped RSP message through the IDs of the messages it answers, and lets only the transactions of those lines stay open (in `test_malformed_unknown_opcode` a dropped CompAck for grant-table entry 4 holds line 0x40008, and the local home's snoop of it, taken 32 edges after the drop, waits for that CompAck).
- The malformed-flit tests at the top level edit flits at the PHY model, which the sender's replay buffer does not see, so they run without corruption.
- The protocol models leave out link init, replay and link-down, and the pipeline model has no WriteBacks and no 4S remote phases (each model's header lists the rest).
- The 4S testbench repeats much of the 2S testbench (the SystemVerilog top and parts of `dv/tlm/bench4s.py`).
- Files past about 600 lines of code (comments and blank lines left out, port lists and instance wiring counted): `mcb_snoop_engine.v` 808, `mcb_out_tracker.v` 675, `mcb_in_proxy_state.v` 637, `mcb_out_tracker_rsnp.v` 616 and `mcb_filter.v` 614. `mcb_in_proxy.v` (1,004) and `mcb_bridge.v` (1,259) are mostly port lists and instance wiring.
