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
       ``die_snp_in`` and obeys the local home rules. It gives its grant and
       snoop IDs in rotation and checks the IDs of CA-B. Every CompAck must
       name a grant whose CompData has been transferred and that no CompAck
       has named yet. A CA-B request must not carry a ``txnid`` that is still
       in use, which a read's is until its CompAck has been transferred on
       ``die_rsp_out`` and a WriteBack's until its Comp has been transferred
       on ``die_rsp_in``. A violation raises ``CoherenceError`` of kind
       ``cab_id``. A test can hold CA-B grants and release them by ``txnid``.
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
       WriteBack while a remote socket owns the line. No WriteBack is
       presented once a local-home snoop taken after CA-B's last E or M
       grant of the line has been answered, unless a link of that home is
       lost.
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

Each cocotb test module has a pytest entry
(``test_bridge_2s.py::test_bridge_2s``, ``test_filter.py::test_filter`` and
``test_link_pair.py::test_link_pair``) that builds its testbench top with
Verilator and ``--assert``, so the bound checkers run, and runs each cocotb
test as its own case. Random tests use fixed seeds, and every test prints a
line for each phase. A test that cannot run
fails. A module or test marked planned is not written yet, and its entry says
what it will check.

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
   * - ``common/test_common.py``
     - The shared blocks alone, and lint and elaboration of their shapes.
   * - ``test_filter.py``
     - The snoop filter alone, in three parameter sets.
   * - ``test_filter_slots.py``
     - The snoop filter with its input slots (``mcb_filter_top``), 16 sets
       and three presence bits.
   * - ``test_link_pair.py``
     - The link units alone, joined through the PHY model.
   * - ``test_link_pair_faults.py``
     - Replays of the link units with two and three corrupted flits.
   * - ``test_bridge_2s.py``
     - Coherence, decode errors, resets and the idle latency and read
       throughput of the 2S build.
   * - ``test_bridge_2s_conflicts.py``, ``test_bridge_2s_rsnoop.py``,
       ``test_bridge_2s_holds.py``, ``test_bridge_2s_backinv.py``,
       ``test_bridge_2s_models.py``, ``test_bridge_2s_fullrate.py``
     - Same-line conflicts, remote snoops against pending requests, the
       holds on one line, back-invalidation races, the protocol model
       cases and the full-rate targets of the 2S build, each with its own
       build folder.
   * - ``test_bridge_4s.py`` (planned)
     - Coherence in the 4S build.
   * - ``test_replay.py``, ``test_link_down.py``, ``test_reset.py`` (planned)
     - Link errors and resets at the top level.
   * - ``test_csr.py`` (planned)
     - APB registers, the error log and the interrupt.
   * - ``test_perf.py`` (planned)
     - The performance targets that ``test_bridge_2s.py`` does not measure.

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
the model's rules. The columns name what the test adds. A test marked planned
is not written yet.

End-to-end reads and writebacks
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_read_remote``
     - Each socket in turn sends one ReadShared for a line homed on the other.
       It gets the home's data in S, with CompAck at both ends.
     - grant_rs_s
   * - ``test_bridge_2s.py::test_writeback``
     - ReadUnique, store, WriteBack. The home's memory holds the stored value
       and the requester gets Comp.
     - wb_presented
   * - ``test_bridge_2s.py::test_evict``
     - An Evict gets Comp with no CA-B request, and the next local snoop of
       the line gets the fast miss answer.
     - evict, snoop_miss
   * - ``test_bridge_2s.py::test_random_mixed``
     - Random traffic from two caching agents on each die, 3,000 requests for
       each of three seeds (11, 23 and 37), with random backpressure on every
       channel.
     - every cover point of the 2S build
   * - ``test_bridge_2s_random.py::test_random_crowded_sets``
     - As ``test_random_mixed``, over 64 lines per home that map to two sets
       of the filter, so back-invalidations run all the time,
       with one flit in 1,500 corrupted in each direction. Three seeds (3, 14
       and 27), 12,000 cycles each, with the counter checks of
       ``test_random_three_hop``. A watchdog fails any transaction open for
       longer than four times the die request bound of the specification.
     - every cover point of the 2S build
   * - ``test_bridge_2s_random.py::test_random_crowded_sets_rsp_ready``
     - The same with ``die_rsp_out_ready`` always high, two seeds (3 and 14).
     - every cover point of the 2S build
   * - ``test_bridge_2s_random.py::test_miss_answer_meets_held_rsp``
     - Three Comps fill a stalled die RSP output while filter-miss answers
       wait for it, then ready rises one cycle in four. The bridge's skid
       checkers must stay quiet.
     - snoop_miss
   * - ``test_bridge_2s_random.py::test_backinv_writebacks_at_stalled_dat``
     - Six dirty victims are back-invalidated while the home's die DAT output
       is stalled, then ready rises one cycle in four. Every CA-B WriteData
       carries the stored value, and the skid checkers stay quiet.
     - backinv_dirty

ReadUnique and CleanUnique
^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_read_unique``
     - Granted E from a clean home and M when the home passes dirty data. An
       upgrade from S is granted E.
     - grant_ru_e, grant_ru_m
   * - ``test_bridge_2s.py::test_clean_unique``
     - CleanUnique from S is presented as ReadUnique and answered CompData.
       A CleanUnique sent after the home core took the line away installs
       the home's dirty data in M.
     - grant_cu_e, grant_cu_m, cu_lost_line
   * - ``test_bridge_2s_rsnoop.py::test_clean_unique_after_snoop``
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
   * - ``test_bridge_2s.py::test_local_snoop_miss``
     - SnpShared, SnpUnique and SnpBackInv to lines no socket holds get
       SnpResp I within 4 cycles.
     - snoop_miss
   * - ``test_bridge_2s.py::test_local_snoop_hit``
     - SnpShared to a remote M line returns dirty data and leaves S or I.
       SnpUnique to remote S and M lines invalidates them.
     - snoop_hit_shared, snoop_hit_unique, snoop_dirty
   * - ``test_bridge_2s_fullrate.py::test_snoop_miss_during_update``
     - Snoop misses to a set under read-modify-write are each answered in 4
       cycles.
     - snoop_miss_rmw
   * - ``test_bridge_4s.py::test_snoop_table_full`` (planned)
     - 56 local snoops fill the unreserved entries. A 57th waits at
       ``die_snp_in``, and remote phases and back-invalidations still run.
     - snoop_table_full
   * - ``test_bridge_2s_snoop_after_grant.py::test_snoop_unique_after_grant``
     - With L = 4, socket 1 reads a line of socket 0 unique with its die
       CompAck held, then stores and writes the line back. The home core's read
       is queued behind the CA-B read, so the local home snoops CA-B from the
       cycle after the CA-B CompAck up to 40 cycles after it. The sweep also
       holds the WriteData beat until the snoop reaches socket 1, fills the
       line's filter set so that the read ends with a RELEASE, sends 48 Evicts
       whose filter operations meet that RELEASE, and holds
       ``die_rsp_out_ready`` of socket 0 until socket 1's CompAck is at the
       home. The value that socket 1 wrote back reaches the local home once.
       After the writeback buffer has answered the snoop with it, no CA-B
       WriteBack of the line follows, and memory ends with the home core's
       newer value. At least one point must have the snoop answered from the
       writeback buffer.
     - (none)
   * - ``test_bridge_2s_snoop_after_grant.py::test_snoop_shared_after_grant``
     - As above with a SnpShared from a ReadShared of the home core.
     - (none)

