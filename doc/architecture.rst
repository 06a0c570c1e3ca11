========================
Maunder-CCB architecture
========================

The bridge is built from seven units around a top, ``mcb_bridge``, with two
thin build tops, ``mcb_bridge_2s`` and ``mcb_bridge_4s``. One clock and one
reset, released through ``mcb_reset_sync``, drive every unit. Field layouts,
opcodes and table sizes are ``localparam`` include files in ``rtl/include``,
and every table size is a parameter. Each unit has a bound SystemVerilog
checker in ``dv/sva`` that holds its handshake, FIFO and invariant assertions.

What you see at the ports is specified in the interface specification. This
document describes how the design meets it.

Units
=====

The RTL is being written in stages. The status column says which units have
RTL in the repository and which exist only in this plan and the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 18 20 9 38 15

   * - Unit
     - Module
     - 2S / 4S
     - Main state
     - Status
   * - Common library
     - ``mcb_ram_sp``, ``mcb_fifo``, ``mcb_skid``, ``mcb_rr_arb``,
       ``mcb_reset_sync``, ``mcb_crc32*``
     - shared
     - RAM wrapper, FIFO, skid buffer, round-robin arbiter, reset
       synchronizer, CRC-32 matrix
     - in RTL
   * - Link transmit
     - ``mcb_link_tx``
     - 1 / 3
     - four class queues, credit counters, slot packer, 128-flit replay
       buffer, CRC
     - in RTL
   * - Link receive
     - ``mcb_link_rx``
     - 1 / 3
     - CRC and sequence check, link state, unpacker, class buffers, pending
       credit returns
     - in RTL
   * - Fabric port
     - ``mcb_fabric_port``
     - 1 / 1
     - skid registers of the eight die channels, range decode, decode-error
       completion, output arbiters
     - in RTL
   * - CSR
     - ``mcb_csr``
     - 1 / 1
     - APB registers, error log, counters, interrupt
     - in RTL
   * - Outbound tracker
     - ``mcb_out_tracker``
     - 1 / 1
     - 128 entries with a same-line CAM and a line buffer each, a 64-entry
       remote-snoop table per link
     - planned
   * - Inbound proxy
     - ``mcb_in_proxy``
     - 1 / 1
     - 128 entries with a same-line CAM and a line buffer each, a 128-entry
       grant table
     - planned
   * - Remote-sharer filter
     - ``mcb_filter``
     - 1 / 1
     - 4,096 sets of 16 ways in single-port RAM, pseudo-LRU state
     - planned
   * - Snoop engine
     - ``mcb_snoop_engine``
     - 1 / 1
     - 64-entry snoop table with a line buffer each, 8 entries reserved
     - planned

Builds
======

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Parameter
     - 2S
     - 4S
     - ``make pnr``
   * - Links
     - 1
     - 3
     - 1
   * - Presence bits per filter entry
     - 1
     - 3 and U
     - 1
   * - Filter sets (16 ways each)
     - 4,096
     - 4,096
     - 256
   * - REQ credits per link
     - 128
     - 43, 43, 42 from the CSR
     - 128
   * - Other tables
     - full size
     - full size
     - full size, reduced or placed by unit at closure

The full 2S build with every table is too large to route on the machines the
project uses, so ``make pnr`` takes the reduced build from the same
configuration and SDC. Which tables it reduces, or which units it places
separately, is settled at closure and stated in the README. ``make synth``
takes the full 4S build.

Data flow
=========

Internal streams use valid/ready with the same rules as the die ports. The top
merges the receive streams of the links into one stream per consumer with a
round-robin arbiter and a link tag, and steers unit outputs to the transmitter
of the link their header names.

.. list-table:: Routing between units and links
   :header-rows: 1
   :widths: 14 43 43

   * - Class
     - Received from a link, goes to
     - Sent on a link, comes from
   * - REQ
     - inbound proxy
     - outbound tracker
   * - SNP
     - outbound tracker (remote-snoop table)
     - snoop engine
   * - RSP
     - Comp to the tracker, SnpResp to the snoop engine, CompAck to the proxy
     - tracker (CompAck, SnpResp) and proxy (Comp)
   * - DAT
     - CompData to the tracker, SnpRespData to the snoop engine
     - tracker (SnpRespData, forwarded CompData) and proxy (CompData)

