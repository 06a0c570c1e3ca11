========================
Maunder-CCB architecture
========================

The bridge is one top, ``mcb_bridge``, that holds seven units and the routing
between them. Two build tops set its parameters, ``mcb_bridge_2s`` with one
link and ``mcb_bridge_4s`` with three. One clock drives every flop, and
``rst_n`` reaches the units through ``mcb_reset_sync``. Field layouts, opcodes
and table sizes are ``localparam`` include files in ``rtl/include``, and every
table size is also a parameter of ``mcb_bridge``. Each unit has a bound
SystemVerilog checker in ``dv/sva``.

The ports, messages and targets are given in the interface specification, and
this document describes how the RTL meets them.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 17 27 9 47

   * - Unit
     - Modules
     - 2S / 4S
     - Main state
   * - Common library
     - ``mcb_ram_sp``, ``mcb_fifo``, ``mcb_skid``, ``mcb_slot``, ``mcb_rr_arb``,
       ``mcb_reset_sync``, ``mcb_crc32``, ``mcb_crc32_slots``,
       ``mcb_crc32_ctrl``
     - shared
     - RAM wrapper, FIFO, two-entry skid buffer, one-entry input slot,
       round-robin arbiter, reset
       synchronizer, CRC-32 over the body, the slots and the control field
   * - Link transmit
     - ``mcb_link_tx`` with ``_queue``, ``_order``, ``_credit``, ``_pack``,
       ``_replay``
     - 1 / 3
     - four class queues, snoop order behind RSP, credit counters, slot
       packer, sequence window, 128-flit replay buffer
   * - Link receive
     - ``mcb_link_rx`` with ``_state``, ``_unpack``, ``_buffer``
     - 1 / 3
     - link state, sequence check, slot unpacker, REQ, SNP, RSP and DAT
       buffers, pending credit returns
   * - Fabric port
     - ``mcb_fabric_port`` with ``mcb_fabric_die_in``, ``mcb_fabric_die_out``,
       ``mcb_fabric_decode``, ``mcb_fabric_error``
     - 1 / 1
     - skids on the eight die channels, range decode, decode-error completion,
       output merges
   * - CSR
     - ``mcb_csr``
     - 1 / 1
     - APB registers, range table, link control, counters, error log, interrupt
   * - Outbound tracker
     - ``mcb_out_tracker`` with ``_comp``, ``_issue``, ``_wait``, ``_wb``,
       ``_rsnp``, ``_rsnp_state``
     - 1 / 1
     - 128 entries with a same-line CAM, 8-slot same-line store, 128-line
       buffer, 64-entry remote-snoop table per link
   * - Inbound proxy
     - ``mcb_in_proxy`` with ``_accept``, ``_cam``, ``_data``, ``_fields``,
       ``_free``, ``_grant``, ``_issue``, ``_report``, ``_state``
     - 1 / 1
     - 128 entries with an activation CAM, 128-entry grant table, entry and
       victim line buffers
   * - Remote-sharer filter
     - ``mcb_filter_top`` with ``mcb_filter``, ``_bank``, ``_marks``,
       ``_plru``, ``_rmw``, ``_wbuf``
     - 1 / 1
     - 4,096 sets of 16 ways in four RAM banks, write buffer, busy marks
   * - Snoop engine
     - ``mcb_snoop_engine`` with ``_table``, ``_answer``
     - 1 / 1
     - 64-entry snoop table with a line buffer, 8 entries reserved for the
       proxy

The two builds differ only in ``NUM_LINKS``. Everything that depends on the
number of remote sockets follows from it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - 2S
     - 4S
   * - Links, and presence bits per filter way
     - 1
     - 3
   * - U bit per filter way
     - no
     - yes
   * - Filter set word (16 ways and the pseudo-LRU tree)
     - 543 bits
     - 591 bits
   * - REQ credits advertised per link
     - 128
     - from REQ_CREDIT_SPLIT
   * - Other tables
     - full size
     - full size

Routing at the top
==================

Every internal stream uses valid and ready with the same rules as the die
ports. ``mcb_bridge_rx_route`` splits each receiver's classes by opcode and
merges the links into one stream per consumer. Each merge is a
``mcb_rr_merge``, a round-robin arbiter that holds its grant while the
consumer stalls and passes the link index along with the message.

A consumer takes at most one message a cycle, while three links can each
deliver one REQ and one SNP in every flit. Every receiver therefore keeps each
class in a buffer with room for the largest credit size of that class, so
messages that arrive faster than the merge drains them wait there and are
never dropped.

The RSP consumers (tracker, snoop engine and proxy) keep their ready high, and
the merges add no register, so an RSP message leaves its receiver in the cycle
its consumer takes it, no more than ``NUM_LINKS`` − 1 cycles after it is
offered. A receiver holds its snoops behind the RSP messages that arrived
before them (see `Link receive`_), so a Comp reaches the tracker before any
snoop that arrives after it, or in its flit, on the same link.

.. list-table:: Receive routing, per link into one stream per consumer
   :header-rows: 1
   :widths: 14 26 60

   * - Class
     - Opcode
     - Consumer
   * - REQ
     - every opcode
     - inbound proxy
   * - SNP
     - every opcode
     - outbound tracker, remote-snoop table
   * - RSP
     - Comp
     - outbound tracker
   * - RSP
     - SnpResp
     - snoop engine
   * - RSP
     - CompAck
     - inbound proxy, grant table
   * - DAT
     - CompData
     - outbound tracker
   * - DAT
     - SnpRespData
     - snoop engine

An RSP or DAT opcode that no consumer takes is drained at the top. The receiver
never delivers one, because it reports such a flit as malformed.

``mcb_bridge_tx_route`` steers each unit output to the transmitter of the link
that the unit names with the message. REQ has one source, the tracker, which
has one REQ output per link, so a link that is not UP or has no REQ credit
holds only its own requests. SNP has one source, the snoop engine, and is
steered by link without arbitration. RSP and DAT each have a round-robin merge
per link between the tracker and the proxy.

.. list-table:: Transmit routing, into each link
   :header-rows: 1
   :widths: 14 43 43

   * - Class
     - Outbound tracker sends
     - Inbound proxy sends
   * - REQ
     - ReadShared, ReadUnique, CleanUnique, Evict, WriteBack with its line
     - nothing
   * - RSP
     - CompAck, SnpResp
     - Comp
   * - DAT
     - SnpRespData, and CompData forwarded to a third socket (4S)
     - CompData

The snoop engine sends SNP messages. The top also keeps one pending presence
drop per link that has gone DOWN and hands them to the filter one at a time,
turns each link's replay-limit level into a single error report, and gathers
the error report slots for the CSR, units first and then seven kinds per link.

Unit boundaries
===============

The units are timed as one design at 400 MHz, so every valid/ready pair
between two units follows two rules.

* No combinational path runs from one unit through a second into a third. A
  signal that leaves a unit may pass through logic of the unit that receives
  it, but it must end in a register of that unit.
* A ready returned to another unit depends on the receiving unit's own
  registers only, never on the sender's valid or data, nor on a third unit.
  A raised valid stays raised, with its data unchanged, until ready is
  sampled high.

The filter takes requests from the proxy and the snoop engine and arbitrates
them against lookups in the same cycle, so it has a one-entry input slot
(``mcb_slot``) on each of those two ports, placed by ``mcb_filter_top``. The
slot's ready is its own empty flag. A request passes straight through while
the slot is empty, so an uncontended request loses no cycle, and it is kept
in the slot when the filter does not issue it in that cycle. The proxy's slot
also refuses requests while a snoop-engine update waits in its slot, because
the snoop engine has already retired that update's entry, and a proxy
operation on the line must be issued after the update.

