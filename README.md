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
| `make lint test elab mutants` | The CI checks: Verilator `-Wall` and slang on both builds, every test in `dv/tests` (four test files at a time), Yosys elaboration with no latch, loop, undriven or multiply driven net, and the mutant rows marked for CI |
| `make model` | The two Murphi models with every configuration (outside CI, about 25 minutes) |
| `make synth-unit UNIT=<module>` | Synthesis of one unit with the ASAP7 flow and OpenSTA at the slow corner, before placement |
| `make synth` | The same for the full build top (`SYN_TOP`, default `mcb_bridge_4s`) |
| `make mutants-draw`, `make mutants` | Draw mutant rows, and run the rows marked for CI |

`.ci/run` installs the Python packages (cocotb 2.1.0, pytest, pytest-xdist,
PyYAML) and runs `make lint test elab mutants`. The tools themselves (Verilator 5.052, slang, Yosys,
rumur, the OpenROAD flow) are expected on the machine.

## Features

Built and tested in this release:

- Die side: four valid/ready channels each way with skid registers, range decode against a 16-entry table, decode-error completion with the error flag, routing of RSP and DAT by opcode.
- Outbound tracker: 128 entries with a same-line CAM, CompData and Comp in either order, die and link CompAck, WriteBack with its data beat, Evict, and the 64-entry remote-snoop table per link (answered from the writeback buffer once, held behind a partly answered request, or sent to the die).
- Inbound proxy (2S flow): 128 entries, one active transaction per line, filter allocation in parallel with the home phase, CleanUnique presented as ReadUnique, stale WriteBack and Evict, back-invalidation with a CA-B WriteBack for a dirty victim, and the 128-entry grant-acknowledge table.
- Remote-sharer filter: 4,096 sets of 16 ways in four banks of RAM macros, pseudo-LRU victims among ways that are neither busy nor reserved, snoop lookups that never stall, busy marks per proxy transaction.
- Snoop engine: 64 entries (8 reserved for back-invalidations and remote phases), the 4-cycle filter-miss answer, the holds of the specification, gathering and the combined answer.
- Link: 576-bit flits with CRC-32, per-class credits, class arbitration with bounded SNP and RSP wait, slot packing across flits, a 128-flit replay buffer with go-back-N, replay timer and limit, link enable, init handshake and peer-reset detection.
- APB registers: socket ID, range table, link control and status, replay timer and limit, REQ credit split, error log, counters and interrupt.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Link transmit, handshake to PHY flit, idle | 3 (of the 6-cycle REQ budget) | 3 cycles, every class | `make test` (`test_link_pair.py::test_latency`) |
| Link receive, PHY flit to class output, idle | 3 (of the 6-cycle CompData budget) | 3 cycles, every class | `make test` (`test_link_pair.py::test_latency`) |
| SNP and RSP wait with REQ and DAT at full rate from both sides | 16 cycles | 5 cycles at most | `make test` (`test_link_pair.py::test_full_rate`) |
| DAT lines per flit, lines alone | 0.8 ceiling | 0.800 | `make test` (`test_link_pair.py::test_full_rate`) |
| Replay, corrupted flit to its good copy, L = 100 | L + 12 = 112 | 109 to 110 cycles | `make test` (`test_link_pair.py::test_corruption`) |
| Filter proxy operations to different sets | 1 a cycle | 64 in 64 cycles | `make test` (`test_filter.py::test_throughput_with_frees`) |
| REQ accepted to its slot at the PHY, idle link, 2S | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| CompData flit to die DAT valid | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home side, remote REQ flit to die REQ valid, 2S | 6 cycles | 6 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Home CompData to its flit at the PHY | 6 cycles | 5 | `make test` (`test_bridge_2s.py::test_idle_latency`) |
| Filter-miss local snoop to die RSP valid, idle | 4 cycles | 4 | `make test` (`test_bridge_2s.py::test_local_snoop_miss`) |
| Sequential remote reads, L = 100, 40-cycle home, 10,000-cycle window | 0.72 lines a cycle | 0.776 | `make test` (`test_bridge_2s.py::test_seq_read_throughput`) |

Synthesis before placement, slow corner, ideal 2.5 ns clock, `make synth-unit UNIT=<module>` on the 2S parameters:

| Unit | Cells | RAM macros | Worst setup slack |
|---|---|---|---|
| `mcb_csr` | 10,690 | 0 | +915.7 ps |
| `mcb_fabric_port` | 25,192 | 0 | +737.6 ps |
| `mcb_link_tx` | 57,395 | 9 x fakeram7_128x64 | +1118.2 ps |
| `mcb_link_rx` | 60,941 | 40 x fakeram7_64x28 | +720.4 ps |
| `mcb_out_tracker` | 146,327 | 8 x fakeram7_128x64 | +483.2 ps |
| `mcb_in_proxy` | 302,002 | 16 x fakeram7_128x64 | +794.9 ps (only with the flow's memory limit raised, see known issues) |
| `mcb_snoop_engine` | 90,020 | 19 x fakeram7_64x28 | +198.0 ps |
| `mcb_filter`, 4,096 sets | 79,379 | 256 x fakeram7_256x34 | -993.7 ps (missed) |
| `mcb_filter`, 256 sets | 63,150 | 88 x fakeram7_64x28 | +296.3 ps |

The link figures were measured before the link enable was added, and the tracker and proxy figures before their last functional changes. `make synth` of a whole bridge top has not run (see known issues). `make pnr` does not exist yet.

Protocol models, `make model` (rumur, two threads, 300 s limit per run):

| Run | States | Result |
|---|---|---|
| protocol_2s_shared | 2,830,472 | pass |
| protocol_2s_split | 4,852,456 | pass |
| protocol_3s | 329,000 | pass |
| protocol_3s_backinv | 5,996,064 | pass |
| pipeline_1r | 3,151,448 | pass |
| pipeline_2r | 3,800,226 | pass |

What each model leaves out is stated at the top of its file in `dv/protocol`, and the findings are in `doc/design_review.rst`.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason.

- 4S inbound decision table not built: the proxy runs every request as in 2S, so remote phases, forwarding SnpShared and SnpUnique at the home, and the domain-unique bit are missing, and a 4S read that meets another remote holder is logged as a protocol error. The 4S build is only linted and elaborated, and the 4S per-home read figure is not measured.
- Link-down completion is built in the tracker only. The proxy and snoop engine ignore `link_down`, so die snoops for a lost socket are not answered with the error flag and its presence is kept. A 4S read whose forwarder's link goes down waits for ever. Nothing tests link-down at the top level.
- Replay under corruption is measured at the link pair only (109 to 110 cycles against 112 at L = 100). The top-level targets at one corrupted flit in 10,000 (every replay within L + 12, at least 0.68 lines a cycle) are not measured yet.
- The full-rate target at the top level (no SNP or RSP wait over 16 cycles and filter misses answered in 4 with REQ and DAT at full rate from both sides) is measured at the link pair only (5 cycles at most). The top-level test is not written.
- `mcb_filter` at 4,096 sets misses 400 MHz before placement by 993.7 ps: the RAM address, chip-enable and write-enable pins are driven through the combinational arbitration and an unbuffered fan-out to 64 macro pins. The 256-set build meets timing. This is the first timing attempt.
- `mcb_in_proxy` holds three 128 x 42-bit CAM arrays that Yosys infers as memories, which the flow refuses over 4,096 bits, so `make synth` of a whole bridge top stops there. The unit figure above was taken with the limit raised for that run only.
- `make pnr`, `make synth` of the full 4S build and the gate-level test are not built or run.
- `make coverage` and `make formal` (the link-layer and tracker proofs) are not built.
- The register header for software is not written, and the error log is tested at the top level for decode errors only.
- Mutants M10 (tracker snoop-table retire compare), M21 (proxy entry error flag at allocation) and M25 (error IDs of link reports at the top) survive the 2S top-level tests and stay out of CI until a new test kills each. M30 (a CSR range-read default) was not run before this release. The other 26 rows run in CI: 25 were killed by their tests, and M27 is waived as described next.
- Mutant M27 (FIFO write-buffer fill value) survives and is waived: the slots it changes are always written before they are read. The argument is from the RTL and is not yet proved with eqy.
- Snoop engine holds whose release has no broadcast (a proxy transaction leaving its busy phase) rely on a 64-cycle retry, so such a snoop can take up to about 64 extra cycles.
- A stream of snoop lookups to one filter bank holds off proxy operations to that bank for as long as it lasts, because lookups have priority. No bound is set.
- The tracker sends at most one WriteBack every 3 cycles, and its entry and snoop pickers use fixed priority, so a low-priority entry can wait under sustained load.
- Messages dropped from a malformed flit do not return their credits. The error is fatal and logged, but the credits are lost until reset.
- The specification's rule that a replay by request does not restart the replay timer is not tested.
- The protocol models leave out link init, replay and link-down, and the pipeline model has no WriteBacks and no 4S remote phases (each model's header lists the rest). `protocol_3s_backinv` takes about 190 s against the 300 s limit and may time out on a loaded machine.
- Review and model cases without a top-level test yet: `test_backinv_grant_unacked`, `test_dirty_shared`, `test_snoop_miss_during_update`, `test_snoop_stale_writeback`, the snoop-first CleanUnique case, the reserved snoop-table entries under load, the 4S cases, and the model cases in `dv/tests/cases` that the existing tests do not cover.