Same-line conflicts
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s_conflicts.py::test_same_line_requests``
     - A ReadShared whose die CompAck the testbench holds for 60 cycles,
       then an Evict of the same line and a read of another line. The Evict
       may be taken into the same-line store at once, and the read behind it
       is taken while the CompAck is held. The Evict's REQ flit leaves at the
       PHY only after the CompAck that retires the first entry. Both reads get
       CompData with the reference model's data, and the Evict gets Comp
       (state I).
     - req_same_line_wait
   * - ``test_bridge_2s_holds.py::test_remote_request_during_snoop``
     - A remote request for a line with a local snoop in the snoop table waits
       in its proxy entry.
     - proxy_wait_snoop
   * - ``test_bridge_2s_conflicts.py::test_same_line_random``
     - Three caching agents on each die and the home cores on six lines,
       1,500 requests for each of four seeds (5, 19, 42 and 77).
     - proxy_wait_active
   * - ``test_bridge_4s.py::test_random_same_line`` (planned)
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
   * - ``test_bridge_2s_rsnoop.py::test_snoop_vs_read_no_response``
     - The snoop goes to the die at once and the die answers from its current
       state.
     - rsnp_read_idle
   * - ``test_bridge_4s.py::test_snoop_vs_read_partial`` (planned)
     - With CompData or Comp received but not both, the snoop waits until the
       entry retires.
     - rsnp_read_partial
   * - ``test_bridge_2s_rsnoop.py::test_snoop_vs_read_unacked``
     - With the die's CompAck held back, the snoop reaches the die only after
       it.
     - rsnp_read_unacked
   * - ``test_bridge_2s_rsnoop.py::test_snoop_vs_writeback``
     - Before the WriteData beat the snoop waits for it, after it the snoop is
       answered from the writeback buffer. The WriteBack then completes as
       stale.
     - rsnp_wb_before_data, rsnp_wb_after_data, wb_stale
   * - ``test_bridge_2s_rsnoop.py::test_snoop_vs_evict``
     - The snoop is answered SnpResp I and the die is not snooped.
     - rsnp_evict
   * - ``test_bridge_2s_wb_given.py::test_snoop_after_die_gave_data``
     - The die answers a SnpUnique with its WriteBack's data (mesh rule 6),
       and a SnpShared of the line added at the PHY arrives before the
       WriteBack's Comp. It is answered SnpResp I without data. The die's
       answer delay is swept.
     - (none)
   * - ``test_bridge_2s_wb_given.py::test_snoop_before_die_comp``
     - A SnpShared added at the PHY arrives while the home's Comp for the
       die's WriteBack waits on ``die_rsp_out``. It is answered SnpResp I,
       and the die is snooped only after it has taken the Comp.
     - (none)
   * - ``test_bridge_2s_wb_paths.py::test_answer_before_tracker_take``
     - With all 128 tracker entries holding reads, the die's WriteBack is
       taken into the REQ input, and the die sends its WriteData beat with
       state M and then answers the home's SnpShared with the WriteBack's
       data. A SnpShared of the line added at
       the PHY before the WriteBack's Comp is answered SnpResp I without
       data, and memory ends with the home core's newer value. The die's
       answer delay is swept.
     - (none)
   * - ``test_bridge_2s_wb_paths.py::test_comp_held_before_tracker``
     - With ``die_rsp_out_ready`` low, the Comps of up to 32 Evicts are
       queued ahead of the home's Comp for the die's WriteBack. A SnpShared
       of the line added at the PHY after the home core wrote it is
       answered SnpResp I without data. The number of Evicts and the
       snoop's offset after the Comp are swept.
     - (none)
   * - ``test_bridge_2s_wb_once.py`` (nine cases)
     - Nine lines each have an Evict that holds its tracker entry and a
       ReadShared from the other requester. Eight of the ReadShareds fill
       the same-line store and the ninth waits in the REQ input skid, so
       the die's WriteBack waits behind them, either offered on
       ``die_req_in`` or still queued in the die. The die answers the
       home's SnpUnique with the WriteBack's data ahead of the beat
       (``dirty`` = 0) or after it (``dirty`` = 1),
       and a SnpShared of the line added at the PHY follows while the
       home's Comp (when the WriteBack went on the link) is held at the
       PHY, after the die's Comp, or while
       ``die_rsp_out`` holds the die's Comp. It is answered SnpResp I, the
       die gets Comp, the WriteBack's data reaches the home die once, and a
       WriteBack whose beat has ``dirty`` = 0 does not go on the link.
     - (none)
   * - ``test_bridge_2s_wb_beat.py::test_beat_given_after_answer``
     - With all 128 tracker entries holding reads and three more reads
       queued, the die's WriteBack is queued on ``die_req_in`` and the die
       answers the home core's snoop with its data at once. The home's
       answer must come before the tracker drains. The beat then has ``dirty``
       = 0, the WriteBack gets Comp without going on the link, and the local
       home gets the data once. A SnpShared of the line added at the PHY,
       while the WriteBack is queued or after its beat with the die's Comp
       held, is answered SnpResp I, and in the second case the die is not
       snooped.
     - (none)

Back-invalidation
^^^^^^^^^^^^^^^^^

