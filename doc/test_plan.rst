Maunder-CCB test plan
=====================

Top-level testbench
-------------------

The top-level tests join two bridge instances (four in 4S) through the PHY
model, which delays each direction by L/2 cycles, checks every flit with
``zlib.crc32`` and can corrupt flits at random or by index. On the die side of
each instance the testbench places the following Python components from
``dv/tlm``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Role
   * - ``ChannelDriver``
     - Drives one of the four die input channels from a queue, with random
       gaps in ``valid``.
   * - ``ChannelMonitor``
     - Samples one of the four die output channels, with random backpressure
       on ``ready``.
   * - ``CachingAgent``
     - One die's caching agent. It keeps a MESI state and data per line, has
       at most one request per line, issues ReadShared, ReadUnique,
       CleanUnique, WriteBack, Evict and stores, and answers snoops by the
       mesh rules of the specification.
   * - ``LocalHome``
     - The local home node. It serves the die's own requests for local lines
       and CA-B's requests 40 cycles after they arrive, snoops CA-B through
       ``die_snp_in`` and obeys the local home rules.
   * - ``RefModel``
     - The reference model. Every handshake that a monitor or driver sees is
       passed to ``RefModel.observe``, and the agents report stores, local
       grants and memory writes to it.

``CocotbEnv`` wires these to the ports of each bridge instance. The same agents
and model also run in ``dv/tlm/ideal.py``, a message-level system of ideal
bridges built from the specification's rules, so you can test the model
before any RTL exists (``python3 -m pytest dv/tests/test_refmodel.py``).

Reference model
---------------

The model keeps, for every line, the value of the last store (golden memory)
and the value in the home's memory. For every remote-homed line it keeps the
state that each socket's caching agent holds, as seen at the die ports, and
for every local line the state of the home's own core. It raises
``CoherenceError`` with one of the kinds below at the first violation, so a
failing test names the rule that broke.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Rule checked
   * - ``single_writer``
     - At every grant (die CompData, or a local grant by the home) no other
       socket or core holds the line in E or M, and none holds it at all when
       the grant is E or M.
   * - ``data``
     - Read data, snoop data and WriteBack data equal golden memory at the
       handshake.
   * - ``grant``
     - ReadShared is granted S (E or M only in 4S after another socket held
       the line exclusively). ReadUnique and CleanUnique are granted E or M.
       M is granted exactly when the home's memory is behind golden memory.
   * - ``response``
     - Every request gets exactly one completion of the right kind (CompData
       for reads, Comp in state I for WriteBack and Evict, after the
       WriteData beat), its ``dbid`` is a free tracker entry, and ``err`` is
       set only for a decode error or a lost link.
   * - ``inclusion``
     - A snoop answer to the local home never claims I or no exclusive copy
       while a remote socket still holds the line.
   * - ``filter``
     - No home holds more remote lines in one filter set than it has ways.
   * - ``cab``
     - CA-B requests are ReadShared, ReadUnique or WriteBack for local lines,
       with free IDs, reads only while a remote read is outstanding, and no
       WriteBack while a remote socket owns the line.
   * - ``snoop``, ``protocol``, ``mesh``, ``home``, ``store``
     - Answers and IDs match their requests, and the agents and home obey
       their own rules.
   * - ``quiescent``, ``lost_write``
     - When traffic has drained, no table entry is open, and every line
       without a modified copy has golden memory in the home's memory.

Call ``RefModel.link_down`` when a link goes DOWN, so that error completions
are expected and the lost socket's copies no longer count.

Running the tests
-----------------

Each cocotb test module has a pytest entry that builds its testbench top with
Verilator and ``--assert``, so the bound checkers run. Random tests use fixed
seeds, and every test prints a line for each phase. A test that cannot run
fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``test_refmodel.py``
     - Pure Python. Random traffic on the ideal system (2 and 4 sockets, a
       tight filter that back-invalidates constantly and a roomy one), faults
       injected into the ideal system that the model must catch, the model fed
       by hand, and directed scenarios.
   * - ``test_link_pair.py``
     - The link units alone, joined through the PHY model.
   * - ``test_bridge_2s.py``, ``test_bridge_4s.py``
     - Coherence at the top level.
   * - ``test_replay.py``, ``test_link_down.py``, ``test_reset.py``
     - Link errors and resets at the top level.
   * - ``test_csr.py``
     - APB registers, the error log and the interrupt.
   * - ``test_perf.py``
     - The performance targets.

