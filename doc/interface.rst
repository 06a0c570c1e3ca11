===================================
Maunder-CCB interface specification
===================================

Overview
========

Maunder-CCB joins the coherent mesh of one socket to the other sockets of a
two- or four-socket server. The bridge plays two roles at the same time.

* For lines homed on another socket it is the home that your local requesters
  talk to. It carries their requests over a link to the bridge of the home
  socket and returns the answers.
* For lines homed on its own socket it is one caching agent, called CA-B, seen
  by the local home node. CA-B stands for every remote socket. The bridge
  keeps an inclusive filter of the local lines that remote sockets hold, so
  the local home never has to know which remote socket holds a line.

Two builds are delivered. They have the same ports apart from the PHY width.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Property
     - 2S build (``mcb_bridge_2s``)
     - 4S build (``mcb_bridge_4s``)
   * - Links (``NUM_LINKS``)
     - 1
     - 3, fully connected
   * - Link *k* faces
     - the other socket
     - the *k*-th other socket in ascending socket-ID order
   * - Filter state per line
     - one presence bit
     - three presence bits (bit *k* for the socket behind link *k*) and a
       domain-unique bit U
   * - REQ credits advertised per link
     - the link's REQ_CREDIT_SPLIT field (128 after reset)
     - from REQ_CREDIT_SPLIT, 43, 43 and 42 after reset
   * - Three-hop forwarding
     - no
     - yes

With socket ID *s*, the link that faces socket *h* is *h* when *h* < *s* and
*h* − 1 otherwise. In the 2S build the socket IDs in use are 0 and 1.

The block has one clock, ``clk`` (400 MHz). The PHY interface and the APB port
are synchronous to it. The asynchronous active-low reset ``rst_n`` is released
through a two-stage synchronizer. The reset behaviour is given under `Reset`_.

Die-side ports
==============

Port list
---------

Every die channel is a valid/ready channel. A transfer takes place at a rising
edge of ``clk`` at which both valid and ready are high. You must hold valid and
the payload stable from the cycle valid rises until the transfer, and the
bridge does the same on its outputs. Valid never depends combinationally on
ready. Addresses are byte addresses. The bridge ignores address bits [5:0] on
its inputs and drives them as zero on its outputs.

.. list-table::
   :header-rows: 1
   :widths: 32 8 10 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``die_req_in_valid``, ``die_req_in_ready``
     - in, out
     - 1, 1
     - requests from local requesters for remote-homed lines
   * - ``die_req_in_opcode``
     - in
     - 3
     - request opcode (die REQ opcodes below)
   * - ``die_req_in_addr``
     - in
     - 48
     - line address
   * - ``die_req_in_txnid``
     - in
     - 10
     - requester's transaction ID
   * - ``die_snp_in_valid``, ``die_snp_in_ready``
     - in, out
     - 1, 1
     - snoops from the local home to CA-B
   * - ``die_snp_in_opcode``, ``die_snp_in_addr``, ``die_snp_in_txnid``
     - in
     - 2, 48, 10
     - snoop opcode, line address, home's transaction ID
   * - ``die_rsp_in_valid``, ``die_rsp_in_ready``
     - in, out
     - 1, 1
     - responses into the bridge
   * - ``die_rsp_in_opcode``, ``die_rsp_in_txnid``, ``die_rsp_in_dbid``,
       ``die_rsp_in_state``, ``die_rsp_in_err``
     - in
     - 2, 10, 10, 2, 1
     - response fields
   * - ``die_dat_in_valid``, ``die_dat_in_ready``
     - in, out
     - 1, 1
     - data beats into the bridge, one 64-byte line per beat
   * - ``die_dat_in_opcode``, ``die_dat_in_txnid``, ``die_dat_in_dbid``,
       ``die_dat_in_state``, ``die_dat_in_dirty``, ``die_dat_in_err``,
       ``die_dat_in_data``
     - in
     - 2, 10, 10, 2, 1, 1, 512
     - data fields
   * - ``die_req_out_valid``, ``die_req_out_ready``
     - out, in
     - 1, 1
     - CA-B requests to the local home
   * - ``die_req_out_opcode``, ``die_req_out_addr``, ``die_req_out_txnid``
     - out
     - 3, 48, 10
     - request fields
   * - ``die_snp_out_valid``, ``die_snp_out_ready``
     - out, in
     - 1, 1
     - remote snoops to the die's caching agent
   * - ``die_snp_out_opcode``, ``die_snp_out_addr``, ``die_snp_out_txnid``
     - out
     - 2, 48, 10
     - snoop fields
   * - ``die_rsp_out_valid``, ``die_rsp_out_ready``
     - out, in
     - 1, 1
     - responses from the bridge
   * - ``die_rsp_out_opcode``, ``die_rsp_out_txnid``, ``die_rsp_out_dbid``,
       ``die_rsp_out_state``, ``die_rsp_out_err``
     - out
     - 2, 10, 10, 2, 1
     - response fields
   * - ``die_dat_out_valid``, ``die_dat_out_ready``
     - out, in
     - 1, 1
     - data beats from the bridge
   * - ``die_dat_out_opcode``, ``die_dat_out_txnid``, ``die_dat_out_dbid``,
       ``die_dat_out_state``, ``die_dat_out_dirty``, ``die_dat_out_err``,
       ``die_dat_out_data``
     - out
     - 2, 10, 10, 2, 1, 1, 512
     - data fields
   * - ``phy_tx_valid``
     - out
     - ``NUM_LINKS``
     - a flit is driven on link *k* (high every cycle once out of reset)
   * - ``phy_tx_flit``
     - out
     - ``NUM_LINKS`` × 576
     - link *k* at bits [576k+575:576k]
   * - ``phy_rx_valid``
     - in
     - ``NUM_LINKS``
     - a flit is present on link *k*
   * - ``phy_rx_flit``
     - in
     - ``NUM_LINKS`` × 576
     - link *k* at bits [576k+575:576k]
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB3 control
   * - ``apb_paddr``
     - in
     - 12
     - byte address, word aligned
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32, 32
     - APB data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1, 1
     - ``apb_pready`` is low while the bridge is in reset (see `Reset`_) and
       1 otherwise
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the set and enabled IRQ_STATUS bits

Opcodes and cache states
------------------------

.. list-table:: Cache states (``state`` fields)
   :header-rows: 1
   :widths: 20 20 60

   * - Value
     - State
     - Meaning
   * - 0
     - I
     - invalid
   * - 1
     - S
     - shared, clean
   * - 2
     - E
     - exclusive, clean
   * - 3
     - M
     - exclusive, modified

.. list-table:: Die opcodes and the direction in which each flows
   :header-rows: 1
   :widths: 12 22 8 29 29

   * - Channel
     - Opcode
     - Value
     - Into the bridge (``die_*_in``)
     - Out of the bridge (``die_*_out``)
   * - REQ
     - ReadShared
     - 0
     - from requesters
     - from CA-B to the local home
   * - REQ
     - ReadUnique
     - 1
     - from requesters
     - from CA-B to the local home
   * - REQ
     - CleanUnique
     - 2
     - from requesters
     - never (CA-B presents it as ReadUnique)
   * - REQ
     - WriteBack
     - 3
     - from requesters
     - from CA-B to the local home
   * - REQ
     - Evict
     - 4
     - from requesters
     - never (CA-B drops clean lines silently)
   * - SNP
     - SnpShared
     - 0
     - from the local home
     - remote snoop to the die
   * - SNP
     - SnpUnique
     - 1
     - from the local home
     - remote snoop to the die
   * - SNP
     - SnpBackInv
     - 2
     - from the local home (handled as SnpUnique)
     - remote snoop to the die
   * - RSP
     - Comp
     - 0
     - from the local home to CA-B
     - to requesters
   * - RSP
     - SnpResp
     - 1
     - from die caches answering remote snoops
     - from CA-B to the local home
   * - RSP
     - CompAck
     - 2
     - from requesters
     - from CA-B to the local home
   * - DAT
     - CompData
     - 0
     - from the local home to CA-B
     - to requesters
   * - DAT
     - SnpRespData
     - 1
     - from die caches answering remote snoops
     - from CA-B to the local home
   * - DAT
     - WriteData
     - 2
     - from requesters, after a WriteBack
     - from CA-B, after its WriteBack

REQ opcodes 5 to 7 and SNP opcode 3 are reserved and must not be sent. A RSP or
DAT beat with opcode 3 is dropped and logged as a protocol error.

ID routing
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Message
     - IDs
   * - Request from a requester
     - ``txnid`` is the requester's ID. IDs of requests outstanding at the
       bridge must be unique.
   * - Comp or CompData to a requester
     - ``txnid`` is the request's ``txnid``. ``dbid`` is the bridge's tracker
       entry (0 to 127), or 1023 for a decode error.
   * - CompAck from a requester
     - ``txnid`` is the ``dbid`` it received. ReadShared, ReadUnique and
       CleanUnique need a CompAck. WriteBack and Evict do not.
   * - WriteData from a requester
     - ``txnid`` is the WriteBack's ``txnid``. ``dirty`` is 1, or 0 when a
       snoop answer has already carried the data (mesh rule 6).
   * - CA-B request to the local home
     - ``txnid`` is the proxy entry (0 to 127). The WriteBack of a dirty
       back-invalidation victim uses 128 plus the proxy entry. An ID is not
       reused until the CompAck of its grant has been transferred on
       ``die_rsp_out`` and the WriteData of its WriteBack on ``die_dat_out``.
   * - Comp or CompData from the local home to CA-B
     - ``txnid`` is the CA-B request's ``txnid``. ``dbid`` is the home's own
       ID.
   * - CompAck from CA-B
     - ``txnid`` is the home's ``dbid``.
   * - WriteData from CA-B
     - ``txnid`` is its WriteBack's ``txnid``.
   * - Snoop from the local home to CA-B
     - ``txnid`` is the home's ID. The bridge's SnpResp or SnpRespData echoes
       it.
   * - Remote snoop to the die
     - ``txnid`` is link × 64 + remote-snoop table entry (0 to 191). The
       die's SnpResp or SnpRespData echoes it.

Fields that a message does not use are driven as zero by the bridge and ignored
by it on input. These are ``dbid`` and ``state`` of CompAck, ``dbid`` and
``state`` of WriteData, and ``dbid`` of SnpResp and SnpRespData. The bridge
drives ``dirty`` as 0 in its CompData to requesters.

Incoming RSP and DAT beats are routed by opcode. CompAck and SnpResp go to the
outbound side, and Comp goes to CA-B. WriteData and SnpRespData go to the
outbound side, and CompData goes to CA-B. A beat that matches no transaction
in the bridge (for example a CompAck for a free tracker entry) is dropped and
logged as a protocol error.

The ``state`` of a SnpResp or SnpRespData is the state the snooped agent keeps
(I or S). Its ``dirty`` says that the returned data was modified. The
``state`` of a Comp or CompData is the granted state. ``err`` marks an error
completion, which is a CompData of zeros or a Comp.

The ``dirty`` bit of a WriteData beat says whether the home still needs its
data. A beat with ``dirty`` = 1 carries data for the home. A beat with
``dirty`` = 0 follows a snoop answer of the writer that has already carried
the same data to the home (mesh rule 6), and its data must not be written
again. The bridge sends WriteData to the local home with ``dirty`` = 1.
A die that never gives a WriteBack's data in a snoop answer before its beat
therefore needs no change, because it already sends every beat with
``dirty`` = 1.

Requirements on the die (mesh rules)
------------------------------------

The bridge is correct only on a die that obeys these rules. The testbench's
caching agents and home node must obey them too.

#. RSP and DAT beats offered to the die are always accepted in the end,
   whatever REQ and SNP do. The bridge gives the same guarantee on its RSP and
   DAT inputs.
#. A requester has at most one outstanding request per line. Requests for
   one line may come from different requesters, and the bridge serves them
   one at a time.
#. Remote-homed lines are cached through one caching agent per line (the
   die's LLC slice), so a remote snoop is sent to the die once and gets one
   answer.
#. A WriteBack is followed, after its REQ transfer, by exactly one WriteData
   beat with the WriteBack's ``txnid``. WriteBack is used for modified lines
   and Evict for clean ones. After issuing Evict or WriteBack the agent no
   longer holds the line.