``test_backinv`` fills one set of the full-size filter with 17 lines that map
to it. The stress cases put their lines into two sets of each home, so that sets fill
quickly on the full-size filter.

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_2s.py::test_backinv``
     - Every read into a full set back-invalidates one held line of the set.
       A clean victim is invalidated with no CA-B request, and a dirty victim
       is written back through CA-B with its stored value.
     - backinv_clean, backinv_dirty
   * - ``test_bridge_2s_backinv.py::test_backinv_grant_unacked``
     - The victim's grant is unacknowledged while the requester's DAT credits
       are held at zero. The SnpBackInv waits for the CompAck.
     - backinv_grant_hold
   * - ``test_bridge_2s_backinv.py::test_backinv_busy_set``
     - Every way of a set is busy. The request waits and retries when a
       transaction in the set ends.
     - alloc_no_victim
   * - ``test_bridge_2s_backinv.py::test_backinv_holds_filter_miss``
     - A local snoop of the victim waits for the back-invalidation although
       the filter no longer names it, while unheld misses are answered in 4
       cycles.
     - backinv_snoop_hold
   * - ``test_bridge_2s_backinv.py::test_backinv_waits_for_local_snoop``
     - The SnpBackInv of a victim with a local snoop in the snoop table waits
       for that snoop's answer, and a later local snoop waits for the
       back-invalidation.
     - backinv_waits_snoop
   * - ``test_bridge_2s_stale_presence.py::test_backinv_offered_in_proxy``
     - The snoop table is full, so the victim's back-invalidation waits in
       the proxy's request register while a local snoop of the victim takes
       the owner's unpresented WriteBack and clears it. No SnpBackInv reaches
       the owner, no CA-B WriteBack of the victim follows, and the victim
       ends in memory with its golden value.
     - ``cleared_takes_q`` of the back-invalidation checker
   * - ``test_bridge_2s_stale_presence.py::test_backinv_queued_in_proxy``
     - As above, with the victim's back-invalidation waiting in its proxy
       entry behind another one, so the proxy's own record loses the owner.
     - ``cleared_offers_q`` of the back-invalidation checker
   * - ``test_bridge_2s_victim_active.py::test_victim_writeback_data``
     - A read of a 17th line races the WriteBacks of the 16 lines that fill
       its set, with the offset swept. Every WriteBack's data reaches the
       local home.
     - (none)
   * - ``test_bridge_2s_victim_active.py::test_victim_evict_presence``
     - As above with Evicts of clean lines. No SnpBackInv goes to the socket
       after the home has answered its Evict of the victim, and
       ``a_back_inv_presence`` holds.
     - (none)
   * - ``test_bridge_2s_take_recheck.py::test_take_meets_recheck``
     - A WriteBack waits in the proxy's request pick behind a stalled
       ``die_req_out`` while a read chooses a victim with presence, and the
       local home snoops its line, with the offset from the read swept over
       44 cycles. At one offset the take meets the WriteBack's new sender
       lookup. Every snoop is answered SnpRespData (I, ``dirty`` = 1) with the
       WriteBack's data, no CA-B WriteBack of the line follows, and
       ``a_free_after_grant`` holds.
     - (none)
   * - ``test_bridge_2s_crowded_wait.py::test_crowded_clean_unique``
     - After the filter has cleared after reset, with L = 2 and a local home
       that answers 20 cycles after each request, socket 1 streams
       ReadShared, ReadUnique, CleanUnique, Evict and WriteBack over 63
       lines of one filter set, one request about every second cycle. It
       holds the 64th line X shared, and four times sends a CleanUnique of
       X as the home bridge sends X's SnpBackInv, so the CleanUnique needs a
       victim of its own. The local home grants it 50 cycles after its
       request. Every request of X must be answered within
       5 (L + 50 + 48) + 640 cycles while the stream goes on, and every
       CompData of X carries the data that the reference model expects.
     - (none)
   * - ``test_bridge_2s_crowded_writebacks.py::test_crowded_writeback_stream``
     - As above with a stream in which socket 1 writes back or evicts every
       line soon after reading it, so WriteBacks of the set arrive in almost
       every 100-cycle window. Whenever a SnpBackInv of the set reaches
       socket 1, it sends a ReadUnique of the 64th line, which the local home
       grants 50 cycles after its request, and then writes the line back.
       Every request of the 64th line and of the stream must be answered
       within 5 (L + 50 + 48) + 640 cycles, and the CompData of the 64th
       line carries the reference model's data. Seeds 11, 12 and 13.
     - (none)
   * - ``test_bridge_2s_crowded_load.py::test_crowded_set_open_lines``
     - Socket 1 keeps a request open on each of 128 lines of one filter set
       of home 0 for 8,000 cycles (ReadShared, ReadUnique or CleanUnique for
       a line it does not hold or holds in S, Evict or WriteBack for a line
       it holds), with L = 16, a local home that answers in 40 cycles and a
       die that answers each snoop 10 cycles after it arrives. Every die
       request must end within 5 (L + H + 48) + 640 = 1,160 cycles, and the
       die's snoop answers within 20. Seeds 1, 2 and 3.
     - (none)
   * - ``test_bridge_2s_closed_set_take.py`` (40 cases)
     - Socket 1 fills one set, sends four reads of new lines of the set and
       then the WriteBack of its modified line, which is held on the closed
       set. The local home snoops that line 0 to 39 cycles after the
       WriteBack's ``die_req_in`` transfer. At one offset the snoop takes the
       held WriteBack and its entry is freed in the cycle the set opens.
       Every snoop gets the WriteBack's data, the WriteBack gets Comp I, and
       no checker fires.
     - (none)
   * - ``test_bridge_2s_crowded_sets.py::test_crowded_stream_waits``
     - The kind of stream and CleanUniques that ``test_crowded_clean_unique``
       sends, with every die request of socket 1 held to
       5 (L + 50 + 48) + 640 cycles and the longest wait of each request kind
       reported. Seeds 3, 4 and 5.
     - (none)
   * - ``test_bridge_2s_crowded_sets.py::test_two_crowded_sets``
     - Socket 1 crowds two sets of home 0 whose indices differ only in the
       top bit. The first takes the same kind of stream over 39 lines with
       CleanUniques of a 40th, and the second takes requests over 40 lines
       sent one at a time, whose allocations find a way at their first try.
       Every request must be answered within 5 (L + 50 + 48) + 640 cycles.
       A read of the second set must be answered within 2 (L + H + 48) + 640
       cycles and its WriteBacks and Evicts within (L + H + 48) + 640, with
       H = 20, because such a request meets nothing on its line and waits
       only for the link, its own round trip and its victim's
       back-invalidation. Seeds 5, 6 and 7.
     - (none)
   * - ``test_bridge_4s_victim_active.py::test_read_of_dirty_victim``
     - Socket 1 holds V in M, the oldest line of a full set. Socket 3 reads
       V unique while socket 2 reads a 17th line of the set, from 10 cycles
       before to 40 cycles after. Socket 3 gets V's dirty value, and no CA-B
       read of V reaches the local home before V's CA-B WriteBack.
     - backinv_dirty