An outbound read passes the fabric port's skid register and range decode,
takes a tracker entry once the same-line CAM finds no live entry for its line,
and is queued at the link that faces the home. At the home, the link receiver
hands it to an inbound proxy entry, which looks the line up in the filter and
runs the allocation step and the phases of the decision table. The answer
returns through the home's transmitter to the requester's tracker, which sends
CompData to the die. The die's CompAck retires the tracker entry, and a
CompAck crosses the link to free the home's grant-table entry.

An outbound WriteBack holds its tracker entry until its WriteData beat has been
written to the entry's line buffer, then sends the header and the line as one
REQ message. At the home the line waits in the proxy entry's line buffer until
the WriteBack is presented to the local home or found stale.

A local-home snoop enters the snoop engine, which reads the filter and the
proxy's and grant table's CAMs in parallel. A miss is answered at once. A hit
sends snoops to the present sockets, gathers their answers in the snoop table,
updates the filter and sends one combined answer.

A remote snoop from a link takes a remote-snoop table entry in the tracker,
which checks the tracker CAM for a WriteBack, Evict or pending read of the
line. It is answered from the writeback buffer, answered I, held, or sent to
the die, as the interface specification lays down.

Pipelines and latency budgets
=============================

Every budget counts clock edges from the start event to the end event at the
ports. The long paths at 400 MHz on ASAP7 (the 128-entry CAMs, the 16-way tag
compare with victim choice, the slot packer's select, and the 544-bit CRC)
each get a whole stage.

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - Path
     - Target
     - Stages
   * - Die REQ to its slot at the PHY
     - 6
     - fabric skid, decode and tracker CAM, entry write and link queue, tx
       arbitration, tx slot select and slot CRC, tx control field and output
   * - CompData flit to die DAT valid
     - 6
     - rx input register, rx CRC, rx sequence check and unpack (DAT bypass),
       tracker route, fabric output skid
   * - Remote REQ flit to die REQ valid (2S)
     - 6
     - rx input register, rx CRC, rx unpack, proxy CAM, proxy output and
       fabric skid, with the filter allocation running in parallel
   * - Remote REQ flit to die REQ valid (4S)
     - 8
     - as 2S, with a filter read and a tag compare before the decision
   * - Home CompData to its flit
     - 6
     - fabric skid, proxy route and link queue, tx arbitration, tx slot
       select, tx output
   * - Filter-miss local snoop to die RSP
     - 4
     - fabric skid, filter read, tag compare, fabric output skid
   * - Corrupted flit to its replayed copy
     - L + 12
     - detect 2, request in the next own flit 2, peer decode 2, replay read
       and CRC 2, output 1

With L = 100 and a 40-cycle peer home, a 2S tracker entry lives about 168
cycles, so 128 entries carry about 0.76 lines per cycle, which is above the
0.72 target and below the 0.8 ceiling of five slots per line. A REQ credit
comes back about 155 cycles after it is spent, so 128 credits carry about 0.82
requests per cycle. Go-back-N costs about 112 cycles per error and direction,
so one corrupted flit in 10,000 leaves about 0.74 lines per cycle. Each of
these figures holds only while every stage keeps its budget, which is why the
tests measure the budgets.

Link transmit
=============

``mcb_link_tx`` is split into ``mcb_link_tx_pack`` (arbiter and packer),
``mcb_link_tx_replay`` (sequence window, replay buffer and replay control) and
``mcb_link_tx_credit`` (one credit counter per class).

* Class queues. Each class has a four-entry ``mcb_fifo``. REQ and DAT entries
  carry the header and a 512-bit line. A DOWN link takes every message and
  drops it, so the units behind it never stall.
* Stage 1, arbitration. The packer first places the data slots left over from
  a line in progress, then one single-slot header per class that has a
  message and a credit, then at most one new line, placed last in the flit
  and alternating between REQ and DAT. It takes up to 7 pending credit
  returns per class from its own receiver. A flit with a slot or a return is
  sequenced and takes the next sequence number, unless the window of 128 is
  full.
* Stage 2, slot select. Each slot is selected from line data or one class
  header, the new line is rotated onto its slots, and the slot part of the
  CRC is computed with ``mcb_crc32_slots``. The slots, the credit returns and
  the slot-part CRC (556 bits) are written to the replay buffer at the
  flit's sequence number.
* Stage 3, control and output. The body is taken from stage 2 or from a
  replay read. The ack, kind, replay request and epoch are inserted here, so
  a replayed flit carries the current ones, and the CRC is completed by
  folding in the control part from ``mcb_crc32_ctrl`` and the constant. The
  flit leaves from a register.

The replay buffer is one ``mcb_ram_sp`` of 128 × 556 bits. New flits write it
and replays read it, one access per cycle and never both, because no new flit
is built while a replay runs. Acks outside the outstanding window are ignored.
A replay starts on a new epoch from the peer or on expiry of the replay
timer, reads one stored flit per cycle, and lets new flits resume after the
last one. The consecutive-replay count drives ``tx_replay_limit_hit``, which
the receiver turns into DOWN.

.. list-table:: ``mcb_link_tx`` ports
   :header-rows: 1
   :widths: 38 8 14 40

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``req_valid``, ``req_ready``, ``req_hdr``, ``req_data``
     - in, out, in, in
     - 1, 1, 128, 512
     - REQ-class message, data for WriteBack
   * - ``snp_valid``, ``snp_ready``, ``snp_hdr``
     - in, out, in
     - 1, 1, 128
     - SNP-class message
   * - ``rsp_valid``, ``rsp_ready``, ``rsp_hdr``
     - in, out, in
     - 1, 1, 128
     - RSP-class message
   * - ``dat_valid``, ``dat_ready``, ``dat_hdr``, ``dat_data``
     - in, out, in, in
     - 1, 1, 128, 512
     - DAT-class message
   * - ``rx_link_up``, ``rx_link_down``, ``rx_init_seen``
     - in
     - 1
     - link state from the own receiver
   * - ``rx_ack_seq``, ``rx_replay_req``, ``rx_replay_epoch``
     - in
     - ``SEQ_W``, 1, 1
     - own receiver's ack, replay request and epoch to insert
   * - ``rx_peer_valid``, ``rx_peer_ack``, ``rx_peer_replay_req``,
       ``rx_peer_replay_epoch``
     - in
     - 1, ``SEQ_W``, 1, 1
     - a good non-init flit from the peer and its fields
   * - ``rx_peer_credit_valid``, ``rx_peer_credit``
     - in
     - 1, 12
     - credit returns of an accepted flit (control bits [27:16])
   * - ``rx_return_req``, ``rx_return_snp``, ``rx_return_rsp``,
       ``rx_return_dat``
     - in
     - 8 each
     - credits the own receiver has freed and not yet returned
   * - ``tx_return_take``, ``tx_return_req``, ``tx_return_snp``,
       ``tx_return_rsp``, ``tx_return_dat``
     - out
     - 1, 3 each
     - returns taken into the flit leaving the packer
   * - ``cfg_replay_timer``, ``cfg_replay_limit``
     - in
     - 16, 8
     - from the CSR
   * - ``tx_replay_limit_hit``
     - out
     - 1
     - level, to the receiver
   * - ``stat_replay``, ``stat_replay_timeout``, ``stat_credit_error``
     - out
     - 1
     - event pulses for the CSR
   * - ``phy_tx_valid``, ``phy_tx_flit``
     - out
     - 1, 576
     - PHY transmit side

Parameters are ``SEQ_W`` (8), ``SOCKET_W`` (2), ``REQ_CREDITS_MAX`` (128),
``SNP_CREDITS`` (64), ``RSP_CREDITS`` (128), ``DAT_CREDITS`` (128) and
``QUEUE_DEPTH`` (4). The window and the replay depth are 2^(SEQ_W−1), so the
link can be proved with 3-bit sequence numbers.

Link receive
============

``mcb_link_rx`` is split into ``mcb_link_rx_state`` (link state and sequence
check), ``mcb_link_rx_unpack`` (slot stream) and ``mcb_link_rx_buffer`` (the
RSP and DAT buffers).

* Stage 1 registers the PHY input.
* Stage 2 computes the CRC of the body with ``mcb_crc32``.
* Stage 3 decodes the kind, runs the link state and the sequence check, and
  unpacks the slots. The replay request leaves for the own transmitter in the
  cycle the error is found. The unpacker keeps the state of the last
  accepted flit only (remaining data slots of a line and the part already
  received), so a dropped flit never disturbs it.
* Class outputs. REQ and SNP go through four-entry FIFOs to consumers that
  always have room because of credits. A WriteBack that completes in the same
  flit as a new REQ is held one cycle in a holding register. RSP messages are
  stored in a 128-entry buffer of 32-bit packed headers. DAT messages are
  stored in a 128-line buffer of 544-bit entries (packed header and line) in
  two single-port RAM banks, even entries in one and odd in the other, behind
  a write staging register and a two-entry output queue. A write always wins
  its bank, and a read that clashes waits a cycle. When the buffer is empty
  a message bypasses the RAM straight to the output queue.
* Pending credit returns. At link-up the advertised sizes are loaded
  (``cfg_req_credits`` for REQ). Freed proxy and remote-snoop entries and
  every RSP and DAT buffer pop add to them, and the returns the transmitter
  takes are subtracted.

A REQ or SNP push with no room, an RSP or DAT overflow, a malformed flit and a
flit of kind 3 pulse ``stat_proto_error``.

.. list-table:: ``mcb_link_rx`` ports
   :header-rows: 1
   :widths: 38 8 14 40

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``phy_rx_valid``, ``phy_rx_flit``
     - in
     - 1, 576
     - PHY receive side
   * - ``req_valid``, ``req_ready``, ``req_hdr``, ``req_data``
     - out, in, out, out
     - 1, 1, 128, 512
     - to the inbound proxy
   * - ``snp_valid``, ``snp_ready``, ``snp_hdr``
     - out, in, out
     - 1, 1, 128
     - to the remote-snoop table
   * - ``rsp_valid``, ``rsp_ready``, ``rsp_hdr``
     - out, in, out
     - 1, 1, 128
     - from the RSP buffer
   * - ``dat_valid``, ``dat_ready``, ``dat_hdr``, ``dat_data``
     - out, in, out, out
     - 1, 1, 128, 512
     - from the DAT buffer
   * - ``req_credit_free``, ``snp_credit_free``
     - in
     - 1
     - a consumer freed one entry
   * - ``cfg_req_credits``
     - in
     - 8
     - REQ credits to advertise at link-up
   * - ``tx_replay_limit_hit``, ``tx_return_take``, ``tx_return_req``,
       ``tx_return_snp``, ``tx_return_rsp``, ``tx_return_dat``
     - in
     - 1, 1, 3 each
     - from the own transmitter
   * - ``link_up``, ``link_down``, ``init_seen``
     - out
     - 1
     - link state
   * - ``ack_seq``, ``replay_req``, ``replay_epoch``
     - out
     - ``SEQ_W``, 1, 1
     - to the own transmitter
   * - ``peer_valid``, ``peer_ack``, ``peer_replay_req``,
       ``peer_replay_epoch``
     - out
     - 1, ``SEQ_W``, 1, 1
     - peer feedback to the own transmitter
   * - ``peer_credit_valid``, ``peer_credit``
     - out
     - 1, 12
     - credit returns of an accepted flit
   * - ``return_req``, ``return_snp``, ``return_rsp``, ``return_dat``
     - out
     - 8 each
     - credits pending return
   * - ``stat_crc_error``, ``stat_seq_error``, ``stat_peer_reset``,
       ``stat_proto_error``
     - out
     - 1
     - event pulses for the CSR

Parameters are ``SEQ_W`` (8), ``SOCKET_W`` (2), ``SNP_CREDITS`` (64),
``RSP_CREDITS`` (128), ``DAT_CREDITS`` (128), ``RSP_DEPTH`` (128) and
``DAT_DEPTH`` (128).

Fabric port and CSR
===================

The fabric port owns a ``mcb_skid`` on each of the eight die channels, with
ready low in reset. The range decode compares the line address with all 16
entries in one stage and picks the lowest match. It gives the home socket and
the link (home when home < own socket, else home − 1) in the same cycle as the
tracker's CAM. Decode errors are completed by the fabric port itself, which
keeps a small table of WriteBacks waiting for their WriteData beats. RSP and
DAT inputs are routed by opcode, and round-robin arbiters merge the unit
outputs and the error completions onto ``die_rsp_out`` and ``die_dat_out``.

The CSR block holds the registers of the interface specification, takes event
pulses from every link and error reports from every unit, and captures the
first error by a fixed source priority.

Coherence units (planned)
=========================

The outbound tracker has 128 entries. Its same-line CAM is flops and takes a
whole stage. A die request that meets a live entry for its line waits at the
REQ input. Data and completion may arrive in either order. Each link has a
64-entry remote-snoop table, which frees its entry, and returns its SNP credit,
when the answer leaves.

The inbound proxy has 128 entries, each with a line buffer, and a 128-entry
same-line CAM of flops. One transaction per line is active, and later
same-line entries wait in their own entries. The grant table records every
grant to a remote socket until its CompAck. The proxy sends its CompAck to the
local home once the local home has granted and the filter allocation has
completed.

The filter reads a whole set, compares 16 tags, chooses a victim by
pseudo-LRU among ways that are neither busy nor reserved, and writes the set
back. An entry holds valid, tag, presence, U (4S), busy and reserved bits. A
proxy access to a set with a read-modify-write in flight stalls, so every
decision sees the last write. A snoop lookup never stalls. It has priority at
the banks and sees the newest contents from any write in flight or in a write
buffer.

The snoop engine has 64 entries with a line buffer each. Eight are reserved
for proxy remote phases and back-invalidations, and local-home snoops use the
other 56. It gathers one answer per snooped socket and sends one combined
answer to the local home.

Memories
========

Every array over 4,096 bits is a single-port RAM without write mask, reached
through ``mcb_ram_sp``. The synthesis configuration defines ``MCB_ASAP7``,
which maps those arrays onto tiles of the ASAP7 fakeram macros. Every other
build, simulation included, keeps a behavioural array. Smaller arrays stay flops inside the wrapper, and
arrays searched by a CAM are always flops.

.. list-table::
   :header-rows: 1
   :widths: 24 20 28 28

   * - Memory
     - Size
     - Rate
     - Organisation
   * - Replay buffer, per link
     - 128 × 556 bits
     - one write per cycle, or one read per cycle during replay
     - one bank (built)
   * - Receive DAT buffer, per link
     - 128 × 544 bits
     - 0.8 lines per cycle in and out
     - two banks by entry parity, bypass when empty (built)
   * - Receive RSP buffer, per link
     - 128 × 32 bits
     - one message per cycle in and out
     - two banks as for DAT, flops at this size (built)
   * - Tracker line buffers
     - 128 lines
     - WriteBack data in at one per cycle, reads for snoop hits, forwarded
       data in 4S
     - planned
   * - Proxy line buffers
     - 128 lines
     - WriteBack data from the link, data held while a remote phase ends
     - planned
   * - Snoop table line buffers
     - 64 lines
     - dirty snoop data gathered from sockets
     - planned
   * - Filter
     - 4,096 sets × 16 ways
     - a lookup and a write per inbound request and a lookup per local snoop,
       at full rate
     - banked by set index (planned)

Reset
=====

``rst_n`` passes through ``mcb_reset_sync`` and resets every control flop
asynchronously. The die channel skids hold ready low until the synchronized
reset has been released, and the link transmitters send init flits from the
first cycle after it. RAMs have no reset, so every control bit that says which
entries hold data is a reset flop.
