=============
Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. They tried to break it
by working concrete cases through it step by step (operations meeting on the
same line or table entry, full queues, errors and resets in mid-operation) and
by recomputing its latency and throughput budgets, and they reported only
faults they could show with a failing case. The plan was fixed as shown. A
second pass worked further cases through the fixed plan, and its rows are
numbered D1 to D6. The last column names the test or run that covers each
row, as it is named in ``dv``.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - Socket A is granted line V, but the CompData waits behind DAT traffic
       with no credits. V is then picked as a victim, and the SnpBackInv
       overtakes the CompData. A answers I, the filter drops V, and A then
       installs V with no filter entry. A 4S remote-phase snoop fails the
       same way.
     - critical
     - Every snoop to socket S for line L, whatever its origin, waits while
       the grant table holds L for S. A transaction's own snoops are exempt
       from the line holds only.
     - ``test_bridge_2s_backinv.py::test_backinv_grant_unacked``, and
       ``test_bridge_4s.py::test_remote_phase_grant_unacked``, not yet
       written
   * - 2
     - A local core holds L in M. A remote ReadShared is answered with dirty
       data to CA-B and granted S. The remote socket drops its clean copy,
       and the modification is lost.
     - critical
     - The local home must answer a CA-B ReadShared with clean data only. A
       dirty answer is logged as MCB_ERR_DIRTY_SHARED.
     - ``test_bridge_2s_holds.py::test_dirty_shared``
   * - 3
     - 4S. Q and R share L with U = 0 and both send CleanUnique. Q wins and
       writes (M, U = 1). R's CleanUnique then sends a SnpUnique that does
       not forward, Q's dirty data reaches the home with nowhere to go, and
       R gets Comp without data.
     - critical
     - With U = 1 every request's remote phase is a SnpUnique with the
       lowest holder forwarding. Dirty data that reaches the home in a
       remote phase goes to the requester as CompData (M), and a CleanUnique
       may be answered with CompData.
     - ``test_bridge_4s.py::test_clean_unique_race``, not yet written
   * - 4
     - 4S. R holds L in M (U = 1). Q's ReadShared sends a forwarding
       SnpShared, so R keeps S with the dirty data while Q is granted M.
     - critical
     - Forwarding SnpShared is used only when U = 0. With U = 1 the forward
       invalidates, and Q gets M for dirty data, else E.
     - ``test_bridge_4s.py::test_read_shared_of_modified``, not yet written
   * - 5
     - 4S. One home's 43 REQ credits over a credit loop of about 155 cycles
       carry only 0.28 lines per cycle of sequential reads, while the other
       proxy entries sit idle.
     - major
     - None in the design. The 128 proxy entries are fixed across three
       links, and sharing them needs a credit give-back protocol. The split
       is a CSR set before link-up, the throughput targets apply to 2S, and
       the README states the 4S figure.
     - ``test_perf.py::test_4s_per_home_reads``, not yet written
   * - 6
     - A local snoop that misses in a set with a read-modify-write in flight
       stalls two cycles and is answered in 6 cycles against the 4-cycle
       target.
     - critical
     - A snoop lookup never stalls. It has priority at the filter banks and
       reads the newest set contents from a write in flight or in the write
       buffer.
     - ``test_bridge_2s_fullrate.py::test_snoop_miss_during_update`` and
       ``test_bridge_2s_fullrate.py::test_full_rate``
   * - 7
     - A remote cache that evicts one line per read sends an Evict per read.
       Each Evict's home phase held a proxy entry, needing 1.44 REQ credits
       per cycle against 0.83, and 32 SNP credits did not match the 64-entry
       snoop table.
     - major
     - Evict and the back-invalidation of a clean victim need no home phase,
       because the local home's record of CA-B may be a superset. SNP credits
       are 64. Streaming with an evicting remote cache stays bounded (about
       0.47 lines per cycle), and the README states it.
     - ``test_perf.py::test_reads_with_evictions``, not yet written
   * - 8
     - The home-side path from a remote REQ flit to die REQ valid needs the
       proxy CAM and a filter read and compare, 7 to 8 cycles, not 6.
     - major
     - In 2S the request is presented at once with the filter allocation in
       parallel (6 cycles). In 4S the budget is 8 cycles.
     - ``test_bridge_2s.py::test_idle_latency`` (2S: 6 cycles measured) and
       ``test_bridge_4s.py::test_idle_latency`` (4S: 9 cycles measured, one
       over the budget)
   * - 9
     - The 2S build with full tables is about 95,000 cells, with about 68,000
       in CAM flops, and does not route within 24 GB.
     - critical
     - Every table size is a parameter. ``make pnr`` reduces sizes or places
       units separately from the same configuration and SDC, as decided at
       closure and stated in the README.
     - ``make pnr`` and ``make synth`` reports, not yet run
   * - 10
     - Both sides send init flits for L/2 cycles. After link-up the peer's
       init flits still in flight look like a peer reset, so every bring-up
       ends with the link DOWN.
     - critical
     - Init flits carry init-seen. A side starts on an init with init-seen or
       on any non-init flit, and takes an init as a peer reset only after the
       peer's first non-init flit.
     - ``test_link_pair.py::test_bringup`` and
       ``test_bridge_2s.py::test_staggered_release``
   * - 11
     - A's WriteBack (D1) reaches B's proxy while a local-home snoop of B is
       out to A. A answers D1 from its writeback buffer, the local home grants
       a local core, which writes D2, and then the proxy presents the old
       WriteBack, so D1 overwrites D2.
     - critical
     - The proxy starts no transaction on a line with a local-home snoop in
       the snoop table, so the crossing WriteBack then finds A no longer
       present and is dropped as stale.
     - ``test_bridge_2s.py::test_writeback_crosses_snoop`` (both arrival
       orders), ``test_bridge_2s_rsnoop.py::test_snoop_vs_writeback`` and
       ``test_bridge_2s_holds.py::test_writeback_answered_from_proxy``
   * - 12
     - One bridge is reset alone. The other stops using the link, and its
       local home's snoops and its outstanding reads never complete, so its
       die hangs.
     - major
     - On link-down every transaction that needs the link completes with
       ``err``, die snoops for lines that socket may hold are answered I with
       ``err``, and the filter drops its presence. The link forms again once
       this bridge is reset too.
     - ``test_link_pair.py::test_peer_reset`` for the link, and
       ``test_reset.py::test_reset_each_alone`` for the die, not yet
       written
   * - 13
     - It was unclear whether a proxy entry that only waits behind a
       same-line transaction keeps its socket's presence from being cleared.
     - minor
     - Only the active transaction on a line counts. Waiting entries set no
       presence until they become active.
     - ``make model`` (message protocol model),
       ``test_bridge_2s_conflicts.py::test_same_line_random`` in 2S, and
       ``test_bridge_4s.py::test_random_same_line``, not yet written
   * - D1
     - Q holds L in S and sends CleanUnique. Before it reaches the home, a
       snoop invalidates Q's copy. The home presents CleanUnique to the local
       home, which answers Comp without data, so Q owns a line it has no data
       for.
     - critical
     - Every CleanUnique home phase is presented as ReadUnique, and the
       requester always receives CompData (E or M), never a dataless Comp.
     - ``test_bridge_2s.py::test_clean_unique`` checks that every CleanUnique
       gets CompData, and ``test_bridge_2s_rsnoop.py::test_clean_unique_after_snoop``
       is the snoop-first variant
   * - D2
     - The pseudo-LRU victim has an active proxy transaction in its home
       phase. The back-invalidation waits for it, so the new request waits
       on the local home while holding its proxy entry, and the local home
       may wait on CA-B.
     - critical
     - Each filter way has a busy bit while a transaction or
       back-invalidation is on its line. Victims are chosen only among ways
       neither busy nor reserved, and with none eligible the request waits
       in its proxy entry and retries when a transaction in that set ends.
     - ``test_filter.py::test_retry_marked_reserved``, the filter checker's
       rule that no victim is a busy way, and
       ``test_bridge_2s_backinv.py::test_backinv_busy_set``
   * - D3
     - A local-home snoop is answered from an unpresented proxy WriteBack
       whose sender had already answered a crossing snoop from its writeback
       buffer. The local home receives old data for a line that has been
       written since.
     - critical
     - The WriteBack's line buffer answers a local-home snoop only while its
       sender is still present in the filter for the line. Otherwise the
       WriteBack is ignored and the present sockets are snooped.
     - ``test_bridge_2s_holds.py::test_snoop_stale_writeback``
   * - D4
     - 4S. A held L in E (U = 1) and its Evict is in flight. Q's ReadShared
       snoops A, gets no data and is granted S by the local home, but U stays
       1. A local core then reads L in S without a snoop of CA-B. R's
       ReadShared takes the U = 1 path, invalidates Q and is granted E, and
       R writes while the local core keeps its old copy.
     - critical
     - U is written on every grant to a remote socket, 1 for E or M and 0 for
       S, and is also cleared when the local home downgrades CA-B.
     - ``test_bridge_4s.py::test_sharing_after_writeback``, not yet written
   * - D5
     - A bridge reset alone receives its peer's sequenced flits, still in
       flight, before any init flit and starts the link on them. The peer
       then takes the reset bridge's init flits as a peer reset and goes
       DOWN, while the reset bridge is UP and sends requests that are never
       answered.
     - critical
     - Non-init flits are ignored for the start rule and the peer-reset rule
       until an init flit has been received, and init flits are sent until
       the link is UP. A DOWN link sends idle flits, so a bridge reset alone
       waits in INIT until its peer is reset too.
     - ``test_link_pair.py::test_peer_reset``
   * - D6
     - Local-home snoops take all 64 snoop-table entries and wait on lines
       whose proxy transactions are in a remote phase or back-invalidation.
       Those transactions need a snoop-table entry to send their own snoops,
       so nothing moves.
     - critical
     - Eight of the 64 entries, with their line buffers, are reserved for
       proxy remote phases and back-invalidations. Local-home snoops use the
       other 56 and wait at the SNP input when those are full.
     - ``test_bridge_4s.py::test_snoop_table_full``, not yet written, and
       ``make model`` (pipeline model), not yet written