Corner cases of the requirements
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_bridge_4s.py::test_snoop_between_compdata_and_comp`` (planned)
     - A SnpUnique arriving between the forwarded CompData and the home's
       Comp of a ReadUnique waits until the entry retires.
     - rsnp_read_partial
   * - ``test_bridge_2s.py::test_writeback_crosses_snoop``
     - A WriteBack crossing a local snoop for the same line, in both arrival
       orders at the home, once with the WriteData beat held back, and once
       with a back-invalidation of the line behind the snoop.
     - wb_stale, wb_answered_from_proxy
   * - ``test_bridge_2s_backinv.py::test_backinv_races_owner``
     - A back-invalidation of V meets a new request for V from its owner.
       The request waits and allocates again.
     - backinv_owner_race
   * - ``test_bridge_2s_holds.py::test_home_phase_snoop``
     - A local snoop meets a proxy transaction that the local home has not
       yet granted and is answered ahead of the grant.
     - snoop_home_phase
   * - ``test_bridge_2s_holds.py::test_writeback_answered_from_proxy``
     - A local snoop meets an unpresented proxy WriteBack whose sender is
       present and is answered from its line buffer. The WriteBack gets Comp
       with no home phase.
     - wb_answered_from_proxy
   * - ``test_bridge_2s_holds.py::test_writeback_answered_behind_grant``
     - As above, with the WriteBack waiting behind its sender's
       unacknowledged grant of the line (RSP credits held).
     - wb_answered_from_proxy
   * - ``test_bridge_2s_holds.py::test_snoop_stale_writeback``
     - A local snoop meets an unpresented WriteBack whose sender already
       answered a crossing snoop, and gets SnpResp I, not the old data.
     - wb_stale
   * - ``test_bridge_2s_holds.py::test_writeback_home_phase_snoop``
     - A local snoop meets a presented WriteBack and waits for the local
       home's Comp.
     - snoop_wait_wb
   * - ``test_bridge_2s_models.py::test_grant_recorded_at_home_grant``
     - With the requester's DAT credits held, a local snoop after the CA-B
       CompAck waits for the requester's CompAck.
     - grant_hold
   * - ``test_bridge_2s_models.py::test_request_behind_own_compack``
     - A CleanUnique that overtakes its own CompAck waits for it at the home.
     - req_wait_grant
   * - ``test_bridge_2s_models.py::test_grant_entry_reserved_before_home``
     - With the grant table full, a request is not presented until an entry
       frees.
     - grant_table_full
   * - ``test_bridge_2s_dat_hold.py::test_answer_held_over_release``
     - With the requester's DAT credits held and all 128 tracker entries
       holding reads, the die's WriteBack waits in the REQ input skid with
       its WriteData in the fabric port, and die SnpRespData queue until one
       is refused at the tracker's DAT input. When one read completes, the
       WriteBack is taken and its WriteData released while the answer is
       still offered. The handshake checker holds on ``trk_dat_in``, and
       memory ends with the die's value.
     - (none)
   * - ``test_bridge_2s_compack_id.py::test_compack_waits_six_grants``
     - Socket 1 sends 128 ReadShared of distinct lines of home 0, which fill
       every proxy entry, and the local home holds their grants. With
       ``die_rsp_out_ready`` low the home grants six of them and socket 1
       sends 16 more reads. ``die_rsp_out_ready`` then rises and the home
       grants the rest. No CA-B request reuses a ``txnid`` before its
       CompAck has been transferred, every CompAck names an outstanding grant
       once, and every read completes in S with the home's data.
     - (none)
   * - ``test_bridge_2s_compack_id.py::test_compack_waits_sweep`` (seeds 1
       and 2)
     - As above with 4, 5 and 6 grants, of the highest proxy entries or of a
       seeded spread, and the other reads granted after or before
       ``die_rsp_out_ready`` rises, six rounds in one run.
     - (none)
   * - ``test_bridge_2s_compack_id.py::test_random_compack_stalls`` (seeds
       1 and 2)
     - Socket 1 keeps a request open on each of 160 lines in four sets of
       home 0, whose local home answers CA-B in 120 cycles, so freed proxy
       entries are taken at once. Every die output drops its ready for 8 to
       80 cycles at a time, and the home core works on the same lines. The
       local home's ID checks and the reference model run throughout, and the
       case fails if no back-invalidation was sent or no CA-B ID was reused.
     - (none)
   * - ``test_bridge_4s_compack_id.py`` (five cases)
     - The three cases above on 4S with home 0, whose 128 held reads come
       from sockets 1, 2 and 3 (43, 43 and 42, the REQ credits of each
       link). The sweep grants the lowest entries or a seeded spread. In the
       random case each socket keeps requests open on 48 lines of its own,
       spread over the filter, and all three share 48 lines of two crowded
       sets, where reads also run remote phases.
     - (none)
   * - ``test_replay.py::test_only_ack_corrupted`` (planned)
     - The flit carrying the only acknowledge is corrupted while the
       transmitter has no credits. The replay timer recovers.
     - replay_timer
   * - ``test_bridge_4s.py::test_forward_before_and_after_comp`` (planned)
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
   * - ``test_bridge_4s.py::test_read_shared_forward`` (planned)
     - With U = 0, a ReadShared is forwarded by the lowest present socket and
       granted S.
     - grant_rs_s_fwd
   * - ``test_bridge_4s.py::test_read_shared_of_modified`` (planned)
     - With U = 1, a ReadShared invalidates the owner and is granted M for
       dirty data and E for clean.
     - grant_rs_e, grant_rs_m
   * - ``test_bridge_4s.py::test_clean_unique_race`` (planned)
     - Two sharers race CleanUnique. The loser gets CompData.
     - cu_lost_line
   * - ``test_bridge_4s.py::test_remote_phase_grant_unacked`` (planned)
     - A remote-phase snoop to a socket with an unacknowledged grant waits.
     - remote_grant_hold
   * - ``test_bridge_4s.py::test_sharing_after_writeback`` (planned)
     - U is written at every grant and cleared by a local downgrade.
     - u_cleared
   * - ``test_bridge_4s_random.py::test_random_three_hop``
     - Random traffic from two caching agents on each of the four dies, every
       socket over every home's 64 lines, which share two sets of the
       filter, so remote phases, three-hop forwarding and back-invalidations
       run together. Every link direction corrupts one flit in 1,500 and every
       die channel stalls at random. Two seeds (5 and 21), 10,000 cycles
       each. The drain checks every transaction's completion, credits, the
       replay of each corrupted flit, and the CRC, SEQUENCE and REPLAY
       counters against the corrupted flits.
     - every cover point of the 4S build
   * - ``test_bridge_4s_protocol.py::test_reads_meet_at_accept``
     - Two ReadUnique of one line reach the home together. The one accepted
       second looked the line up before the first one's allocation, so it
       must be decided on its own allocation: one CA-B read, and one
       forwarding SnpUnique to the first requester.
     - none
   * - ``test_bridge_4s_protocol.py::test_read_alone_with_backinv``
     - A read that no other socket holds, whose allocation needs a
       back-invalidation, reaches the local home exactly once.
     - none
   * - ``test_bridge_4s_u_bit.py::test_evict_leaves_unique_bit``
     - A sharer's Evict completes after another socket's ReadUnique was
       granted E. A later ReadShared sends the owner a forwarding SnpUnique
       and is granted E or M. The Evict is swept over 0 to 24 cycles.
     - u_cleared
   * - ``test_bridge_4s_u_bit.py::test_downgrade_before_release``,
       ``test_bridge_4s_u_bit.py::test_downgrade_at_compack``
     - A local SnpShared follows a ReadUnique's CA-B CompAck by 0 to 39
       cycles (10-cycle local home), or by one or two cycles and later
       (1-cycle local home), while a ReadShared of the line waits. Once the
       snoop has been answered, the ReadShared gets a forwarding SnpShared
       and S.
     - u_cleared
   * - ``test_bridge_4s_update_race.py::test_read_beside_held_update``
     - A ReadShared of a line whose owner (E, U = 1) a local SnpUnique leaves
       in I, swept over 24 one-cycle steps around the cycle in which the
       snoop's filter update reaches the home filter, while a third socket
       reads three other lines of the same filter set. The owner is never
       snooped again after its I answer and forwards no data, and at least
       one step has the read's filter operation compared while the update
       waits at the update port.
     - none
   * - ``test_bridge_4s_wb_emptied.py::test_local_snoop_after_writeback_taken``
     - A forwarding SnpUnique is answered from the owner's writeback buffer
       while its WriteBack waits at the home. A local SnpUnique, swept over
       0 to 63 cycles after the forward, snoops the new holder, is never
       answered from the stale WriteBack's buffer, and no CA-B WriteBack
       follows.
     - wb_stale
   * - ``test_bridge_4s_wb_snoop_order.py`` (six cases)
     - Home 0 holds two WriteBacks of line X. Socket 3's is live and waits
       unpresented behind socket 2's ReadShared, which is offered on
       ``die_req_out`` with ``die_req_out_ready`` low. Socket 1's is stale,
       because socket 3 took X from socket 1's writeback buffer while that
       WriteBack waited for REQ credit. The local home's SnpBackInv or
       SnpUnique of X must be answered SnpRespData (I, ``dirty`` = 1) with
       socket 3's value and no snoop on any link, both WriteBacks get Comp,
       no CA-B WriteBack of X is offered, and every later read returns the
       value that the home core writes after the snoop. Socket 2's reads of
       other lines steer the proxy entries, so the live and stale
       WriteBacks take entries 127 and 0, 10 and 11, or 126 and 127, each
       with both snoops.
     - wb_answered_from_proxy, wb_stale
   * - ``test_bridge_4s_wb_once.py`` (13 cases)
     - The cases of ``test_bridge_2s_wb_once.py`` between home socket 1 and
       owner socket 2, and four with the snoop a forwarding SnpUnique for a
       ReadUnique of socket 3. A forwarded WriteBack's data never reaches
       the home die.
     - (none)
   * - ``test_bridge_4s_presence_order.py::test_evict_after_clean_unique``
     - Home 2. Two sharers hold a line, one sends CleanUnique and the other
       an Evict 0 to 24 cycles later, so the Evict completes after the
       grant of E. A third socket's ReadShared then sends the owner one
       forwarding SnpUnique and is granted E or M, and the evicting socket
       is not snooped after it answered I.
     - u_cleared
   * - ``test_bridge_4s_presence_order.py::test_release_pending_at_downgrade``
     - A sharer's CleanUnique is granted E by a 1-cycle local home, and the
       home core's ReadShared follows the CompData to CA-B by 0 to 28
       cycles while another socket's ReadUnique waits. A remote-phase
       SnpUnique sent after the local SnpShared was answered does not
       forward, and a SnpUnique without forwarding is followed by a CA-B
       ReadUnique.
     - u_cleared
   * - ``test_bridge_4s_presence_order.py::test_local_unique_beside_lookup``
     - Two sharers hold a line, and the home core's ReadUnique and write
       meet another socket's ReadShared sent from 12 cycles before to 36
       cycles after it. A sharer that answered I is never snooped again,
       and the reference model checks the read's data and every grant.
     - none
   * - ``test_bridge_4s_crowded_wait.py::test_crowded_set_two_senders``
     - Two remote sockets keep requests open on 63 lines of one filter set of
       home 0 with every die ready input high (L = 8, H = 20). A CleanUnique
       of a 64th line of that set, sent 1,000 cycles in, must complete
       within 6 (L + H + 48) + 640 = 1,096 cycles, the 2S die request bound
       with one more round trip for its remote phase. The other requests
       are watched for a hang at four times that bound.
     - none
   * - ``test_bridge_4s_comp_order.py::test_snoop_in_routed_comp_flit``,
       ``test_snoop_after_routed_comp``
     - Socket 1 writes back 16 lines to each of the three homes, whose Comps
       are held at their dies and let go together, so every link of socket
       1 offers a Comp in each cycle. A SnpShared of the last line to home 0
       is added at the PHY to the flit of that line's Comp, or to the next
       flit with room, while the Comp waits behind the other Comps. It is
       answered SnpResp I, and socket 1 sends the line's data to home 0
       once. There is no 2S form of this case, because every 2S RSP consumer
       takes a message in the cycle it is offered, so a Comp never waits
       behind another RSP message and a later snoop cannot reach the tracker
       first.
     - (none)