A proxy operation already issued, or waiting in its slot, when the update
slot takes an update of the same line is answered as if the update had gone
first. In the compare stage the filter matches the update at its update port
against every way of the set being read (``mcb_filter_rmw``, one tag compare
per way beside the set compare), and the answered line's presence and U and
the victim's presence and U are reported with the update's clears applied.
The answer registers hold the result, so the compare adds no path to the
proxy and the two readies stay registers. The RAM write order is unchanged,
and the update is applied again when it is issued.

The outbound tracker must compare a die request's line with its entries
before it takes the request. It makes that compare a cycle early on the line
that the fabric port's REQ skid will present next (``trk_req_next_addr``,
from the skid's ``out_next_data``, with ``trk_req_next_wb`` set for a
WriteBack) and registers the result, so ``trk_req_ready`` and
``die_req_in_ready`` come from registers. A request whose line is live goes
into the tracker's same-line store, and waits in the REQ skid only while the
store is full or when it is a WriteBack.

The tracker's per-link limit on entries for a link that is not UP is a
register per link (``trk_req_link_full``). The fabric port selects the bit of
the head's decoded link and holds the head, lowering ``trk_req_valid`` and its
own skid ready. The bit rises only in the cycle after the tracker takes a
request for that link, so a raised ``trk_req_valid`` is never withdrawn.

A lookup that meets the victim named in the same cycle's allocation answer is
flagged by the filter (``flt_lk_victim``) from its own registers, and the
snoop engine treats it as a busy line. The proxy's busy answer is a register.

The following boundaries do not yet follow the rules.

* The snoop engine picks its next lookup in its first stage from the fabric
  port's SNP head, a proxy request or a held retry, and the filter admits its
  own requests against that lookup in the same cycle. The path runs from the
  fabric port or the proxy through the snoop engine into the filter. A
  registered lookup would cost the cycle that the 4-cycle filter-miss answer
  does not have.
* ``se_req_ready`` to the proxy is low in a cycle in which the snoop engine
  takes a die snoop, so it depends on the fabric port's SNP valid.
* Several readies depend on the opcode or ID of the message they take:
  ``trk_rsp_in_ready`` and ``trk_dat_in_ready`` on the opcode, the tracker's
  ``lrx_dat_ready`` and ``lrx_snp_ready`` on the header checks, and the
  receive routing's readies on the opcode it routes by. The tracker's
  ``lrx_rsp_ready`` is always high.

The slots and the early same-line compare add no cycle to a request that
does not wait, so none of the latencies below changes.

Pipelines and latency
=====================

Every latency below counts rising edges from the start event to the edge at
which the receiving side samples the end event, as the interface specification
defines its targets. The edge count of each path follows from the stages
listed. ``make test`` checks the bridge paths in ``dv/tests/test_bridge_2s.py``
(``test_idle_latency`` and ``test_local_snoop_miss``) and the link units alone
in ``dv/tests/test_link_pair.py`` (``test_latency``).

.. list-table::
   :header-rows: 1
   :widths: 28 62 10

   * - Path
     - Edge by edge
     - Edges
   * - Die REQ transfer to its PHY flit
     - fabric skid output with range decode and tracker CAM, entry allocated
       (1), link's issue queue to link transmit ``_s1`` (2), ``_s2`` (3), ``_s3``
       output register (4), PHY samples (5)
     - 5
   * - CompData flit to die DAT valid
     - receive ``_s1`` samples the PHY (0), ``_s2`` (1), DAT buffer output by
       bypass (2), tracker die output register (3), fabric output skid (4),
       die samples (5)
     - 5
   * - Remote REQ flit to die REQ valid, 2S
     - receive ``_s1`` (0), ``_s2`` (1), REQ buffer output by bypass (2), proxy
       activation ``s1``
       (3), proxy request register (4), fabric output skid (5), die samples
       (6), with the filter allocation in parallel
     - 6
   * - Remote REQ flit to die REQ valid, 4S
     - receive ``_s1`` (0), ``_s2`` (1), REQ buffer output by bypass (2), proxy
       accept with the
       filter lookup in the proxy's filter request register (3), filter
       handshake (4), RAM read (5), filter answer (6), proxy decision into
       the request register (7), fabric output skid (8), die samples (9)
     - 9
   * - Home CompData transfer to its PHY flit
     - fabric skid output, proxy CompData queue (1), link transmit ``_s1``
       (2), ``_s2`` (3), ``_s3`` (4), PHY samples (5)
     - 5
   * - Filter-miss local snoop to die RSP valid
     - fabric skid output, snoop engine handshake into ``s2`` with the filter
       read (1), ``s3`` decision with the answer (2), fabric output skid (3),
       die samples (4)
     - 4
   * - Link transmit handshake to PHY flit
     - ``_s1`` (1), ``_s2`` (2), ``_s3`` (3)
     - 3
   * - PHY flit to link receive class output
     - ``_s1`` (0), ``_s2`` (1), class buffer (2), consumer samples (3)
     - 3

``test_latency`` measured exactly 3 edges for both link rows, for every class
and in both directions. Sequential read throughput is measured by
``test_seq_read_throughput`` in ``dv/tests/test_bridge_2s.py``.

The 4S home side is one edge over the specification's 8. The filter answers a
proxy request two edges after its handshake, and the request can reach the
filter only from a proxy register loaded at the accept edge, because a filter
request driven straight from the link's REQ output would run from the link
receiver through the proxy into the filter in one cycle. Reaching 8 needs a
filter answer one edge sooner. ``test_bridge_4s.py::test_idle_latency``
measured 9 edges on each of the 12 socket pairs.

Link transmit
=============

A message is taken from its class queue by the arbiter in ``mcb_link_tx_pack``
and leaves three edges later as part of a flit. A message can be taken in the
cycle of its handshake when its queue is empty, because the queue offers the
arriving message to the arbiter directly.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - ``_s1``
     - Arbitration. Leftover data slots of the line in progress are placed
       first, then at most one header each of SNP, RSP and single-slot REQ, in
       that order, each only if its class has a credit. A new line (WriteBack
       or DAT) goes after them, its header in the next free slot and its data
       in the slots that follow, into the next flit if needed. The line is
       rotated here so that each data chunk already sits on its slot. REQ and
       DAT lines alternate through a round-robin arbiter. Up to 7 credit
       returns per class are taken from the own receiver. A flit with a slot or a return
       takes the next sequence number unless the window of 128 is full.
   * - ``_s2``
     - Slot multiplexer. Each slot is taken from line data or one class
       header, and ``mcb_crc32_slots`` computes the slot part of the CRC. The slots, returns and slot part (556 bits)
       are written to the replay buffer at the flit's sequence number.
   * - ``_s3``
     - Control field and output. The body comes from ``_s2`` or from a replay
       read. Ack, flags, kind and epoch are inserted here, so a replayed flit
       carries the current ones, and the CRC is finished by folding in the
       control part from ``mcb_crc32_ctrl`` in front of the output register.

A snoop is held in the SNP queue while an RSP message accepted before it waits
in the RSP queue. ``mcb_link_tx_order`` keeps a 3-bit wait count for each SNP
entry, ordered by age, which is the number of RSP messages still queued ahead
of that snoop. A pushed snoop is written with the RSP queue's count plus an RSP
message accepted in the same cycle, and every count above 0 is decremented
when an RSP message leaves, whether it is taken or dropped. A snoop that
bypasses an empty SNP queue is checked against the same sum directly. The
arbiter places the head snoop when its count is 0, or when it is 1 and the RSP
head is placed in the same flit, which needs a free slot after the snoop's.
The count never exceeds the RSP queue depth, so it cannot wrap however long a
snoop waits for SNP credit. SNP and RSP readies are unchanged, and the RSP
class is never held for a snoop.

