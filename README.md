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
| `make lint test elab formal mutants` | The CI checks: Verilator `-Wall` and slang on both builds, every test in `dv/tests` (one pytest worker per core), Yosys elaboration with no latch, loop, undriven or multiply driven net, the SymbiYosys proofs of the link layer and the outbound tracker, and the mutant rows marked for CI |
| `make model` | The two Murphi models with every configuration (outside CI, 300 s limit per run) |
| `make prove-m27` | The eqy equivalence run behind the waiver of mutant M27 (outside CI) |
| `make synth-unit UNIT=<module>` | Synthesis of one unit with the ASAP7 flow and OpenSTA at the slow corner, before placement |
| `make synth` | The same for the full build top (`SYN_TOP`, default `mcb_bridge_4s`) |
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
time is given under Measured results.

Each testbench (the 2S and 4S top levels, the link pair, each filter configuration
and each common-module configuration)
is built once, by the first pytest worker that needs it, into
`build/sim/<name>`, and every worker runs its tests from that build, each in
its own folder under `build/sim/<name>.runs` with its own results file and log.
A build is keyed on its source list and contents, include folders, parameters
and options, so a changed source rebuilds it. A new top-level test file plugs
in with `test_bridge_2s_<topic> = bridge_2s_cases(__name__, TEST_NAMES)` from
`dv/tests/simbuild.py`. A test that fails on the design today is passed to it
as a known failure with its reason: it still runs, as a strict expected failure,
so a fixed case fails the run until its entry is removed.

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