Protocol model findings
=======================

The two Murphi models (``make model``) were written from the fixed plan and
run before the tracker, proxy, filter and snoop-engine RTL was started. Each
counterexample below was a real fault of the plan. The specification carries
each fix, and ``dv/tests/cases`` holds a directed test description for each.

The models were later changed to release every hold as the RTL does. A held
request or snoop sleeps, and only the event that ends its hold wakes it (a
freed entry, a retired grant, the end of a back-invalidation, the local home's
Comp for a WriteBack, or a snoop leaving the snoop table), so a missed wake-up
leaves a state in which nothing moves and is reported as a deadlock. The
pipeline model also delivers the events of a cycle to entries that decide to
sleep in that cycle, as the RTL does during a lookup. No run of the changed
models found a counterexample.

A copy of each model with one wake-up removed was reported as a deadlock. In
the message model the proxy's wake was removed for a local snoop leaving the
snoop table, and a request held behind that snoop was never woken. In the
pipeline model a back-invalidation held behind a local snoop woke only when
that snoop's entry was freed, not when the snoop was held behind the
back-invalidation itself, and both waited for ever.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Counterexample
     - Severity
     - Fix
     - Covered by
   * - M1
     - The local home grants CA-B and takes its CompAck, then snoops CA-B
       again. The CompData to the requester still waits for DAT credits and
       the grant table is written only when it leaves, so the snoop reaches
       the requester first and clears its presence. The CompData then
       installs an uncovered copy.
     - critical
     - The grant-table entry is reserved before the home phase and written
       when the grant is decided, before the CompData leaves.
     - ``make model``; case ``model_grant_recorded_at_home_grant`` and
       ``test_bridge_2s_models.py::test_grant_recorded_at_home_grant``
   * - M2
     - A requester's CompAck is overtaken by its next request for the same
       line, and the proxy would record a second grant of the line to the
       same socket.
     - major
     - A request from socket S for line L waits while the grant table holds
       L for S.
     - ``make model``; case ``model_request_behind_own_compack`` and
       ``test_bridge_2s_models.py::test_request_behind_own_compack``
   * - M3
     - A remote WriteBack in its home phase has cleared its sender's
       presence. A local-home snoop then misses and its SnpResp I reaches the
       local home before the WriteBack, which serves stale memory.
     - critical
     - A local-home snoop waits while a proxy WriteBack for its line is
       presented and not yet completed by the local home.
     - ``make model``; case ``model_writeback_home_phase_snoop`` and
       ``test_bridge_2s_holds.py::test_writeback_home_phase_snoop``
   * - M4
     - A line whose local-home snoop is already out is chosen as a victim.
       The back-invalidation takes the dirty data, the snoop answers I, and
       the local home reads stale memory before the victim's WriteBack.
     - critical
     - The back-invalidation of a line waits while a local-home snoop for it
       is in the snoop table. Both models check this rule.
     - ``make model``; case ``model_backinv_waits_for_local_snoop`` and
       ``test_bridge_2s_backinv.py::test_backinv_waits_for_local_snoop``
   * - M5
     - A local snoop for the victim arrives in the cycle its way is rewritten
       for the new line, misses, and is answered I while the owner still
       holds the line.
     - critical
     - The back-invalidation hold is checked before the filter-miss answer.
       The 4-cycle target applies to snoops that no hold delays.
     - ``make model``; case ``model_backinv_holds_filter_miss`` and
       ``test_bridge_2s_backinv.py::test_backinv_holds_filter_miss``
   * - M6
     - The local home's grant finds the grant table full. While the proxy
       waits for a free entry, the local home snoops, finds no grant entry
       and snoops the requester before its grant is recorded.
     - critical
     - The proxy reserves a grant-table entry before it presents the request.
     - ``make model``; case ``model_grant_entry_reserved_before_home`` and
       ``test_bridge_2s_models.py::test_grant_entry_reserved_before_home``
   * - M7
     - The back-invalidation of V waits behind a local snoop of V and keeps
       the presence it captured. The owner meanwhile writes V back, answers
       the local snoop from its writeback buffer, and the local core writes
       V again. The SnpBackInv then gets the same buffered data a second time,
       and the victim's WriteBack overwrites the newer value at the local
       home.
     - critical
     - A requesting bridge answers only the first snoop that meets its
       WriteBack with the buffered data. Every later snoop during that
       WriteBack is answered SnpResp I without data.
     - ``make model`` (``protocol_3s_backinv``) and
       ``test_bridge_2s.py::test_writeback_crosses_snoop`` (two snoops during
       one WriteBack)