Each class queue is a four-entry ``mcb_fifo``. While the link is DISABLED the
queues refuse messages, and once it is DOWN they take and drop every message,
so the units behind a dead link never stall. The replay buffer is one
``mcb_ram_sp`` of 128 × 556 bits. New flits write it and replays read it, one
access per cycle. No new flit is built while a replay runs, and the one flit
caught in ``_s1`` when a replay starts waits in a holding register until the
replay reaches it. Acks outside the outstanding window are ignored. Each
change of the peer's epoch seen with the request flag starts a replay, and one
that arrives while a replay runs starts it again from the peer's ack. The
consecutive-replay count drives ``tx_replay_limit_hit``, which takes the link
DOWN. A request whose ack leaves nothing to resend does not advance the count.

With REQ and DAT offered at full rate from both sides in ``test_full_rate``,
the two directions carried 0.493 and 0.498 DAT lines per flit alongside the
REQ lines, and SNP and RSP messages waited 3 to 5 cycles from handshake to
flit. A stream of DAT
lines alone reached 0.800 lines per flit.

Link receive
============

The receiver checks and unpacks a flit in two stages, and its class outputs
are registered.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - ``_s1``
     - Input register, loaded only while the link is enabled. ``mcb_crc32``
       computes the CRC of the body from it, and the comparison is registered
       into ``_s2``.
   * - ``_s2``
     - Link state, kind decode, sequence check and slot unpacker, on the
       registered CRC result. The replay request and epoch go to the own
       transmitter in the cycle the error is found.
   * - Output
     - Messages are written to their class buffer at the next edge, so
       the consumer sees them three edges after the PHY.

A snoop leaves the SNP buffer only behind every RSP message that arrived
before it or in its flit. The receiver counts the snoops it buffers and the
snoops it delivers in two 7-bit counters (``snp_in_count_q`` and
``snp_out_count_q``), and every RSP entry is written with the in-count of its
cycle, which is the number of snoops that arrived before it. The head snoop is
offered when the RSP buffer is empty, or when the tag of the oldest RSP message
(``rsp_head_tag``) differs from the out-count, because every RSP message older
than the snoop has then left. That tag is never more than 64 ahead of the
out-count, since a snoop cannot leave before an older RSP message and the SNP
buffer holds 64, so 7 bits never wrap within the window. A snoop once offered
stays offered (``snp_shown_q``), because a RAM read can leave the RSP output
queue empty for a cycle. The gate reads flops only, so the RSP consumers'
ready reaches the snoop valid a cycle later and no path runs from the tracker's
``lrx_rsp_ready`` through the receiver into its snoop input.

While the receiver waits, ``mcb_link_rx_state`` asks for another replay only
once the replay of its last request must have begun. ``since_ask_q`` counts the
cycles from the last request, and ``loop_passed_q``, ``due_seq_q`` and ``due_q``
register its comparison with the loop, the loop plus 2 and the loop plus 3, so a
flit ahead or a bad CRC toggles the epoch in the ``_s2`` cycle through one gate
on the request path into the transmitter's ``_s3``. A fault after the loop that
does not ask yet sets ``ask_pending_q``, which asks at ``due_q`` if the wait has
not ended. ``carried_q`` counts the cycles since the last toggle up to 4. Below
4 it keeps the request flag raised and stops a new wait from toggling the epoch
again. The loop comes from ``mcb_link_tx_replay``, which times the ack round
trip of one new flit at a time, from the ``_s3`` cycle that sends it to the
cycle its ack is accepted, drops the round trip at a replay start, and keeps the
least count. A flit is new on the wire the first time its sequence number is
sent, which for a flit squashed at a replay start is its replayed copy. The
count starts at 2, so it ends one cycle above the round trip, which is the cycle
by which the peer's replay answers later than its ack.

The unpacker keeps the state of the last accepted flit only (the remaining data
slots of a line and the part already received), so a dropped flit never
disturbs it. A WriteBack that completes in the same flit as a new REQ header is
held one cycle in a holding register.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - State
     - Meaning
   * - DISABLED
     - After reset, until the link's LINK_CTRL bit is set. Flits are ignored and
       the transmitter sends idle flits and accepts no messages.
   * - INIT
     - The transmitter sends init flits. The link goes UP on an init flit with
       init-seen set, or on any good flit once an init has been seen.
   * - UP
     - Sequenced traffic. A peer reset or ``tx_replay_limit_hit`` takes it
       DOWN.
   * - DOWN
     - Left only by reset. Transmit queues drop their messages and pending
       credit returns are cleared.

Every class goes through its own ``mcb_link_rx_buffer``, which holds its
entries in two ``mcb_ram_sp`` banks, even entries in one and odd entries in the
other, behind a write staging register and a two-entry output queue. A write
always gets its bank, and a read that meets it waits a cycle. While nothing
older is stored, a message bypasses the RAM into the output queue. Each buffer
has an entry for every credit its class can advertise, because the proxy and
the remote-snoop table take one message a cycle from all three links in 4S.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Class
     - Entries
     - Entry
   * - REQ
     - 128
     - header up to the address (88 bits) and the WriteBack line, 600 bits
   * - SNP
     - 64
     - header up to the address, 88 bits
   * - RSP
     - 128
     - packed header, 32 bits
   * - DAT
     - 128
     - packed header and line, 544 bits

Header bits that a class does not use are not stored and read as zero.

Pending credit returns are loaded with the advertised sizes when the link goes
UP (``cfg_req_credits`` for REQ). Each freed proxy entry, remote-snoop entry
and RSP or DAT buffer pop adds one, and the returns the transmitter takes are
subtracted. The unpacker counts the messages dropped from a malformed flit by
opcode[4:3], and each count is added to its class a cycle later. A push into
a full buffer, a malformed flit and an unknown kind pulse
``stat_proto_error``. The bound checker asserts that no buffer is ever full
when a message arrives.

Fabric port and CSR
===================

The fabric port has a ``mcb_skid`` on each of the eight die channels. The
heads of the input skids are the ``_s1`` stage. ``mcb_fabric_decode`` compares
the REQ line address with all 16 range entries in the ``_s1`` cycle and picks
the lowest match. It returns the home socket and the link (home when home <
own socket, else home − 1). A request whose home is the own socket, or that matches no
range, or whose home has no link in the build, is a decode error.

``mcb_fabric_error`` completes decode errors without a tracker entry. It keeps
a two-entry shadow of the WriteBacks inside the REQ skid, a four-entry table
of WriteBacks waiting for their WriteData, and a two-entry buffer for WriteData
that arrives before its WriteBack, then queues the completions in four-entry
FIFOs. The shadow also holds each WriteBack's line and a given flag. The
tracker sends the line of each die SnpRespData it takes in the next cycle
(``trk_give_valid``, ``trk_give_addr``), and the flag is set in every shadow
entry of that line. The head's flag reaches the tracker as ``trk_req_given``.
It can rise while the request waits, and the tracker reads it in the cycle it
takes the request. The flag is needed only for a WriteData beat that went
ahead of the answer and waits in the early buffer with ``dirty`` = 1. A
WriteBack not yet in the skid has not sent its beat, so the die sends that
beat with ``dirty`` = 0 instead, and no register is kept for ``die_req_in``.

RSP and DAT inputs are routed by opcode. WriteData released from the
two-entry buffer of ``mcb_fabric_error`` goes to the tracker's DAT input ahead
of the DAT head, because it is older, unless the head was offered and refused
in the cycle before. That choice is made from flops. The buffer releases its
entries through an ``mcb_rr_merge``, so an offered beat stays in place until
the tracker takes it. These input paths are ``mcb_fabric_die_in``. In
``mcb_fabric_die_out``, two ``mcb_rr_merge`` instances merge the tracker, snoop
engine, proxy and error completions onto the RSP and DAT output skids.
Filter-miss answers come from the snoop engine on a port of their own and go into the RSP skid ahead of the merge. The engine sends one
only when the skid has room and no merged message that the skid refused in
the cycle before waits at its input. When one holds back the merged message, the port
raises ``fab_rsp_pause`` and the engine starts no local lookup in the next
cycle, which frees the answer stage three cycles after the ask. Unused opcodes
on the die inputs and REQ decode errors take turns at the error report through
an ``mcb_rr_arb``.