- Die side: four valid/ready channels each way with skid registers, range decode against a 16-entry table, decode-error completion with the error flag, routing of RSP and DAT by opcode, and round-robin output merges that hold their grant while the output waits. A filter-miss answer never replaces an RSP message that the output skid has refused, and a WriteData beat stays offered once the DAT merge has shown it.
- Outbound tracker: 128 entries with a same-line CAM that compares the line of the next die request in the fabric's REQ skid a cycle ahead and holds a same-line request there until the entry retires, so `trk_req_ready` comes from a register, CompData and Comp in either order, forwarded data and Comp in either order with link-down completion of a read whose named forwarder is lost (4S), no reuse of an entry that forwarded data can still reach, die and link CompAck, WriteBack with its data beat sent as soon as the data arrives, Evict, and the 64-entry remote-snoop table per link (answered from the writeback buffer once, held behind a partly answered request, or sent to the die).
- Inbound proxy: 128 entries, one active transaction per line, filter allocation in parallel with the home phase in 2S, CleanUnique presented as ReadUnique, stale WriteBack and Evict, a WriteBack that clears its sender's presence only when offered on the die and can answer a local-home snoop until then, back-invalidation with a CA-B WriteBack for a dirty victim, and the 128-entry grant-acknowledge table. Its CAM arrays are flops, and its free entries and grant indices are free-bit vectors with a rotating pick. Every entry keeps its victim's presence current by clearing the sockets that a leaving local-home snoop of the victim line cleared. In 4S a read's line is looked up in the filter in the cycle the read is accepted, beside its line CAM and entry allocation, and the decision is made on that answer, or on the allocation's answer when the lookup could not run: with no other remote holder the read goes to the local home at once, and otherwise a remote phase snoops the other holders (SnpShared to the lowest one, forwarding, or SnpUnique to all, forwarding when U is set), then sends Q a Comp naming the forwarder, CompData(M) with dirty data that reached the home, or runs the home phase. U is written on every grant.
- Remote-sharer filter: 4,096 sets of 16 ways in four banks of RAM macros with registered, replicated RAM controls, pseudo-LRU victims among ways that are neither busy nor reserved, snoop lookups that never stall, busy marks per proxy transaction, and a lookup pause that bounds the wait of proxy operations, snoop-engine updates and link-drop sweep steps behind a lookup stream. One-entry input slots (`mcb_slot`, in `mcb_filter_top`) on the proxy and snoop-engine update ports make both readies registers. An allocation's victim presence leaves out what an update of that line still waiting in its slot clears.
- Snoop engine: 64 entries (8 reserved for back-invalidations and remote phases), the 4-cycle filter-miss answer on a path of its own into the die RSP output, the holds of the specification, gathering and the combined answer, remote phases that wait for a passed local-home snoop of their line and read U again as they enter the table, back-invalidations that leave out every socket a local snoop cleared after the victim was chosen, wherever they waited, and link-down (a lost socket counts as having answered I, and local snoops that needed it are answered with the error flag).
- Every hold in the proxy and the snoop engine is released by the event that ends it (a freed line, a retired grant, a finished back-invalidation, a local snoop leaving the snoop table, a freed busy mark), with no retry timer. Every entry picker is one common rotating-priority pick (`mcb_rr_pick`, a log-depth search from a held pointer). Proxy wake-ups compare the released line with the waiting entries, so only that line's entries wake.
- Link: 576-bit flits with CRC-32, per-class credits, class arbitration with bounded SNP and RSP wait, slot packing across flits, a 128-flit replay buffer with go-back-N, replay timer and limit, link enable, init handshake, peer-reset detection, and credit return for the messages of a malformed flit.
- APB registers: socket ID, range table, link control and status, replay timer and limit, REQ credit split, error log, counters and interrupt. Link messages that no state expects and credit returns above the class size are dropped and logged. The C header `sw/mcb_csr.h` gives software every offset and field; it is generated from the register map include, and a test checks it and the specification's register tables against that include.
- Unit boundaries: no combinational path runs from one unit through a second into a third except those listed under known issues, and a bound checker (`mcb_handshake_sva`, 36 instances in `mcb_bridge`) asserts that every valid between units stays raised with its data until ready.
- Testbenches: the 2S top level, a four-instance 4S top level (fully connected PHY models, the same agents, homes, golden memory, reference model and checkers), the link pair, the filter, the tracker alone with three links, and the common modules. Random stress on fixed seeds runs on both top levels with lines crowded into two filter sets per home, so back-invalidations run all the time, with flit corruption on every link and random die backpressure (`test_bridge_2s_random.py`, `test_bridge_4s_random.py`), and link-loss cases cover a lost requester with transactions in the home's proxy and a back-invalidation whose victim a lost socket holds, on 2S and 4S.
- Formal: the outbound tracker never holds two entries for one line (unbounded, 4 entries, 3 links), and the link layer loses, duplicates and reorders nothing through corruption and replay (bounded, 23 steps, 3-bit sequence numbers, 4-flit replay buffer). The assumptions and the CRC abstraction are listed under Formal proofs in `doc/architecture.rst`.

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
| Replay, corrupted flit to its good copy, L = 100, link pair | L + 12 = 112 | 109 cycles at worst over 24 replays | `make test` (`test_link_pair.py::test_corruption`) |
| Replay at the 2S top level, one flit in 10,000 corrupted each way, L = 100 | L + 12 = 112 on every replay | 109 cycles on every replay (13 faults, 10,151 die requests) | `make test` (`test_bridge_2s_replay.py::test_replay_mixed`) |
| Sequential remote reads under that corruption, L = 100, 40-cycle home | 0.68 lines a cycle | 0.7525 (8 replays in a 30,000-cycle window) | `make test` (`test_bridge_2s_replay.py::test_replay_seq_read`) |
| Filter proxy operations to different sets | 1 a cycle | 64 in 64 cycles | `make test` (`test_filter.py::test_throughput_with_frees`) |
| REQ accepted to its slot at the PHY, idle link, 2S | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| CompData flit to die DAT valid | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home side, remote REQ flit to die REQ valid, 2S | 6 cycles | 6 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home CompData to its flit at the PHY | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Filter-miss local snoop to die RSP valid, idle | 4 cycles | 4 | `make test` (`test_bridge_2s.py::test_local_snoop_miss`) |
| Sequential remote reads, L = 100, 40-cycle home, 10,000-cycle window | 0.72 lines a cycle | 0.776 | `make test` (`test_bridge_2s.py::test_seq_read_throughput`) |
| Longest die request under saturating traffic from both sockets, L = 16, 200-cycle home | 5 (L + H + 48) + 640 = 1,960 cycles | 1,093 cycles (ReadUnique) | `make test` (`test_bridge_2s_fairness.py::test_fairness_saturated`) |
| Local-home snoop held by a back-invalidation, SnpBackInv answer at the PHY to die answer | 13 cycles | 13 | `make test` (`test_bridge_2s_release.py::test_hold_release`) |
| WriteBack stream from one socket, L = 100 | none stated | 0.252 lines a cycle, limited at the home, where the proxy presents WriteBacks about 4 cycles apart | `make test` (`test_bridge_2s_writeback_stream.py`) |
| WriteBacks sent by the tracker alone, data beat every cycle, link always ready | none stated | 96 in 96 cycles | `make test` (`test_tracker_fwd.py::test_writeback_rate`) |
| Reads from one socket whose cache evicts its oldest line once it holds 8, L = 100, 40-cycle home | none stated | 0.427 lines a cycle | `make test` (`test_bridge_2s_streaming.py::test_stream_reads_evicting`) |
| Reads into four full filter sets (one per bank), each back-invalidating one line, L = 100 | none stated | 0.226 lines a cycle | `make test` (`test_bridge_2s_streaming.py::test_stream_into_full_filter`) |
| Home side, remote REQ flit to die REQ valid, 4S, all 12 socket pairs | 8 cycles | 12 (missed: the read now waits for the filter lookup that the 4S decision needs) | `make test` (`test_bridge_4s.py::test_idle_latency`) |
| Sequential reads from one socket to one home, 4S, default credit split (43), L = 100, 40-cycle home | none stated for 4S | 0.258 lines a cycle | `make test` (`test_bridge_4s.py::test_seq_read_per_home`) |