Values captured at one event and used at a later one
====================================================

A back-invalidation that waited in its proxy entry for a free snoop-table
entry kept the victim presence that the filter gave at victim choice, and so
snooped a socket that a local-home snoop had cleared in the meantime. The
records below were read for the same shape, a value captured at one event and
used at a later one while other events can change it. Each was read in the RTL
of the proxy, the snoop engine, the tracker and the filter, and a row marked
as run names the test or checker that exercises it.

.. list-table::
   :header-rows: 1
   :widths: 17 15 15 30 23

   * - Record
     - Captured at
     - Used at
     - What can change it between
     - Result
   * - Back-invalidation targets (``ent_victim_pres`` in the proxy, the
       request register towards the snoop engine, ``targets_q`` in the
       snoop table)
     - Victim choice (filter answer)
     - SnpBackInv to each socket
     - The filter update of a local-home snoop that passed its holds before
       the victim was chosen, for example one answered from the sender's
       unpresented WriteBack. The victim's way already belongs to the new
       line, so only the back-invalidation's record can lose the socket.
     - Fault while the back-invalidation waited in the proxy, fixed in this
       version. The snoop engine's broadcast of a leaving snoop carries the
       cleared presence, which the proxy entries, the offered request and
       the table drop. Run by ``test_bridge_2s_stale_presence.py`` (the
       request in the proxy's output register, and in its entry behind
       another one), which fails on the previous RTL, and checked by
       ``a_back_inv_presence``.
   * - Remote-phase targets and kind (4S, ``ent_targets_q`` and
       ``ent_kind_q`` in ``mcb_in_proxy_remote``)
     - Filter ALLOC answer of the read (presence and U)
     - Remote-phase snoops
     - A local-home snoop of the line passes its holds while the read waits
       for its decision or its snoop-table entry, because ``prx_cam_busy``
       covers victims only. A SnpShared then leaves the U owner in S, and a
       take of an unpresented WriteBack clears its sender. The table drops
       cleared sockets only from back-invalidations, and unforwards only a
       phase that finds the snoop still in the table.
     - Fault, found by reading and not run. Q can be granted E while a local
       core holds S, or be sent a sender's old data in M. Not fixed in this
       version (see the cases below).
   * - Local-snoop targets kept across a retry (``keep_s3``)
     - First lookup of an ordered snoop
     - Lookup after its hold ends
     - Remote requests of the line wait while the snoop is in the table, and
       a WriteBack waits for lookups in flight. A victim choice moves the
       presence to the back-invalidation, which waits for the snoop.
     - No fault found.
   * - Local-snoop targets from decision to send (``targets_q``)
     - Snoop-engine decision
     - Snoop to each socket
     - Same as above. A lost socket is masked by ``down_q`` at the send.
     - No fault found.
   * - WriteBack sender check (``ent_checked_q``)
     - Filter answer of the sender lookup
     - Presentation and its presence clear
     - A take by a local snoop sets ``ent_taken_q`` and drops the offer. A
       victim choice clears every check. A WriteBack arriving while a local
       snoop of its line is in the table does not activate.
     - No fault found.
   * - Dirty victim data (bank 1) and its line
     - Back-invalidation end
     - CA-B WriteBack of the victim
     - A local snoop of the victim waits for that WriteBack's Comp.
     - No fault found.
   * - U written at the grant (RELEASE)
     - Home CompData state
     - Filter write at RELEASE
     - A local SnpShared before the grant is ordered first by the local home.
       One after it waits for Q's CompAck, which the bridge sends only after
       the allocation ends.
     - No fault found.
   * - Filter busy marks and reserved ways
     - Allocation and victim choice
     - Free or RELEASE
     - Busy and reserved ways are never victims, and the link-drop sweep
       keeps them.
     - No fault found.
   * - Forwarder named by the home's Comp (4S tracker)
     - Comp taken
     - Forwarded CompData taken
     - The forwarder's link going DOWN completes the read with ``err``.
     - No fault found (the held entries after a link loss are a known
       weakness).
   * - Writeback-buffer answer flag (tracker)
     - First snoop answered from the buffer
     - Later snoops during the WriteBack
     - The entry retires on Comp.
     - No fault found.
   * - Held retry line (``retry_line_q``) and late wake-up flags
     - Retry pick, and events during a lookup
     - Lookup stage, and the hold decision
     - A held entry leaves its hold only through that retry. Events during
       the lookup are caught by ``s2_late_q`` and ``s3_late_q``.
     - No fault found.
   * - REQ credit split (4S)
     - Link going UP
     - Credits advertised by the link
     - A write to REQ_CREDIT_SPLIT is refused while any link is enabled.
     - No fault found.