The CSR block holds the registers of the interface specification and the error
log. Its ``apb_pready`` comes from the reset synchronizer's ready copy (see
`Reset`_), so no transfer completes while the block is in reset. IRQ_ENABLE,
IRQ_STATUS and ERR_STATUS keep only bits 1 to 10, the defined error kinds.
Each unit reports its errors through report slots, one for every error it
can find in one cycle: the fabric port has one, the tracker seven (four of its
own and three of its remote-snoop table), the proxy six and the snoop engine
three, and each link seven, one per kind. Every valid slot sets its kind's
status bits. The CSR tallies the valid slots of each counter and link in one
cycle, registers the tallies, and adds them to the saturating counters in the
next, so the 32-bit adders stay off the report path. The first valid slot, in
the order units then links, is captured.

Outbound tracker
================

The same-line CAM in ``mcb_out_tracker_wait`` compares the line that the
fabric port's REQ skid will present in the next cycle with every live entry,
with the 8 slots of the same-line store and with the request that takes an
entry or a slot in this cycle, and registers the match together with the
index of the matching entry and the next head's WriteBack flag. A die request
whose line did not match takes an entry in the ``_s1`` cycle of the fabric
port if an entry is free and no stored request enters in that cycle. A
request whose line matched goes into a free slot instead, so the requests
behind it go on. A WriteBack whose line matched waits in the REQ skid until
the line has neither an entry nor a slot, because the fabric port releases
its WriteData to the tracker once the tracker takes it and the store keeps no
data. ``trk_req_ready`` is a multiplexer of registers (the match, the
WriteBack flag, the free pick, the store's full flag and its pending
release), and no link state enters it. The free entry is chosen a
cycle ahead by ``mcb_rr_pick``, in rotating order. A WriteBack's WriteData
waits in the fabric port as for any WriteBack that the tracker has not taken.
Once offered to the DAT merge, a WriteData stays offered until it is taken,
even when a later WriteBack enters the REQ skid.

A slot records the entry that its line waits for. A slot that arrives behind
an older slot of its line records that slot instead, through a same-line
mark, and follows the older slot's entry once that slot enters. A slot stops
following its entry in the cycle after the entry is seen free. The free pick
is registered, so an entry stays free for at least that cycle and the slot
never follows a reused entry. An entry that retires still matches in the CAM
in its last cycle, so the store checks the matched entry again when it takes
the request. The store then picks the oldest slot that follows no entry and
has no older slot of its line, in arrival order over all lines, and holds the
pick until an entry is free. A stored request takes its entry 3 cycles after
its line's entry retires and is then handled as a new request. While the
store is full, a request whose line matched waits in the REQ skid with every
request behind it. A slot whose link has reached its limit of entries for a
link that is not UP is not picked. Requests of one line share a link, so that
only happens when the range table was reprogrammed between them.

A stored request is not in the entry table, so a remote snoop of its line is
decided by the line's live entry. When a link goes DOWN, the line's entry
completes with the error flag and retires, and the stored request then enters
and completes with the error flag as any new request for that link does.

A count per link of the entries taken while that link is neither UP nor DOWN
raises ``trk_req_link_full`` at 32. Entries of such a link cannot retire,
because no message arrives on it and a link never returns from UP to INIT, so
the count needs no decrement. It clears when the link is UP or DOWN.

Requests without data leave through a four-entry issue queue per link in
``mcb_out_tracker_issue``. A new request goes straight into its link's queue
when the queue has room and no older request of that link waits. Otherwise it
waits in its entry, and a rotating ``mcb_rr_pick`` per link over the waiting
entries loads the queue as it drains. Each link's queue and its WriteBacks are
merged onto that link's own REQ output by a ``mcb_rr_merge``.

A WriteBack waits for its WriteData, which is written to the 128 × 512-bit
line buffer in the cycle it arrives, so the die DAT channel never waits on REQ
credits. ``mcb_out_tracker_wb`` builds the WriteBack with its line in a
two-entry send queue of its link. When that queue has room and the
WriteBack's link is UP or DOWN, the beat goes to it in the same cycle as its
buffer write. Otherwise a rotating pick over the entries that hold data, whose
link is UP or DOWN and whose link's queue has room for one more read reads
the buffer in a free port cycle, one read a cycle, and the header and line
leave together as one REQ message. A WriteBack for a DISABLED or INIT link
stays in the line buffer. A WriteBack whose link has no REQ credit holds only
its own link's send queue, so WriteBacks for the other links go on.

Entry lines, opcodes, txnids, links and flags are flops, because the
same-line CAM and the WriteData match compare all 128 entries at once.
CompData and Comp from the link go to the die through output registers, and
the die's CompAck retires a read entry and queues a CompAck for the home. A
Comp from the link is taken in the cycle it is offered and recorded in its
entry. A read whose Comp follows the die's CompAck (4S) then owes the home a
CompAck, and a rotating pick over such entries loads the CompAck queue and
retires the entry. A WriteBack or Evict entry records the home's Comp and
stays live until the die takes its Comp. The home's Comp goes to the die
output register in the cycle it arrives when the register has room and no
earlier Comp waits. Otherwise the entry keeps it, with its ``err`` bit, and a
rotating pick over the waiting entries loads the register, ahead of link-down
completions. The top registers each Comp taken on ``die_rsp_out`` into the
tracker (``trk_die_comp_valid`` and ``trk_die_comp_dbid``, whose DBID is the
entry index), and the entry retires in the next cycle.

Each link has 64 entries in the remote-snoop table, ``mcb_out_tracker_rsnp``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Intake
     - The snoop takes a free entry of its link.
   * - ``s1``
     - CAM of the snoop line against every tracker entry and a WriteBack
       taken in this cycle with its data given away.
   * - ``s2``
     - Decision from the live entry. A WriteBack with its data is answered from
       the line buffer, one without data waits for it, and a WriteBack whose
       data has been given away is answered I. An Evict is answered
       I. A read that has received its data or Comp but not yet retired
       holds the snoop until it retires. Any other snoop goes to the die,
       including one with no live entry and one that meets a read still
       waiting for its data.

A snoop with fwd = 1 whose forward socket's link is DISABLED or in INIT has
its fwd bit cleared at intake, so it is answered to the home as a snoop
without forwarding. An entry frees, and its SNP credit returns, when its
answer leaves. If a link goes DOWN, the tracker completes every entry that
needs it with ``err`` = 1.

A snoop that is answered from the line buffer, or waits for the WriteData beat
first, marks its WriteBack's entry in ``ent_buffer_wait`` from its ``s2``
decision until the buffer read, or until a given beat sends it to the I answer.
A link-down can complete such a WriteBack and retire its entry before the read,
so the free pick leaves a marked entry out, as it does a read held after a
link-down, and no new WriteBack can overwrite the line before it is read.

A WriteBack's ``ent_answered_q`` flag is set by a line buffer read, by the
home's Comp, by a WriteData beat with ``dirty`` = 0 (``wd_given``) and by a
die SnpRespData for the line. The die answer's line is registered with the answer
and compared with every live WriteBack in the next cycle, and the registered
hits (``ent_given``) set the flag one cycle later. In that compare cycle the
line is also compared with a WriteBack being taken, and the fabric port
compares it with the WriteBacks in its REQ skid. A WriteBack taken with a hit
or with ``trk_req_given`` starts with the flag set. ``s2`` also reads the
hits, the home's Comp and a given beat of its own cycle, and a snoop waiting
for the beat moves to the I answer when the beat is given. The compare has
its own register stage, so it stays off the WriteData match path.

