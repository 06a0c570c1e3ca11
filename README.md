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
| `make lint test elab mutants` | The CI checks: Verilator `-Wall` and slang on both builds, every test in `dv/tests` (one pytest worker per core), Yosys elaboration with no latch, loop, undriven or multiply driven net, and the mutant rows marked for CI |
| `make model` | The two Murphi models with every configuration (outside CI, about 25 minutes) |
| `make prove-m27` | The eqy equivalence run behind the waiver of mutant M27 (outside CI) |
| `make synth-unit UNIT=<module>` | Synthesis of one unit with the ASAP7 flow and OpenSTA at the slow corner, before placement |
| `make synth` | The same for the full build top (`SYN_TOP`, default `mcb_bridge_4s`) |
| `make mutants-draw`, `make mutants` | Draw mutant rows, and run the rows marked for CI |

`.ci/run` installs what the checks use and runs them in order, printing the
time each takes. It installs make, g++, perl, coreutils and git with apt-get
when any is missing, and cocotb 2.1.0, pytest, pytest-xdist and PyYAML with
pip. It needs no home directory. Verilator 5.052, slang and Yosys must be on
the PATH, and a missing one fails the run. Worker and job counts follow
`nproc`. On this 8-core machine `make lint test elab` took about 37 minutes, of which `make test` took 33 (211 tests), and most of that is the C++ build of the 2S testbench, whose two largest source groups take about 15 CPU-minutes each. `make mutants` was not timed as a whole; its 27 rows took 2 to 12 minutes each when run in groups of five or six on a loaded machine.

Each testbench (the 2S top level, the link pair and each filter configuration)
is built once, by the first pytest worker that needs it, into
`build/sim/<name>`, and every worker runs its tests from that build, each in
its own folder under `build/sim/<name>.runs` with its own results file and log.
A build is keyed on its source list and contents, include folders, parameters
and options, so a changed source rebuilds it. A new top-level test file plugs
in with `test_bridge_2s_<topic> = bridge_2s_cases(__name__, TEST_NAMES)` from
`dv/tests/simbuild.py`. A test that fails on the design today is passed to it
as a known failure with its reason: it still runs, as a strict expected failure,
so a fixed case fails the run until its entry is removed.

`make mutants` runs the rows marked ci, one per core, each in its own copy of
the tree built with Verilator `-O0` and C++ `-O0`, against the test case named
in its test column (`file::case`). Only a failing test kills a row, and a
cocotb time-out counts as one. A build error or wall-clock time-out is an
error, and a row whose old text is not at its named line stops the run before
any build. The rows are deliberate test bugs, kept in `dv/mutants/table.tsv`,
and are never applied to the RTL itself.

## Features

Built and tested in this release:

- Die side: four valid/ready channels each way with skid registers, range decode against a 16-entry table, decode-error completion with the error flag, routing of RSP and DAT by opcode, and round-robin output merges that hold their grant while the output waits.
- Outbound tracker: 128 entries with a same-line CAM, CompData and Comp in either order, die and link CompAck, WriteBack with its data beat sent as soon as the data arrives, Evict, and the 64-entry remote-snoop table per link (answered from the writeback buffer once, held behind a partly answered request, or sent to the die).
- Inbound proxy (2S flow): 128 entries, one active transaction per line, filter allocation in parallel with the home phase, CleanUnique presented as ReadUnique, stale WriteBack and Evict, back-invalidation with a CA-B WriteBack for a dirty victim, and the 128-entry grant-acknowledge table. Its CAM arrays are flops.
- Remote-sharer filter: 4,096 sets of 16 ways in four banks of RAM macros with registered, replicated RAM controls, pseudo-LRU victims among ways that are neither busy nor reserved, snoop lookups that never stall, busy marks per proxy transaction, and a lookup pause that bounds a proxy operation's wait behind a lookup stream.
- Snoop engine: 64 entries (8 reserved for back-invalidations and remote phases), the 4-cycle filter-miss answer, the holds of the specification, gathering and the combined answer.
- Every hold in the proxy and the snoop engine is released by the event that ends it (a freed line, a retired grant, a finished back-invalidation, a local snoop leaving the snoop table, a freed busy mark), with no retry timer. Every entry picker is one common rotating-priority pick (`mcb_rr_pick`).
- Link: 576-bit flits with CRC-32, per-class credits, class arbitration with bounded SNP and RSP wait, slot packing across flits, a 128-flit replay buffer with go-back-N, replay timer and limit, link enable, init handshake, peer-reset detection, and credit return for the messages of a malformed flit.
- APB registers: socket ID, range table, link control and status, replay timer and limit, REQ credit split, error log, counters and interrupt.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Link transmit, handshake to PHY flit, idle | 3 (of the 6-cycle REQ budget) | 3 cycles, every class | `make test` (`test_link_pair.py::test_latency`) |
| Link receive, PHY flit to class output, idle | 3 (of the 6-cycle CompData budget) | 3 cycles, every class | `make test` (`test_link_pair.py::test_latency`) |
| SNP and RSP wait with REQ and DAT at full rate from both sides, link pair | 16 cycles | 5 cycles at most | `make test` (`test_link_pair.py::test_full_rate`) |
| SNP and RSP wait at full rate, 2S top level, L = 16 | 16 cycles | CompAck 2, SNP 1, SnpResp 1 cycles at most | `make test` (`test_bridge_2s_fullrate.py::test_full_rate`) |
| Filter-miss answer at full rate, 2S top level | 4 cycles | 9 cycles at worst, 141 of 711 late (missed, see known issues) | `make test` (`test_bridge_2s_fullrate.py::test_full_rate`) |
| Filter-miss answer into a set under read-modify-write, idle | 4 cycles | 4 cycles, 96 misses | `make test` (`test_bridge_2s_fullrate.py::test_snoop_miss_during_update`) |
| DAT lines per flit, lines alone | 0.8 ceiling | 0.800 | `make test` (`test_link_pair.py::test_full_rate`) |
| Replay, corrupted flit to its good copy, L = 100 | L + 12 = 112 | 109 to 110 cycles | `make test` (`test_link_pair.py::test_corruption`) |
| Filter proxy operations to different sets | 1 a cycle | 64 in 64 cycles | `make test` (`test_filter.py::test_throughput_with_frees`) |
| REQ accepted to its slot at the PHY, idle link, 2S | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| CompData flit to die DAT valid | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home side, remote REQ flit to die REQ valid, 2S | 6 cycles | 6 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home CompData to its flit at the PHY | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Filter-miss local snoop to die RSP valid, idle | 4 cycles | 4 | `make test` (`test_bridge_2s.py::test_local_snoop_miss`) |
| Sequential remote reads, L = 100, 40-cycle home, 10,000-cycle window | 0.72 lines a cycle | 0.776 | `make test` (`test_bridge_2s.py::test_seq_read_throughput`) |
| Longest die request under saturating traffic from both sockets, L = 16, 200-cycle home | 5 (L + H + 48) + 640 = 1,960 cycles | 1,144 cycles (ReadUnique) | `make test` (`test_bridge_2s_fairness.py::test_fairness_saturated`) |
| WriteBack stream from one socket, L = 100 | none stated | 0.294 lines a cycle | `make test` (`test_bridge_2s_writeback_stream.py`) |

Synthesis before placement, slow corner, ideal 2.5 ns clock, `make synth-unit UNIT=<module>` on the 2S parameters:

| Unit | Cells | RAM macros | Worst setup slack |
|---|---|---|---|
| `mcb_csr` | 10,690 | 0 | +915.7 ps |
| `mcb_fabric_port` | 25,118 | 0 | +745.1 ps |
| `mcb_link_tx` | 57,395 | 9 x fakeram7_128x64 | +1118.2 ps |
| `mcb_link_rx` | 60,788 | 40 x fakeram7_64x28 | +728.1 ps |
| `mcb_filter`, 4,096 sets | 90,792 | 256 x fakeram7_256x34 | +867.5 ps |
| `mcb_filter`, 256 sets (`MCB_TOP_PARAMS="SETS 256"`) | 76,784 | 88 x fakeram7_64x28 | +948.4 ps |