#. Every snoop sent to the die gets exactly one answer. An agent that holds
   the line in M answers with SnpRespData, ``dirty`` = 1. An agent that holds
   it clean may answer with or without data. An agent that does not hold it
   answers SnpResp I. After SnpUnique or SnpBackInv the agent keeps I. After
   SnpShared it keeps S or I.
#. An agent whose WriteBack for the line is issued but not yet completed
   answers a snoop of that line with SnpRespData (I, ``dirty`` = 1) carrying
   the WriteBack's data, and still sends the WriteData beat. The answer does
   not wait for the WriteBack's REQ transfer or its ``die_req_in_valid``. When
   the answer was transferred on ``die_dat_in`` before the WriteData beat, the
   beat carries ``dirty`` = 0 (data given). Otherwise it carries ``dirty`` = 1.
   The agent gives the data once, so it answers any further snoop of the line
   SnpResp I until the WriteBack completes. From the WriteBack's issue until its REQ
   transfer the agent issues no other request for the line.
#. An agent that receives CompData installs the line in the granted state,
   and then sends CompAck. A ReadShared may be granted S, E or M (E and M occur
   in 4S when the line was held exclusively elsewhere). A CleanUnique may be
   answered with CompData (E or M), and the agent then installs that data.

Local home rules
----------------

The local home node must obey these rules towards CA-B.

#. It accepts any request from CA-B, whatever state it records for CA-B. Its
   record of CA-B may be a superset of what the remote sockets hold, because
   CA-B drops clean lines without telling it.
#. It answers a ReadShared or ReadUnique from CA-B with CompData and a
   WriteBack with Comp. The Comp of a WriteBack may come before or after the
   home takes its WriteData beat.
#. It answers a ReadShared from CA-B with clean data only. A CompData for a
   CA-B ReadShared with ``dirty`` = 1 or state M is logged as
   MCB_ERR_DIRTY_SHARED. The bridge still grants the requester S with that
   data.
#. It sends CA-B no snoop for a line until CA-B has sent its CompAck for its
   last grant of that line.
#. It accepts a WriteBack from CA-B while its other transactions wait for
   CA-B's snoop answers.
#. A snoop it sends to CA-B for a line on which a CA-B WriteBack is under way
   is answered as usual, and the home uses the WriteBack's data.

PHY interface and flit
======================

Each link drives one flit per cycle on ``phy_tx_flit`` with ``phy_tx_valid``
high, from the edge given under `Reset`_. It takes a flit in every cycle in
which ``phy_rx_valid`` is high and ignores ``phy_rx_flit`` otherwise. The PHY
carries flits in order and may corrupt them. It has no backpressure.

Flit layout
-----------

A flit is 576 bits. Byte *i* of a flit is bits [8i+7:8i].

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Bits
     - Bytes
     - Content
   * - [31:0]
     - 0 to 3
     - control field
   * - [32+128k+127:32+128k]
     - 4+16k to 19+16k
     - slot *k*, *k* = 0 to 3
   * - [575:544]
     - 68 to 71
     - CRC-32

.. list-table:: Control field
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - seq
     - sequence number of a sequenced flit, 0 otherwise
   * - [15:8]
     - ack
     - last sequence number the sender's receiver accepted in order
   * - [18:16]
     - REQ credits
     - REQ credits returned, 0 to 7
   * - [21:19]
     - SNP credits
     - SNP credits returned, 0 to 7
   * - [24:22]
     - RSP credits
     - RSP credits returned, 0 to 7
   * - [27:25]
     - DAT credits
     - DAT credits returned, 0 to 7
   * - [29:28]
     - kind
     - 0 idle, 1 sequenced, 2 init, 3 reserved
   * - [30]
     - flag
     - replay request in idle and sequenced flits, init-seen in init flits
   * - [31]
     - epoch
     - replay epoch in idle and sequenced flits, 0 in init flits

.. list-table:: Flit kinds
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Content
   * - Idle
     - seq 0, credit fields 0, every slot 0. It carries the current ack,
       replay request and epoch.
   * - Sequenced
     - at least one slot or one non-zero credit return, numbered 0, 1, 2 and
       so on (modulo 256) from link-up. It carries the current ack, replay
       request and epoch.
   * - Init
     - flag = init-seen, every other field and slot 0.

Idle and init flits take no sequence number and are never replayed.

Header slots
------------

A message takes one header slot. Unused bits are zero when sent and ignored
when received.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - [4:0]
     - opcode
     - link opcode, with the class in opcode[4:3] (0 is NOP)
   * - [5]
     - err
     - error completion
   * - [7:6]
     - state
     - granted or kept state
   * - [8]
     - dirty
     - data modified
   * - [9]
     - fwd
     - forwarding (snoops), forwarded (responses and data)
   * - [11:10]
     - src
     - source socket
   * - [13:12]
     - fwd socket
     - socket to forward to
   * - [23:14]
     - txnid
     - transaction ID
   * - [33:24]
     - dbid
     - data buffer ID
   * - [87:40]
     - addr
     - byte address, bits [45:40] (address [5:0]) zero

.. list-table:: Link messages and the header fields each uses
   :header-rows: 1
   :widths: 16 9 8 67

   * - Message
     - Opcode
     - Class
     - Fields
   * - ReadShared
     - 1
     - REQ
     - txnid = requester's tracker entry, src = requester socket, addr
   * - ReadUnique
     - 2
     - REQ
     - as ReadShared
   * - CleanUnique
     - 3
     - REQ
     - as ReadShared
   * - WriteBack
     - 4
     - REQ
     - as ReadShared, followed by four data slots
   * - Evict
     - 5
     - REQ
     - as ReadShared
   * - SnpShared
     - 8
     - SNP
     - txnid = home's snoop-table entry, src = home socket, addr. When
       fwd = 1 (4S), fwd socket = requester socket and dbid = requester's
       tracker entry.
   * - SnpUnique
     - 9
     - SNP
     - as SnpShared
   * - SnpBackInv
     - 10
     - SNP
     - as SnpShared, fwd always 0
   * - Comp
     - 16
     - RSP
     - txnid = requester's tracker entry, dbid = home's grant-table entry
       (0 for WriteBack and Evict), state = granted (I for WriteBack and
       Evict), err. After a forward (4S), fwd = 1 and fwd socket = the
       forwarding socket.
   * - SnpResp
     - 17
     - RSP
     - txnid = home's snoop-table entry, state = kept state, dirty = the
       forwarded data was dirty, fwd = data was forwarded to the requester
   * - CompAck
     - 18
     - RSP
     - txnid = dbid of the Comp or CompData it acknowledges
   * - CompData
     - 24
     - DAT
     - txnid = requester's tracker entry, dbid = home's grant-table entry
       (0 when forwarded), state = granted, fwd = sent by a forwarding holder,
       err. Four data slots follow.
   * - SnpRespData
     - 25
     - DAT
     - txnid = home's snoop-table entry, state = kept state, dirty. Four data
       slots follow.

Any other opcode in a header position is malformed.

Slot stream
-----------

The slots of the sequenced flits of one direction form one stream, slot 0 to
slot 3 of each flit in turn. Idle and init flits are not part of it.

* WriteBack and every DAT-class message take a header slot and the four data
  slots that follow it in the stream. Data slot *j* carries line bits
  [128j+127:128j]. The data slots may run on into slot 0 and later slots of
  the next sequenced flit, and nothing else is placed until the line is
  finished.
* Every other message is one header slot, and so is a header whose opcode no
  message has, whatever its class.
* A header position whose opcode is NOP ends the flit, and the rest of that
  flit is zero. An all-zero data slot is data, not NOP.
* At most one message of each class (REQ, SNP, RSP, DAT) starts in one flit.
  A message whose data slots started in the previous flit does not count as
  starting in this one.

Because a line takes five slots, a stream of lines alone reaches at most 0.8
lines per flit.

CRC and byte order
------------------

Read the 576-bit flit as a little-endian integer, so that byte *i* is bits
[8i+7:8i]. The CRC field, bits [575:544] read as an unsigned integer, must
equal ``zlib.crc32`` of bytes 0 to 67. In Python, with ``flit`` the 576-bit
integer::

    body = (flit & ((1 << 544) - 1)).to_bytes(68, "little")
    assert flit >> 544 == zlib.crc32(body)

This is the reflected CRC-32 of the Ethernet polynomial 0x04C11DB7 with initial
value and final XOR 0xFFFFFFFF. Flit bit 0 is the first bit into the CRC, and
the CRC bytes 68 to 71 hold the CRC least significant byte first.

The examples below let you check an implementation. The flit bytes are listed
from byte 0 to byte 71, and runs of zero bytes are shortened.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Flit
     - CRC field
     - Bytes
   * - All-zero body (an idle flit with ack 0)
     - 0x10D76EAD
     - 68 × ``00``, then ``ad 6e d7 10``
   * - Idle flit, ack 0xFF, no replay request
     - 0xE59FABAF
     - ``00 ff``, 66 × ``00``, then ``af ab 9f e5``
   * - Init flit, init-seen 0
     - 0xD7E768F7
     - ``00 00 00 20``, 64 × ``00``, then ``f7 68 e7 d7``
   * - Init flit, init-seen 1
     - 0x82F66202
     - ``00 00 00 60``, 64 × ``00``, then ``02 62 f6 82``
   * - Sequenced flit, seq 0, ack 0xFF, 7 credits returned in every class,
       slot 0 a ReadShared with txnid 5, src 1, address 0x1234_5678_9A40
     - 0x53EA385E
     - ``00 ff ff 1f``, ``01 44 01 00 00 40 9a 78 56 34 12 00 00 00 00 00``,
       48 × ``00``, then ``5e 38 ea 53``

Link protocol
=============

Classes and credits
-------------------

The link carries four classes, each in order within itself and with its own
credit pool per link. The transmitter offers only messages of classes that
have a credit, so no class waits for another's credits.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Class
     - Messages
     - One credit is
     - Advertised size
   * - REQ
     - ReadShared, ReadUnique, CleanUnique, WriteBack, Evict
     - one inbound proxy entry and its line buffer
     - the link's REQ_CREDIT_SPLIT field (128 after reset in 2S)
   * - SNP
     - SnpShared, SnpUnique, SnpBackInv
     - one remote-snoop table entry
     - 64
   * - RSP
     - Comp, SnpResp, CompAck
     - one RSP receive buffer entry
     - 128
   * - DAT
     - CompData, SnpRespData
     - one receive line buffer
     - 128

Transmit credit counters are 0 after reset. When a link goes up, each receiver
returns its advertised sizes through the ordinary credit-return fields, at most
7 per class in each sequenced flit, so the first credits arrive in the first
sequenced flits and the full advertisement takes 19 flits. The REQ size is the
value of the link's REQ_CREDIT_SPLIT field at the moment the link goes up.

Later returns follow the buffers. A REQ credit is returned when the proxy frees
its entry, a SNP credit when the remote-snoop table frees its entry, and a RSP
or DAT credit when the message leaves the receive buffer. A message costs one
credit of its class, and a line (WriteBack or DAT) costs one credit.

Every class has a receive buffer per link with room for the largest size of
the class (128 REQ, 64 SNP, 128 RSP and 128 DAT messages). The proxy and the
remote-snoop table each take one message a cycle from all links, so a REQ or
SNP message waits in its link's buffer until its consumer takes it, and no
message sent within credits is ever dropped. Each consumer takes the heads of
the links' buffers in rotating order, so a message with k messages ahead of
it in its own buffer waits for at most 2(k + 1) messages of other links. At the
proxy it can also wait for the retry of a held request, at most one after every
three new requests.

The classes are independent with two exceptions, one at each end of a link,
which together keep a snoop behind every Comp that its home sent before it.

A transmitter never sends a snoop in a flit ahead of the flit that carries an
RSP message accepted before the snoop. An RSP message accepted in the same
cycle as the snoop counts as earlier, and the snoop may go in the flit of its
last earlier RSP message. The RSP queue holds 4 messages, so a snoop waits for
at most 4 earlier RSP messages, which leave one a flit in their own order. A
snoop with a SNP credit goes in the flit of its last earlier RSP message, or in
the next flit that the transmitter builds when leftover line data leaves room
only for that RSP message. Note that a snoop therefore also waits for RSP
credit. With no RSP credit on the link, its wait depends on the peer: each
earlier RSP message needs one credit, which comes back when the peer's
receiver frees an RSP buffer entry and a sequenced flit carries the return.