Directed scenarios are YAML files in ``dv/tests/cases``. A file has ``name``,
``build`` (2S or 4S), ``description``, ``steps`` and ``expect``. A step is
``{at, socket, op, line}`` with ``op`` one of ``read_shared``, ``read_unique``,
``clean_unique``, ``write_back``, ``evict`` and ``store``, or
``{at, op: stall, from, to, class, cycles}`` to hold one link class, and
``line`` is ``[home socket, index]``. An expectation is
``{socket, line, state}`` or ``{violation: kind}``. Files whose steps are
written in prose are checked for these keys only, and each is turned into a
top-level test by hand.

Top-level tests
---------------

Every test below runs with the reference model attached, so each also checks
the model's rules. The columns name what the test adds.

End-to-end reads and writebacks
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_read_shared``
     - One ReadShared from socket 1 for a line homed on socket 0 returns the
       home's data in S, with CompAck at both ends.
     - grant_rs_s
   * - ``test_bridge_2s.py::test_writeback``
     - ReadUnique, store, WriteBack. The home's memory holds the stored value
       and the requester gets Comp.
     - wb_presented
   * - ``test_bridge_2s.py::test_evict``
     - An Evict gets Comp with no CA-B request, and the next local snoop of
       the line gets the fast miss answer.
     - evict, snoop_miss
   * - ``test_bridge_2s.py::test_random``
     - Random traffic from both dies, eight seeds, random backpressure on
       every channel.
     - every cover point of the 2S build

ReadUnique and CleanUnique
^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_read_unique``
     - Granted E from a clean home and M when the home passes dirty data.
     - grant_ru_e, grant_ru_m
   * - ``test_bridge_2s.py::test_clean_unique``
     - CleanUnique from S is presented as ReadUnique and answered CompData.
     - grant_cu_e, grant_cu_m
   * - ``test_bridge_2s.py::test_clean_unique_after_snoop``
     - A SnpUnique invalidates the requester between its CleanUnique and the
       grant. The requester installs the CompData it gets.
     - cu_lost_line

Local snoops
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_snoop_miss``
     - SnpShared and SnpUnique to lines no socket holds get SnpResp I within
       4 cycles.
     - snoop_miss
   * - ``test_bridge_2s.py::test_snoop_hit``
     - SnpShared to a remote M line returns dirty data and leaves S.
       SnpUnique to remote S and M lines invalidates them.
     - snoop_hit_shared, snoop_hit_unique, snoop_dirty
   * - ``test_bridge_2s.py::test_snoop_miss_during_update``
     - Snoop misses to a set under read-modify-write are each answered in 4
       cycles.
     - snoop_miss_rmw
   * - ``test_bridge_4s.py::test_snoop_table_full``
     - 56 local snoops fill the unreserved entries. A 57th waits at
       ``die_snp_in``, and remote phases and back-invalidations still run.
     - snoop_table_full

Same-line conflicts
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_same_line_requests``
     - Two die requests for one line. The second waits at the REQ input until
       the first entry retires, and so does every request behind it.
     - req_same_line_wait
   * - ``test_bridge_2s.py::test_remote_request_during_snoop``
     - A remote request for a line with a local snoop in the snoop table waits
       in its proxy entry.
     - proxy_wait_snoop
   * - ``test_bridge_4s.py::test_random_same_line``
     - Three sockets and the home core on two lines, many seeds.
     - proxy_wait_active