The worst paths of the 4,096-set filter run from the RAM row select to `flt_lk_presence` (+867.5 ps), from `se_up_addr` to `flt_req_ready` (+871.8 ps) and from the RAM row select to `flt_lk_hit` (+894.1 ps). The tracker, proxy and snoop engine were not synthesized again after this release's changes, because their runs did not finish on a loaded machine. Before the changes they measured 146,327 cells (+483.2 ps), 302,002 cells (+794.9 ps, with the flow's memory limit raised) and 90,020 cells (+198.0 ps). `make synth` of a whole bridge top has not run (see known issues). `make pnr` does not exist yet.

Protocol models, `make model` (rumur, two threads, 300 s limit per run), not run again in this release:

| Run | States | Result |
|---|---|---|
| protocol_2s_shared | 2,830,472 | pass |
| protocol_2s_split | 4,852,456 | pass |
| protocol_3s | 329,000 | pass |
| protocol_3s_backinv | 5,996,064 | pass |
| pipeline_1r | 3,151,448 | pass |
| pipeline_2r | 3,800,226 | pass |

What each model leaves out is stated at the top of its file in `dv/protocol`, and the findings are in `doc/design_review.rst`. The models release holds by a retry, and the RTL now releases them by events, so the models do not check the new wake-ups.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason. Failing tests run in CI as strict expected failures.

Failing tests:

- `test_bridge_2s_release.py::test_hold_release`: a local-home snoop held by a back-invalidation is answered 14 cycles after the SnpBackInv answer reaches the PHY, against 13 derived from "Holds on one line" and the performance budgets.
- `test_bridge_2s_fullrate.py::test_full_rate`: filter-miss answers wait behind other die RSP traffic (mostly the bridge's CompAcks to its local home) in the fabric port's RSP merge, up to 9 cycles against 4.
- `test_bridge_2s_conflicts.py::test_same_line_requests`: a die request that meets a same-line tracker entry is accepted at once and held inside the bridge, where the specification holds it at the REQ input until the entry retires.
- `test_bridge_2s_holds.py::test_writeback_answered_from_proxy`: a local-home snoop of a line whose WriteBack waits unpresented in the proxy behind a stalled die REQ output is not answered from the proxy's line buffer. The same answer works when the WriteBack waits behind an unacknowledged grant.
- `test_bridge_2s_models.py::test_grant_recorded_at_home_grant`: the proxy's CompAck to the local home waits until the requester's DAT credits return and the CompData leaves, so the local home is blocked on that line meanwhile.
- `test_filter.py` `test_lookup_pause_updates` (16 sets, 1 and 3 presence bits): snoop-engine updates and the link-drop sweep get no lookup-free cycle, so a same-bank lookup stream holds them for as long as it lasts. The specification states this wait as unbounded.
- `test_bridge_2s.py::test_writeback_crosses_snoop`: the tracker now sends a WriteBack as soon as its data arrives, so it reaches the home before the held SnpUnique is released, and the home answers the local snoop from the proxy's line buffer, which the specification allows. The test expects the snoop-first order, which only the earlier, slower send path produced, and does not force it, so that order is not tested now.

Targets and checks not met or not measured:

- `make synth` of the 2S top (full filter) was not run, so the whole-top cell count, macro count and worst paths are not known. `make synth` of the full 4S build, `make pnr` and the gate-level test are not built or run.
- `mcb_in_proxy`, `mcb_out_tracker` and `mcb_snoop_engine` were changed in this release (split, rotating picks, event wakes, flop CAM arrays in the proxy, WriteBack send path in the tracker). Their unit synthesis did not finish, so their cell counts and slack after the changes are not known. The proxy's CAM arrays are now flops, and its synthesis passes the flow's memory check at the default limit. Their size is not reduced beyond removing a few wide read ports, and the proxy's twelve rotating picks are about 5,000 generic cells each (a Yosys count without technology mapping).
- The WriteBack stream from one socket runs at 0.294 lines a cycle at L = 100 while the link carries 0.59 flits a cycle, so something outside the tracker's send path (likely the home proxy's WriteBack handling or the WriteBack entry lifetime) limits it. It is not investigated.
- The filter's lookup answers are now combinational from the RAM read and leave the filter about 1.1 ns after the clock at 4,096 sets. The snoop engine's decision uses the rest of that cycle, and that path across units is not timed.
- Replay under corruption is measured at the link pair only (109 to 110 cycles against 112 at L = 100). The top-level targets at one corrupted flit in 10,000 (every replay within L + 12, at least 0.68 lines a cycle) are not measured yet.
- `make coverage` and `make formal` (the link-layer and tracker proofs) are not built.
- The new snoop-engine wake-ups for a snoop held by a back-invalidation and by a full take queue, and their assertions, were never triggered by a test.
- CI time on a 2-core machine is not measured. The 2S testbench build alone takes about 35 CPU-minutes, so a 2-core run of the whole `.ci/run` may come close to two hours.