CSR and errors
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_csr.py::test_registers`` (planned)
     - Every register's reset value, access type and PSLVERR cases.
     - csr_each
   * - ``test_csr.py::test_range_decode`` (planned)
     - Lowest matching range wins. A miss and a local home get error
       completions with dbid 1023, and the WriteBack's beat is taken first.
     - decode_miss, decode_local
   * - ``test_bridge_2s.py::test_decode_error``
     - Every request kind to an unmapped address and to a local line gets an
       error completion with dbid 1023 and sends nothing over the link, and a
       WriteBack's beat is taken before its Comp. ERR_STATUS, the DECODE
       counter and the first-error capture are read back, and ``irq``
       follows the enabled status bit.
     - decode_miss, decode_local, err_first_held, irq
   * - ``test_csr.py::test_error_log`` (planned)
     - The first error is captured and held, status bits are sticky and W1C,
       counters count, and ``irq`` follows the enabled status.
     - err_first_held, irq
   * - ``test_csr.py::test_credit_split`` (planned)
     - REQ_CREDIT_SPLIT is refused while a link is up or when its sum is over
       128, and is used at link-up.
     - credit_split
   * - ``test_bridge_2s_holds.py::test_dirty_shared``
     - The local home answers a CA-B ReadShared with dirty data. The bridge
       logs MCB_ERR_DIRTY_SHARED and grants S. The model is expected to raise
       ``grant`` here, and the test checks that it does.
     - err_dirty_shared
   * - ``test_csr.py::test_protocol_error`` (planned)
     - A CompAck for a free tracker entry is dropped and logged.
     - err_protocol
   * - ``test_bridge_2s_apb_reset.py::test_undefined_bits``
     - Every writable register is written with all ones and all zeros and
       read back. Bits that the register table does not define read 0.
     - (none)

Replay and link-down
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_replay.py::test_random_corruption`` (planned)
     - Coherent traffic while flits are corrupted at random. Nothing is lost
       or duplicated and the model sees no violation.
     - replay_request, replay_timer
   * - ``test_link_down.py::test_replay_limit`` (planned)
     - The link goes DOWN at the replay limit. Outstanding and new
       transactions complete with ``err`` = 1, snoops for lines the lost
       socket may hold get SnpResp I with ``err`` = 1.
     - link_down_limit, err_completion
   * - ``test_bridge_2s_linkdown_proxy.py::test_lost_requester_in_proxy``,
       ``test_bridge_4s_linkdown_proxy.py::test_lost_requester_in_proxy``
     - The link to a requester is cut while its reads and WriteBacks wait at
       a slow local home. The requester gets error completions, the home's
       proxy finishes each transaction towards its local home (every grant
       acknowledged, WriteBack data in memory), and no sequenced flit leaves
       on the DOWN link. In 4S the two other sockets then run random traffic
       over 24 lines of the same filter set.
     - link_down_limit, err_completion
   * - ``test_bridge_2s_linkdown_proxy.py::test_backinv_victim_of_lost_socket``,
       ``test_bridge_4s_linkdown_proxy.py::test_backinv_victim_of_lost_socket``
     - A back-invalidation waits for the answer of a socket whose link is
       then cut. At DOWN it counts that socket as I, the victim gets no CA-B
       WriteBack, a local snoop of the victim held behind it is answered
       SnpResp I without ``err``, and the new read goes on (in 4S it completes
       at the surviving requester without ``err``).
     - link_down_limit, backinv_clean
   * - ``test_bridge_4s_lost_forwarder.py`` (eight cases)
     - Socket 2 is sent a forwarding SnpShared or SnpUnique for socket 1's
       read and is reset, or loses only its link to the home, before its
       answer reaches the home, with and without a local-home snoop of the
       line waiting behind the remote phase and with the forwarded CompData
       sent or not. Socket 1's read, the local snoop and every CA-B request
       of the line must complete, socket 1 gets no CompData from the home,
       the home's Comp names socket 2, with ``err`` = 1 unless a control case
       lets the answer arrive first, and the line is read and written again
       by the other sockets. A sweep moves the reset over 31 cycles.
     - link_down_limit, err_completion
   * - ``test_bridge_4s_snoop_target_down.py`` (two cases)
     - A remote phase has one target, the holder, which is reset so that
       its link to the home goes DOWN from 2 cycles before the home samples
       the request to 27 cycles after. The holder keeps the line in E for a ReadUnique
       (at homes 0, 1 and 3), or shares it in S with a higher socket for a
       ReadShared (at homes 0, 2 and 3). Every bring-up resets the holder
       once, with each home's request timed for its own offset, so ten
       bring-ups cover the 30 offsets. A home sends at most one snoop of the
       line, the phase's forwarding snoop to the holder. Once the holder's
       link is DOWN, the forwarding SnpShared may go to the other S holder
       instead, which must forward the line in S and keep its copy, and the
       home's Comp then names it without ``err``. A snoop to the holder on
       the PHY must end in a Comp with ``err`` = 1 that names the holder and
       no home phase. With no snoop on the PHY the home phase grants the
       line without ``err``, unless the home names the holder in such a
       Comp. The read and its CompAck end within the die request bound, and
       every survivor's ERR_STATUS reads PEER_RESET alone.
     - link_down_limit, err_completion
   * - ``test_bridge_2s_wb_down.py::test_given_beat_after_down``
     - The requester die answers the home core's snoop with its held
       WriteBack's data, and the link is then cut. Once both sides are DOWN
       the die offers the WriteBack and its beat with ``dirty`` = 0. The
       WriteBack must get Comp (state I, ``err`` = 1), and no WriteData
       reaches the home die after the cut.
     - link_down_limit, err_completion
   * - ``test_bridge_2s_wb_buffer_down.py::test_buffer_answers_over_link_down``
     - The requester writes back twelve modified lines, and the home snoops
       each one. The requester has no DAT credit, so most snoops still wait
       to read the writeback buffer when the link is cut. Every WriteBack
       completes with ``err`` = 1, and its entry must stay out of use until
       its buffer has been read (``a_buffer_kept_for_snoop``,
       ``a_buffer_answer_of_writeback``). The die then takes all 128 entries
       with its CompAcks held.
     - link_down_limit, err_completion
   * - ``test_bridge_4s_link_wait.py::test_requests_beside_disabled_link``
     - Socket 0 reads a line of socket 3 with its link 2 disabled, then four
       lines of sockets 1 and 2. The four are sent at once and complete
       within twice the idle round trip plus 100 cycles while the first
       waits, and the first completes once link 2 is UP.
     - none
   * - ``test_bridge_4s_link_wait_more.py::test_second_request_beside_disabled_link``
     - As above, with a second requester of socket 0 reading the line of
       socket 3 before the four. The four are sent and complete within the
       same bound of their issue, and both reads of the line complete, one
       after the other, once link 2 is UP.
     - none
   * - ``test_bridge_4s_link_wait_more.py::test_store_full_beside_disabled_link``
     - Socket 0 reads a line of socket 3 with its link 2 disabled, then nine
       more requesters of socket 0 read the same line, and then a line of
       socket 1. The read of socket 1's line is not sent within 2,000 cycles
       while link 2 stays disabled, because the tenth read of the line waits
       at the tracker input behind the 8 full slots. Once link 2 is UP, the
       ten reads complete in the order ``die_req_in`` took them, the k-th
       (from 1) within k times twice the idle round trip plus 100 cycles of
       the link coming up, the read of socket 1's line within twice that
       bound, and every requester holds the line in S with the golden data.
     - none
   * - ``test_bridge_4s_link_wait_more.py::test_same_line_stream``
     - Socket 2 holds a line of socket 1 in S. Six requesters of socket 0
       read the line back to back, then a line of socket 3. Every request is
       taken on ``die_req_in`` within 22 cycles of the issue, the read of
       socket 3's line completes within twice the idle round trip plus 100
       cycles, and the six reads complete in the order they were taken, the
       k-th (from 0) within k + 2 times that bound, each in S with the golden
       data.
     - none
   * - ``test_bridge_4s_link_wait_more.py::test_link_limit_beside_disabled_link``
     - Socket 0 reads 32 lines of socket 3 while its link 2 is disabled, then
       two lines of sockets 1 and 2, which are sent and complete within twice
       the idle round trip plus 100 cycles. Two more reads for socket 3 and
       two more for sockets 1 and 2 follow, and those two do not complete
       within 2,000 cycles while link 2 stays disabled. Every read completes,
       with data matching the golden memory, once link 2 is UP.
     - none
   * - ``test_bridge_4s_link_wait_more.py::test_writebacks_beside_link_without_credit``
     - In each of three rounds socket 0 holds four lines of socket 3 and four
       of socket 1 in M. Home 3 is slowed to 1,500 cycles while socket 0 has
       its whole REQ credit window of reads outstanding there, with 0, 4 or 8
       more waiting for that credit. The die writes back the lines of socket
       3, then those of socket 1. The WriteBacks to socket 1 complete within
       208 cycles of their issue (L = 8 and a 20-cycle home), the others once
       home 3 answers, and both homes' memories hold the written data.
     - none
   * - ``test_bridge_4s_link_wait_more.py::test_forward_beside_init_link``,
       ``test_bridge_4s_link_wait_more.py::test_forward_beside_disabled_link``
     - Socket 1 holds one line of socket 0 in M and one in E, and its link to
       socket 2 is in INIT (or DISABLED). Socket 2 reads both lines, then
       socket 3 does. Socket 2's reads complete within 416 cycles of their
       issue and socket 3's within 832 (L = 8 and a 20-cycle home), with the
       grants of the decision table for reads, and the data matches the
       golden memory.
     - none
   * - ``test_bridge_4s_req_fullrate.py::test_req_bursts_from_three_links``
     - Sockets 1, 2 and 3 each send home 0 exactly their REQ credits of
       ReadShared at full rate, in one cycle and staggered. Every read
       completes with the golden data, the home presents every line once,
       and no PROTOCOL error is logged.
     - none
   * - ``test_link_down.py::test_peer_reset`` (planned)
     - One bridge is reset alone in mid-traffic. Every die transaction of the
       other completes, then the other is reset and the link forms again.
     - link_down_peer_reset
   * - ``test_bridge_2s_replay_repeat.py::test_first_replay_corrupted``,
       ``test_bridge_2s_replay_repeat.py::test_two_replays_corrupted``
     - Under sequential reads at L = 100, a flit and its first replayed copy
       (or first two) are corrupted. Each corrupted copy is followed by the
       next copy within L + 12 cycles, and every CompData reaches the die
       once and in link order.
     - replay_request