A receiver offers a snoop only after every RSP message that arrived on its
link in an earlier flit or in the snoop's own flit has been taken from the RSP
buffer. The RSP message of the snoop's own flit counts as earlier because the
transmitter places headers by class, so their slot order says nothing about
the order in which they were sent. This keeps a snoop behind every Comp that reached the receiver no later
than the snoop (see `Remote snoops at the requesting bridge`_). Every RSP consumer takes a message
in the cycle the receive routing offers it, so the routing takes a link's RSP
message no more than ``NUM_LINKS`` − 1 cycles after the receiver offers it.
The bound on the snoop's wait follows from these rules, which the checkers
assert:

* A receiver with RSP messages buffered offers one within 2 cycles.
* A snoop at the head of the SNP buffer is offered within 2 cycles of the edge
  at which the last earlier RSP message was taken.

A snoop with R earlier RSP messages still buffered when it reaches the head of
the SNP buffer is therefore offered no more than R × (``NUM_LINKS`` + 2) + 3
cycles later (5R + 3 in 4S, 3R + 3 in 2S).

A credit return that would raise a transmit counter above the class's largest
size (128 for REQ, RSP and DAT, 64 for SNP) is dropped whole, that is every
credit of that class in that flit, and logged as MCB_ERR_CREDIT. Note that in 4S the REQ check is made against 128, not against
the peer's split.

Acknowledge and window
----------------------

The ack field carries the sequence number of the last flit the receiver
accepted in order. After reset it is 0xFF (sequence −1). It is valid in every
idle and sequenced flit with a good CRC, whether or not the slots of that flit
are accepted. The transmitter keeps every sent sequenced flit in its replay
buffer until an ack covers it. An ack outside the outstanding window is
ignored. At most 128 sequenced flits can be unacknowledged. When the window is
full the transmitter sends idle flits.

A new ack is carried from the ``phy_tx_flit`` sampled 4 rising edges after the
``phy_rx_flit`` whose acceptance advanced it.

Receiver
--------

The receiver checks every flit with ``phy_rx_valid`` high, in this order.

#. A flit with a bad CRC is dropped whole and counted (MCB_ERR_CRC) in the
   INIT and UP states. In UP it also puts the receiver into the waiting state.
#. In UP, a good flit of kind 3 is dropped whole and logged as a protocol
   error.
#. In UP, a good idle or sequenced flit delivers its ack, replay request and
   epoch to the transmitter.
#. A sequenced flit with seq equal to the expected number is accepted: its
   slots are unpacked, its credit returns are applied, and the expected number
   advances. If it is malformed (a header opcode that no message has, or a
   second message of one class), it is still accepted in sequence and its
   credit returns are applied, and a protocol error is logged. Every message
   that starts in it is dropped. A line that it completes is kept, and the
   data slots of a line that starts in it are taken from the next flit and
   dropped, so the slot stream stays aligned. Each dropped message returns
   one credit of the class in its opcode[4:3], whether or not the opcode is
   known, and the data slots of a dropped line return nothing more. The
   link stays UP.
#. A sequenced flit whose seq lies in the 128 numbers behind the expected one
   is a duplicate and is dropped without error.
#. A sequenced flit whose seq lies in the 127 numbers ahead of the expected
   one is a sequence error (MCB_ERR_SEQUENCE) and puts the receiver into the
   waiting state.

In the waiting state the receiver drops every sequenced flit until the expected
sequence number arrives with a good CRC. Flits dropped while waiting are not
counted as further sequence errors, but bad CRCs are still counted. While it
waits, its own transmitter sets the replay request flag in every idle and
sequenced flit, from the ``phy_tx_flit`` sampled 3 rising edges after the
``phy_rx_flit`` with the error.

The epoch bit asks the peer for one replay each time it changes. It is 0 after
reset, and the receiver toggles it when it enters the waiting state, so the
first error sets it to 1. A toggled epoch is carried from the ``phy_tx_flit``
sampled 3 rising edges after the flit that caused it, together with the request
flag. The flag stays 1 in the 4 flits that follow a toggle even if the wait has
ended, because a flit with the new epoch and the flag 0 would set the peer's
last served epoch without a replay. A wait that starts less than 4 rising edges
after the last toggle does not toggle again, because the peer may not have seen
that toggle yet, and a second one could return the epoch to the value that the
peer last served. Its flits carry the request of the last toggle, which the
peer either has not served yet or has served from an ack that does not cover
the flit that started the new wait.

While it waits, the receiver toggles the epoch again on the first good
sequenced flit ahead of the expected number sampled at ``phy_rx_flit`` R + 2 or
more rising edges after the last request, or on the first flit with a bad CRC
sampled R + 3 or more edges after it. The last request is the flit that caused
the last toggle or started the wait, and R is the replay loop defined below.
Up to three lost flits that carry the request each delay the replay by one
edge, and the last sequenced flit that the peer sends before a replay arrives
2 edges ahead of the first replayed flit. A flit that arrives sooner may have
been sent before the peer served the request, and that replay resends it, so
it leaves the epoch alone. If such a flit arrives R or more edges after the
last request and the receiver still waits R + 3 edges after it, the epoch is
toggled at that edge whether or not a flit arrives. A bad CRC counts only if a
flit with a good CRC has arrived since the last request. A direction that loses
every flit for a whole loop is thus left to the peer's replay timer, so that it
advances the peer's consecutive-replay count at the pace of the timer and not
of the loop.

The replay loop R is measured by the link, never programmed. Its transmitter
times the ack round trip, which is the number of rising edges from the
``phy_tx_flit`` that carries a new sequenced flit to the first ``phy_rx_flit``
with a good CRC whose ack covers that flit. A measurement starts with each new
sequenced flit sent while none is open, and the link keeps the least round trip
measured since it went UP. R is that round trip plus 5, because a request
leaves 3 edges after the flit that causes it and the peer's first replayed flit
leaves 6 edges after the request arrives, against 4 edges for an ack. A
measurement that ends with the flit sampled at edge *m* applies to flits
sampled from edge *m* + 3 on, and the next one starts with a new flit sampled
at edge *m* + 5 or later. A replay start of the transmitter drops the open
measurement, because a peer that dropped the flit acks it only after a replay.
The next one then starts as if a measurement had ended at the replay start.
The first round trip is therefore measured L + 4 edges after the first new
sequenced flit that the link sends once UP with no replay start within its
round trip. Until then the receiver toggles the epoch only when a wait starts,
and a lost replayed copy is recovered by the peer's replay timer.

Replay
------

The transmitter keeps the epoch it last served, which is 0 after reset. Every
good idle or sequenced flit from the peer with the replay request flag 0 sets
the last served epoch to that flit's epoch. A good flit with the flag 1 and an
epoch different from the last served epoch restarts transmission at the flit
after that flit's ack (go-back-N) and sets the last served epoch to its epoch.
A flit with the flag 1 and the last served epoch is ignored, so a request
repeated in many flits causes exactly one replay, and each later toggle of the
peer's epoch causes one more. The first replayed flit is carried by the
``phy_tx_flit`` sampled 6 rising edges after the ``phy_rx_flit`` with the
request.

Flits without the request keep the two sides in step. When every request flit
of an error episode is lost and the timer recovers, the receiver's later flits
carry its new epoch with the flag 0, and the request of the next episode is
served as usual.

A replayed flit carries its original seq, slots and credit returns, and the
current ack, replay request and epoch, with its CRC recomputed.

A replay timer also restarts transmission. While unacknowledged flits exist, if
the peer's ack has not advanced for REPLAY_TIMER cycles, the transmitter
replays from the oldest unacknowledged flit and logs MCB_ERR_REPLAY_TIMEOUT.
The timer restarts when the peer's ack advances and when it expires, and it
stays at zero while no flit is unacknowledged or the link is not UP. A replay by
request does not restart it. The timer recovers a flit lost at the end of a
burst, which no later sequenced flit reveals.

Every replay start, by request or by timer, is counted. A request with a new
epoch is a replay start even when no flit is unacknowledged. Every replay start
that has a flit to resend increments a consecutive-replay count, and any
advance of the peer's ack clears that count. A request that finds every flit
acknowledged, counting the ack it carries, leaves the count alone, so corrupted
idle flits on a quiet link cannot drive the link to its replay limit.
When the count reaches REPLAY_LIMIT + 1, the link goes DOWN and
MCB_ERR_REPLAY_LIMIT is logged.

Link states
-----------

Each link has four states: DISABLED, INIT, UP and DOWN. Reset puts it in
DISABLED, and setting its LINK_CTRL bit moves it to INIT. When the access cycle
of that LINK_CTRL write ends at rising edge *n*, the receiver checks every flit
sampled on ``phy_rx_flit`` from edge *n* + 2 on.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - State
     - Transmitter
     - Receiver
   * - DISABLED
     - sends idle flits with ack 0 and no flags, and holds class messages
     - ignores every flit
   * - INIT
     - sends init flits, flag = init-seen (a good init flit has been received
       since reset), and holds class messages
     - ignores every non-init flit until a good init flit has been received
   * - UP
     - sends sequenced and idle flits, starting at seq 0
     - as described above
   * - DOWN
     - sends idle flits with ack 0 and no flags, and accepts and discards
       every class message offered to it
     - ignores every flit

The transitions are these.

* DISABLED to INIT: the link's LINK_CTRL bit is set.
* INIT to UP: after a good init flit has been received, the link goes UP on a
  good init flit with init-seen set, or on any good non-init flit. That flit
  may be the first init flit itself. A non-init flit that takes the link up is
  then handled as a flit received in UP, so a sequenced flit with seq 0 is
  accepted.
* UP to DOWN: a good init flit received after the peer's first good non-init
  flit means the peer was reset alone, and the link goes DOWN with
  MCB_ERR_PEER_RESET. Init flits received in UP before the peer's first
  non-init flit are ignored, because the peer may still have some in flight.
* UP to DOWN: the replay limit.
* DOWN lasts until this bridge is reset.

After a peer reset the link sends idle flits with ack 0 and no flags from the
``phy_tx_flit`` sampled 4 rising edges after the ``phy_rx_flit`` of the init
flit that takes it DOWN.

A bridge reset alone therefore takes its peer's link DOWN. The peer then sends
idle flits, which the reset bridge ignores, so the reset bridge waits in INIT.
When the peer is reset too, both send init flits and the link forms again.

What the die sees on link-down
------------------------------

When a link goes DOWN, every outstanding transaction that needs that link, and
every new one, completes on the die with ``err`` = 1. With every die ready input
high, the first outstanding transaction completes no later than 3 rising edges
after the first idle flit of the DOWN link is sampled at ``phy_tx_flit``, and
the others follow one a cycle. A new request completes 5 rising edges after its
``die_req_in`` transfer when its die output carries nothing else, and one edge
later for each message of another source that the output merge sends first. A
WriteBack counts from the later of that transfer and its WriteData beat, a
request held in the same-line store from the cycle it takes its tracker entry,
and the tracker's own completions ahead of it on the output add an edge each
too. A read gets
CompData of zeros with state I, and the requester's CompAck is accepted. A
WriteBack gets Comp (state I) once its WriteData beat has been taken, and an
Evict gets Comp (state I). A WriteBack whose beat carries ``dirty`` = 0
also gets Comp with ``err`` = 1 when its link is DOWN by the time the bridge
sends that Comp (see `Remote snoops at the requesting bridge`_). In 4S a read
that has the home's Comp but not its forwarded data needs only the
forwarder's link, and it completes the same way when that link goes DOWN (see
three-hop forwarding).

Every snoop from the local home for a line that the lost socket may hold is
answered with ``err`` = 1. The lost socket counts as having answered I, and
other present sockets are snooped as usual. A snoop that is already waiting
for the lost socket's answer, or held for its CompAck, completes the same way
when the link goes DOWN, and a back-invalidation counts the lost socket as
having answered I. A remote phase (4S) counts it as having answered I too,
unless it was sent a forwarding snoop (SnpShared or SnpUnique with fwd = 1)
whose answer had not arrived. Such a socket counts as having forwarded the line
to the requester, because the line may already be there. Answers that still
arrive from the lost socket are dropped without an error report.