Features not yet built:

- 4S inbound decision table: the proxy runs every request as in 2S, so remote phases, forwarding SnpShared and SnpUnique at the home, and the domain-unique bit are missing, and a 4S read that meets another remote holder is logged as a protocol error. The 4S build is only linted and elaborated, and the 4S per-home read figure is not measured.
- Link-down completion is built in the tracker only. The proxy and snoop engine ignore `link_down`, so die snoops for a lost socket are not answered with the error flag and its presence is kept. A 4S read whose forwarder's link goes down waits for ever. Nothing tests link-down at the top level.
- The register header for software is not written.

Mutants and other weaknesses:

- Mutant rows: M06 has left the table because its line is gone (the fabric port's RSP merge now uses the common merge, whose ready line is row M09), and M31 was drawn in its place with seed 2 and is killed by `test_local_snoop_hit`. M13 (the proxy's reserved flag on a filter answer) moved with the proxy split, and none of the cases tried (`test_backinv`, `test_backinv_busy_set`, `test_backinv_races_owner`, `test_backinv_grant_unacked`) kills it now, so it stays out of CI until a test does. M21 (the proxy entry's error flag at allocation) survives `test_completion_error_flag`, and M30 (a CSR range-read default) survives `test_range_table_registers`. Both may be equivalent, and neither is proved. The other 27 rows run in CI, each against the one test case that killed it on this release's RTL (`make mutants`), and M27 among them is waived as described next.
- Mutant M27 (FIFO write-buffer fill value) survives and is waived: the slots it changes are always written before they are read. `make prove-m27` proved it equivalent at WIDTH 72 and DEPTH 64 (46 minutes); the other FIFO shapes were not run, so the waiver is argued from the RTL for them. The bridge builds contain no RAM-based FIFO, so the line exists only in the FIFO unit tests.
- The fabric port's error-report pick (bad RSP, then DAT, then SNP, then REQ) is still fixed priority.
- Any grant retirement, and any victim end, wakes every waiting proxy entry rather than those of one line, and so does a freed line that meets a finished local snoop in the same cycle.
- The malformed-flit tests at the top level edit flits at the PHY model, which the sender's replay buffer does not see, so they run without corruption.
- The specification's rule that a replay by request does not restart the replay timer is not tested.
- The protocol models leave out link init, replay and link-down, and the pipeline model has no WriteBacks and no 4S remote phases (each model's header lists the rest). `protocol_3s_backinv` takes about 190 s against the 300 s limit and may time out on a loaded machine.
- Model cases that need 4S and have no top-level test: `model_backinv_after_snoop_of_writeback`, `model_cleanunique_gets_compdata` and `model_unique_bit_every_grant`. A snoop meeting a read that has CompData but not Comp, or Comp but not CompData, also needs a forwarding home and is not tested.