Synthesis before placement, slow corner, ideal 2.5 ns clock, `make synth-unit UNIT=<module>` on the 2S parameters:

| Unit | Cells | RAM macros | Worst setup slack |
|---|---|---|---|
| `mcb_rr_pick`, 128 entries (`MCB_TOP_PARAMS="N 128"`) | 1,318 (3,036 before the log-depth search) | 0 | +911.8 ps (+621.6 ps before) |
| `mcb_out_tracker`, before the new picker | 130,398 | 8 x fakeram7_128x64 | +398.9 ps |
| `mcb_snoop_engine`, previous version | 102,117 | 19 x fakeram7_64x28 | +146.6 ps |
| `mcb_csr` | 10,690 | 0 | +915.7 ps |
| `mcb_fabric_port` | 25,118 | 0 | +745.1 ps |
| `mcb_link_tx` | 57,395 | 9 x fakeram7_128x64 | +1118.2 ps |
| `mcb_link_rx` | 60,788 | 40 x fakeram7_64x28 | +728.1 ps |
| `mcb_filter`, 4,096 sets | 90,792 | 256 x fakeram7_256x34 | +867.5 ps |
| `mcb_filter`, 256 sets (`MCB_TOP_PARAMS="SETS 256"`) | 76,784 | 88 x fakeram7_64x28 | +948.4 ps |

The worst paths of the 4,096-set filter run from the RAM row select to `flt_lk_presence` (+867.5 ps), from `se_up_addr` to `flt_req_ready` (+871.8 ps) and from the RAM row select to `flt_lk_hit` (+894.1 ps). The tracker's worst path runs from `trk_dat_in_txnid` through the WriteData match to the WriteBack send queue (27 stages). The snoop engine's figure is for the version before this one, and its worst path ends at the 19 enables of a line-buffer RAM column, driven unbuffered from `lrx_dat_hdr` (1.17 ns of the path is that fan-out, which placement buffers). The snoop engine as changed in this version, timed with the filter's answer arriving 1.1 ns after the clock, has +656.5 ps, and the fabric port +759.9 ps. The rows for `mcb_csr`, `mcb_fabric_port`, the link and the filter were measured on earlier versions and not run again. The proxy's synthesis did not finish in this version (see known issues). `make synth` prints cells and area, RAM macros by type, setup, register-to-register and hold slack, the worst three paths, the largest cell types and the cells per submodule (exact for kept modules, and estimated for logic flattened into its parent by charging it to the register it feeds). `make synth-time` times an existing netlist again.