The filter drops the lost socket's presence everywhere, one set after another.
A line counts as possibly held by the lost socket while its presence bit is
still set, so a snoop that arrives after the sweep has passed its set is
answered as usual, without ``err``. Inbound transactions from the lost socket
finish towards the local home, and their responses are discarded by the DOWN
transmitter.

While a link is DISABLED or in INIT, transactions that need it wait in their
tracker entries, and WriteBacks and CompAcks for the links that are UP are
sent without waiting for them. Requests for such a link take at most 32
tracker entries, which leaves at least 64 of the 128 entries to requests for
the links that are UP. The die REQ channel is in order and has no retry, so a
request that the bridge cannot take waits at the REQ input with every request
behind it. A request for a link that is UP is therefore taken unless a request
ahead of it on ``die_req_in`` waits for a link that is not UP, either as a
request past the 32 or as a same-line request past the 8 slots of the
same-line store (see `Meetings on one line or one resource`_).

Coherence protocol
==================

Roles and states
----------------

Remote caches hold lines in I, S, E or M. For a line homed on socket H, the
bridge of socket H is the home of the remote domain. The local home node of H
knows only CA-B, and the bridge's filter records which remote sockets may hold
the line. The filter has FILTER_SETS sets of 16 ways, and a line's set is its
line address modulo FILTER_SETS (byte address bits [17:6] with 4,096 sets).

A peer must not send a request for a line that this socket does not home, nor a
snoop for a line that this socket homes. The bridge does not check either.

Filter presence is always a superset of the remote holders. A socket's
presence bit is set when a proxy transaction from it becomes active, in the
same filter write that allocates the way. Snoop answers clear the presence of
sockets that answered I, except the presence of a socket whose read of that
line is active at the home and has no decided grant yet. Once the grant is
decided, the local home orders its later snoops after that grant, so an I
answer from the requester then clears its presence, also while the read's entry
is still active. A WriteBack that crossed such a snoop therefore ends stale.
The other sockets that answered I lose their presence even while such a read
is active. Entries that only wait behind an
active transaction set no presence until they become active.

The domain-unique bit U exists in 4S. It is written on every grant to a remote
socket, 1 for E or M and 0 for S, and it is cleared when the local home
downgrades CA-B (a snoop from the local home). No other filter operation writes
it, so an allocation, a lookup and the presence clear of a WriteBack or an
Evict leave U as it is. With U = 0 every remote holder holds the line clean in
S.

In 4S every grant ends with a filter write (RELEASE) that writes U, the
requester's presence and the presence that its remote phase cleared. In 2S
only a read whose allocation reserved a way ends with a RELEASE. A local-home
snoop of the line never reads the filter while that RELEASE is unanswered (see
`Holds on one line`_), so U and presence change in the order in which the home
made its grants and downgrades.

Requests at the requesting bridge
---------------------------------

A request on ``die_req_in`` whose address decodes to a remote home takes an
outbound tracker entry and goes to the link that faces the home. The bridge
answers each request as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Request
     - Bridge behaviour
   * - ReadShared, ReadUnique, CleanUnique
     - The bridge sends CompData to the die as soon as the line arrives (from
       the home, or forwarded from a holder in 4S), with the state that
       CompData carries. The die's CompAck retires the entry once the home's
       Comp has also arrived when one is expected, and the bridge then sends
       CompAck to the home with the ``dbid`` of the home's Comp or CompData.
       A CleanUnique is always answered with CompData (E or M).
   * - WriteBack
     - The bridge waits for the WriteData beat, sends WriteBack with the line,
       and answers Comp (state I) when the home's Comp arrives. A beat with
       ``dirty`` = 0 is answered Comp (state I) by the bridge, and no WriteBack
       is sent.
   * - Evict
     - The bridge sends Evict and answers Comp (state I) when the home's Comp
       arrives.

For a read, a CompData with fwd = 0 is the whole answer. A CompData with
fwd = 1 (4S) needs the home's Comp as well, and the two may arrive in either
order. The die gets the state that the forwarded CompData carries, which is S
after a forwarding SnpShared, and M or E after a forwarding SnpUnique (M when
the forwarded data was dirty). The home's Comp grants that same state only when
the forwarder's answer reached the home. A home whose forwarder was lost before
its answer arrived grants M after a forwarding SnpUnique, whatever the
forwarded CompData carried (see `Inbound requests at the home bridge`_), and
the bridge does not pass the Comp's state to the die.

Inbound requests at the home bridge
-----------------------------------

A request from socket Q arrives at an inbound proxy entry. Its transaction has
an allocation step in the filter, which may need a back-invalidation, and then
up to two phases, always in this order.

* Remote phase (4S only): the bridge snoops other remote holders on the
  proxy's behalf.
* Home phase: the bridge presents the request to the local home as CA-B. A
  ReadShared is presented as ReadShared, and ReadUnique and CleanUnique are
  both presented as ReadUnique.

Let P' be the set of present sockets other than Q. In 2S, P' is always empty,
every request goes to the local home when it activates (a request held on a
closed filter set activates later, see `Back-invalidation`_), the filter
allocation runs in parallel, and the grant to Q waits for the allocation. In
4S the decision is
made from the filter's presence for the line, read before the request is
presented or a remote phase starts. A read with P' empty then goes on as in
2S, presented to the local home with its allocation in parallel.

.. list-table:: Decision table for reads
   :header-rows: 1
   :widths: 16 28 28 28

   * - Request from Q
     - P' empty (always in 2S)
     - P' not empty, U = 0
     - P' not empty, U = 1
   * - ReadShared
     - home phase, grant S
     - remote phase with SnpShared to the lowest socket of P', forwarding
       to Q, grant S
     - remote phase with SnpUnique to every socket of P', the lowest forwarding
       to Q, grant M if any data was dirty, else E
   * - ReadUnique
     - home phase, grant the state the local home gave (E or M)
     - remote phase with SnpUnique to every socket of P', not forwarding,
       then home phase, grant as the local home gave
     - as ReadShared with U = 1
   * - CleanUnique
     - home phase (as ReadUnique), CompData with the state the local home gave
       (E or M)
     - as ReadUnique with U = 0
     - as ReadShared with U = 1

U is 1 exactly when the last grant of the line was E or M and the local home
has not downgraded CA-B since. The decision reads it after the RELEASE of every
earlier transaction on the line, because that RELEASE is answered before the
earlier entry frees.

The remote phase ends when every snooped socket has answered or been lost.
Its outcome is one of these.

* A holder forwarded the line to Q, or was asked to forward and was lost
  before its answer arrived while no dirty data reached the home (see
  `What the die sees on link-down`_). The home sends Q a Comp with fwd = 1
  that names that holder in fwd socket, and runs no home phase. The Comp
  grants S after a forwarding SnpShared. After a forwarding SnpUnique it
  grants M if the holder answered dirty, and E if it answered clean. A lost
  holder counts as dirty, because the home cannot know whether its line was
  dirty and M never loses data.
* Dirty data reached the home from a holder that did not forward. The home
  sends Q CompData (M) with that data and runs no home phase.
* No data went to Q. The home phase runs, presenting ReadShared for a
  ReadShared and ReadUnique otherwise, and Q receives CompData from it. The
  grant is S for a ReadShared, and the state the local home gave (E or M) for
  a ReadUnique or CleanUnique.

A remote phase with SnpUnique leaves every snooped socket in I, so their
presence is cleared in the filter write that records the grant and U. A
forwarding SnpShared leaves the forwarder in S, and no presence is cleared.
A socket that answers a remote-phase snoop with clean data and no forwarding
(a clean holder under SnpUnique) has its data dropped, because the local home
holds the same value.

The remote phase takes one of the 8 reserved snoop-table entries. It waits
there, before any snoop is sent, for a local-home snoop of its line that has
passed its holds, and for the grant-table hold of each snooped socket. A
local-home snoop that leaves the snoop table after the decision, whether the
phase waited for it or had not yet reached the table, may have downgraded the
owner and cleared presence after the decision read the filter. The sockets
that the phase snoops are therefore those of its decision, less every socket
whose presence such a snoop cleared, wherever the phase waited, and less every
socket that the filter no longer shows present when the phase enters the
snoop table or retries there. A socket that a local-home snoop left in I is
not snooped again, because it may still answer from its writeback buffer with
data that the local home already has. A forwarding SnpUnique is sent without
forwarding when such a snoop left the table after the decision or the phase
finds U clear. A phase with no socket left or sent without forwarding ends
with no data at Q, and the home phase runs.

Every grant to a remote socket writes U (4S) and is recorded in the grant
table until Q's CompAck returns. The proxy reserves a grant-table entry
before it presents a request to the local home or starts a remote phase, and
writes it in the cycle the grant is decided (the local home's CompData or Comp
taken, or the remote phase ended), before the CompData or Comp leaves on the
link. The home's CompData or Comp carries the
grant-table entry in ``dbid``. The bridge sends its CompAck to the local home
once the local home has granted and the filter allocation for the line has
completed, so a proxy entry is held only for the home phase, not for the round
trip to Q. Because the local home sends CA-B no snoop for the line before that
CompAck, every such snoop finds Q present in the filter.

Three-hop forwarding (4S)
-------------------------

A snooped socket with fwd = 1 that returns data sends it straight to Q as
CompData with fwd = 1, ``txnid`` = the snoop's ``dbid`` and the state rule
above, and answers the home with SnpResp (fwd = 1, ``dirty`` as returned by its
die). A socket that returns no data answers SnpResp with fwd = 0. Q's tracker
completes when it has both the forwarded CompData and the home's Comp, in
either order.

The home's Comp after a forward carries fwd = 1 and names the forwarding
socket in fwd socket. Q takes any Comp to a read that has no data yet as the
Comp of a forward, whatever its fwd bit, and accepts forwarded data that
follows it only from the socket that its fwd socket names. Such a Comp is a
protocol error only if it names Q, the home or a socket without a link.
A read that has the Comp but
not the data completes with ``err`` = 1 when the forwarder's link goes DOWN,
or at once if that link is already DOWN when the Comp arrives. After a Comp
with ``err`` = 0 it waits for the data while that link is up, whatever the
state of the other links.

The home sets ``err`` in its Comp when its own link to the socket that the
Comp names is DOWN as the Comp is sent, which is always the case for a
forwarder lost before its answer. Such a forwarder may never have received
the snoop, so a read that has no data yet completes with ``err`` = 1 as soon
as a Comp with fwd = 1 and ``err`` = 1 arrives. A read that already has its
forwarded CompData completes as after any forward, and the die gets that
CompData with ``err`` = 0. Q sends its CompAck to the home in both cases.

A snooped socket whose link to Q is DISABLED or in INIT when the snoop
arrives answers as if fwd were 0, so the forwarder never waits for a third
link. Its answer to the home is SnpResp or SnpRespData with fwd = 0, and the
home treats it as the answer of a holder that did not forward (see the
outcomes of the remote phase). Dirty data thus reaches Q as the home's
CompData (M), and otherwise the home phase runs.

A read that has neither its data nor the Comp when the home's link goes DOWN
completes with ``err`` = 1 at once, although a holder may still forward the
line to it. If the request had been sent on the link, its tracker entry is not
reused until a forwarded CompData for it arrives, which is then discarded, or
until every link is DOWN. A read that a Comp with ``err`` = 1 completed is
held the same way, until a forwarded CompData for it arrives or its link to
the socket that the Comp named goes DOWN. A tracker entry is therefore never
reused while CompData for its previous read can still arrive on a link that is
up. The entries held this way are at most the reads outstanding on the lost
link and the reads completed by such a Comp, and they stay held until reset if
no forward was under way.

WriteBack and Evict
-------------------