Two cases for the remote-phase fault follow, both in 4S with home H, owner R
and requester Q. Neither was run. Both need a local-home snoop of L to pass
its holds after Q's read activates and before its remote phase reaches the
snoop table. The first also needs that snoop to leave the table before the
phase arrives, which takes a full snoop table (56 held local-home snoops and
8 held proxy requests).

* R holds L in M (U = 1). Q sends ReadShared for L, which activates with no
  local snoop of L in the table, and its remote phase waits in the proxy. A
  local core's ReadShared makes the local home send SnpShared for L, which
  passes its holds, leaves R in S with the dirty data, clears U and leaves the
  table. The remote phase then sends R a forwarding SnpUnique and Q is granted
  E. Expected: the phase does not forward, and the home phase grants Q S.
  Seen by reading: Q in E while the local core holds S.
* R holds L in M and writes it back while Q's read of L is active, so the
  WriteBack waits unpresented. A local-home SnpUnique takes it from the
  proxy's line buffer and clears R, and the local core writes L. The WriteBack's
  Comp waits for RSP credit, and Q's remote phase then snoops R, which
  answers from its writeback buffer. Expected: R is left out of the phase.
  Seen by reading: Q gets R's old data in M.

Review of the unit-boundary, 4S home-side, WriteBack and victim-presence changes
================================================================================

Four later changes were reviewed the same way, by a reviewer who had no part
in them and was given only the requirements, the specification as it stood
before them, and the changes to the specification and architecture. The
changes were the victim-presence rule for back-invalidations, the input slots
of the unit-boundary rule, the 4S filter lookup at accept, and a WriteBack that
clears its sender's presence at activation and is presented between reads.
Rows C1, C3 and C5 fall on the WriteBack change, which was not merged for this
reason, so WriteBacks keep the earlier presentation.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - C1
     - The owner's WriteBack of V sends its presence clear after an ALLOC
       has chosen V as a victim, finds V gone and is answered Comp as
       stale. The Comp overtakes the SnpBackInv, the owner's writeback
       buffer is freed, the die answers I, and the only dirty copy is lost.
     - critical
     - The WriteBack change was not merged. A WriteBack still clears
       presence only when it is presented.
     - Not applicable
   * - C2
     - A local-home snoop's update waits in the filter's update slot and
       the snoop retires. An ALLOC already in the proxy slot is issued first,
       chooses V with the cleared socket still present, and its answer comes
       after the retire broadcast, so the back-invalidation snoops a socket
       that answers from its writeback buffer with old data.
     - critical
     - The filter leaves out of an allocation's victim presence every socket
       that an update of the victim line still waiting in the update slot
       clears. The update cannot be issued between the allocation's set read
       and its answer, because the set has a write in flight. The
       back-invalidation checker keeps 64 cycles of clear history for such
       allocations.
     - ``a_back_inv_presence`` in every 2S run; no directed case
   * - C3
     - A WriteBack's presence clear waits behind lookups while a local-home
       snoop takes the WriteBack's line. The clear later decides the
       WriteBack again, which presents the old line a second time or sends a
       second Comp.
     - critical
     - The WriteBack change was not merged.
     - Not applicable
   * - C4
     - The 4S home side counts 9 edges from the REQ flit to die REQ valid
       against the specification's 8, while the unit-boundary text said 8
       still held.
     - major
     - No fix. A filter answer one edge sooner, or a lookup started from the
       link receiver's REQ output, is needed. The miss is listed in the README.
     - ``test_bridge_4s.py::test_idle_latency`` (strict known failure)
   * - C5
     - Reads presented from the 4S decision stage keep a waiting CA-B
       WriteBack from the request register for as long as they arrive.
     - major
     - The WriteBack change was not merged.
     - Not applicable

Review of the WriteBack hold, victim, grant-order, receive-buffer, replay and APB reset changes
-----------------------------------------------------------------------------------------------