Remote snoops against pending requests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each case holds the requester's link classes so that the snoop arrives in the
named state of the outbound tracker entry.

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_snoop_vs_read_no_response``
     - The snoop goes to the die at once and the die answers from its current
       state.
     - rsnp_read_idle
   * - ``test_bridge_4s.py::test_snoop_vs_read_partial``
     - With CompData or Comp received but not both, the snoop waits until the
       entry retires.
     - rsnp_read_partial
   * - ``test_bridge_2s.py::test_snoop_vs_read_unacked``
     - With the die's CompAck held back, the snoop reaches the die only after
       it.
     - rsnp_read_unacked
   * - ``test_bridge_2s.py::test_snoop_vs_writeback``
     - Before the WriteData beat the snoop waits for it, after it the snoop is
       answered from the writeback buffer. The WriteBack then completes as
       stale.
     - rsnp_wb_before_data, rsnp_wb_after_data, wb_stale
   * - ``test_bridge_2s.py::test_snoop_vs_evict``
     - The snoop is answered SnpResp I and the die is not snooped.
     - rsnp_evict

Back-invalidation
^^^^^^^^^^^^^^^^^

These tests use a build with a small filter (``make pnr`` sizes or smaller) so
that sets fill quickly.

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_backinv_clean``
     - A clean victim is invalidated with no CA-B request.
     - backinv_clean
   * - ``test_bridge_2s.py::test_backinv_dirty``
     - A dirty victim is written back through CA-B before the new request
       goes on.
     - backinv_dirty
   * - ``test_bridge_2s.py::test_backinv_grant_unacked``
     - The victim's grant is unacknowledged while the requester's DAT credits
       are held at zero. The SnpBackInv waits for the CompAck.
     - backinv_grant_hold
   * - ``test_bridge_2s.py::test_backinv_busy_set``
     - Every way of a set is busy. The request waits and retries when a
       transaction in the set ends.
     - alloc_no_victim

Corner cases of the requirements
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_4s.py::test_snoop_between_compdata_and_comp``
     - A SnpUnique arriving between the forwarded CompData and the home's
       Comp of a ReadUnique waits until the entry retires.
     - rsnp_read_partial
   * - ``test_bridge_2s.py::test_writeback_crosses_snoop``
     - A WriteBack crossing a local snoop for the same line, in both arrival
       orders at the home.
     - wb_stale, wb_answered_from_proxy
   * - ``test_bridge_2s.py::test_backinv_races_owner``
     - A back-invalidation of V meets a new request for V from its owner.
       The request waits and allocates again.
     - backinv_owner_race
   * - ``test_replay.py::test_only_ack_corrupted``
     - The flit carrying the only acknowledge is corrupted while the
       transmitter has no credits. The replay timer recovers.
     - replay_timer
   * - ``test_bridge_4s.py::test_forward_before_and_after_comp``
     - Forwarded data arrives before the home's Comp, and after it.
     - fwd_before_comp, fwd_after_comp

4S forwarding
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_4s.py::test_read_shared_forward``
     - With U = 0, a ReadShared is forwarded by the lowest present socket and
       granted S.
     - grant_rs_s_fwd
   * - ``test_bridge_4s.py::test_read_shared_of_modified``
     - With U = 1, a ReadShared invalidates the owner and is granted M for
       dirty data and E for clean.
     - grant_rs_e, grant_rs_m
   * - ``test_bridge_4s.py::test_clean_unique_race``
     - Two sharers race CleanUnique. The loser gets CompData.
     - cu_lost_line
   * - ``test_bridge_4s.py::test_remote_phase_grant_unacked``
     - A remote-phase snoop to a socket with an unacknowledged grant waits.
     - remote_grant_hold
   * - ``test_bridge_4s.py::test_sharing_after_writeback``
     - U is written at every grant and cleared by a local downgrade.
     - u_cleared
   * - ``test_bridge_4s.py::test_random``
     - Random traffic from four dies, eight seeds.
     - every cover point of the 4S build

CSR and errors
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_csr.py::test_registers``
     - Every register's reset value, access type and PSLVERR cases.
     - csr_each
   * - ``test_csr.py::test_range_decode``
     - Lowest matching range wins. A miss and a local home get error
       completions with dbid 1023, and the WriteBack's beat is taken first.
     - decode_miss, decode_local
   * - ``test_csr.py::test_error_log``
     - The first error is captured and held, status bits are sticky and W1C,
       counters count, and ``irq`` follows the enabled status.
     - err_first_held, irq
   * - ``test_csr.py::test_credit_split``
     - REQ_CREDIT_SPLIT is refused while a link is up or when its sum is over
       128, and is used at link-up.
     - credit_split
   * - ``test_bridge_2s.py::test_dirty_shared``
     - The local home answers a CA-B ReadShared with dirty data. The bridge
       logs MCB_ERR_DIRTY_SHARED and grants S. The model is expected to raise
       ``grant`` here, and the test checks that it does.
     - err_dirty_shared
   * - ``test_csr.py::test_protocol_error``
     - A CompAck for a free tracker entry is dropped and logged.
     - err_protocol