Resets
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Test
     - Checks
     - Cover points
   * - ``test_reset.py::test_reset_each_alone`` (planned)
     - Each bridge reset alone, idle and in mid-traffic. No die ready is high
       while in reset, the peer completes with errors, and after both resets
       the link forms again.
     - reset_alone_idle, reset_alone_busy
   * - ``test_bridge_2s.py::test_reset_mid_traffic``
     - Both bridges and dies are reset together in mid-traffic. A die
       request, a die snoop and an APB read are offered in the first cycle
       that ready allows, and each completes. Every die ready rises within 4
       cycles of release, and the request, decoded before the range table is
       programmed, gets a decode-miss completion.
     - first_cycle_req, first_cycle_snp, first_cycle_apb
   * - ``test_bridge_2s.py::test_staggered_release``
     - The two resets are released 0 to 3L cycles apart (seven cases at
       L = 40, either socket first). The link forms every time and a read
       from each socket completes.
     - stagger_zero, stagger_full
   * - ``test_reset.py::test_random_initial_state`` (planned)
     - Verilator random initial state with several seeds, then reset and
       random traffic.
     - (none)
   * - ``test_bridge_2s_apb_reset.py::test_transfer_in_reset``
     - An APB write is held across the reset release, its setup edge swept
       from four edges before the release to the third edge after it. It completes
       only after the internal reset has ended and then takes effect, and a
       LINK_CTRL write held this way brings the link up.
     - (none)
   * - ``test_bridge_2s_apb_reset.py::test_access_cut_by_reset``
     - One bridge is reset alone in the access cycle of a LINK_CTRL write.
       The write is held through the reset, completes at the third edge after
       the release without an error, and takes effect on the reset registers.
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
   * - ``test_bridge_2s.py::test_idle_latency`` (request)
     - 6
     - ``die_req_in`` transfer
     - first ``phy_tx_flit`` with the request's header slot
   * - ``test_bridge_2s.py::test_idle_latency`` (CompData)
     - 6
     - ``phy_rx_flit`` with the CompData's last data slot
     - ``die_dat_out_valid`` with that CompData
   * - ``test_bridge_2s.py::test_idle_latency`` (home side)
     - 6
     - ``phy_rx_flit`` with the request's header slot
     - ``die_req_out_valid`` with the CA-B request
   * - ``test_bridge_4s.py::test_idle_latency`` (home side, all 12 socket
       pairs)
     - 8
     - ``phy_rx_flit`` with the request's header slot
     - ``die_req_out_valid`` with the CA-B request
   * - ``test_bridge_2s.py::test_idle_latency`` (home CompData)
     - 6
     - ``die_dat_in`` transfer of the home's CompData
     - first ``phy_tx_flit`` with its header slot
   * - ``test_bridge_2s.py::test_local_snoop_miss``
     - 4
     - ``die_snp_in`` transfer of a snoop no socket holds
     - ``die_rsp_out_valid`` with its SnpResp
   * - ``test_bridge_2s.py::test_seq_read_throughput``
     - ≥ 0.72 lines per cycle
     - cycle 1,000 of traffic, L = 100, 40-cycle home
     - a window of 10,000 cycles, CompData beats counted
   * - ``test_bridge_2s_fullrate.py::test_full_rate``
     - 16 cycles, and 4 for snoop misses
     - SNP or RSP message accepted by the link transmitter
     - first ``phy_tx_flit`` carrying it
   * - ``test_perf.py::test_replay_time`` (planned)
     - L + 12
     - each corrupted copy of a sequenced flit at the receiving
       ``phy_rx_flit``
     - the next copy of that flit there
   * - ``test_perf.py::test_throughput_with_errors`` (planned)
     - ≥ 0.68 lines per cycle
     - as for sequential reads, one flit in 10,000 corrupted each way
     - as for sequential reads
   * - ``test_perf.py::test_4s_per_home_reads`` (planned)
     - reported
     - as for sequential reads, 4S, default credit split
     - as for sequential reads
   * - ``test_perf.py::test_reads_with_evictions`` (planned)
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
     - ``test_bridge_2s_backinv.py::test_backinv_grant_unacked``,
       ``test_bridge_4s.py::test_remote_phase_grant_unacked`` (planned)
   * - 2
     - ``test_bridge_2s_holds.py::test_dirty_shared``
   * - 3
     - ``test_bridge_4s.py::test_clean_unique_race`` (planned)
   * - 4
     - ``test_bridge_4s.py::test_read_shared_of_modified`` (planned)
   * - 5
     - ``test_perf.py::test_4s_per_home_reads`` (planned)
   * - 6
     - ``test_bridge_2s_fullrate.py::test_snoop_miss_during_update``
   * - 7
     - ``test_perf.py::test_reads_with_evictions`` (planned)
   * - 8
     - ``test_bridge_2s.py::test_idle_latency``,
       ``test_bridge_4s.py::test_idle_latency``
   * - 9
     - ``make pnr`` report (planned); ``make synth`` of a full build top
       (planned; unit synthesis runs with ``make synth-unit``)
   * - 10
     - ``test_link_pair.py::test_bringup``,
       ``test_bridge_2s.py::test_staggered_release``
   * - 11
     - ``test_bridge_2s.py::test_writeback_crosses_snoop``
   * - 12
     - ``test_link_pair.py::test_peer_reset``,
       ``test_reset.py::test_reset_each_alone`` (planned)
   * - 13
     - ``make model``,
       ``test_bridge_2s_conflicts.py::test_same_line_random``,
       ``test_bridge_4s.py::test_random_same_line`` (planned)
   * - D1
     - ``test_bridge_2s_rsnoop.py::test_clean_unique_after_snoop``
   * - D2
     - ``test_bridge_2s_backinv.py::test_backinv_busy_set``
   * - D3
     - ``test_bridge_2s_holds.py::test_snoop_stale_writeback``
   * - D4
     - ``test_bridge_4s.py::test_sharing_after_writeback`` (planned)
   * - D5
     - ``test_link_pair.py::test_peer_reset``
   * - D6
     - ``test_bridge_4s.py::test_snoop_table_full`` (planned)