Six later changes were reviewed the same way, in two passes, by reviewers who
had no part in them and read only the requirements, the specification before
the changes and the changes. The first pass (rows E1 to E5) took the tracker's
WriteBack hold, the victim rules for active transactions, the order of a 4S
grant's filter write and the per-link receive buffers and request waits. The
second pass (rows E6 to E10) took the link receiver's repeated replay request
and the APB hold through reset. The victim rules were changed after the first
pass, from holding activations behind an allocation to the victim veto, and
row E1 was checked against the rules as merged.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - E1
     - An allocation is answered RETRY because a WriteBack of its set is
       active and has sent no filter operation yet. A local-home snoop then
       takes the WriteBack, which ends without a filter operation, and no
       listed event wakes the allocation.
     - critical
     - Every WriteBack sends its sender lookup and is freed only after it is
       answered, and the answer to an entry's first filter operation wakes
       the allocations waiting after a RETRY.
     - ``test_bridge_2s_victim_active.py``; no directed case of the taken
       WriteBack
   * - E2
     - 4S, link 2 in INIT: 128 die requests for its socket fill the tracker,
       or a second request for the line of one of them waits in the REQ input
       skid, and requests for the UP links then wait at ``die_req_in``.
     - critical
     - Requests for a link that is not UP take at most 32 entries, so the
       tracker cannot fill. A second request for the line goes into the
       tracker's 8-slot same-line store, so the requests behind it go on.
       Only a request past the 8 slots waits in the REQ input skid with the
       requests behind it.
     - ``test_bridge_4s_link_wait.py`` (a single request),
       ``test_bridge_4s_link_wait_more.py::test_link_limit_beside_disabled_link``
       (the limit), ``test_bridge_4s_link_wait_more.py::test_second_request_beside_disabled_link``
       (the second request) and
       ``test_bridge_4s_link_wait_more.py::test_store_full_beside_disabled_link``
       (a full store). The limit is also proved at 2 by the tracker's formal
       harness.
   * - E3
     - 4S: a forwarding snoop whose forward socket's link is in INIT holds
       the forwarder's answer, so the home's remote phase and its line wait
       until that link is UP.
     - critical
     - The forwarder answers such a snoop without forwarding, and the home
       serves the requester as for any holder that did not forward.
     - ``test_bridge_4s_link_wait_more.py::test_forward_beside_init_link``
       and ``test_forward_beside_disabled_link``
   * - E4
     - A local-home snoop that meets an unanswered RELEASE waits while up to
       255 proxy filter requests are taken ahead of it.
     - major
     - No fix. The bound is stated in the specification, and a priority for
       such a RELEASE is listed in the README's known issues.
     - ``test_bridge_4s_u_bit.py``, ``test_random_three_hop``
   * - E5
     - Three links each deliver one REQ in one cycle with empty buffers. The
       third is taken after two messages of other links, while the stated
       bound gave it none, and the proxy's retries were not counted.
     - major
     - The bound is 2(k + 1) messages of other links for a message with k
       ahead of it in its own buffer, plus one held request's retry after
       every three new requests.
     - ``test_bridge_4s_req_fullrate.py``
   * - E6
     - On a quiet link two corrupted idle flits use the wait's one bad-CRC
       request, so the corrupted first flit of the next burst is recovered
       only by the replay timer, after about 1,030 cycles.
     - major
     - The receiver counts the replay loop, taken from its transmitter's
       measured ack round trip, and asks again on a bad CRC once a loop has
       passed since its last request. A request that finds nothing to resend
       does not advance the consecutive-replay count.
     - ``test_link_pair.py::test_replay_quiet_wait``
   * - E7
     - With a corrupted replayed copy, or two corrupted flits in a row, the
       next copy comes one or two cycles after the single-flit loop, which
       the specification bounded only by L + 12.
     - major
     - The specification gives the single-flit loop stage by stage as L + 9,
       which leaves three cycles for lost request flits, and it is measured
       at 109 cycles at L = 100.
     - ``test_link_pair.py::test_replay_compound``
   * - E8
     - A bad CRC before the first good sequenced flit ahead of the expected
       one toggles the epoch a second time, so the first request is carried
       by one flit, and its loss leaves recovery to the replay timer.
     - major
     - A waiting receiver toggles the epoch again only once a replay loop
       has passed since its last toggle, so every request is carried for a
       whole loop.
     - ``test_link_pair.py::test_replay_request_single_carrier``
   * - E9
     - The text left open what the reach is set to by the flit that toggles
       the epoch and by a sequence-error entry, and whether the bad CRC that
       starts a wait uses its one further request.
     - minor
     - Superseded by the replay-loop rule of E6 and E8, which has no reach
       and no once-per-wait request.
     - ``test_link_pair.py::test_replay_compound``
   * - E10
     - An APB access cycle under way when ``rst_n`` falls is held through the
       reset and completes afterwards, so a LINK_CTRL write can enable a link
       before SOCKET and the range table are programmed again.
     - minor
     - The specification states the outcome and tells software not to reset
       the bridge alone during a LINK_CTRL write.
     - ``test_bridge_2s_apb_reset.py::test_access_cut_by_reset``

Review of the WriteBack path, link-wait, remote-phase presence and replay re-request changes
---------------------------------------------------------------------------------------------