A whole top is synthesized with its units kept as modules of their own (every module above about 1,000 NAND2 equivalents, 115 in the 2S top), so ABC maps each of them in its own run. The netlist is then timed as one design, including the paths between units. Slow corner, ideal 2.5 ns clock:

| Top | Cells | Area | RAM macros | Setup WNS and TNS | Hold WNS | Make target |
|---|---|---|---|---|---|---|
| 2S | 844,997 (95,968 registers and macros) | 219,539 um2 | 256 x fakeram7_256x34, 59 x fakeram7_64x28, 33 x fakeram7_128x64 | -91.6 ps, -8,165 ps over 262 endpoints | +54.9 ps | `make synth SYN_TOP=mcb_bridge_2s` |
| 4S | not finished | | | | | `make synth` |

The 4S run was stopped unfinished after 36 min (25 CPU-minutes of Yosys at 6.8 GB), in ABC mapping with 28 of its about 160 modules mapped. Its two further links add 44 modules to the 2S top's 116.

The 2S top does not meet 400 MHz. Its worst three paths are:

| Slack | Stages | Start | End |
|---|---|---|---|
| -91.6 ps | 57 | `u_bridge/u_snoop/u_retry_pick/pick_index[0]` | `u_bridge/u_proxy/u_state/req_flag_q[105]` |
| -91.5 ps | 57 | `u_bridge/u_snoop/u_retry_pick/pick_index[0]` | `u_bridge/u_proxy/u_state/req_flag_q[121]` |
| -87.1 ps | 57 | `u_bridge/u_snoop/u_retry_pick/pick_index[0]` | `u_bridge/u_proxy/u_state/req_flag_q[107]` |

Every one of the 262 failing endpoints starts at the snoop engine's retry pick and ends in the proxy's entry state (224 at `req_flag_q`, 38 at `ent_victim_sent_q`). The path crosses three units in one cycle. The retry pick selects the lookup address `se_lk_addr` in the snoop engine (0.78 ns), the filter compares it and drives `flt_req_ready` (0.50 ns), and the proxy's issue stage takes its request pick (`u_issue/u_req_pick`), whose `load_index` selects the entry flags that are written (1.30 ns). No unit run sees this path, because each unit times its own ports against the 500 ps port delay.

Cells of the 2S top by unit: proxy 334,659, tracker 131,639, link 126,969, filter 106,271, snoop engine 103,277, fabric port 26,068, APB registers 11,753, routes 4,350. The largest parts of the proxy are its state (60,345), issue (59,618) and fields (53,970). The run took 1 h 11 min on a machine loaded with other jobs: Yosys ran for 1 h 04 min (59 CPU-minutes, 41 of them in 116 sequential ABC runs) with a peak of 3.8 GB, and OpenSTA and the report took 6 min.

Protocol models, `make model` (rumur, two threads, 300 s limit per run). The three-socket runs were repeated for this version after the model gained the remote phase's presence clear at the grant and its wait for a passed local-home snoop, and the others were not run again:

| Run | States | Result |
|---|---|---|
| protocol_2s_shared | 2,830,472 | pass |
| protocol_2s_split | 4,852,456 | pass |
| protocol_3s | 392,248 | pass |
| protocol_3s_backinv | about 6.1 million when stopped | time-out at 300 s, undecided (5,996,064 states and a pass before the new rules) |
| pipeline_1r | 3,151,448 | pass |
| pipeline_2r | 3,800,226 | pass |

What each model leaves out is stated at the top of its file in `dv/protocol`, and the findings are in `doc/design_review.rst`. The models release holds by a retry, and the RTL now releases them by events, so the models do not check the new wake-ups.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason. Failing tests run in CI as strict expected failures. This version is not a release: its timing at 400 MHz is not shown to be met, and two weaknesses below can still send stale or wrong data in rare cases that no test reaches.

Failing tests:

- `test_bridge_4s.py::test_idle_latency`: the 4S home side takes 12 cycles from the remote REQ flit to die REQ valid on all 12 socket pairs, against 8. A 4S read is presented to the local home only after its filter allocation answer, which the decision table needs (it must know whether another remote socket holds the line), and the filter answers 3 cycles after the request. The 2S build presents at once and keeps 6.
- `test_bridge_4s_protocol.py::test_model_backinv_after_snoop_of_writeback`: its set-up fills a set so that line V becomes the victim, and with this version's changes (free entries picked in rotating order, a snoop meeting a victim chosen in its own lookup cycle held) V is no longer the victim, so no SnpBackInv of V reaches socket 2 and the case stops before its scenario. The case needs a set-up that does not depend on the victim order.
- `test_bridge_2s_reset.py::test_first_cycle_after_each_reset`: a Comp and a CompData that no entry expects, taken in the same cycle, add 1 to the PROTOCOL counter instead of 2 (ERR_STATUS is right). The error log counts one protocol error a cycle.

Targets and checks not met or not measured:

- 400 MHz on the 2S top: `make synth SYN_TOP=mcb_bridge_2s` of the previous RTL of this version missed by 91.6 ps (-8,165 ps TNS over 262 endpoints, all on one path family from the snoop engine's retry pick through the filter's request ready into the proxy's request pick). The retry's line is now registered at its pick, which takes the 64-entry line read off that path. The figures above are for the RTL before that change, and a run of the changed RTL had mapped about half of its modules when this version was handed over, so the change is not yet timed.
- `make synth` of the full 4S build did not finish: it was stopped after 36 minutes in ABC mapping with 28 of its about 160 modules mapped. `make pnr` and the gate-level test are not built.
- The proxy is still the largest unit (334,659 cells in the 2S top). Its free lists are now free-bit vectors and its CompData queue keeps only the used header bits, about 4 % less logic before mapping. The line compares (about a third of its gates: the entry lines against five incoming lines and the grant lines against two), the per-entry flag vectors and the common FIFO's flop store, which writes through a shifted part-select and takes 27,000 gates for the 4-deep CompData queue, are the next reductions.
- `make model`: `protocol_3s_backinv` no longer finishes within its 300 s limit after the new remote-phase rules (about 6.1 million states when stopped, no error found), so it is undecided. `protocol_3s` passes with the new rules.
- `make formal` proves the link layer to a depth of 22 cycles only. No run reaches sequence-number wrap (`make formal-cover`), two of the planted faults in `make formal-faults` are caught only at depth 22 and two are not caught in the bound (one of those is caught in simulation by the receiver checker). The proof checks safety only, and the CRC is replaced by a constant, which assumes that every corrupted flit fails its CRC.
- The new end-to-end SVA of the link-pair testbench (`a_in_order`, `a_ack_sent`) and the six assertions of the proxy's remote-phase checker have not been shown to fire on a planted fault.
- The snoop engine's wake-up for a full take queue cannot happen (data returns 3 cycles after a take and at most one take happens a cycle, so its 4-entry queue holds 3 at most), so its assertion never fires. The back-invalidation wake-up is triggered by `test_bridge_2s_backinv.py::test_snoop_meets_victim_choice`.
- A die snoop can wait one cycle in the fabric port's SNP input skid when the snoop engine gives the next cycle to a proxy request or retry, or when its table is full, and is then answered in 5 cycles. No test has measured it.
- The fabric port's rotating error-report pick is covered only by `test_decode_error` and its checker; no test drives unused die opcodes.
- CI time: `.ci/run` prints the wall time and CPU-seconds of each target. The figures below were measured one target at a time on this 8-core machine while other jobs kept its load average between 15 and 30, so the wall times are long for their CPU time. `make lint` took 53 CPU-seconds (3 min 31 s) and `make elab` 113 CPU-seconds (6 min 12 s). `make mutants MUTANTS_JOBS=4` took 25.5 CPU-minutes (17 min 8 s) and killed 26 rows, with M27 surviving under its waiver. The 16 2S rows now share one guarded build (8 to 9 minutes with 4 jobs), 12 runs with selector 0 and one run per row, where each of them had its own 2S build before and the run took about 38 minutes. The 2S testbench build (`MCB_BUILD_JOBS=2`, default C++ optimization, measured with `/usr/bin/time -v`) took 18.5 CPU-minutes and 3.2 GB before `mcb_filter_marks` gathered its busy ways over a tree of one-hot words, and 11.4 CPU-minutes and 0.55 GB after. The marks module alone compiles in 35 instead of 278 CPU-seconds. `make test TEST_JOBS=4` took 110 CPU-minutes (63 min, 239 passed and 14 expected failures, beside the mutant run for its first 17 minutes). Spread evenly over two cores, the whole `.ci/run` would need about 72 minutes (lint 1, test 55, elab 2, mutants 13), within the two hours asked for, but `make lint test elab` would need about 58 minutes against the aim of about ten. The 4S build is the largest remaining single cost. It keeps VPI access to every signal, which the 2S build gave up for about half its C++, and `dv/tests/common/test_common.py` rebuilds its testbench for every case instead of sharing builds through `dv/tests/simbuild.py`.

Features not yet built:

- Link-down in the proxy: inbound transactions from a lost socket finish towards the local home and their answers are discarded by the DOWN transmitter, as specified, but no test covers a lost requester with transactions in its proxy.
- Back-invalidations to a lost socket have no top-level case.

Mutants and other weaknesses:

- Mutant rows: 28 rows run in CI, each against the one case that killed it (`make mutants`). M12 (the snoop engine's combined-answer register load) is killed again by `test_bridge_2s_backinv.py::test_snoop_answer_waits_at_output`, whose combined answers wait at a stalled die RSP output, and is back in CI. M21 (the proxy entry's error flag at allocation) survives every test; `make prove-m21` proves it equivalent at every output of the proxy entry state with 4 entries, and it stays out of CI, not waived, because the table allows two waivers. M27 and M30 are waived: M27 is proved equivalent by eqy at WIDTH 72 and DEPTH 64 (`make prove-m27`, 46 minutes) and argued for the other FIFO shapes, and M30 is proved equivalent by Yosys for both builds (`make prove-m30`). The guarded mutant copy itself is not linted, only each row against the unmutated tree.
- A back-invalidation that waits in the proxy and takes its snoop-table entry only after a local-home snoop of its victim has left the table still carries the presence that the filter gave at victim choice. If that snoop was answered from a socket's unpresented WriteBack, the back-invalidation can still snoop that socket, which answers from its writeback buffer with old data (the case fixed for a back-invalidation already in the table). It needs the 8 reserved snoop-table entries to be full, and no test reaches it.
- The proxy reports a line as busy to the snoop engine one cycle after its victim compare as well, so a snoop that meets a victim chosen in its own lookup cycle waits. That adds a combinational path from the filter's answer into the snoop engine's decision, which the 2S top's timing run above did not yet include.
- In 4S, a tracker entry whose read was completed with the error flag when its home link went DOWN is kept out of use until its forwarded CompData arrives or every link is DOWN, so up to the reads outstanding on that link (43 of 128) stay held until reset if no forward was under way. The link forms again only after a reset, which frees them.
- The tracker's same-line check makes a combinational path from `die_req_in_addr` to `die_req_in_ready` inside the bridge. It is timed, and it relies on the fabric REQ skid being ready only while its second register is empty, which the assertion `a_req_line_untracked` checks.
- A WriteBack at the home waits for an empty die REQ path before it is offered (`rtl/proxy/mcb_in_proxy_issue.v`), so WriteBacks are presented about 4 cycles apart, and direct reads go ahead of them. The tracker alone sends one a cycle.
- The malformed-flit tests at the top level edit flits at the PHY model, which the sender's replay buffer does not see, so they run without corruption.
- The protocol models leave out link init, replay and link-down, and the pipeline model has no WriteBacks and no 4S remote phases (each model's header lists the rest). The models release holds by a retry, not by the RTL's events.
- The reference model does not record the I state that a requester installs from an error CompData, and the 2S bench works around it. Golden-memory checks are off, during a link loss, for lines homed across the lost link and lines that the reset die held modified, because their data is not defined then; they are on again after recovery.
- The 4S testbench repeats much of the 2S testbench (the SystemVerilog top and parts of `dv/tlm/bench4s.py`).
- `mcb_snoop_engine.v` has 644 lines of code outside its port list (instance wiring included) and was not split. `mcb_out_tracker.v` (528) and `mcb_in_proxy_state.v` (482) are close to the guideline.