Unit and link tests
-------------------

These modules test the reference model, the shared blocks, the snoop filter and
the link units without the top-level testbench.

Reference model
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``test_refmodel.py::test_random_traffic``
     - Random traffic on the ideal system with 2 and 4 sockets, a tight and a
       roomy filter and four seeds. The expected grants, snoops and
       completions occur and no violation is raised.
   * - ``test_refmodel.py::test_local_home_passing_dirty_data``
     - A local home that passes dirty data leads to M grants.
   * - ``test_refmodel.py::test_fault_is_caught``
     - Each fault injected into the ideal system raises a violation of an
       expected kind.
   * - ``test_refmodel.py::test_response_without_request``,
       ``test_refmodel.py::test_two_exclusive_grants``,
       ``test_refmodel.py::test_exclusive_grant_while_home_core_shares``,
       ``test_refmodel.py::test_stale_read_data``,
       ``test_refmodel.py::test_read_shared_granted_exclusive_in_2s``,
       ``test_refmodel.py::test_clean_grant_of_dirty_line``,
       ``test_refmodel.py::test_snoop_answer_must_follow_remote_holders``,
       ``test_refmodel.py::test_filter_capacity``,
       ``test_refmodel.py::test_error_completion_only_after_link_down``,
       ``test_refmodel.py::test_decode_error_completion``,
       ``test_refmodel.py::test_writeback_completion_needs_its_data``,
       ``test_refmodel.py::test_lost_write_at_quiescence``,
       ``test_refmodel.py::test_given_beat_carries_no_data``,
       ``test_refmodel.py::test_given_beat_marked_dirty``,
       ``test_refmodel.py::test_beat_marked_given_without_answer``,
       ``test_refmodel.py::test_beat_state_ignored``
     - The model is fed handshakes by hand, and each test checks that one
       rule is raised with its kind, or that a legal sequence is accepted.
   * - ``test_refmodel.py::test_cab_writeback_before_local_snoop``,
       ``test_refmodel.py::test_cab_writeback_after_local_snoop``
     - A CA-B WriteBack presented before a local-home snoop of its line is
       accepted. One presented after the snoop's answer, with no E or M
       grant to CA-B in between, raises ``cab``.
   * - ``test_refmodel.py::test_read_shared_forwarded_from_open_writeback``,
       ``test_refmodel.py::test_read_shared_granted_m_after_writeback_completes``
     - In 4S a ReadShared may be granted M with the dirty line while another
       socket's WriteBack of it from M is still open, because that socket's
       writeback buffer answers a forwarding SnpUnique. Once the WriteBack
       has completed, the same grant is refused.
   * - ``test_refmodel.py::test_built_in_scenario``
     - The built-in directed scenarios on the ideal system.
   * - ``test_refmodel.py::test_case_files``
     - Every file in ``dv/tests/cases`` is parsed, and those with runnable
       steps are played on the ideal system.

Shared blocks
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``common/test_common.py::test_crc32``
     - The CRC-32 block.
   * - ``common/test_common.py::test_ram``
     - The RAM wrapper in each shape used.
   * - ``common/test_common.py::test_fifo``
     - The FIFO in each shape used.
   * - ``common/test_common.py::test_skid``
     - The skid buffer.
   * - ``common/test_common.py::test_rr_arb``
     - The round-robin arbiter with 1, 4, 5 and 8 requesters.
   * - ``common/test_common.py::test_reset_sync``
     - The reset synchronizer.
   * - ``common/test_common.py::test_lint_and_elab``
     - Lint and elaboration of each shape.

Snoop filter
^^^^^^^^^^^^

The cocotb tests run with 16 sets and one presence bit and with 16 sets and
three presence bits. Eight of them also run with the full 4,096 sets and one
presence bit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``test_filter.py::test_reset_state``
     - Lookups, updates, releases and first allocations straight after
       reset.
   * - ``test_filter.py::test_fill_set``
     - Filling a set, the victim taken by the seventeenth line and the
       reserved way.
   * - ``test_filter.py::test_victim_choice``
     - Victim choice over many rounds.
   * - ``test_filter.py::test_retry_all_busy``
     - RETRY when every way is busy or reserved.
   * - ``test_filter.py::test_release_reserved``
     - A victim way stays reserved until it is released.
   * - ``test_filter.py::test_invalidate_on_zero``
     - An update or release to presence 0 invalidates the way.
   * - ``test_filter.py::test_unique_bit``
     - Writing, keeping and clearing U (three presence bits only).
   * - ``test_filter.py::test_free_victim``
     - The free port clears busy marks, so a freed way becomes a victim.
   * - ``test_filter.py::test_alloc_replaces_mark``
     - An allocation with a marked tag moves the mark.
   * - ``test_filter.py::test_free_same_cycle``
     - A free in the same cycle as an allocation, update or release.
   * - ``test_filter.py::test_retry_marked_reserved``
     - Retries against marked and reserved ways.
   * - ``test_filter.py::test_throughput_with_frees``
     - Back-to-back requests while the free port pulses every cycle.
   * - ``test_filter.py::test_lookup_bypass``
     - Snoop lookups around each write to a line and in every cycle of
       back-to-back proxy operations.
   * - ``test_filter.py::test_stall_same_set``
     - Dependent operations on one set, offered back to back.
   * - ``test_filter.py::test_same_set_back_to_back``
     - Allocations, updates, releases, marking and unmarking updates of one
       set back to back, alone and between snoop-engine updates and lookups
       of the set. Alone, one must be taken at least every other cycle.
   * - ``test_filter.py::test_throughput``
     - Request rate, alone and under snoop lookups.
   * - ``test_filter.py::test_snoop_update_port``
     - The snoop-engine update port alone and together with the proxy port.
   * - ``test_filter.py::test_random_seed1``,
       ``test_filter.py::test_random_seed2``
     - Random traffic over hot and random sets.
   * - ``test_filter.py::test_model_victim_rules``,
       ``test_filter.py::test_model_busy_marks``
     - The Python model of the filter on its own.
   * - ``test_filter.py::test_names_complete``
     - Every cocotb test runs in at least one parameter set.
   * - ``test_filter_slots.py::test_held_update_lookup``,
       ``test_filter_slots.py::test_held_update_alloc``
     - A read lookup, or an allocation hit, answered after a snoop-engine
       update of its line was taken shows the update's presence clear and U
       clear.
   * - ``test_filter_slots.py::test_held_update_back_to_back``
     - A lookup and an allocation of one line back to back, with the line's
       update taken between them. Both answers show the update.
   * - ``test_filter_slots.py::test_held_update_victim``
     - An allocation whose only eligible victim has an update taken before
       the answer reports the victim's presence and U with the update
       applied.
   * - ``test_filter_slots.py::test_update_taken_after_answer``
     - An update taken after an answer leaves that answer unchanged and shows
       in the next one.

In the filter-slot tests the expected answers come from the filter model, in
which an update is applied in the cycle the update port takes it and a proxy
operation in the cycle it is answered. Each case also checks that the update
was taken after the operation it aims at and by that operation's compare
cycle, or was waiting in its slot in that cycle, and looks every line of the
case up afterwards.

Link units
^^^^^^^^^^