Four later changes were reviewed the same way, by reviewers who had no part in
them and who read only the requirements, the specification before the
changes and the changes. The first pass (rows F1 to F5) took the WriteBack
data given away in the die REQ path and the Comps taken at once, the link-wait
changes and the remote phase that snoops only sockets still present. The
second (rows G1 to G4) took the replay re-request after a measured replay
loop, first as drafted and then as merged, and every row still held against
the merged text. The changes were then reworked as the table says.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - F1
     - 4S: a remote phase decided with R present waits for a reserved
       snoop-table entry while a local-home SnpUnique takes R's data and
       leaves the table. The phase looks the line up before that snoop's
       filter update is issued, finds R still present and U set, and
       forwards R's old writeback-buffer data to Q in M beside a newer
       writer.
     - critical
     - A local snoop that leaves the table drops the sockets it cleared from
       every decided remote phase of its line, offered or not, and the phase
       reads presence and U again on entry and retry. Open: an allocation
       issued ahead of the waiting update and answered more than a cycle after
       the snoop left misses both.
     - ``test_bridge_4s_u_order.py``; no case of the open race
   * - F2
     - Mesh rule 6 lets the die transfer a snoop answer carrying its
       WriteBack's data only after the WriteBack's ``die_req_in_valid`` rose.
       A WriteBack queued behind a request that cannot be taken cannot raise
       its valid, so the answer, the home's snoop-table entry and its
       transaction on the line wait on REQ progress, and data waits behind
       requests.
     - critical
     - The answer no longer waits for the WriteBack's valid. The die sends
       the WriteData beat with ``dirty`` = 0 when its answer went first, and
       gives the data to one snoop only. The tracker completes a WriteBack
       whose beat has ``dirty`` = 0 without sending it, with ``err`` = 1 when
       its link is DOWN. The state field of WriteData stays unused, because a
       die that drives it 0 would otherwise lose its data. The fabric port's
       mark of a WriteBack offered on ``die_req_in`` and the snoop table's
       compare against the fabric port's marks are removed.
     - ``test_bridge_2s_wb_beat.py``, ``test_bridge_2s_wb_down.py``
   * - F3
     - The link-wait text said requests for a link that is not UP take at
       most 32 entries and that a further one holds every request behind it,
       next to a sentence saying they hold no other link's traffic.
     - major
     - The in-order wait is stated once: a request for an UP link is taken
       unless a request ahead of it on ``die_req_in`` waits for a link that is
       not UP, past the 32 or for the line of an entry that waits for it.
     - ``test_bridge_4s_link_wait_more.py::test_link_limit_beside_disabled_link``
   * - F4
     - A second read of a line was to take a tracker entry of its own, so the
       tracker would hold two entries for one line, against the required
       proof that it never does.
     - critical
     - Withdrawn. A second request for a line waits in the same-line store
       outside the entry table, and the formal property is the required one.
     - ``make formal``;
       ``test_bridge_4s_link_wait_more.py::test_second_request_beside_disabled_link``
   * - F5
     - 4S: three links offer a Comp every cycle for several cycles, so link
       0's sixth Comp reaches the tracker about 10 cycles after its receiver
       offered it, and a snoop of that line taken from link 0 meanwhile is
       decided without it. A Comp behind other RSP messages in the receive
       buffer is also overtaken by a later snoop.
     - major
     - The link receiver offers a snoop only after every RSP message that
       arrived before it or in its flit has been taken, and the routing
       passes a Comp to the tracker in the cycle it leaves the receiver. In
       2S the RSP consumers take every message at once, so no Comp waits
       behind another and the case cannot be reached there. The link
       transmitter never sends a snoop in a flit ahead of an RSP message
       accepted before it, so a Comp that waits for RSP credit is not
       overtaken on the wire either.
     - ``test_bridge_4s_comp_order.py``,
       ``test_link_pair.py::test_snoop_behind_rsp``; ``a_snp_after_rsp``,
       ``a_lrx_rsp_wait`` and ``a_snoop_behind_rsp``
   * - G1
     - A good flit ahead that was sent before the replay arrives R after the
       request, because the first request flit was lost, and a second request
       restarts the replay already under way, so a copy arrives 2L + 18 after
       its corrupted one.
     - major
     - A waiting receiver asks again on a flit ahead from R + 2 and on a bad
       CRC from R + 3 after its last request. A corrupted first replayed copy
       can then take up to L + 15 when the new request loses more flits than
       the last, which the specification lists.
     - ``test_link_pair_faults.py::test_retoggle_before_replay``;
       ``test_three_recovered`` has one point at L + 13 (a known failure)
   * - G2
     - After a wait of one cycle the one-bit epoch toggles back to the value
       the peer last served, and the request is ignored when its two carriers
       are lost.
     - major
     - The request flag stays raised for 4 flits after every toggle, and a
       wait that starts less than 4 edges after the last toggle carries the
       earlier request.
     - ``test_link_pair_faults.py::test_short_wait_epoch``
   * - G3
     - The replay loop R is measured from a round trip that contains a
       replay, so R is about 2L, and no bound is stated before the first
       measurement.
     - major
     - A replay start drops the open measurement, and the specification gives
       the time of the first measurement and the recovery before it.
     - ``test_link_pair_faults.py::test_loop_after_replayed_probe``
   * - G4
     - The completion claim covered copies of one flit corrupted a loop apart
       without limit, while REPLAY_LIMIT + 1 consecutive replay starts take
       the link DOWN.
     - minor
     - The bound covers at most REPLAY_LIMIT corrupted copies of one flit, and
       one more takes the link DOWN.
     - none

Review of the WriteData beat mark, snoop order, filter answer and same-line store changes
-----------------------------------------------------------------------------------------