A WriteBack from Q clears Q's presence and is presented to the local home as a
CA-B WriteBack with Q's line. It first looks Q up in the filter, which marks the
line's way busy, and the presence clear is written when the WriteBack is
presented. An Evict clears Q's presence and is answered Comp with no home
phase. On an idle link the Comp is carried by a ``phy_tx_flit`` sampled no more
than 16 rising edges after the ``phy_rx_flit`` that carries the Evict, unless
the Evict is held on a closed filter set (see `Back-invalidation`_).
The local home is not told, and its later snoop of that line finds
no presence and gets the fast answer.

A WriteBack counts as presented from the first cycle its request is offered on
``die_req_out``. A local-home snoop that meets a presented WriteBack waits in
the snoop table until the local home's Comp for that WriteBack, because its
answer must not reach the local home ahead of the WriteBack's data.

A WriteBack or Evict from a socket that is no longer present is stale. Its data
is dropped and it is answered Comp (state I). This happens when a snoop
crossed it and the socket answered from its writeback buffer.

Back-invalidation
-----------------

Every filter way has a busy bit, set while a back-invalidation is on its line
or an active proxy transaction on its line has filter operations to come. A
transaction's first filter operation sets it: a read's allocation, or a
WriteBack's lookup of its sender. It stays set until the read's grant is
decided (RELEASE or a mark free) or the WriteBack's presence clear is written.
A WriteBack that ends stale or taken frees its mark.

When an allocation finds all 16 ways of its set valid, a victim is chosen by
pseudo-LRU among the ways that are neither busy nor reserved. The victim's way
is rewritten as reserved for the new line, and SnpBackInv goes to every socket
present for the victim. If the answers bring dirty data, the bridge sends a
CA-B WriteBack of the victim to the local home. Only then does the allocation
end. The new request holds its proxy entry throughout, and its grant waits for
the allocation. A clean victim needs no message to the local home.

A transaction has no busy bit until its first filter operation is answered,
so an allocation is refused a victim when, as the filter reads its set, another
request of that set is active without that answer, is activating or is in the
proxy's first input stage. Such an allocation takes a hit or a free way, or is
answered RETRY. An Evict's presence clear is its first filter operation, so a
later allocation sees it. A victim therefore never has an active transaction
whose filter operations are still to come.

An allocation answered RETRY closes its set until it has a way. While a set
has such an allocation, a request of that set that reaches activation
(ReadShared, ReadUnique, CleanUnique, Evict or WriteBack) is held in its proxy
entry, unless it was woken when the set last opened. When the last allocation
of the set that was answered RETRY gets a way, the set opens and every request
held on it is woken. A woken request activates as soon as its line holds
allow, even if the set has closed again, so it is never held on its set twice
in a row. A request that arrives while woken requests of its set have not yet
activated can activate beside them.

An allocation that was answered RETRY before is not refused a victim for a
request in the proxy's input or activation stage unless that request was
woken, because no other request of a closed set can activate before its
answer. It is still refused one for a request of its set that is active
without its first filter answer.

A back-invalidation of V is not sent while a local-home snoop for V is in the
snoop table. It waits until that snoop has answered the local home, so the
snoop's answer can never overtake the victim's WriteBack. A local-home snoop
for V that arrives after V was chosen as a victim waits for the
back-invalidation instead.

The sockets that a back-invalidation snoops are those present for V at victim
choice, less every socket whose presence is cleared for V between that choice
and the SnpBackInv to that socket. The rule holds however long the
back-invalidation waits, in its proxy entry for a free snoop-table entry or in
the snoop table behind a local-home snoop. Such a clear comes from a
local-home snoop of V that passed its holds before V was chosen. An Evict or a
WriteBack of V cannot clear it in that time, because one that is active at
victim choice has already written its clear or holds V busy, and one that
arrives later waits for the back-invalidation. Because V's way has been
rewritten for the new line, the back-invalidation holds the only record of V's
presence, and the clear must reach that record.

If no way is eligible, nothing is reserved. The request waits in its proxy
entry and retries when a transaction in that set ends or another entry's
first filter operation is answered. A back-invalidation never waits for the
local home.

The wait of an allocation answered RETRY, from that answer to the answer
that gives it a way, is bounded with the following terms.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Term
     - Meaning
   * - R
     - The round trip L + H + 48 of the die request bound (see `Performance`_).
   * - F
     - The filter's take bound for one proxy request, 8 cycles with no snoop
       lookup and 161 cycles under a lookup in every cycle (see
       `Filter operations under snoop lookups`_).
   * - T\ :sub:`F`
     - One try, 255 F + 3 cycles. In the proxy's rotating filter pick at most
       one request and one WriteBack offer of each other entry go ahead of a
       request, and the answer follows 3 cycles after the take.
   * - B
     - The longest time one transaction holds a way busy or reserved,
       2 R + T\ :sub:`F`. A read's way is reserved through its
       back-invalidation, which can also wait for a local-home snoop of the
       victim, each counted as one round trip as in the die request bound. It
       then stays busy until the filter answers the read's RELEASE, one try
       after the grant is decided. A WriteBack's mark ends at its presence
       clear, within the same time.
   * - n
     - The allocations of the set that need a way while it is closed: those
       answered RETRY, those of woken reads and those of reads that activate
       beside the woken ones, the waiting one included. Every one belongs to a
       proxy entry, so n is at most 128.
   * - w
     - The veto windows of the closing: one for each request of the set that
       is active without its first filter answer when the set closes, and one
       for each woken request and each request that activates beside them.
       Each is a proxy entry, so w is at most 128.

A veto window lasts one try, and the answer that ends it wakes the waiting
allocations. Every transaction of the set that holds a way when the set
closes ends within B, and each allocation that gets a way holds it for at most
B. Every freed busy mark wakes the waiting allocations, and each retry takes
one more try, so the 16 ways serve at least 16 of the n allocations in each
B + T\ :sub:`F`. An allocation answered RETRY therefore gets its way within

  T\ :sub:`alloc` = (w + 1) T\ :sub:`F` + ⌈n / 16⌉ (B + T\ :sub:`F`)

cycles of its first RETRY, whatever requests of the set keep arriving. In 4S
a read goes to the local home only after its back-invalidation or remote
phase, so B there is 3 R + T\ :sub:`F`. A request held on a closed set waits
for the set to open, which is at most the T\ :sub:`alloc` of the last refused
allocation of the set, and is then woken. A read's own allocation is sent at
its activation and can be answered RETRY in turn.

Remote snoops at the requesting bridge
--------------------------------------

A snoop from a home takes an entry of the link's remote-snoop table, which
always has room because of SNP credits, and is handled by what the outbound
tracker holds for its line. The outcome is decided on the tracker state two
cycles after the snoop is taken, and the state changes of that cycle count.

The tracker holds a WriteBack or Evict from the cycle it takes the request
to the end of the cycle after the die takes its Comp on ``die_rsp_out``. The
entry is not released when the home's Comp arrives, because until the die has
its Comp it can still answer a snoop of the line with the WriteBack's data
(mesh rule 6). A link-down can complete a WriteBack while a snoop still waits
to be answered from its writeback buffer. Its tracker entry is then not reused
until that answer has read the buffer.

A WriteBack's data is given away when the writeback buffer answers a snoop
with it, when the tracker takes the home's Comp for the WriteBack, when its
WriteData beat arrives with ``dirty`` = 0, or when the tracker takes a die
SnpRespData that answers a remote snoop of the line while the WriteBack is in
the REQ input skid or in the tracker. A WriteBack that enters the tracker
after such an answer enters with its data given away. A die answer counts for
snoops decided from the second cycle after the tracker takes it. A second
snoop of the line cannot be decided sooner, because the home sends it only
after it has the first answer. A snoop of a line whose WriteBack the tracker
does not yet hold goes to the die, which answers SnpResp I once it has given
the data (mesh rule 6).

A WriteBack whose beat arrives with ``dirty`` = 0 is completed at the bridge.
The tracker sends the die its Comp and never sends the WriteBack on the link,
because the home already has the data from the die's answer. The Comp carries
``err`` = 1 when the WriteBack's link has gone DOWN by the cycle the tracker
sends it towards ``die_rsp_out``, because the answer may then have been lost
with the link, and ``err`` = 0 otherwise. The tracker sends a WriteBack on
the link only with its data, so it has never been sent when such a beat
arrives. A WriteBack given away in any other way is still sent with its data,
and the home completes it as stale when the socket is no longer present.

The tracker takes every Comp from the link in the cycle the receive routing
offers it, whatever the state of ``die_rsp_out``, and records it in its
entry. The die's Comp for a WriteBack or Evict is sent from the entry when the
tracker's die output has room. The receive routing passes a Comp to the
tracker in the cycle it takes the Comp from the link's receiver, and the
receiver offers a snoop only after every RSP message that arrived before it on
the link has been taken (see `Classes and credits`_). A snoop's decision
therefore counts every Comp that reached its link's receiver in an earlier flit
or in the snoop's own flit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Tracker state for the line
     - Outcome
   * - No entry
     - The snoop goes to the die, and the die's answer goes to the home.
   * - WriteBack, WriteData beat received, data not given away
     - Answered from the writeback buffer with SnpRespData (I, ``dirty`` = 1).
       The die is not snooped.
   * - WriteBack whose data has been given away
     - Answered SnpResp I without data. The data goes to the home once,
       because the home that received it is now responsible for it. A second
       copy could overwrite a newer value at the local home.
   * - WriteBack, WriteData beat not yet received
     - The snoop waits for the beat, then is answered as above. A beat with
       ``dirty`` = 0 gives the data away, so the snoop is answered SnpResp I.
   * - Evict, until the die takes its Comp
     - Answered SnpResp I without data. The die is not snooped, because a die
       that issued Evict no longer holds the line.
   * - Read with no response yet
     - The snoop goes to the die at once, which answers from its current
       state.
   * - Read with CompData or Comp received but not both
     - The snoop waits until the entry retires, then goes to the die.
   * - Read complete and waiting for the die's CompAck
     - The snoop waits for the CompAck (the entry retires), then goes to the
       die.

A snoop with fwd = 1 whose answer carries data (from the die or the writeback
buffer) forwards the line to the requester and answers the home with SnpResp
(fwd = 1) as described under three-hop forwarding. The table entry frees, and
its SNP credit returns, when the answer has been sent.

Local-home snoops at the home bridge
------------------------------------

A snoop from the local home takes one of the 56 snoop-table entries that are
not reserved, looks up the filter and the proxy, and is handled as follows.

* No socket is present and no hold applies. The bridge answers SnpResp I at
  once. The holds are checked before this answer, so a snoop of a line being
  back-invalidated waits even though the filter no longer names the line. The
  4-cycle target applies to snoops that no hold delays.
* Sockets are present. The bridge sends the snoop (SnpShared for SnpShared,
  SnpUnique for SnpUnique and SnpBackInv) to every present socket, unless a
  hold below applies or a present socket's WriteBack waits unpresented in the
  proxy, which answers the snoop (see `Holds on one line`_). It gathers one
  answer per socket, clears the presence of sockets that answered I, and
  sends the local home one combined answer. The kept state is S if any socket
  kept S, else I. The answer is SnpRespData if any socket returned data, with
  ``dirty`` = 1 if any data was dirty, and SnpResp otherwise.
* A SnpShared downgrades CA-B, so U is cleared.

A back-invalidation of the line whose victim was chosen before the snoop's
filter update leaves out every socket whose presence the snoop clears, whether
it waits in the snoop table or in its proxy entry, because the victim's way no
longer holds that presence.

A filter-miss answer goes to ``die_rsp_out`` ahead of the bridge's other RSP
messages (the tracker's Comp, the proxy's CompAck, combined snoop answers and
decode-error completions), which share the output in round-robin order. The
snoop engine sends the answer only when the output skid has room, so with
``die_rsp_out_ready`` high it never waits. The skid has no room for it while a
merged message that the skid refused waits at its input, because that message
must be taken before anything else enters. When a filter-miss answer holds back
the message that the round-robin merge has picked, the fabric port asks the
snoop engine for one lookup-free cycle, which the snoop engine takes like a
filter pause. With ``die_rsp_out_ready`` high, the picked message is then sent
within 4 cycles, and every RSP message of another source waits at most 19
cycles from the cycle it is offered to the merge, 4 behind filter-miss answers
and 15 behind the three other sources. Each such ask costs the snoop engine
one lookup slot.

Holds on one line
-----------------