A given beat also ends its WriteBack at the bridge. The beat is written to
the line buffer as usual, but it is not cut through to the send queue, and
the entry's ``ent_comp_q`` is set, which keeps the buffer read for the send
queue away from it. The Comp to the die is placed in the entry's waiting-Comp
flag of ``mcb_out_tracker_comp`` and leaves through the rotating pick like a
home Comp that had to wait. A local flag beside the waiting-Comp flag makes
the pick read the entry's ``ent_down`` as the Comp's ``err`` instead of the
kept error bit. DOWN lasts until reset, so a link lost at the beat or while
the Comp waits gives ``err`` = 1. The entry retires when the die takes that
Comp. A WriteBack goes on the link only with its data, so a given beat always
finds its WriteBack unsent. The state field of WriteData is not read, and the
proxy drives it as 0 on its WriteData to the local home.

Inbound proxy
=============

A remote request enters an entry through the ``s0`` input stage and is placed
in the ``s1`` activation stage, either new from the link or as a waiting entry
that retries. A waiting entry gets the stage after three new requests have
gone ahead of it, and the link input stalls for that cycle, so steady input
cannot starve it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - ``s0``
     - A new request takes a free entry from the free list, or a waiting entry
       is picked to retry.
   * - ``s1``
     - Activation. The line is compared with every active entry, every victim
       under back-invalidation, the grant table (the requesting socket still
       owes a CompAck for the line) and the snoop table. A read also needs a
       free grant entry. An activated read is presented to the local home from this
       stage and sends its filter allocation at the same time.

The filter offers the set and tag of the allocation in its address stage
(``flt_check_valid``), and ``mcb_in_proxy_accept`` answers with a registered
``prx_victim_block`` that meets the allocation in the compare stage. The veto
is raised when another entry of that set is unmarked (active, with its first
filter operation not yet answered), activates in that cycle, or sits at
``s0``. A request at ``s0`` reaches ``s1`` in the compare-stage cycle, so it
cannot yet see the answer. An allocation that was vetoed only for a request at
``s0`` or ``s1`` is sent again at once when it is answered RETRY. The answer to
an unmarked entry's first operation and a freed mark both wake the allocations
that wait after a RETRY.

A RETRY answer to an allocation sets the entry's refused flag, and a way
clears it. A set with a refused entry is closed. ``s1`` compares its set with
the sets of all entries (the low bits of the entry line flops) and holds a
request of a closed set in its entry with the set-hold flag, whatever its
kind, unless the entry has the woken flag. One cycle after a refused entry
gets its way, its set is registered and compared with every
entry again. If no refused entry of that set is left, every entry held on the
set is woken into the retry pick, trades its set-hold flag for the woken flag
and keeps the woken flag until it activates, so a later closing does not hold
it again. The veto check of a refused allocation counts only woken requests
at ``s0`` and ``s1``, because the closed set holds any other request there.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry flag
     - Set and cleared
   * - Refused (``ent_refused_q``)
     - Set by a RETRY answer to the entry's allocation, cleared by an answer
       that gives it a way, by the entry's free or by a new request in the
       entry.
   * - Set hold (``ent_set_wait_q``)
     - Set when ``s1`` finds the set closed and the entry not woken,
       cleared when the set opens, by the entry's free or by a new request in
       the entry.
   * - Woken (``ent_woken_q``)
     - Set when the set opens on a held entry, cleared when the entry
       activates, by the entry's free or by a new request in the entry.

Entry lines and victim lines are flops, because the activation CAM and the
snoop engine's lookup (``mcb_in_proxy_cam``) compare them all at once. The
grant table has 128 entries of line and link in flops with a CAM. An entry is
reserved at activation, written when the grant to the requester is decided and
freed by the requester's CompAck, and the free is broadcast to the snoop
engine.

A read from the decision of its grant to the filter's answer to its RELEASE
is flagged to the snoop lookup CAM, which reports it as ``prx_cam_write``
together with the presence that the RELEASE clears (``prx_cam_write_clear``,
the sockets its remote phase left in I). The answer is broadcast with its line
(``prx_release_valid`` and ``prx_release_addr``). In 2S only a read with a
reserved way is flagged, because any other read frees its busy mark and writes
nothing. U is written by the RELEASE alone, never by an allocation, a lookup
or a presence clear.

A WriteBack activates with a filter lookup of its sender only, sent with
``flt_req_mark`` so that the line's way is marked busy. It clears the
sender's presence, with ``flt_req_unmark``, in the cycle it leaves for
``die_req_out``. A WriteBack that is answered stale or is taken by a
local-home snoop frees its mark through the free port after its lookup has
been answered, and its entry is not freed before that. It leaves
only when the path to that output is empty, so that a local-home snoop can
still take it from the line buffer until it is offered. Before it leaves it
waits for snoop lookups of its line still in flight and for allocations that
could name it as a victim, and a back-invalidating victim makes every waiting
WriteBack look its sender up again. A WriteBack that a snoop takes in the cycle
its new lookup would start sends none, because the take has already freed its
mark and the lookup's answer would free it a second time.

An entry is freed, and its REQ credit returned, only after its last message
to the local home has left the bridge. The CompAck carries its entry number
through the RSP merge and skid of ``mcb_fabric_die_out``, and the port reports
its transfer on ``die_rsp_out`` one cycle later (``fab_ack_sent_valid``,
``fab_ack_sent_entry``). WriteData is reported the same way from its
``txnid`` when it is transferred on ``die_dat_out`` (``fab_wd_sent_valid``,
``fab_wd_sent_entry``), because the local home may send a WriteBack's Comp
before it takes the data. The CompAck reads the home's ``dbid`` from the entry
when it leaves the CompAck pick, which is safe because the entry cannot be
reused before the report. A Comp to a requester keeps its request flag until
its pick is taken, because its header is read from the entry then.

Lines are held in ``mcb_in_proxy_data``, which has two 128 × 512-bit RAMs.
Bank 0 holds entry lines (WriteBack data from the link and CompData held until
the filter allocation ends) and bank 1 holds dirty victim lines from
back-invalidations. CompData from the local home cuts through to the link's
CompData queue when the entry's allocation is already done, and otherwise
waits in bank 0. A victim that the filter chooses is back-invalidated through
the snoop engine, and a dirty victim is written to the local home with txnid
entry + 128.

The victim's line and presence are recorded in the entry at victim choice.
Until the snoop engine takes the back-invalidation, the entry keeps that
presence current. Every entry compares its victim line with the snoop engine's
broadcast of a leaving local-home snoop and clears the sockets that the snoop
cleared. The request already loaded into the output register towards the snoop
engine is not changed while it waits, and the snoop engine applies the clears
to it instead. A remote phase's targets are kept current the same way, from
its decision (``mcb_in_proxy_remote``) until the snoop engine takes it, by a
compare of the entry line with the broadcast. Such a broadcast also turns a
forwarding SnpUnique into a non-forwarding one, because the local snoop may
have downgraded the owner after U was read.

In 4S a read must not reach the local home before the proxy knows that no
other remote socket holds its line. A new read therefore loads a lookup of its
line (an UPDATE that changes nothing, tagged with the entry plus 128) into the
filter request register in the cycle it is accepted, while the activation CAM
and the free-entry pick run. The lookup takes the register only in a cycle in
which no other filter request waits, so it never delays an allocation or a
release. The decision stage works on the filter's answer.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Answer
     - Decision
   * - Lookup, entry activated, no other socket present
     - Home phase. The read is presented from the decision stage when the
       request register is free, and otherwise through the request pick. Its
       allocation follows as in 2S.
   * - Lookup, entry not activated or another socket present
     - None. The allocation's answer decides.
   * - Allocation of a read not yet decided
     - Remote phase if another socket is present, otherwise home phase,
       presented from the decision stage as above. A read that needs a
       back-invalidation goes to the local home when the back-invalidation
       ends.
   * - Allocation of a read decided by its lookup
     - None, and no other socket can be present, because only an active
       transaction on the line adds presence and the read is the only one.

A read that was not activated in the cycle after its acceptance, or whose
lookup could not take the register, is decided on its allocation. A read is
presented once, and never before one of these decisions.

Remote-sharer filter
====================