The two link units are joined through the PHY model, and a scoreboard checks
every delivered message and the credit count on each side.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``test_link_pair.py::test_bringup``
     - The link forms at L = 100 and L = 4 with the resets released 0, 1, L/2
       and L cycles apart, and messages offered in the first cycle out of
       reset are delivered.
   * - ``test_link_pair.py::test_traffic``
     - Each class alone, then mixed random traffic with backpressure at
       L = 100.
   * - ``test_link_pair.py::test_credits``
     - A sender stops at the advertised credits and sends again once one is
       freed. The REQ advertisement is fixed at link-up.
   * - ``test_link_pair.py::test_latency``
     - Idle latency of each class. REQ and DAT take at most 3 cycles from
       handshake to flit and from flit to receive valid.
   * - ``test_link_pair.py::test_full_rate``
     - Under full REQ and DAT load, SNP and RSP wait at most 16 cycles for
       their flit, and DAT alone reaches 0.8 lines per flit.
   * - ``test_link_pair.py::test_corruption``
     - Single, mid-line, burst and random corruption, a lost replay request,
       past the sequence wrap. A corrupted replayed copy, also of the last
       flit of a burst, is followed by its next copy within L + 12 cycles
       and starts one more replay. A flit corrupted while the receiver waits
       starts none. The replay time is reported against L + 12.
   * - ``test_link_pair.py::test_replay_compound``
     - A single corrupted flit is followed by its replayed copy within
       L + 9 cycles. The replayed copies of n and n+1, the originals of n and
       n+1, and the replayed copies of n and n+2 around a good copy of n+1 are
       corrupted in turn. Each next copy arrives within L + 12 cycles, and the
       receiver asks for, and the sender starts, exactly two replays, or one
       for the originals, whose second bad CRC comes within the replay loop.
   * - ``test_link_pair.py::test_replay_quiet_wait``
     - Two idle flits are corrupted on a quiet link, more than a replay loop
       apart, and then the first flit of the next burst. The receiver asks on
       each, and the next copy of the flit arrives within L + 12 cycles with
       no replay by the timer.
   * - ``test_link_pair.py::test_replay_request_single_carrier``
     - The originals of n and n+1 are corrupted, and so is the first flit
       that carries the receiver's request. The receiver asks once, and the
       next copies arrive within L + 12 cycles with no replay by the timer.
   * - ``test_link_pair.py::test_idle_ack_lost``
     - The only acknowledge is lost while the sender has no REQ credits. The
       replay timer recovers with no duplicate delivered.
   * - ``test_link_pair.py::test_replay_timer``
     - The last flits of a burst are dropped or corrupted with the replay
       requests lost, and the replay timer recovers.
   * - ``test_link_pair.py::test_replay_limit``
     - With every flit corrupted the link goes DOWN at the replay limit,
       stays DOWN and discards offered messages.
   * - ``test_link_pair.py::test_peer_reset``
     - One side is reset alone in mid-traffic. The other goes DOWN with one
       peer-reset pulse, and the link forms again after its own reset.
   * - ``test_link_pair.py::test_credit_overflow``
     - One credit returned above the advertised count is flagged and
       ignored.
   * - ``test_link_pair.py::test_malformed``
     - A flit with a reserved opcode is dropped and counted as a protocol
       error.
   * - ``test_link_pair.py::test_drops``
     - Flits lost on the PHY are recovered by replay.
   * - ``test_link_pair.py::test_window``
     - At L = 300 the replay window nearly fills and traffic still completes.
   * - ``test_link_pair.py::test_bringup_faults``
     - The link forms with 30 % of flits corrupted during bring-up.
   * - ``test_link_pair.py::test_replay_limit_low``
     - With a replay limit of 1, isolated errors recover, and two replays
       without progress take the link down.
   * - ``test_link_pair.py::test_random_soak``
     - Four seeds of random L, credits, replay timer, traffic, corruption
       and loss.
   * - ``test_link_pair.py::test_checker_sensitivity``
     - A message altered on the wire with its CRC rewritten is reported by
       the scoreboard.
   * - ``test_link_pair.py::test_snoop_behind_rsp``
     - B takes no RSP message, so A spends its 128 RSP credits. A then offers
       one to three RSP messages and a snoop, in the cycle of the last RSP
       message or 0 to 5 cycles after it, and B frees one RSP credit at a
       time. The snoop stays off the wire until its last earlier RSP message
       goes, then goes in that flit, and B delivers it after every earlier
       RSP message.
   * - ``test_link_pair.py::test_disabled``
     - Disabled sides deliver and accept nothing, and the link forms once
       both are enabled at several staggers.
   * - ``test_link_pair.py::test_epoch_resync``
     - A corrupted flit is recovered by the replay request, or by the timer
       when the requests are dropped, as the receiver epoch changes.
   * - ``test_link_pair.py::test_reset_reenable``
     - One side is reset alone and left disabled, then both are reset and
       enabled. The link forms and messages offered earlier are delivered.
   * - ``test_link_pair.py::test_flit_codec``
     - Flit coding against the CRC examples of the interface specification,
       and a packing round trip.
   * - ``test_link_pair.py::test_names_complete``
     - Every cocotb test has its own pytest case.
   * - ``test_link_pair_faults.py::test_quiet_burst_forward``,
       ``test_quiet_burst_reverse``, ``test_steady_forward``,
       ``test_steady_reverse``, ``test_burst_quiet_forward``,
       ``test_burst_quiet_reverse``
     - At L = 100 one A->B flit F is corrupted: the first flit of a burst on
       a quiet link, a flit of steady traffic both ways, or the last flit of
       a burst. A second corruption is swept over every flit sent in the next
       2L + 20 cycles, A->B or B->A. Every corrupted copy that its receiver
       still needs is followed by its next copy within L + 12 cycles, and
       neither side replays by its timer.
   * - ``test_link_pair_faults.py::test_three_single_carrier``
     - In each shape F and the A->B flit after it are corrupted, and so is
       one B->A flit sent 0 to 15 cycles after F reaches B. Checked as
       above.
   * - ``test_link_pair_faults.py::test_three_burst_end``
     - F is the last flit of a burst, and both its replayed copies, or an
       idle flit 1 to 8 cycles after F and the first replayed copy, are
       corrupted. Checked as above.
   * - ``test_link_pair_faults.py::test_three_quiet_wait``
     - Two idle flits are corrupted on a quiet link, 400 and 1 to 350 cycles
       before a burst, and then F, the burst's first flit. Checked as above.
   * - ``test_link_pair_faults.py::test_three_recovered``
     - Both replayed copies of F, or the flit after F and the first replayed
       copy, are corrupted in steady traffic and at the start of a burst,
       where later flits let the receiver ask again. F and the two flits
       after it are corrupted in each shape. The first replayed copy and one
       B->A flit around the first carrier of the next request are corrupted
       in steady traffic and at the end of a burst. Checked as above.
   * - ``test_link_pair_faults.py::test_retoggle_before_replay``
     - A sends at full rate. F and the first three B->A flits that carry
       B's request are corrupted, so the replay reaches B R + 3 cycles after
       F. An A->B sequenced flit sent 100 to 108 cycles after F is corrupted,
       and one sent 109 to 111 cycles after F arrives good and ahead before
       the replay. Checked as above.
   * - ``test_link_pair_faults.py::test_short_wait_epoch``
     - On a quiet link the idle flit before a burst and the burst's second
       flit F are corrupted, so B leaves its first wait on the burst's first
       flit and waits again one cycle later. The two B->A flits that follow
       B's first request are corrupted. Checked as above.
   * - ``test_link_pair_faults.py::test_loop_after_replayed_probe``
     - B's first sequenced flit is corrupted, so its round trip contains a
       replay, and so is the B flit that opens the next round trip. A's
       first new flit after that and its first replayed copy are corrupted.
       Checked as above, with the credit and counter checks of a sweep.
   * - ``test_link_pair_faults.py::test_names_complete``
     - Every cocotb test has its own pytest case.

Cover points
------------

Each cover point will be counted by the testbench from the model's statistics
or a monitor, and the coverage run needs every one at least once. The counting
is planned, so no test reports these points yet.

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