Replay and link-down
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_replay.py::test_random_corruption``
     - Coherent traffic while flits are corrupted at random. Nothing is lost
       or duplicated and the model sees no violation.
     - replay_request, replay_timer
   * - ``test_link_down.py::test_replay_limit``
     - The link goes DOWN at the replay limit. Outstanding and new
       transactions complete with ``err`` = 1, snoops for lines the lost
       socket may hold get SnpResp I with ``err`` = 1.
     - link_down_limit, err_completion
   * - ``test_link_down.py::test_peer_reset``
     - One bridge is reset alone in mid-traffic. Every die transaction of the
       other completes, then the other is reset and the link forms again.
     - link_down_peer_reset

Resets
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_reset.py::test_reset_each_alone``
     - Each bridge reset alone, idle and in mid-traffic. No die ready is high
       while in reset, the peer completes with errors, and after both resets
       the link forms again.
     - reset_alone_idle, reset_alone_busy
   * - ``test_reset.py::test_first_cycle_access``
     - After each reset a die request, a die snoop and an APB access are
       offered in the first cycle that ready allows, and each completes.
     - first_cycle_req, first_cycle_snp, first_cycle_apb
   * - ``test_reset.py::test_staggered_release``
     - The two resets are released 0 to L cycles apart (several values). The
       link forms every time.
     - stagger_zero, stagger_full
   * - ``test_reset.py::test_random_initial_state``
     - Verilator random initial state with several seeds, then reset and
       random traffic.
     - (none)

Performance targets
^^^^^^^^^^^^^^^^^^^

The thresholds and events are those of the specification, measured at the
ports with a cycle counter on the 2S build unless stated.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Test
     - Bound
     - Start event
     - End event
   * - ``test_perf.py::test_idle_latency`` (request)
     - 6
     - ``die_req_in`` transfer
     - first ``phy_tx_flit`` with the request's header slot
   * - ``test_perf.py::test_idle_latency`` (CompData)
     - 6
     - ``phy_rx_flit`` with the CompData's last data slot
     - ``die_dat_out_valid`` with that CompData
   * - ``test_perf.py::test_idle_latency`` (home side)
     - 6 (2S), 8 (4S)
     - ``phy_rx_flit`` with the request's header slot
     - ``die_req_out_valid`` with the CA-B request
   * - ``test_perf.py::test_idle_latency`` (home CompData)
     - 6
     - ``die_dat_in`` transfer of the home's CompData
     - first ``phy_tx_flit`` with its header slot
   * - ``test_perf.py::test_snoop_miss_latency``
     - 4
     - ``die_snp_in`` transfer of a snoop no socket holds
     - ``die_rsp_out_valid`` with its SnpResp
   * - ``test_perf.py::test_sequential_reads``
     - ≥ 0.72 lines per cycle
     - cycle 1,000 of traffic, L = 100, 40-cycle home
     - a window of 10,000 cycles, CompData beats counted
   * - ``test_perf.py::test_full_rate``
     - 16 cycles, and 4 for snoop misses
     - SNP or RSP message accepted by the link transmitter
     - first ``phy_tx_flit`` carrying it
   * - ``test_perf.py::test_replay_time``
     - L + 12
     - corrupted sequenced flit at the receiving ``phy_rx_flit``
     - its good replayed copy there
   * - ``test_perf.py::test_throughput_with_errors``
     - ≥ 0.68 lines per cycle
     - as for sequential reads, one flit in 10,000 corrupted each way
     - as for sequential reads
   * - ``test_perf.py::test_4s_per_home_reads``
     - reported
     - as for sequential reads, 4S, default credit split
     - as for sequential reads
   * - ``test_perf.py::test_reads_with_evictions``
     - reported
     - as for sequential reads, with an Evict per read
     - as for sequential reads