The filter has four ``mcb_ram_sp`` banks selected by the low two bits of the
set index. One RAM word holds one set. Each of its 16 ways has valid, reserved,
presence, U (4S only) and the tag, and the word ends with the 15-bit
pseudo-LRU tree. Three requesters share one read-modify-write pipeline through
a round-robin arbiter: the proxy, the snoop engine's updates and the link-drop
sweep.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Issue
     - A request is admitted when its bank is not taken by a lookup and the
       write buffer has room for every write in flight.
   * - Address
     - ``mcb_filter_bank`` registers the bank's RAM address, chip enable and
       write enable after arbitration, one copy per RAM slice so that each
       register drives 32 macros, and the set is read. The set is compared
       with the compare stage, the write stage and the write buffer, and the
       bypass choice is registered.
   * - Compare
     - ``mcb_filter_rmw`` takes the set word from the bypass or the RAM,
       compares the 16 tags, chooses a victim by pseudo-LRU among ways that
       are neither busy nor reserved, and builds the new word. The answer to
       the proxy is registered here, three cycles after the issue.
   * - Write
     - The new word is written if the bank is free, and otherwise moves to the
       five-entry write buffer, which drains into free bank cycles.

Requests to one set can follow each other in consecutive cycles. The RAM read
misses every write of the set that is not yet in the RAM when the read acts,
so the address stage finds the newer word. The operation now in the compare
stage will be in the write stage one cycle later, and its word is taken from
there. Otherwise the word now in the write stage, or else the buffered word,
is registered for the compare stage. The write buffer holds at most one entry
per set. A blocked write of a buffered set replaces that entry's word, and a
write that gets its bank drops it, because either word was computed from the
buffered one. The bypass selects are registered, so the bypass adds one
multiplexer level between the RAM output and ``mcb_filter_rmw``.

The pseudo-LRU tree is part of the set word, so it is forwarded with the ways.
The compare stage also shows the proxy the clears of the snoop-engine update
issued behind its request. Its set is compared when it is issued and the
result registered, and its tag is compared with the line and with the victim
in ``mcb_filter_rmw``, as for the update waiting at the port.

Busy ways are not stored in the RAM. They are marks in a 256-entry flop table
indexed by the proxy's tag, each holding a set and a way, and
``mcb_filter_marks`` compares every mark with the issue set in parallel with
the RAM read. A mark that the operation in the compare stage takes in the same
set is added one cycle later from registers. A read that needs no change to
the set word frees its mark through the free port, so a 2S read costs one
filter operation. An UPDATE with ``flt_req_mark`` marks the way it hits unless
the way has no presence, because such a way is cleared by the UPDATE. One with
``flt_req_unmark`` ends its tag's mark like a RELEASE. An allocation that
meets ``prx_victim_block`` in the compare stage takes a hit or a free way, and
is otherwise answered RETRY.

A snoop lookup has priority at its bank and never waits. It reads in the first
cycle, compares in the second and takes the newest contents from the write
stage, then the write buffer, then the RAM, so its answer is ready two cycles
after the request. A bypass covers a write that waits in the bank registers.
Lookups would otherwise hold off a requester at its bank for ever, so after 7
cycles with a lookup in which a proxy operation, a snoop-engine update or the
link-drop sweep waited, the filter raises ``flt_lk_pause`` and the snoop engine
starts no lookup in the next cycle. An ``mcb_rr_arb`` gives that cycle to one
waiting requester in rotation, which keeps priority until it is taken. After reset the filter clears one row of every bank per
cycle. It takes no request until that is done, and lookups in that time
miss. When a link goes DOWN, the
sweep clears that link's presence in every set, and the dropped link never
gains presence again.

Snoop engine
============

The snoop engine has 64 entries, with lines and state in flops and a 64 ×
512-bit line buffer RAM for snoop data. Eight entries are kept for proxy
requests, so local-home snoops use at most 56.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - ``s1``
     - A local-home snoop, a proxy request or a retry takes the stage. The
       filter lookup and the proxy CAM start in the handshake cycle. A
       remote phase (4S) looks the filter up as well, to read presence and U
       again, so no proxy request is taken in the cycle after a pause.
   * - ``s2``
     - Own-table compare. A local snoop waits behind a proxy request of its
       line, and a back-invalidation behind an active local snoop.
   * - ``s3``
     - Decision on the filter and proxy results. A filter miss is answered I
       from this stage if the fabric port's RSP skid has room. A remote
       phase keeps only the targets that are still present. A forwarding
       remote phase that finds U clear, or that waits for a local snoop of
       its line, is changed to a non-forwarding SnpUnique. A local snoop
       whose line has ``prx_cam_write`` set is held in order, with the
       presence that the RELEASE leaves as its targets, so a
       back-invalidation of the line chosen after the RELEASE waits for it.
       A WriteBack take waits while the grant table holds the line for
       another present socket.

A snoop that must wait is held with its reason. One waiting behind another
snoop-table entry wakes when that entry finishes, one waiting for an open
grant wakes when the proxy broadcasts that grant's CompAck for its line, and
one waiting for a WriteBack at the local home wakes on the proxy's WriteBack
completion for its line. One waiting for a grant's RELEASE wakes on the
proxy's broadcast of that RELEASE's answer. One waiting for a
back-invalidation of its line wakes on the proxy's end-of-back-invalidation
broadcast, and one waiting for a full take queue wakes when taken data frees a
slot. A woken entry retries through a rotating pick, and takes the lookup
stage in the cycle after it lost it to a new snoop or proxy request. A
local-home snoop leaves the table through a retire pick, one a cycle, which
broadcasts its line so that proxy entries waiting for it retry. The broadcast
(``se_local_done_valid``, ``se_local_done_addr`` and ``se_local_done_clear``)
also carries the presence that the snoop cleared. In the retire cycle the
table drops that presence from every unsent back-invalidation and remote phase
of the line. The table also collects, for the request that the proxy offers,
the clears of its line from the retire cycle and from the two broadcast cycles
after it, for as long as the offer waits, and drops them when it takes the
offer. A local snoop of the line leaving in that window also makes an offered
forwarding SnpUnique non-forwarding. The two later cycles cover an offer that
the proxy loaded before its entries had applied the broadcast. A
back-invalidation therefore snoops no socket whose presence was cleared after
its victim was chosen, and a remote phase none cleared after its decision,
whichever table it waited in. A hit sends snoops to the present sockets,
gathers their answers and data in the entry, updates the filter and sends one
combined answer once the filter's update slot has taken the update. The update
clears the sockets that answered I, except the requester of an active read of
the line whose grant is not yet decided, which the proxy CAM reports per link
(``prx_cam_home``). The entry leaves gathering in the cycle of its last
answer. A socket whose link is DOWN (``down_q``) counts as answered, and its
pending bit is kept. The send pick checks its held entry again before the
load, so an entry whose last target link went DOWN after the pick sends
nothing and the pick moves on. A snoop that has left the engine counts as
sent, even if its link drops it from the transmit queue at DOWN. A remote phase whose forwarder was sent its snoop and is
still pending when gathering ends records that socket as having forwarded,
with dirty data, so the proxy sends Q a Comp that names it (M after a
SnpUnique) and runs no home phase. The proxy's Comp stage sets ``err`` from
the named socket's ``link_down`` bit, and Q's tracker then completes a read
that still lacks its data and keeps the entry held (``ent_lost_q``,
``ent_hold_q``) until the forward arrives or its own link to that socket goes
DOWN. Dirty data from another socket overrides
this, because the forwarder then held no copy. An unpresented WriteBack in the
proxy can be taken as the snoop's data. The proxy CAM reports the unpresented
WriteBacks of the line per sender link (``prx_cam_wb`` and
``prx_cam_wb_entry``), at most one per link, and the snoop takes the one whose
sender the filter shows present.

Memories
========