Four later changes were reviewed together by a reviewer who had no part in
them and who read only the requirements, the specification before the
changes and the changes to the specification and the architecture: the
WriteData beat that marks a WriteBack's data as given by the die's snoop
answer, the receiver's rule that a snoop follows every earlier RSP message of
its link, the filter's answers that show a waiting snoop-engine update, and
the same-line store beside the outbound tracker. The transmitter's snoop order
was added after this review and was not part of it.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - H1
     - 2S: the die answers a remote SnpUnique with its WriteBack's data while
       the WriteBack waits behind a full REQ input. The flit with the answer
       is lost and the link goes DOWN at the replay limit. The WriteBack then
       arrives with a given beat and is completed at the bridge with
       ``err`` = 0, although the only copy of the dirty line was lost.
     - major
     - A WriteBack completed at the bridge from a given beat gets its Comp
       with ``err`` = 1 when its link is DOWN as the tracker sends that
       Comp. A Comp already in the die output register when the link goes
       DOWN still carries ``err`` = 0, which the README lists.
     - ``test_bridge_2s_wb_down.py::test_given_beat_after_down``; the
       tracker checker's ``a_wb_given_comp_err``
   * - H2
     - Given was encoded as WriteData state I, which is 0, the value every die
       that follows the earlier rule drives on the unused field. Such a die's
       WriteBack would be completed at the bridge and its data lost with no
       error logged.
     - major
     - Given is now marked by ``dirty`` = 0 on WriteData, which a die that
       follows the earlier rule never drives, because a WriteBack's
       WriteData carries ``dirty`` = 1. The ``state`` of WriteData is
       unused again.
     - ``test_refmodel.py::test_beat_state_ignored``;
       ``test_bridge_2s_wb_beat.py``, ``test_bridge_2s_wb_once.py``
   * - H3
     - 4S: the three peers each send one CompAck a flit, so about 100
       CompAcks build up in link 0's RSP buffer. A snoop from link 0's home
       then waits behind all of them (up to 5R + 3 cycles) although only a
       Comp can change its decision, and the die request bound under load
       does not include that wait.
     - minor
     - Not fixed. Gating a snoop on earlier Comps only needs Comps in a
       receive queue of their own. The wait is stated in the specification,
       and the load bound does not yet include it.
     - none
   * - H4
     - 4S: a read's entry completed with the error flag at link-down is held
       out of the free pool until its forwarded data arrives. If the held
       entry still matched the same-line compare, a stored request of its
       line and every request behind a full store would wait until reset.
     - minor
     - No change to the design. A held entry is no longer valid, so it
       leaves the same-line compare when it completes, and the stored request
       enters then and completes with the error flag. The meetings table now
       says that a held entry no longer counts as the line's entry.
     - none
   * - H5
     - The formal harness of the same-line store and its simulation checker
       use different property names and sets, so which simulation assertion
       catches a planted fault that the proof catches is not stated.
     - minor
     - Fixed. The store checker now asserts ``a_head_line_seen``,
       ``a_store_order``, ``a_store_follows_entry``, ``a_store_entry_line``
       and ``a_store_release`` with the claims of the proof, and the former
       ``a_tracked_line_stored`` and ``a_live_entry_line`` carry the proof's
       names. The tracker checker asserts ``a_link_share`` and
       ``a_link_count``. The store checker's ``a_head_line_seen`` is checked
       only while the tracker input is valid, as listed in the README.
     - ``make formal-faults`` for the proof. No test or mutant plants a
       fault in the same-line store or its link count in simulation.

Review of the closed filter set
-------------------------------

The closing of a filter set behind an allocation answered RETRY was reviewed
by a reviewer who had no part in it and who read only the requirements, the
specification and architecture with the change, and the change itself. The
rows below were then resolved in the specification and the RTL as they stand.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - J1
     - 2S: a WriteBack of W held on closed set S is taken by a local-home
       snoop and its entry is freed. Its set-hold flag was cleared only at the
       opening or by a new request, so the opening could wake the freed entry
       and present the old WriteBack data to the local home.
     - major
     - The opening's wake was already gated by the entry's valid bit, and a
       taken entry never retries, so the freed WriteBack was not woken in the
       RTL. The set-hold, woken and refused flags are now also cleared by the
       entry's free, and ``a_free_no_flags`` checks that no free entry has
       one.
     - ``a_free_no_flags`` in ``mcb_in_proxy_accept_sva``
   * - J2
     - The performance table keeps 5 (L + H + 48) + 640 for a die request
       under any load, while the changed bullet narrowed it to special cases
       and gave a worst figure far above it.
     - minor
     - The bound stays as the target. The specification says that a request
       held on a closed set or refused a way can exceed it, and the README
       lists the miss with the specification's terms and the longest wait
       measured.
     - ``test_bridge_2s_crowded_wait.py``
   * - J3
     - The wait of a refused allocation counted one try as 127 F + 3, a way's
       hold as one round trip to the grant decision, and left out the retry
       try of each round, the RELEASE try, the woken requests and their veto
       windows.
     - minor
     - The bound now uses one try of 255 F + 3, a way's hold B of two round
       trips and the RELEASE try, one retry try a round, the woken reads in n
       and a count w of veto windows.
     - none
   * - J4
     - An Evict held on a closed set missed the 16-edge Comp rule on an idle
       link, a held read waited for its set to open without a stated bound,
       and the texts "every request goes to the local home at once" and "no
       hold waits for anything that needs the local home" no longer held.
     - minor
     - The Evict's 16-edge rule now excepts an Evict held on a closed set,
       the wait of a held request is stated with the set's opening, and both
       texts are restated. A form that held reads only and let WriteBacks and
       Evicts through was built and run. The crowded-set case then missed its
       bound (a ReadShared of the watched line waited over 1,140 edges), and
       the cause was not traced, so every kind stays held.
     - none
   * - J5
     - A read that arrives after an opening, while woken reads of the set
       have not yet activated, finds no refused allocation and activates. It
       competes with the woken reads for ways, contrary to the claim that it
       cannot overtake them.
     - minor
     - The claim is removed. Such a request activates beside the woken ones
       and counts in the n and w of the same closing. A woken request is never
       held on its set twice in a row.
     - none

Review of the lost forwarder and the WriteBack a snoop meets
------------------------------------------------------------