Design-review rows
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Test
   * - 1
     - ``test_bridge_2s.py::test_backinv_grant_unacked``,
       ``test_bridge_4s.py::test_remote_phase_grant_unacked``
   * - 2
     - ``test_bridge_2s.py::test_dirty_shared``
   * - 3
     - ``test_bridge_4s.py::test_clean_unique_race``
   * - 4
     - ``test_bridge_4s.py::test_read_shared_of_modified``
   * - 5
     - ``test_perf.py::test_4s_per_home_reads``
   * - 6
     - ``test_bridge_2s.py::test_snoop_miss_during_update``
   * - 7
     - ``test_perf.py::test_reads_with_evictions``
   * - 8
     - ``test_perf.py::test_idle_latency``
   * - 9
     - ``make pnr`` and ``make synth`` reports
   * - 10
     - ``test_link_pair.py::test_bringup``,
       ``test_reset.py::test_staggered_release``
   * - 11
     - ``test_bridge_2s.py::test_writeback_crosses_snoop``
   * - 12
     - ``test_link_pair.py::test_peer_reset``,
       ``test_reset.py::test_reset_each_alone``
   * - 13
     - ``make model``, ``test_bridge_4s.py::test_random_same_line``
   * - D1
     - ``test_bridge_2s.py::test_clean_unique_after_snoop``
   * - D2
     - ``test_bridge_2s.py::test_backinv_busy_set``
   * - D3
     - ``test_bridge_2s.py::test_snoop_stale_writeback``
   * - D4
     - ``test_bridge_4s.py::test_sharing_after_writeback``
   * - D5
     - ``test_link_pair.py::test_peer_reset``
   * - D6
     - ``test_bridge_4s.py::test_snoop_table_full``

Cover points
------------

Each cover point is counted by the testbench from the model's statistics or a
monitor, and the coverage run needs every one at least once.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Event
   * - grant_rs_s, grant_rs_s_fwd
     - ReadShared granted S, from the home or by forwarding (4S)
   * - grant_rs_e, grant_rs_m
     - ReadShared granted E or M (4S)
   * - grant_ru_e, grant_ru_m, grant_cu_e, grant_cu_m
     - ReadUnique and CleanUnique granted E and M
   * - cu_lost_line
     - CleanUnique granted after its requester lost the line
   * - evict, wb_presented, wb_stale, wb_answered_from_proxy
     - Evict completed, WriteBack presented to the home, WriteBack dropped as
       stale, local snoop answered from a proxy WriteBack
   * - snoop_miss, snoop_miss_rmw, snoop_hit_shared, snoop_hit_unique,
       snoop_dirty
     - Local snoop outcomes
   * - snoop_table_full
     - Local snoop waiting at ``die_snp_in``
   * - rsnp_read_idle, rsnp_read_partial, rsnp_read_unacked
     - Remote snoop meeting a read in each tracker state
   * - rsnp_wb_before_data, rsnp_wb_after_data, rsnp_evict
     - Remote snoop meeting a WriteBack or Evict
   * - req_same_line_wait, proxy_wait_active, proxy_wait_snoop
     - Same-line waits at the tracker and the proxy
   * - backinv_clean, backinv_dirty, backinv_grant_hold, backinv_owner_race,
       alloc_no_victim
     - Back-invalidation outcomes and waits
   * - remote_grant_hold, u_cleared
     - Grant-table hold of a remote-phase snoop, U cleared by the local home
   * - fwd_before_comp, fwd_after_comp
     - Arrival order of forwarded data and Comp (4S)
   * - replay_request, replay_timer
     - Replay by request and by timer
   * - link_down_limit, link_down_peer_reset, err_completion
     - Link-down causes and error completions
   * - decode_miss, decode_local, err_dirty_shared, err_protocol,
       err_first_held, irq, credit_split, csr_each
     - CSR and error log
   * - reset_alone_idle, reset_alone_busy, first_cycle_req, first_cycle_snp,
       first_cycle_apb, stagger_zero, stagger_full
     - Resets