These rules decide what waits when transactions and snoops meet on line L at
the home bridge. No hold on a line waits for anything that needs the local
home, and every hold ends when RSP and DAT traffic drains. A request held on a
closed filter set can wait for reads whose grants need the local home, but the
local home never waits for it, because it has not been presented.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Meeting on line L
     - Outcome
   * - Any snoop to socket S (local-home snoop, remote phase or
       back-invalidation) while the grant table holds L for S
     - The snoop to S waits for S's CompAck.
   * - Local-home snoop after the bridge has sent the local home its CompAck
       for a home phase on L, before Q's CompAck
     - Q is present in the filter (the CompAck waits for the allocation) and
       the grant table holds L for Q, so the snoop to Q waits for Q's
       CompAck.
   * - Local-home snoop while a proxy transaction on L is in its remote phase,
       or L is being back-invalidated
     - The snoop waits in the snoop table, not at its input, until that phase
       ends.
   * - Local-home snoop while a proxy transaction on L is in its home phase
       and the local home has not yet granted it
     - The snoop proceeds, because the local home has ordered it first.
   * - Local-home snoop while the grant of a proxy transaction on L has
       been decided and its RELEASE is not yet answered by the filter
     - The snoop waits in the snoop table until the filter answers that
       RELEASE, then looks L up again. It then finds U and presence as the
       grant left them, so a socket that a remote phase left in I is no
       longer present.
   * - Local-home snoop while a proxy WriteBack for L waits unpresented and
       its sender is still present
     - The sender counts as present only in a lookup made after every
       pending RELEASE on L was answered (row above). The snoop is answered
       from the proxy's line buffer with SnpRespData (I, ``dirty`` = 1). The
       sender's presence is cleared, and the WriteBack completes with Comp
       and no home phase. The other present sockets are not snooped,
       because the sender held the line in M. If the grant table holds L for
       one of them, the snoop first waits for that socket's CompAck and then
       looks L up again. A back-invalidation of L whose victim was chosen
       before this answer no longer targets the sender, wherever it waits,
       because the sender's writeback buffer still holds the old data until
       that Comp arrives. In 4S other WriteBacks of L, active or waiting
       behind an active entry, can wait unpresented at the same time. Their
       senders are no longer present, because the transaction that gave this
       sender the line left every other holder in I, so they are ignored
       whatever their entry numbers and later complete as stale.
   * - Local-home snoop while proxy WriteBacks for L wait unpresented and
       none of their senders is still present
     - The WriteBacks are ignored and the present sockets are snooped. Each
       WriteBack later completes as stale.
   * - Remote request for L while a local-home snoop for L is in the snoop
       table
     - The request waits in its proxy entry until the snoop completes.
   * - Remote request from socket S for L while the grant table holds L for S
       (S's CompAck overtaken by its next request for L)
     - The request waits in its entry until that CompAck retires the grant.
   * - Local-home snoop while a proxy WriteBack for L has been presented to
       the local home and is not yet completed
     - The snoop waits in the snoop table until the local home's Comp for the
       WriteBack, then is handled as usual (the sender is no longer present).
       The wait ends because the local home accepts CA-B's WriteBack while it
       waits for CA-B's snoop answers.
   * - Remote request for L while another proxy transaction on L is active
     - The request waits in its own entry. The order among waiting entries of
       one line is free.
   * - Remote request for a line that is being back-invalidated
     - The request waits until the back-invalidation ends, then allocates
       again.
   * - Remote phase while a local-home snoop for L has passed its holds and
       is in the snoop table
     - The remote phase waits in the snoop table until that snoop leaves it,
       then snoops without forwarding and leaves out the sockets that the
       snoop cleared (see "Inbound requests at the home bridge").
   * - A transaction's own remote-phase and back-invalidation snoops
     - Exempt from the line holds above, but not from the grant-table hold.

Every hold is released by the event that ends it, never by a timer. The event
is broadcast with its line, and every entry held on that line for that reason
is woken. The proxy compares the lines of its waiting requests with one freed
entry or victim end (the end of a back-invalidation or a victim's Comp), one
retired grant and one finished local-home snoop in every cycle. A local-home
Comp or an entry free that would meet an earlier one of the first kind waits one
cycle, so it adds one cycle to the hold it ends. A retired grant also wakes
every request that waits for a free grant-table entry. An event that
arrives while the snoop or request is still being looked up is remembered, so
the lookup's hold decision cannot lose it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Hold
     - Releasing event
   * - Snoop waiting for a socket's CompAck
     - The grant table retires that grant and broadcasts its line, or any
       link goes DOWN, which wakes every snoop held for a CompAck.
   * - Local-home snoop waiting for a back-invalidation of its line
     - The proxy's back-invalidation completes and the proxy broadcasts the
       line (``prx_busy_end_valid``).
   * - Local-home snoop waiting for a WriteBack at the local home
     - The local home's Comp for that WriteBack, broadcast with its line.
   * - Local-home snoop waiting for a grant's RELEASE
     - The filter answers the RELEASE, and the proxy broadcasts its line
       (``prx_release_valid``).
   * - Snoop or remote phase waiting behind another snoop-table entry
     - That entry leaves the table.
   * - Local-home snoop whose WriteBack take finds the take queue full
     - Taken data arrives for the oldest take, which frees a queue slot.
   * - Remote request waiting for a local-home snoop of its line
     - The snoop leaves the snoop table, and the snoop engine broadcasts its
       line (``se_local_done_valid``, one line a cycle).
   * - Remote request waiting for an active transaction, or for a victim
       under back-invalidation or WriteBack
     - The active entry is freed, or the victim's back-invalidation or
       WriteBack completes.
   * - Remote request waiting for a grant-table entry or a CompAck
     - A grant retires.
   * - Filter allocation answered RETRY
     - A busy mark in the filter is cleared (a free, a RELEASE or a
       WriteBack's presence clear), or another entry's first filter operation
       is answered. If that happened while the allocation was in the filter,
       or the allocation was refused a victim only for a request in the input
       or activation stage, the allocation is sent again at once. The wait is
       bounded by T\ :sub:`alloc` (see `Back-invalidation`_).
   * - Remote request held on a closed filter set (an allocation of its set
       was answered RETRY and has no way yet)
     - The last such allocation of the set gets a way. The proxy broadcasts
       the set one cycle after that answer, and every request held on the set
       is woken.

A snoop waits for a grant's RELEASE while at most 255 proxy filter requests
are taken, the RELEASE last, and then 3 cycles for its answer. In the proxy's
rotating filter pick at most one request of each other entry goes ahead of the
RELEASE, and at most one WriteBack offer of each other entry takes the filter
request register before it. The filter takes each request within the bounds
given under `Filter operations under snoop lookups`_.

A held snoop starts its next lookup at most 3 cycles after the releasing
event reaches the snoop engine, when no other woken entry is ahead of it. Every
other woken entry that the rotating retry pick serves first adds at most 2
cycles, because a retry that loses the lookup stage to a new snoop or proxy
request takes the next cycle. A lookup-free cycle (a filter pause,
``flt_lk_pause``, or one asked for by the die RSP output) holds back a
local-home snoop's retry for one more cycle per pause. A held remote request
takes the proxy's input stage 2 cycles after the event when the link input is
idle, and at most 5 cycles after it under steady link input, because at most
three new requests go ahead of a retry. Every other woken entry ahead of it in
the retry pick adds at most 4 cycles.

Meetings on one line or one resource
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Two die requests for one line at the requesting bridge
     - The tracker takes the second into its same-line store, and the
       requests behind it go on. It takes a tracker entry 3 cycles after the
       first request's entry retires, when an entry is free and no older
       stored request of another line is ready (each one ahead adds a
       cycle). It is then handled as a new request. Requests of one line
       enter in the order ``die_req_in`` took them. A stored request is not
       in the tracker, so a remote snoop of its line is decided by the
       line's entry. When that entry completes with ``err`` = 1 because its
       link went DOWN, the stored request then enters and completes with
       ``err`` = 1 as a new request does. An entry that is held out of use
       after that completion (4S, see `What the die sees on link-down`_) no longer counts as the
       line's entry.
   * - A WriteBack for a line that has a tracker entry or a stored request
     - The WriteBack waits in the REQ input skid with its WriteData, and so
       does every request behind it, until the line has neither. The store
       keeps no data. The die can only write back a line whose own earlier
       request has completed, so such an entry waits for no link that is
       DISABLED or in INIT.
   * - All 8 slots of the same-line store busy
     - The slots are shared by all lines. A request whose line has
       a tracker entry or a stored request waits in the REQ input skid while
       the store is full, and so does every request behind it, for every
       link. It is taken into the store in the cycle after a stored request
       takes its tracker entry.
   * - All 128 tracker entries busy, or held after a link-down
     - Die requests wait at the REQ input. Decode errors take no entry.
   * - Request or WriteBack for a link that is DISABLED or in INIT
     - It waits in its tracker entry until the link is UP. Requests for other
       links are taken and sent without waiting for it.
   * - 32 tracker entries hold requests for a link that is DISABLED or in INIT
     - A further request for that link waits at the REQ input, and so does
       every request behind it, until the link is UP or DOWN.
   * - Several requests for one link
     - Each link sends its requests without data from the tracker entries in
       rotating order, so such a request waits for at most one send of every
       other entry for the same link. Requests for other links do not delay
       it.
   * - No REQ, SNP, RSP or DAT credit on a link
     - Messages of that class wait in the transmitter. Other classes go on,
       except snoops accepted after an RSP message that waits for RSP credit.
       WriteBacks for that link wait in the tracker without delaying
       WriteBacks or requests for other links.
   * - Every proxy entry of a link busy
     - Cannot happen, because REQ credits equal the entries advertised.
   * - Remote-snoop table of a link full
     - Cannot happen, because SNP credits equal its 64 entries.
   * - REQ or SNP messages arriving on several links at full rate
     - They wait in their links' receive buffers, which have room for every
       credit, and their consumer takes one a cycle in rotating order over
       the links.
   * - The 56 unreserved snoop-table entries busy
     - Local-home snoops wait at the SNP input. The SNP input skid takes two
       more snoops before ``die_snp_in_ready`` falls. Remote phases and
       back-invalidations take the 8 reserved entries.
   * - All 64 snoop-table entries busy
     - Remote phases and back-invalidations wait in their proxy entries.
   * - Grant table full
     - A grant waits in its proxy entry until an entry frees.
   * - Filter set with every way busy or reserved, or an allocation refused a
       victim
     - The request waits in its proxy entry and retries when a transaction in
       that set ends or another entry's first filter operation is answered.
       Its set is closed to new activations until it has a way (see
       `Back-invalidation`_).
   * - Remote snoop and our own pending read of the same line
     - As in the remote-snoop table above, in each state of the read.
   * - SnpUnique arriving between the CompData and the Comp of our own
       ReadUnique (4S)
     - The snoop waits until the entry has both, the die has sent CompAck and
       the entry has retired, then goes to the die. The die loses the line it
       has just installed. The home's grant-table hold normally keeps such a
       snoop from being sent at all.
   * - Forwarded CompData before the home's Comp (4S)
     - The die gets CompData at once. The entry retires when the die's CompAck
       and the Comp have both arrived, and CompAck goes to the home.
   * - Forwarded CompData after the home's Comp (4S)
     - The die gets CompData when it arrives. The entry retires on the die's
       CompAck.
   * - Remote snoop and our WriteBack of the line, before the home's Comp
     - Before the WriteData beat, the snoop waits for it. After it, the snoop
       is answered from the writeback buffer, or SnpResp I if the data has
       been given away. The WriteBack later reaches the home as stale and gets
       Comp.
   * - Remote snoop after the home's Comp for our WriteBack or Evict, before
       the die takes its Comp
     - Answered SnpResp I at once. The die is not snooped.
   * - Remote snoop answered by the die with SnpRespData after it issued its
       WriteBack of the line, before the WriteData beat
     - The answer goes to the home at once, wherever the WriteBack is. The beat
       arrives with ``dirty`` = 0, and the WriteBack gets Comp from the bridge
       and is not sent on the link. A later snoop of the line is answered SnpResp
       I, by the die while the tracker does not hold the WriteBack and by the
       tracker until the die takes the Comp.
   * - Remote snoop answered by the die with SnpRespData after the WriteData
       beat, with the WriteBack in the tracker or in the REQ input skid
     - The answer goes to the home, and the WriteBack's data counts as given
       away, also for a WriteBack that the tracker takes later. A later snoop
       of the line is answered SnpResp I until the die takes the WriteBack's
       Comp. The WriteBack is sent and completes at the home as stale.
   * - Home's Comp for our WriteBack or Evict while ``die_rsp_out`` does not
       take Comps
     - The tracker takes the Comp at once, and the die's Comp waits in the
       entry. A remote snoop of the line is answered SnpResp I.
   * - Remote snoop and our Evict of the line
     - Answered SnpResp I at once. The Evict later gets Comp.
   * - WriteBack from socket A crossing a local-home snoop, snoop first at
       the home
     - The snoop reaches A, which answers from its writeback buffer, and A's
       presence is cleared. A's WriteBack waits at the proxy while the snoop
       is in the snoop table, then finds A no longer present, is dropped as
       stale and gets Comp.
   * - WriteBack from socket A crossing a local-home snoop, WriteBack first
       at the home
     - Before the WriteBack is presented, the snoop is answered from the
       proxy's line buffer and the WriteBack completes without a home phase.
       Once presented, the snoop waits until the local home's Comp for the
       WriteBack, then gets SnpResp I because A is no longer present.
   * - Back-invalidation of V racing a new request for V from its owner R
     - At R, the SnpBackInv meets R's request like any remote snoop. At the
       home, R's request waits behind the back-invalidation, then allocates
       again. If R lost the line, its CleanUnique is answered CompData.
   * - Back-invalidation of V while the grant of V to R is unacknowledged
     - The SnpBackInv to R waits for R's CompAck.
   * - Two remote requests for one line from different sockets (4S)
     - One is active at a time. The order is free.

Errors
======

Every error is reported with a kind (the values of MCB_ERR_*), and where it
applies an address, a transaction ID and a link. The report sets the kind's
ERR_STATUS and IRQ_STATUS bits, increments the kind's counter, and is captured
in ERR_KIND, ERR_ADDR and ERR_ID if no earlier error is held. Fields that an
error has no value for are captured as 0.

.. list-table::
   :header-rows: 1
   :widths: 6 22 44 28

   * - Kind
     - Name
     - Cause and action
     - Counter
   * - 1
     - DECODE_MISS
     - Die request whose address matches no range. Completed at once (below).
     - DECODE
   * - 2
     - DECODE_LOCAL
     - Die request whose matching range is homed on this socket. Completed at
       once.
     - DECODE
   * - 3
     - CRC
     - Flit with a bad CRC, per link.
     - CRC
   * - 4
     - SEQUENCE
     - Sequenced flit ahead of the expected number, per link.
     - SEQUENCE
   * - 5
     - PROTOCOL
     - Link message or die beat that no state expects (a response for a free
       entry, a malformed flit, a flit of kind 3, a reserved die opcode).
       Dropped.
     - PROTOCOL
   * - 6
     - CREDIT
     - Credit return above the class's largest size. Dropped.
     - PROTOCOL
   * - 7
     - DIRTY_SHARED
     - Local home answered a CA-B ReadShared with dirty data. The data is
       still used.
     - none
   * - 8
     - REPLAY_TIMEOUT
     - Replay started by the replay timer.
     - REPLAY_TIMEOUT
   * - 9
     - PEER_RESET
     - Init flit after the peer's first non-init flit. The link goes DOWN.
     - none
   * - 10
     - REPLAY_LIMIT
     - Consecutive replays past REPLAY_LIMIT. The link goes DOWN.
     - none

The REPLAY counter counts every replay start, by request or by timer, and has
no error kind. Kinds 5, 6, 9 and 10 are fatal. The bridge keeps running, but
you should treat the system as broken.

A decode error is completed by the bridge at once, without using a link or a
tracker entry.

* ReadShared, ReadUnique and CleanUnique get CompData of zeros, state I,
  ``err`` = 1, ``dbid`` = 1023. The requester's CompAck with ``txnid`` 1023 is
  accepted and dropped.
* Evict gets Comp, state I, ``err`` = 1, ``dbid`` = 1023.
* WriteBack has its WriteData beat taken and then gets Comp, state I,
  ``err`` = 1, ``dbid`` = 1023.

The error's address is the request's line address, so ERR_ADDR_LO[5:0] read
0, and its ID is the request's ``txnid``.

APB registers
=============

The APB port is an APB3 slave on ``clk`` with the bridge's reset. Out of reset
every transfer takes a setup cycle and one access cycle, because
``apb_pready`` is 1. While the bridge is in reset ``apb_pready`` is low, so an
access cycle there is extended until the reset ends and no transfer completes
in reset. A write takes effect at the end of the access cycle in which
``apb_pready`` is high. ``apb_pslverr`` is valid in that cycle and is set for
these transfers, which change nothing.

* An offset that no register has.
* An address with ``apb_paddr[1:0]`` not zero.
* A write to a read-only register.
* A write to REQ_CREDIT_SPLIT whose three fields, as written, add up to more
  than 128 (in 2S as well), or any write to it while a LINK_CTRL bit is
  set.

Bits that a register does not define read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D43_4201
     - [31:0] block identification
   * - 0x004
     - SOCKET
     - RW
     - 0 (2S), 0x100 (4S)
     - [1:0] socket ID (RW), [8] build is 4S (RO)
   * - 0x008
     - LINK_CTRL
     - RW
     - 0
     - [k] enable link *k*; bits of links the build lacks read 0. Once set, a
       bit stays set until reset.
   * - 0x00C
     - LINK_STATUS
     - RO
     - 0
     - for link *k*: [4k] up, [4k+1] down, [4k+2] init-seen, [4k+3]
       receiver waiting for a replay. Links the build lacks read 0.
   * - 0x010
     - REPLAY_TIMER
     - RW
     - 1024
     - [15:0] replay timer in cycles
   * - 0x014
     - REPLAY_LIMIT
     - RW
     - 8
     - [7:0] consecutive replays allowed
   * - 0x018
     - REQ_CREDIT_SPLIT
     - RW
     - 0x0000_0080 (2S), 0x002A_2B2B (4S)
     - [7:0] link 0, [15:8] link 1, [23:16] link 2. In 2S the link 1 and
       link 2 fields read 0 and ignore writes.
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - bit *n* set when an error of kind *n* is reported (bits 1 to 10)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - bit *n* enables IRQ_STATUS bit *n* onto ``irq`` (bits 1 to 10)
   * - 0x030
     - ERR_KIND
     - RO
     - 0
     - [3:0] kind of the first error, [5:4] its link, [31] valid
   * - 0x034
     - ERR_ADDR_LO
     - RO
     - 0
     - [31:0] address bits [31:0] of the first error
   * - 0x038
     - ERR_ADDR_HI
     - RO
     - 0
     - [15:0] address bits [47:32] of the first error
   * - 0x03C
     - ERR_ID
     - RO
     - 0
     - [9:0] transaction ID of the first error
   * - 0x040
     - ERR_STATUS
     - W1C
     - 0
     - bit *n* set when an error of kind *n* is reported, sticky (bits 1
       to 10)
   * - 0x080 to 0x0DC
     - counters
     - RO, write clears
     - 0
     - counter *c* of link *l* at 0x080 + 4 × (4c + l), 32 bits, saturating
   * - 0x100 to 0x1FC
     - range table
     - RW
     - 0
     - entry *i* at 0x100 + 16i, four words below

.. list-table:: Counters (*c* in the offset formula)
   :header-rows: 1
   :widths: 10 25 65

   * - *c*
     - Counter
     - Counts
   * - 0
     - CRC
     - flits with a bad CRC
   * - 1
     - SEQUENCE
     - sequence errors
   * - 2
     - REPLAY
     - replay starts, by request or timer
   * - 3
     - REPLAY_TIMEOUT
     - replays started by the timer
   * - 4
     - PROTOCOL
     - protocol and credit errors of the link
   * - 5
     - DECODE
     - decode errors, at link 0 only (the other links read 0)

Every counter word, link 3 and links the build lacks included, is mapped.
Counters of links that do not exist read 0. A write of any value to any
counter word clears every counter of every link, without PSLVERR. Protocol
errors that belong to no link (die beats) are counted at link 0.

.. list-table:: Range entry *i* (offset 0x100 + 16i)
   :header-rows: 1
   :widths: 12 18 70

   * - Word
     - Name
     - Fields
   * - +0x0
     - base low
     - [31:6] base address bits [31:6], [5:0] read 0
   * - +0x4
     - base high
     - [15:0] base address bits [47:32]
   * - +0x8
     - limit low
     - [31:6] limit address bits [31:6], [5:0] read 0
   * - +0xC
     - limit high
     - [15:0] limit address bits [47:32], [25:24] home socket, [31] valid

A line address A (byte address bits [47:6]) matches entry *i* when the entry is
valid and base ≤ A ≤ limit, both compared as line addresses, so the limit line
is included. The lowest matching entry wins. A request with no match is a
DECODE_MISS, and one whose entry's home socket equals SOCKET[1:0] is a
DECODE_LOCAL. A request whose entry's home socket no link faces (2 or 3 in 2S)
is also a DECODE_MISS.
You should change SOCKET and the range table only while no
request is outstanding. A request is decoded with the values in force when it
reaches the decode stage.

A link stays disabled after reset until you set its bit in LINK_CTRL. A
disabled link sends idle flits and ignores every flit it receives. Program
SOCKET, the range table and, in 4S, REQ_CREDIT_SPLIT first, then set
LINK_CTRL. Each link reads its REQ_CREDIT_SPLIT field when it goes UP.
Clearing a LINK_CTRL bit has no effect until the next reset.

Error capture works as follows. ERR_KIND[31] set means that a first error is
held, and later errors change only ERR_STATUS, IRQ_STATUS and the counters.
When a write to ERR_STATUS leaves every ERR_STATUS bit 0, ERR_KIND[31] is
cleared and the next error is captured. The other capture fields keep their
values until then. When an error report and a W1C write to the same bit fall
in one cycle, the bit stays set. ``irq`` is high while IRQ_STATUS & IRQ_ENABLE
is not zero.

Every error is logged, however many are found in one cycle. Each of them sets
its ERR_STATUS and IRQ_STATUS bits and adds one to its counter, so a counter can
rise by more than one in a cycle (a Comp and a CompData that no entry expects,
taken from the die in the same cycle, add 2 to PROTOCOL). One of them is
captured, chosen by a fixed priority that you must not rely on. A counter that
would pass 0xFFFFFFFF stays at 0xFFFFFFFF. A counter includes an error one
cycle after the error's ERR_STATUS bit is set. The link layer logs at most one
protocol error and one credit error per received flit, so a flit that is
malformed and also overruns a receive buffer, or that overflows the credits of
two classes, counts once.

A REPLAY_TIMER value below the PHY round trip plus 12 cycles causes needless
replays.

Software can take every offset, field position and error kind from the C
header ``sw/mcb_csr.h``. It is generated from ``rtl/include/mcb_csr_map.vh`` by
``scripts/gen_csr_header.py``, and ``dv/tests/test_csr_map.py`` checks it and
the tables above against that file.

Reset
=====

``rst_n`` resets every table, queue, credit counter, register and link of the
bridge. Nothing relies on initial values. The release passes through a
two-stage synchronizer, so the internal reset ends at the second rising edge of
``clk`` after ``rst_n`` rises.

* While ``rst_n`` is low, and up to and including the second rising edge after
  it rises, every die ready output, ``apb_pready`` and ``phy_tx_valid`` are
  low.
* ``apb_pready`` is high from the third rising edge on, so an APB transfer
  whose access cycle started in reset completes at that edge and takes effect.
  So does an access cycle that was under way when ``rst_n`` fell, because the
  requester holds it until ``apb_pready`` is high. Its write is applied to the
  reset registers. If you reset the bridge alone, do it while no LINK_CTRL
  write is under way, because such a write would enable its link before
  SOCKET and the range table are programmed again.
  ``phy_tx_valid`` rises after the third rising edge, so it is first sampled
  high at the fourth, and it stays high until the next reset. Die ready outputs
  rise no later than the fourth rising edge, unless the bridge is applying
  backpressure. A die request offered in the first cycle in which ready is high
  is accepted. Every range entry is invalid after reset, so it completes as a
  DECODE_MISS unless a valid entry has been written before it reaches the
  decode stage.
* After reset the filter clears its sets, four at a time, which takes
  FILTER_SETS / 4 cycles (1,024 in the full builds). During that time local
  snoops are answered as filter misses, and remote requests at the home wait
  for their filter allocation, so the home-side latency targets apply only
  after this window.
* After reset every link is DISABLED. Once you set its LINK_CTRL bit it sends
  init flits, and the link forms as described under `Link states`_ once the
  peer's link is enabled too.

The die's coherent caches are reset together with the bridge, because a bridge
reset in mid-traffic is a system event. A reset of one bridge alone takes its
peer's link DOWN, and the peer completes everything that needed the link with
``err`` = 1. The link forms again after both bridges have been reset and their
links enabled, in either order and with any delay between the two.

Performance
===========

These targets belong to the specification. The testbench measures each one at
the ports with a cycle counter. A latency of *N* cycles means that the end
event is sampled no more than *N* rising edges after the start event. Latency
targets are measured on an idle link with credits available, every die
ready input high and the filter's clearing after reset finished, in the 2S
build unless stated.

.. list-table::
   :header-rows: 1
   :widths: 28 9 33 30

   * - Target
     - Bound
     - Start event
     - End event
   * - REQ accepted to its slot at the PHY
     - 6
     - ``die_req_in`` transfer
     - first ``phy_tx_flit`` that carries the request's header slot
   * - CompData flit to die DAT valid
     - 6
     - ``phy_rx_flit`` sampled with the CompData's last data slot
     - ``die_dat_out_valid`` with that CompData
   * - Home side, remote REQ flit to die REQ valid
     - 6 (2S), 8 (4S)
     - ``phy_rx_flit`` sampled with the request's header slot
     - ``die_req_out_valid`` with the CA-B request
   * - Home CompData to its flit
     - 6
     - ``die_dat_in`` transfer of the local home's CompData to CA-B
     - first ``phy_tx_flit`` that carries the CompData's header slot
   * - Filter-miss local snoop to die RSP valid
     - 4
     - ``die_snp_in`` transfer of a snoop whose line no socket holds
     - ``die_rsp_out_valid`` with its SnpResp
   * - Sequential remote reads
     - ≥ 0.72
     - lines per cycle
     - see below
   * - SNP and RSP wait at full link rate
     - 16
     - message accepted by the link transmitter of the sending bridge
     - first ``phy_tx_flit`` that carries it
   * - The same, from the die
     - 25 (SNP), 21 (CompAck, SnpResp)
     - ``die_snp_in`` transfer of the local-home snoop, or ``die_rsp_in``
       transfer of the CompAck or SnpResp, that makes the message
     - first ``phy_tx_flit`` that carries it
   * - Filter-miss snoop under full link rate
     - 4
     - as the filter-miss target
     - as the filter-miss target
   * - Replay loop of one corrupted flit
     - L + 9
     - a corrupted copy of a sequenced flit that the receiver has not yet
       accepted, with no other fault until its next copy, sampled at the
       receiving ``phy_rx_flit``
     - the next copy with the same seq sampled there
   * - Replay completion at one corrupted flit in 10,000
     - L + 12
     - each corrupted copy of a sequenced flit that the receiver has not yet
       accepted, sampled at the receiving ``phy_rx_flit``
     - the next copy with the same seq sampled there, good or corrupted
   * - Throughput at one corrupted flit in 10,000
     - ≥ 0.68
     - lines per cycle
     - see below
   * - Die request under load, 2S, unless its filter allocation is answered
       RETRY, it is held on a closed filter set, or it waits behind such a
       request of its line
     - 5 (L + H + 48) + 640
     - ``die_req_in`` transfer
     - ``die_rsp_out`` or ``die_dat_out`` transfer of its Comp or CompData

The PHY model delays each direction by L/2 cycles, so L is the loop latency.

* Sequential remote reads are measured with L = 100 and a local home at the
  peer that answers CA-B 40 cycles after its request transfer. The requesting
  die issues ReadShared to consecutive lines homed on the peer as fast as the
  bridge accepts them, keeps every line (no Evict), sends each CompAck in the
  cycle after its CompData, and keeps every ready high. The figure is the
  number of CompData beats on ``die_dat_out`` divided by the cycles of a
  window of at least 10,000 cycles that starts after the first 1,000 cycles of
  traffic. The ceiling is 0.8 lines per cycle, set by five slots per line.
* The full-rate test offers REQ and DAT at every cycle from both sides with
  credits returned promptly, adds SNP and RSP traffic, and checks the wait of
  every SNP and RSP message while its class has a credit. The link-pair
  testbench measures the wait at the ports of the link transmitter.
* The replay targets use the sequential-read load with L = 100 and flits
  corrupted at random with probability 1/10,000 in each direction. A corrupted
  replayed copy starts a measurement of its own, and so does every flit
  corrupted while the receiver waits. The loop of one corrupted flit is the
  replay loop R of the receiver, built up as follows.

  .. list-table::
     :header-rows: 1
     :widths: 70 30

     * - Stage
       - Rising edges
     * - Corrupted flit at the receiving ``phy_rx_flit`` to the request at the
         receiver's ``phy_tx_flit``
       - 3
     * - PHY, request direction
       - L/2
     * - Request at the sender's ``phy_rx_flit`` to the first replayed flit at
         its ``phy_tx_flit``
       - 6
     * - PHY, data direction
       - L/2
     * - Loop of one corrupted flit
       - L + 9

  The completion bound adds 3 cycles for up to three flits in a row lost at the
  start of a request. A copy corrupted less than R + 3 after the last request
  is resent by the replay of that request, no later than R plus the lost
  request flits after its own arrival, because the replay resends the flits in
  the order in which they first arrived. A copy corrupted later makes a request
  of its own at once. A replayed copy that arrives less than R + 3 after the
  last request, when k flits of that request were lost, makes its request on
  the next flit ahead from R + 2 on, or at R + 3, so at most 3 − k cycles after
  it arrives, and at most 2 when the peer keeps sending. Its next copy comes
  within L + 12 if the new request loses no more than k flits, or no more than
  one while the peer keeps sending, and within L + 15 otherwise. The bound
  holds as long as the link has measured its round trip, no more than three
  flits in a row are corrupted in the request direction, fewer than R in a row
  in the data direction, and no more than REPLAY_LIMIT copies of one flit are
  corrupted. The replay that one more
  corrupted copy needs raises the consecutive-replay count to REPLAY_LIMIT + 1,
  and the link goes DOWN. The replay timer is needed only when a direction
  loses more, before the first round trip is measured, or when the peer stops
  sending after a lost request.

  The throughput figure is measured as for sequential reads.

* The die request bound holds under any load with every die ready input high,
  except for a request whose filter allocation is answered RETRY or that is
  held on a closed filter set, which waits as bounded under Back-invalidation,
  in addition to this bound. A request that waits behind such a request of its
  line, at either bridge, adds that request's wait.
  H is the local home's answer time to a CA-B request that meets no
  other transaction on its line. With fair pickers and credits equal to
  entries, a request waits on the link behind at most the 256 tracker entries
  of both bridges, at 1.25 flits each and in both directions 640 cycles. On
  its line it waits behind at most a local-home snoop, a back-invalidation, a
  transaction of the local cores and its own allocation's back-invalidation,
  each no longer than its own round trip of L + H + 48 cycles (the four 6-cycle
  budgets of each direction).

The throughput targets apply to the 2S build. In 4S, one home's share of the
proxy entries bounds its read rate (about 0.28 lines per cycle with 43
credits).

Filter operations under snoop lookups
-------------------------------------

A snoop lookup has priority at its filter bank and is never stalled, which is
how a filter-miss snoop keeps its 4-cycle answer. A stream of lookups would
then hold off the filter's three other requesters: the inbound proxy's
operations (allocation, update and release), the snoop engine's filter updates
and the link-drop sweep. The filter therefore pauses the lookups when one of
them has waited long enough.

The filter counts the cycles with a lookup, to any bank, in which a requester
is offered and not taken. After seven such cycles it raises ``flt_lk_pause``
for one cycle. The snoop engine presents no lookup in the cycle after
``flt_lk_pause`` is high. It keeps ``die_snp_in_ready`` low in that cycle and
holds back its lookup retries, so every snoop it accepts still gets its answer
in time. The lookup-free cycle goes to one waiting requester, chosen in
round-robin order, and the count starts again.

.. list-table::
   :header-rows: 1
   :widths: 50 12 38

   * - Wait of a requester
     - Bound
     - Condition
   * - Cycles with a lookup before a lookup-free cycle
     - 8
     - always
   * - From the cycle it is offered to the cycle it is taken
     - 8 cycles
     - room in the write buffer and no other requester waiting
   * - From the cycle it is offered to the cycle it is taken
     - 53 cycles
     - a lookup in every cycle that the pause allows and no other requester
       waiting
   * - From the cycle it is offered to the cycle it is taken
     - 161 cycles
     - a lookup in every cycle that the pause allows

In its lookup-free cycle the chosen requester is taken unless the five-entry
write buffer lacks room for every write in flight, its own included. It then keeps priority over the other
two requesters until it is taken, and each later lookup-free cycle lets every
bank take one pending write. No more than five writes can be pending, so the
requester is taken in the sixth lookup-free cycle at the latest. Lookup-free
cycles come every 9 cycles under a lookup in every cycle, which gives the
53-cycle bound. With the other two requesters waiting as well, each can be
chosen first and hold six lookup-free cycles, so a requester is taken in the
eighteenth lookup-free cycle at the latest, which gives the 161-cycle bound.
The clearing after reset adds up to FILTER_SETS / 4 cycles, because no
requester is taken during it.

A pause costs the snoop engine at most one lookup slot in every 9 cycles, and
only while a requester waits.

A write still in flight to a requester's set does not hold the requester back,
because the filter forwards the newest word of the set to the next
read-modify-write. With no lookup at their bank and room in the write buffer,
the operations of one set are taken at least every other cycle.

The proxy port (``flt_req``) and the snoop engine's update port (``se_up``)
each have a one-entry input slot in the filter. ``se_up_ready`` is high
whenever its slot is empty, and ``flt_req_ready`` whenever its own slot and
the update slot are both empty, so both are registered. A request that the
filter does not issue in the cycle of its handshake waits in its slot, and the
bounds above then count to the cycle it is issued. The filter answers a proxy
request 3 cycles after it is issued, which is 3 cycles after the handshake
when the slot is empty.

Every proxy request is answered as if a snoop-engine update of its line that
the update port has already taken had been issued first. In the compare stage,
the cycle before the answer, the filter compares two updates with the answered
line and with the victim of an allocation: the update issued in the cycle
after the request, now in the address stage, and the update at its update port
(waiting in the slot, or offered in that cycle). The answer's presence and U,
and the victim's presence and U, then leave out what these updates clear. A
proxy answer in cycle *n* therefore shows every update taken by cycle *n* - 1.
The updates' own writes still follow the request's write. Because the proxy
port waits for the update slot, a proxy request handed over after the update
slot was filled is issued after the update.

The answer shows the update's presence clear and U clear only. A
snoop-engine update never sets presence or U. A WriteBack's marking lookup
takes its busy mark only when its answer shows presence, so a lookup whose
line the waiting update leaves with no presence marks nothing, and the
WriteBack is stale.

A local-home snoop answers the local home only after the update slot has
taken its filter update, and its retire broadcast (``se_local_done_valid``)
comes at least 4 cycles after that. A proxy request answered before the
update was taken therefore has its answer before the broadcast, and the proxy
applies the broadcast to every entry whose remote phase was decided and to an
answer that arrives in the broadcast cycle. Each proxy decision thus sees the
snoop's clears through the answer or through the broadcast.

Until it is issued, a snoop-engine update is not seen by the snoop engine's
own lookups (``se_lk``), which can then still find the presence that the
update clears, so presence stays a superset of the holders.