The link-down completion text, the 4S rule that counts a forwarder lost before
its answer as having forwarded, and the holds-table rule for several waiting
WriteBacks of one line were reviewed by a reviewer who had no part in them and
who read only the requirements, the specification with the change, and the
change itself. The rows below were then resolved as they stand.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - K1
     - 4S: socket F answers a forwarding SnpShared with fwd = 0, or never
       receives it, and then only the home's link to F goes DOWN. The home
       counts F as having forwarded and sends Q a Comp naming F, and Q waits
       for data from F for as long as its own link to F is up.
     - major
     - Fixed. The home sets ``err`` in a Comp that names a socket whose link
       is DOWN, and Q completes a read that has no data yet with ``err`` = 1
       at once, holding the entry until the forward arrives or its link to
       F goes DOWN. Forwarded data still in flight is then discarded, as the
       README lists.
     - ``test_bridge_4s_lost_forwarder.py::test_forwarding_snoop_lost`` and
       ``test_forwarder_answer_lost``, which time out before the fix
   * - K2
     - 4S: eight requests for a DISABLED link fill the 8 slots of the
       same-line store, and a same-line request for an UP link then waits
       at the REQ input with every request behind it, although no request
       ahead of it waits for a link that is not UP.
     - minor
     - Not fixed. The store is not shared out by link, and the README lists
       the wait.
     - ``test_bridge_4s_link_wait_more.py::test_store_full_beside_disabled_link``
   * - K3
     - 4S: F's WriteBack waits unpresented while F's link goes DOWN, and a
       local-home snoop arrives before the sweep clears F's presence. The
       link-down rule answers with ``err`` and counts F as I, and the holds
       table answers from the proxy's line buffer.
     - minor
     - Not fixed. The README lists the case and the outcome read from the
       snoop engine.
     - none
   * - K4
     - A WriteBack whose WriteData beat comes late, and a request that waits
       in the same-line store, cannot complete 5 edges after their
       ``die_req_in`` transfer on link-down, and the tracker's own
       completions ahead on the output were not counted.
     - minor
     - Fixed in the text. The time counts from the later of the transfer
       and the beat for a WriteBack, from the entry's take for a stored
       request, and adds an edge for each completion of the tracker's own
       ahead of it.
     - none
   * - K5
     - 4S: an E forwarder lost before its answer forwards CompData (E), and
       the home's Comp grants M, against the statement that the Comp grants
       the forwarded state.
     - minor
     - Fixed in the text. The die installs the forwarded CompData's state,
       and the Comp grants the same state only when the forwarder's answer
       reached the home.
     - ``test_bridge_4s_lost_forwarder.py`` checks both states

Review of the filter's back-to-back operations of one set
---------------------------------------------------------

The forwarding that lets the filter take operations of one set back to back,
and the removal of the Performance paragraph that said the die request bound
is not met in a crowded set, were reviewed by a reviewer who had no part in
them and who read only the requirements, the specification and architecture
with the change, and the change itself.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - L1
     - 2S, L = 1000, H = 40: 128 reads of new lines of one full set each
       need a victim back-invalidation of at least L, and the 16 ways serve
       at most 16 at once, so the last read waits at least 8,000 cycles
       against the 6,080 of the die request bound that the Performance
       section states for any load.
     - major
     - Fixed in the text. The Performance section excepts a request whose
       filter allocation is answered RETRY or that is held on a closed set,
       which waits as bounded under Back-invalidation.
     - ``test_bridge_2s_victims.py::test_crowded_set_steady_reads``, which
       applies the bound to every request and is a known failure
   * - L2
     - The specification admitted a requester when the write buffer had
       room for its own write, and the architecture when it had room for
       every write in flight. With one free entry and a write in the compare
       stage the two disagree.
     - minor
     - Fixed in the text. The specification now gives the design's rule,
       room for every write in flight including the requester's own.
     - ``test_filter.py``
   * - L3
     - Writes of one bank held back by a lookup stream fill the shared write
       buffer, and operations of a set in another bank are then not taken
       every other cycle.
     - minor
     - Fixed in the text. The rate is stated with room in the write buffer,
       and the README lists the sharing.
     - none
   * - L4
     - The architecture said the snoop-engine update issued behind a
       request is found by a compare at its issue, which sees the request's
       line only, while the specification applies its clears to the victim
       too.
     - minor
     - Fixed in the text. The set is compared at the update's issue and its
       tag with every way of the set in ``mcb_filter_rmw``, so the victim's
       clears are applied as the specification says.
     - ``test_filter_slots.py::test_held_update_victim``

Review of the die request bound's exception
-------------------------------------------

The exception that the Performance section gives to the die request bound, for
a request whose filter allocation is answered RETRY or that is held on a
closed set, was reviewed by a reviewer who had no part in it and who read only
the requirements, the specification and architecture with the change, and the
change itself.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - M1
     - Two ReadShared of one full set with free victims, one cycle apart: the
       first allocation is vetoed and answered RETRY, the set closes and the
       second is held, so both are excepted at light load and have only the
       T_alloc bound, although neither waits for ways at the 8 L rate that
       justifies the exception.
     - major
     - Not fixed. The exception names the events at which a request starts
       to wait for ways, and a bound with a crowding term was not adopted.
       The README lists that an excepted request at light load has only
       the Back-invalidation bound.
     - none
   * - M2
     - A request held on a closed set, woken, then answered RETRY has no
       stated bound from its ``die_req_in`` transfer to its completion,
       because the Back-invalidation bounds are intervals inside the home.
     - major
     - Fixed in the text. The Back-invalidation wait is added to the die
       request bound.
     - none
   * - M3
     - A second ReadShared of line X from the same die, taken by the same-line
       store behind a first whose allocation is answered RETRY, hits its way
       once the set opens, so it is not excepted, yet it waits for the whole
       of the first request.
     - major
     - Fixed in the text. A request that waits behind an excepted request of
       its line, at either bridge, adds that request's wait.
     - none
   * - M4
     - Whether a request is excepted is not visible at the ports, so a test
       that sees a request open at the bound cannot tell a fault from an
       excepted wait, and a fault that vetoes or closes sets without cause
       would make the bound check unable to fail. The table row and the
       text also named the exception in different words.
     - major
     - The words were aligned. Not fixed otherwise: the tests apply the
       bound to every request, which is stricter than the specification,
       and the README lists where that misses.
     - ``test_bridge_2s_crowded_load.py``,
       ``test_bridge_2s_crowded_sets.py``
   * - M5
     - The README's known failures, row L1 and the measured results still
       applied the bound to every request of a crowded set.
     - minor
     - Fixed in the text. Row L1 and the README now state which requests
       the specification excepts.
     - none