``mcb_ram_sp`` is a single-port RAM without a write mask. When the synthesis
configuration defines ``MCB_ASAP7``, any array over 4,096 bits is tiled onto
the ASAP7 fakeram macro with the smallest total footprint, halo included.
Every other build, simulation included, keeps a behavioural array. Arrays that
a CAM searches are flops, because every entry is compared in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 22 18 36

   * - Array
     - Size
     - Implementation
     - Notes
   * - Replay buffer, per link
     - 128 × 556 bits
     - RAM
     - one write per new flit, or one read per cycle during a replay
   * - Receive REQ buffer, per link
     - 2 banks of 64 × 600 bits
     - RAM
     - banked by entry parity, bypassed when empty
   * - Receive SNP buffer, per link
     - 2 banks of 32 × 88 bits
     - flops in ``mcb_ram_sp``
     - below the 4,096-bit limit
   * - Receive DAT buffer, per link
     - 2 banks of 64 × 544 bits
     - RAM
     - banked by entry parity, bypassed when empty
   * - Receive RSP buffer, per link
     - 2 banks of 64 × 39 bits
     - flops in ``mcb_ram_sp``
     - below the 4,096-bit limit
   * - Tracker line buffer
     - 128 × 512 bits
     - RAM
     - WriteData in at once, reads for the link and for snoop answers
   * - Proxy line buffers
     - 2 of 128 × 512 bits
     - RAM
     - entry lines and victim lines
   * - Snoop engine line buffer
     - 64 × 512 bits
     - RAM
     - snoop data gathered from sockets and taken WriteBacks
   * - Filter
     - 4 banks of 1,024 sets
     - RAM
     - one set per word, 543 bits in 2S and 591 bits in 4S
   * - Tracker, proxy and snoop entry fields
     - per entry
     - flops
     - searched by CAMs
   * - Grant table
     - 128 × (42 + 2) bits
     - flops
     - searched by a CAM
   * - Filter busy marks
     - 256 × (1 + 12 + 4) bits
     - flops
     - compared with the issue set in parallel with the RAM read
   * - Queues and FIFOs
     - 4 to 128 entries
     - flops
     - none is at least 8 entries deep and over 4,096 bits, so ``mcb_fifo``
       keeps them in flops

Synthesis
=========

``make synth-unit UNIT=<module>`` synthesizes one unit with the ASAP7 flow and
times it with OpenSTA at the slow corner, before placement and with an ideal
clock at 2.5 ns. The constraint puts a maximum of 500 ps of input and output
delay on every port, and a minimum of 50 ps on inputs and 0 on outputs. In a
unit, ``rst_n`` is timed as the synchronized reset with the same input delays.
Recovery and removal are reported apart from setup and hold. Before placement
the reset is one unbuffered net, so those two figures are only indicative.

.. list-table::
   :header-rows: 1
   :widths: 28 18 30 24

   * - Unit
     - Cells
     - Macros
     - Worst slack
   * - ``mcb_csr``
     - 10,517
     - none
     - +896.1 ps
   * - ``mcb_fabric_port``
     - 25,192
     - none
     - +737.6 ps
   * - ``mcb_link_tx``
     - 57,395
     - 9 ``fakeram7_128x64``
     - +1,118.2 ps
   * - ``mcb_link_rx``
     - 60,941
     - 40 ``fakeram7_64x28``
     - +720.4 ps

The link figures were taken before the DISABLED state was added. The fabric
port's worst path runs from the range table through the decode to
``trk_req_valid`` and arrives at 1.26 ns of the 2.5 ns cycle, input delay
included.

Reset
=====

``rst_n`` passes through ``mcb_reset_sync`` and resets every control flop
asynchronously. The die skids hold ready low, and ``apb_pready`` is low, until
the synchronized reset is released. ``apb_pready`` is driven by a second copy
of the synchronizer's last stage, so the reset net of the block reaches only
asynchronous clear pins and is never part of a data path. The copy is set in
reset and holds the inverse, because synthesis merges two identical flops.
Every link starts DISABLED and sends idle flits from the first cycle after it. RAMs have no reset, so every bit that says
which entries hold data is a reset flop.

Formal proofs
=============

Two properties are proved with SymbiYosys at reduced size: the outbound
tracker never holds two entries for one line, and the link layer loses,
repeats or reorders no message through corrupted, dropped and replayed flits.
``make formal`` runs both proofs, one per core, and fails unless every
assertion is proved. A failed assertion, a time-out, a crash or a missing tool
counts as a failure. On the shared development machine, at a load average of
about 25, it took between 86 s and 508 s in four runs. In the 86 s run the link
proof used 70 s of process time and the tracker proof 17 s.
``make formal-faults`` plants the faults of ``dv/formal/faults.tsv`` one at a
time in a copy of the RTL and checks that each makes its named assertion fail.
``make formal-cover`` shows the depth at which each harness first reaches its
cover points.

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 36

   * - Proof
     - Size
     - Method
     - Reach
   * - Outbound tracker
     - 4 entries, 3 links, 4 remote-snoop entries per link, full 42-bit
       lines
     - k-induction, depth 10 (smtbmc, bitwuzla)
     - unbounded
   * - Link layer
     - 3-bit sequence numbers (4-flit replay buffer), 3 credits per class,
       2-entry transmit queues, 4-entry RSP and DAT buffers, 4 slots per flit
     - bounded model check, depth 23 (smtbmc, yices)
     - a replayed delivery, but no sequence wrap

Outbound tracker
----------------

The harness ``mcb_out_tracker_formal`` drives the tracker's request ports
through its own copy of the fabric port's REQ skid (``mcb_skid``), wired as in
``mcb_fabric_die_in``. The skid head drives ``trk_req_addr``,
``trk_req_opcode`` and ``trk_req_txnid``, and the skid's ``out_next_data``
drives ``trk_req_next_addr`` and ``trk_req_next_wb``. The harness holds
the head while ``trk_req_link_full`` is set for its link, as the fabric port
does, and runs the tracker with a limit of 2 entries per link that is not UP.
Inside the tracker the harness reads ``ent_valid_q``, ``ent_line_q``,
``ent_link_q``, ``free_valid``, ``free_idx``, ``alloc_fire``, the allocated
line and ``wait_count_q``, and the same-line store's slots, marks, match and
pending release. The store has 2 slots in the harness.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Claim
   * - ``a_one_entry_per_line``
     - No two live entries have the same line.
   * - ``a_alloc_line_untracked``
     - A request that takes an entry, from the input or from the store, has
       no live entry of its line.
   * - ``a_head_line_seen``
     - The registered match is set while the skid head's line has a live
       entry or a stored request.
   * - ``a_store_order``, ``a_store_follows_entry``, ``a_store_entry_line``,
       ``a_store_release``
     - The slots keep one arrival order with same-line marks that agree with
       their lines. The first stored request of a line follows the line's
       live entry, and a followed entry that is live holds the slot's line.
       A pending release is the first of its line and follows no entry.
   * - ``a_link_share``
     - A link that has been neither UP nor DOWN since reset holds no more
       live entries than the limit.
   * - ``a_link_count``
     - The strengthening invariant of ``a_link_share`` described below.
   * - ``a_free_pick_fresh``
     - The free entry held by ``mcb_rr_pick`` is not live.
   * - ``a_alloc_free``
     - A request that takes an entry gets one that is not live.

The assertions are proved together by k-induction at depth 10.
``a_head_line_seen`` ties the request at the skid head to the table and the
store of the cycle before, and the four store assertions are the invariants
that make ``a_alloc_line_untracked`` inductive.
``a_link_share`` is not inductive on its own, so ``a_link_count`` also
asserts that the tracker's count of a link not yet opened is at least its
live entries and at most the limit, and that ``trk_req_link_full`` is set
exactly at the limit. The tracker proof runs on bitwuzla because yices did
not finish the induction step within the 600 s limit.

The die REQ input of the skid is free in every cycle. The harness models the
rest of the fabric port as follows:

* The fabric's decode of a request (remote or not, and its link) enters the
  skid with the request and stays with it at the head. The range table may
  change only while no request is outstanding, so the decode of a waiting
  request does not change.
* The head goes to the tracker when it is remote and its opcode is one of
  ReadShared, ReadUnique, CleanUnique, WriteBack and Evict. Any other head
  leaves the skid when a free input (the decode-error path's ready) is high.
* ``trk_req_link`` names a link of the build while ``trk_req_valid`` is high.
* A link that goes DOWN stays DOWN.

Every other input is free in every cycle, including the link messages, the
die's answers and every ready. The proof therefore covers any order and timing
of completions, retirements and link-down events, legal or not.

The harness reaches a link at its limit at step 6, a request held at the
input by a full store at step 7, a full table and a second entry for a line
after the first one retired at step 8, and a stored request taking its entry
at step 9 (``make formal-cover``).

Link layer
----------

The harness ``mcb_link_formal`` joins side A's ``mcb_link_tx`` to side B's
``mcb_link_rx`` through a faulty channel. Each class numbers its messages with
a per-class count in a 6-bit tag, which is placed in the header and in every
data chunk, so the harness knows which message must arrive next. The opcode is
fixed per class except for REQ. Every other header and data bit is zero.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Claim
   * - ``a_req_in_order``, ``a_snp_in_order``, ``a_rsp_in_order``,
       ``a_dat_in_order``
     - Every delivered message is the oldest one offered and not yet
       delivered in its class, with its line where it has one.
   * - ``a_ack_sent``
     - B acknowledges only flits that A has sent, at most a window behind the
       newest.
   * - ``a_link_stays``
     - Neither side takes the link DOWN.

The channel and the return path are modelled as follows:

* The forward channel is one PHY stage. In any cycle it may drop the flit or
  corrupt it. A corrupted flit always has a changed CRC field, and its control
  field and the bits that carry opcodes and tags may change as well.
* The CRC is abstracted. ``mcb_crc32``, ``mcb_crc32_slots`` and
  ``mcb_crc32_ctrl`` are replaced by a constant (``dv/formal/mcb_crc32_null.v``),
  so a flit is good exactly when its CRC field is unchanged. This assumes that
  the CRC rejects every corrupted flit. The CRC itself is checked in simulation
  against zlib.
* B's acknowledge, replay request and epoch reach A two cycles later, unless
  the flit that carries them is lost. Credit returns reach A two cycles after B
  gives them up and are never lost, because the reverse link sequences and
  replays them.
* B's receiver is given the replay loop of this channel and return path, 8
  cycles, in place of the measurement of a transmitter of its own.
* The replay timer is a value from 0 to 15 chosen at reset, and the replay
  limit is 255.
* Offers, consumer readiness and the freeing of REQ and SNP entries at B are
  free in every cycle. Each REQ is a ReadShared or a WriteBack by free choice,
  and ``a_req_kinds_fit`` checks that the harness's record of the kinds in
  flight never overflows.

Synthesis of the model keeps only the bits that reach an assertion, which
leaves about 2,000 flops. B first asks again for a replay while it waits at
step 18 (``c_asked_again``), inside the proof's depth. The first replayed
delivery is reached at step 20,
a WriteBack line that ends in the flit of a new REQ header also at step 20, a
repeat of the last accepted flit at the receiver at step 21, a sequence wrap
at step 30 and two wraps at step 50 (``make formal-cover``).
The solver time grows about threefold with each step past 21 (in one run on
the shared machine, checking step 22 took 45 s and step 23 took 140 s), so a
bounded proof cannot reach a wrap in CI time. The depth of 23 is the smallest that catches
every planted fault below. You can run a deeper bound with
``LINK_DEPTH=<n> make formal``.

k-induction does not close yet. At depth 12 it failed on ``a_snp_in_order``
from an arbitrary start state, because nothing in the harness ties the
messages held in the replay buffer, the class queues and the unpacker to the
scoreboard counts. Those invariants are not written yet. ``abc pdr`` proved
none of the assertions in a 5-minute run.

Planted faults
--------------

``make formal-faults`` runs each proof on a copy of the RTL with one planted
fault, at the proof's own depth, and passes only if every fault makes its
named assertion fail.

.. list-table::
   :header-rows: 1
   :widths: 6 50 28 16

   * - Row
     - Fault
     - Failing assertion
     - Step
   * - 1
     - The receiver drops a new REQ header that arrives with the end of a
       WriteBack line
     - ``a_req_in_order``
     - 22
   * - 2
     - A SNP is dropped when an RSP arrives in the same flit
     - ``a_snp_in_order``
     - 21
   * - 3
     - An RSP is dropped when a SNP arrives in the same flit
     - ``a_rsp_in_order``
     - 21
   * - 4
     - A DAT line is dropped when an RSP arrives in the same flit
     - ``a_dat_in_order``
     - 22
   * - 5
     - A replayed flit is labelled with the next sequence number
     - ``a_req_in_order``
     - 22
   * - 6
     - The receiver also accepts a repeat of the last accepted flit
     - ``a_snp_in_order``
     - 22
   * - 7
     - The acknowledge runs one ahead of the accepted flit
     - ``a_ack_sent``
     - 20
   * - 8
     - An init flit counts as a peer reset before the peer has started
     - ``a_link_stays``
     - 8
   * - 9
     - The same-line CAM leaves out the request that takes an entry in the
       same cycle
     - ``a_head_line_seen``
     - 5
   * - 10
     - The same-line CAM leaves out entry 0
     - ``a_head_line_seen``
     - 6
   * - 11
     - The free pick ignores which entries are live
     - ``a_free_pick_fresh``
     - 8
   * - 12
     - The free pick no longer hides the entry being taken
     - ``a_free_pick_fresh``
     - 8
   * - 13
     - A request whose line matched takes an entry
     - ``a_alloc_line_untracked``
     - 5
   * - 14
     - The skid's ``out_next_data`` skips a request in its second register
     - ``a_head_line_seen``
     - 7
   * - 15
     - ``trk_req_link_full`` never rises
     - ``a_link_count``
     - 6
   * - 16
     - The store releases a slot that still follows a live entry
     - ``a_store_release``
     - 7

Faults 1, 4, 5 and 6 first fail at step 22, so the depth of 23, which checks
steps 0 to 22, is the smallest that catches every link fault. The tracker
faults fail in the base case of the induction.

Simulation counterparts
-----------------------

The tracker properties also run as concurrent assertions in Verilator, in
every testbench that holds a tracker. The tracker's bound checker
(``dv/sva/mcb_out_tracker_sva.sv``) has ``a_one_entry_per_line``,
``a_alloc_line_untracked``, ``a_link_share``, ``a_link_count``,
``a_free_pick_fresh`` and ``a_alloc_free``. The
same-line store's checker (``dv/sva/mcb_out_tracker_wait_sva.sv``) has the
five store properties under the names of the proof, with the same claims:
``a_head_line_seen``, ``a_store_order``, ``a_store_follows_entry``,
``a_store_entry_line`` and ``a_store_release``. Note that the checker sees
only the tracker's own input, so its ``a_head_line_seen`` is checked while
``trk_req_valid`` is asserted, whereas the harness checks it for every request
at the skid head, including one held for a full link or sent elsewhere. The
store checker also asserts claims that are not in the proof, among them
``a_release_untracked`` and ``a_release_in_order`` for the cycle a stored
request takes its entry. The link pair testbench
(``dv/tb/mcb_link_pair_tb.sv``) compares every delivered message with the
oldest offered one of its class (``a_in_order``) and has ``a_ack_sent``, in
every test that leaves the flits on the wire unaltered. ``a_link_stays``
depends on the harness's bound on faults, so in simulation the receiver's
checker asserts the cause of every DOWN instead (``a_down_cause``).

Not built yet
=============

* A place-and-route build and the gate-level check. There is no reduced-size
  build target, and no unit has been placed.
* Coverage collection (``make coverage``).
