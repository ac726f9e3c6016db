=============================
Scilla-HN interface
=============================

A Scilla-HN slice (``sch_top``) is the home of a hashed sixteenth of physical
memory for a mesh of 32 caching agents. It keeps an inclusive snoop filter (SF)
of every line of its range that an agent holds, serializes requests per line,
snoops holders, fetches lines from memory over an AXI4 master and grants them to
the requesting agent. It also executes far atomics at home and, when built with
direct transfer, lets an owner send a line straight to the requester.

Every slice has a partner. Besides being home for its own range, a slice built
with mirroring keeps a second copy of its partner's range in its own memory (the
mirror role). The home sends the mirror an ordered stream of records and the
agents send the mirror copies of their owner writebacks, so the mirror copy is
current for every line that no agent holds Exclusive. The mirror serves reads of
Shared lines for nearby agents, repairs poisoned home reads and can take over as
home when the partner's memory fails.

This document gives everything that is visible at the ports and registers of
``sch_top``. A reference model and the tests are written from it, and where the
RTL and this document disagree, this document decides. The internal design is
described in "Scilla-HN architecture".

Terms used below: a *line* is 64 bytes at a 64-byte aligned address. The home
*line state* is the directory view of a line: Unowned (no agent holds it), Shared
(one or more agents hold it read-only), Exclusive (one agent, the *owner*, holds
it in E or M) and Busy (a transaction or an eviction for the line is open at the
home). Node ids are 6 bits: agents are 0 to 31, and slice ``i`` is node 32 + i.

Parameters and ports
====================

.. list-table:: Parameters of ``sch_top``
   :header-rows: 1
   :widths: 18 12 70

   * - Parameter
     - Default
     - Meaning
   * - ``MIRROR_EN``
     - 1
     - Build the mirror role, the record stream, mirror fills and poison recovery
   * - ``AMO_EN``
     - 1
     - Build the far atomics
   * - ``DCT_EN``
     - 1
     - Build direct owner-to-requester transfer (InvFwd and DgdFwd)
   * - ``SF_SETS``
     - 2048
     - SF sets, a power of two from 8 to 2048. The SF has 16 ways, so the
       default holds 32,768 entries. A line's set is the low
       log2(``SF_SETS``) bits of its line address (address bits 6 and up).
       Lines that share those bits compete for one set's ways.

The two shipped builds are all three options on and all three off.

.. list-table:: Ports of ``sch_top``
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz nominal. Every port but ``rst_n`` is synchronous
       to it.
   * - ``rst_n``
     - in
     - 1
     - Active-low asynchronous reset. Deassertion is synchronized inside.
   * - ``strap_slice_id``
     - in
     - 4
     - Index of this slice (node id 32 + index). Static while out of reset.
   * - ``strap_partner_id``
     - in
     - 4
     - Index of the partner slice, whose range this slice mirrors and which
       mirrors this slice's range. Static while out of reset.
   * - ``req_in_valid``, ``req_in_flit``
     - in
     - 1, 279
     - REQ flits from the agents
   * - ``req_in_credit``
     - out
     - 1
     - One REQ buffer freed
   * - ``snp_in_valid``, ``snp_in_flit``
     - in
     - 1, 166
     - Mirror records from the partner
   * - ``snp_in_credit``
     - out
     - 1
     - One SNP buffer freed
   * - ``rsp_in_valid``, ``rsp_in_flit``
     - in
     - 1, 165
     - RSP flits from agents and from the partner
   * - ``rsp_in_credit``
     - out
     - 1
     - One RSP buffer freed
   * - ``dat_in_valid``, ``dat_in_flit``
     - in
     - 1, 346
     - DAT flits, one beat each, from agents and from the partner
   * - ``dat_in_credit``
     - out
     - 1
     - One DAT buffer freed
   * - ``snp_out_valid``, ``snp_out_flit``
     - out
     - 1, 166
     - Snoops to agents (multicast by vector) and records to the partner
   * - ``snp_out_credit``
     - in
     - 1
     - One SNP credit returned by the fabric
   * - ``rsp_out_valid``, ``rsp_out_flit``
     - out
     - 1, 165
     - RSP flits
   * - ``rsp_out_credit``
     - in
     - 1
     - One RSP credit returned by the fabric
   * - ``dat_out_valid``, ``dat_out_flit``
     - out
     - 1, 346
     - DAT flits
   * - ``dat_out_credit``
     - in
     - 1
     - One DAT credit returned by the fabric
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awid``,
       ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out (ready in)
     - 1, 1, 6, 53, 8, 3, 2
     - AXI4 write address
   * - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata``, ``m_axi_wstrb``,
       ``m_axi_wlast``, ``m_axi_wuser``
     - out (ready in)
     - 1, 1, 256, 32, 1, 1
     - AXI4 write data. ``wuser`` is the poison of the beat.
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid``, ``m_axi_bresp``
     - in (ready out)
     - 1, 1, 6, 2
     - AXI4 write response
   * - ``m_axi_arvalid``, ``m_axi_arready``, ``m_axi_arid``,
       ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out (ready in)
     - 1, 1, 6, 53, 8, 3, 2
     - AXI4 read address
   * - ``m_axi_rvalid``, ``m_axi_rready``, ``m_axi_rid``, ``m_axi_rdata``,
       ``m_axi_rresp``, ``m_axi_rlast``, ``m_axi_ruser``
     - in (ready out)
     - 1, 1, 6, 256, 2, 1, 1
     - AXI4 read data. ``ruser`` is the poison of the beat.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``,
       ``apb_pwdata``
     - in
     - 1, 1, 1, 12, 32
     - APB3 request
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB3 completion
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered, so
       it follows the two registers one cycle later

Fabric channels and credits
===========================

Each of the four fabric channels is a valid bit and a flit in the direction of
transfer, and a credit pulse in the opposite direction. A flit is transferred in
every cycle in which valid is asserted. There is no ready signal. The sender
keeps one counter per channel, starts it at zero, adds one for every cycle in
which the credit pulse is asserted and subtracts one for every flit it sends. It
may send only while the counter is above zero.

Inbound, the slice has a buffer of 8 flits on each channel (REQ, SNP, RSP and
DAT). After reset it returns its whole depth, one credit pulse per cycle, and
afterwards one pulse for every buffer it frees. No credit is returned on any
channel before reset has ended. REQ and SNP credits are returned only after the
clear walk has ended (``STATUS.INIT_DONE`` set), and RSP and DAT credits as soon
as reset ends. A flit sent without a credit is a protocol
violation with undefined results.

Outbound, the slice starts every channel with zero credits and sends only with a
credit in hand. The slice counts up to 63 credits per channel, so the fabric must
never return more than 63. A credit pulse that comes before the slice has left
reset is lost (see `Reset`_).

The slice relies on the fabric to keep order only between flits of one source,
one destination and one channel. Flits on different channels, or from different
sources, may pass each other. A multicast snoop counts as one flit to each agent
in its vector for this rule.

Data beats
----------

A line moves as two DAT flits, beat 0 (bytes 0 to 31) then beat 1 (bytes 32 to
63). Byte ``i`` of a beat is ``DAT_DATA[8i+7:8i]``, and the 64-bit word ``k`` of
a line (bytes ``8k`` to ``8k+7``, little-endian) is in beat ``k/4``. The slice
sends the two beats of a line in consecutive cycles, because it starts a line
only when it holds two DAT credits. Inbound, the beats of one message arrive in
order but other flits and idle cycles may come between them. A source never
interleaves two of its own lines on DAT to one destination.

A *header-only* message is one DAT flit with ``DAT_HDR_ONLY`` set and
``DAT_BEAT`` zero. Its data field is ignored. Owner writebacks and victims of
clean lines are header-only.

``DAT_POISON`` marks the data of its own beat as corrupt. A receiver must not
consume poisoned data as good data.

Flit layouts
============

Every field is given by its bit range in the flit. Bits that no field names are
reserved. A field that a message does not use is reserved for that message. The
slice sends zero in every reserved bit. Addresses are 52-bit byte addresses. In
messages about a whole line, bits 5:0 of the address are zero.

REQ flit (279 bits)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``REQ_OPC``
     - [3:0]
     - Opcode
   * - ``REQ_SRC``
     - [9:4]
     - Requesting agent, 0 to 31
   * - ``REQ_TGT``
     - [15:10]
     - Home slice node id, 32 to 47
   * - ``REQ_TXN``
     - [23:16]
     - The agent's transaction id, echoed in every answer
   * - ``REQ_ADDR``
     - [75:24]
     - Byte address
   * - ``REQ_RESEND``
     - [76]
     - Resend of a retried request after a RetryGrant
   * - ``REQ_RSV_TRK``
     - [82:77]
     - With ``REQ_RESEND``, the tracker named by the RetryGrant
   * - ``REQ_AMO_OP``
     - [86:83]
     - AMO operation
   * - ``REQ_MASK``
     - [150:87]
     - WrIO byte mask, bit ``i`` for byte ``i`` of the line
   * - ``REQ_OPA``
     - [214:151]
     - AMO operand A
   * - ``REQ_OPB``
     - [278:215]
     - AMO operand B (new value of a compare-and-swap)

SNP flit (166 bits)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``SNP_OPC``
     - [4:0]
     - Opcode
   * - ``SNP_SRC``
     - [10:5]
     - Sending slice
   * - ``SNP_TGT``
     - [16:11]
     - Partner node id in a record. Zero in a snoop.
   * - ``SNP_VEC``
     - [48:17]
     - Snoop destination vector, bit ``a`` for agent ``a``. Zero in a record.
   * - ``SNP_XID``
     - [55:49]
     - Home id of the snoop (tracker 0 to 63, eviction entry 64 to 71). In a
       record, the tracker or eviction entry that waits for its retirement,
       and zero in Stop and Handover. The mirror uses it only in Fill, Fetch
       and HomeWrite.
   * - ``SNP_ADDR``
     - [107:56]
     - Line address
   * - ``SNP_MIRRORED``
     - [108]
     - The line is mirrored, so an owner copies its writeback to the mirror
   * - ``SNP_FWD_NODE``
     - [114:109]
     - InvFwd, DgdFwd: requester to forward the line to
   * - ``SNP_FWD_TXN``
     - [122:115]
     - InvFwd, DgdFwd: the requester's transaction id
   * - ``SNP_FWD_STATE``
     - [124:123]
     - InvFwd, DgdFwd: grant state for the forwarded line
   * - ``SNP_SEQ``
     - [130:125]
     - Record sequence number, modulo 64
   * - ``SNP_REC_OWNER``
     - [136:131]
     - Grant, OwnerSnoop: the owner agent
   * - ``SNP_REC_SET``
     - [147:137]
     - SF set of the line at the home (high bits zero below 2048 sets)
   * - ``SNP_REC_WAY``
     - [151:148]
     - SF way of the line at the home
   * - ``SNP_REC_NODE``
     - [157:152]
     - Fill: the requesting agent
   * - ``SNP_REC_TXN``
     - [165:158]
     - Fill: the requester's transaction id

RSP flit (165 bits)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``RSP_OPC``
     - [4:0]
     - Opcode
   * - ``RSP_SRC``
     - [10:5]
     - Sender
   * - ``RSP_TGT``
     - [16:11]
     - Destination
   * - ``RSP_TXN``
     - [24:17]
     - The requester's transaction id
   * - ``RSP_XID``
     - [31:25]
     - Home id (tracker, eviction entry or reserved tracker)
   * - ``RSP_ADDR``
     - [83:32]
     - Address of the request or line
   * - ``RSP_VICTIM_SENT``
     - [84]
     - InvAck, DgdAck: the agent no longer had the line because its VictimWB
       or CleanEvict was already sent
   * - ``RSP_POISON``
     - [85]
     - AMO_RESP: the old value is poisoned and the operation was not done
   * - ``RSP_ERR``
     - [88:86]
     - ERR_RESP: error code
   * - ``RSP_NODE``
     - [94:89]
     - ERR_RESP with wrong home: the node id of the home of the address
   * - ``RSP_CREDITS``
     - [100:95]
     - MirrorAck, HandoverRefused: number of records retired (1 to 32)
   * - ``RSP_VALUE``
     - [164:101]
     - AMO_RESP: old value of the word

DAT flit (346 bits)
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``DAT_OPC``
     - [4:0]
     - Opcode
   * - ``DAT_SRC``
     - [10:5]
     - Sender
   * - ``DAT_TGT``
     - [16:11]
     - Destination
   * - ``DAT_TXN``
     - [24:17]
     - The requester's transaction id
   * - ``DAT_XID``
     - [31:25]
     - Home id (tracker or eviction entry)
   * - ``DAT_ADDR``
     - [83:32]
     - Line address
   * - ``DAT_BEAT``
     - [84]
     - Beat number
   * - ``DAT_HDR_ONLY``
     - [85]
     - Header-only message, no data
   * - ``DAT_STATE``
     - [87:86]
     - Grant or line state: 0 I, 1 S, 2 E, 3 M
   * - ``DAT_MIRRORED``
     - [88]
     - The line is mirrored
   * - ``DAT_POISON``
     - [89]
     - Data of this beat is poisoned
   * - ``DAT_DATA``
     - [345:90]
     - 256 bits of data

Opcodes
=======

.. list-table:: REQ opcodes (agent to home)
   :header-rows: 1
   :widths: 16 8 76

   * - Message
     - Code
     - Meaning
   * - RdShared
     - 1
     - Read a line to cache it Shared
   * - RdOwn
     - 2
     - Read a line with ownership
   * - Upgrade
     - 3
     - Ownership of a line the agent holds Shared
   * - CleanEvict
     - 4
     - The agent dropped a Shared line. No answer.
   * - RdIO
     - 5
     - Non-caching read of a line
   * - WrIO
     - 6
     - Non-caching write of the bytes of a line selected by ``REQ_MASK``
   * - AMO
     - 7
     - Atomic operation on a 64-bit word (``AMO_EN`` builds only)

Codes 0 and 8 to 15 are not used.

.. list-table:: AMO operations (``REQ_AMO_OP``), on the old word ``old`` with operands A and B
   :header-rows: 1
   :widths: 14 8 78

   * - Operation
     - Code
     - New word
   * - ADD
     - 0
     - ``old + A`` modulo 2\ :sup:`64`
   * - AND
     - 1
     - ``old & A``
   * - OR
     - 2
     - ``old | A``
   * - XOR
     - 3
     - ``old ^ A``
   * - SWAP
     - 4
     - ``A``
   * - CAS
     - 5
     - ``B`` when ``old == A``, otherwise ``old``
   * - SMIN
     - 6
     - smaller of ``old`` and ``A`` as signed numbers
   * - SMAX
     - 7
     - larger of ``old`` and ``A`` as signed numbers
   * - UMIN
     - 8
     - smaller of ``old`` and ``A`` as unsigned numbers
   * - UMAX
     - 9
     - larger of ``old`` and ``A`` as unsigned numbers

``REQ_OPB`` is used only by CAS and is reserved for the other operations.

.. list-table:: SNP opcodes
   :header-rows: 1
   :widths: 16 8 20 56

   * - Message
     - Code
     - Sender to receiver
     - Meaning
   * - Inv
     - 1
     - home to agents
     - Invalidate the line
   * - Dgd
     - 2
     - home to agents
     - Downgrade the line to Shared
   * - InvFwd
     - 3
     - home to owner
     - Invalidate and forward the line to ``SNP_FWD_NODE`` (``DCT_EN``)
   * - DgdFwd
     - 4
     - home to owner
     - Downgrade and forward the line to ``SNP_FWD_NODE`` (``DCT_EN``)
   * - Inv record
     - 16
     - home to mirror
     - Ownership of the line goes to an agent, the mirror copy becomes stale
   * - Grant record
     - 17
     - home to mirror
     - Ownership of the line is granted to ``SNP_REC_OWNER``
   * - OwnerSnoop record
     - 18
     - home to mirror
     - The owner ``SNP_REC_OWNER`` was snooped, consume its writeback
   * - Fill record
     - 19
     - home to mirror
     - Send the mirror copy to ``SNP_REC_NODE``
   * - Fetch record
     - 20
     - home to mirror
     - Send the mirror copy back to the home
   * - HomeWrite record
     - 21
     - home to mirror
     - Write the HomeData that follows into the mirror copy
   * - Stop record
     - 22
     - home to mirror
     - Mirroring is being turned off
   * - Handover record
     - 23
     - home to mirror
     - Failover drain finished, take over as home

.. list-table:: RSP opcodes
   :header-rows: 1
   :widths: 16 8 20 56

   * - Message
     - Code
     - Sender to receiver
     - Meaning
   * - InvAck
     - 1
     - agent to home
     - Answer to Inv from an agent that is not the owner
   * - DgdAck
     - 2
     - agent to home
     - Answer to Dgd from an agent that is not the owner
   * - CompAck
     - 3
     - agent to home
     - Grant received and installed (``RSP_XID`` is the home tracker)
   * - UpgradeAck
     - 4
     - home to agent
     - Upgrade granted, no data
   * - Retry
     - 5
     - home to agent
     - Request not taken, wait for RetryGrant
   * - RetryGrant
     - 6
     - home to agent
     - Resend the request, tracker ``RSP_XID`` is reserved for it
   * - WrPull
     - 7
     - home to agent
     - Send the WrIO data for tracker ``RSP_XID``
   * - AMO_RESP
     - 8
     - home to agent
     - AMO done, old value in ``RSP_VALUE``
   * - ERR_RESP
     - 9
     - home to agent
     - Request refused, code in ``RSP_ERR``
   * - MirrorAck
     - 10
     - mirror to home
     - ``RSP_CREDITS`` records retired, in sequence order
   * - FillFail
     - 11
     - mirror to home
     - The mirror read for the Fill or Fetch of tracker ``RSP_XID`` was
       poisoned
   * - WrDone
     - 12
     - home to agent
     - WrIO written to memory
   * - HandoverRefused
     - 13
     - mirror to home
     - Handover not taken because the mirror's own failover goes on.
       ``RSP_CREDITS`` records retired, Handover the last of them.

.. list-table:: DAT opcodes
   :header-rows: 1
   :widths: 16 8 20 56

   * - Message
     - Code
     - Sender to receiver
     - Meaning
   * - DataAck
     - 1
     - home to agent
     - Line granted Shared (``DAT_STATE`` S)
   * - OwnAck
     - 2
     - home to agent
     - Line granted with ownership (``DAT_STATE`` E or M)
   * - VictimWB
     - 3
     - agent to home and mirror
     - The agent dropped an E or M line. Header-only when clean.
   * - InvWB
     - 4
     - agent to home and mirror
     - Owner's answer to Inv or InvFwd. Header-only when clean.
   * - DgdWB
     - 5
     - agent to home and mirror
     - Owner's answer to Dgd or DgdFwd. Header-only when clean.
   * - FwdData
     - 6
     - owner to requester
     - Line forwarded by the owner with the grant state (``DCT_EN``)
   * - IoRdData
     - 7
     - home to agent
     - RdIO data
   * - IoWrData
     - 8
     - agent to home
     - WrIO data, always two beats, bytes outside the mask ignored
   * - FillData
     - 9
     - mirror to agent
     - Line granted Shared by a mirror fill
   * - RecoveryData
     - 10
     - mirror to home
     - Mirror copy sent for a Fetch
   * - HomeData
     - 11
     - home to mirror
     - New line contents for a HomeWrite record

Fields of each message
----------------------

The answer to a request carries the request's ``TXN``, with ``SRC`` the sender
and ``TGT`` the destination node. The answers to a snoop carry the snoop's
``XID``. Every flit about a request or a line carries its address. Stop,
Handover, MirrorAck and HandoverRefused carry none.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Message
     - Fields in use besides opcode, source, target and address
   * - RdShared, RdOwn, Upgrade, RdIO
     - TXN, RESEND, RSV_TRK
   * - CleanEvict
     - none (TXN is ignored)
   * - WrIO
     - TXN, RESEND, RSV_TRK, MASK
   * - AMO
     - TXN, RESEND, RSV_TRK, AMO_OP, OPA, OPB (CAS only)
   * - Inv, Dgd
     - VEC, XID, MIRRORED
   * - InvFwd, DgdFwd
     - VEC (one bit, the owner), XID, MIRRORED, FWD_NODE, FWD_TXN, FWD_STATE
   * - Records
     - SEQ, and the fields given in the mirroring section
   * - InvAck, DgdAck
     - XID, VICTIM_SENT
   * - CompAck
     - TXN, XID
   * - UpgradeAck
     - TXN, XID (for the CompAck)
   * - Retry
     - TXN
   * - RetryGrant
     - TXN, XID (the reserved tracker)
   * - WrPull
     - TXN, XID
   * - WrDone
     - TXN
   * - AMO_RESP
     - TXN, VALUE, POISON
   * - ERR_RESP
     - TXN, ERR, NODE (wrong home only)
   * - MirrorAck, HandoverRefused
     - CREDITS
   * - FillFail
     - XID
   * - DataAck, OwnAck
     - TXN, XID (for the CompAck), BEAT, STATE, MIRRORED, POISON, DATA
   * - VictimWB
     - BEAT, HDR_ONLY, STATE (E clean, M dirty), MIRRORED, POISON, DATA
   * - InvWB, DgdWB
     - XID, BEAT, HDR_ONLY, STATE (E clean, M dirty), MIRRORED, POISON, DATA
   * - FwdData
     - TXN (the snoop's FWD_TXN), XID (the home tracker), BEAT, STATE,
       MIRRORED, POISON, DATA
   * - IoRdData
     - TXN, BEAT, POISON, DATA
   * - IoWrData
     - TXN, XID, BEAT, DATA
   * - FillData
     - TXN (the record's REC_TXN), XID (the home tracker), BEAT, STATE (S),
       MIRRORED, POISON, DATA
   * - RecoveryData, HomeData
     - XID (the home tracker), BEAT, POISON, DATA

Request checks
==============

Ingress checks every REQ flit before it enters the pipeline. The checks are
taken in the order below and the first that fails decides the outcome. Every
failure is logged with the code given and counted.

.. list-table::
   :header-rows: 1
   :widths: 46 28 26

   * - Check
     - Answer
     - Logged code
   * - ``REQ_SRC`` is an agent (0 to 31)
     - dropped, no answer
     - ``REQ_MALFORMED``
   * - Opcode is 1 to 7
     - ERR_RESP ``MALFORMED``
     - ``REQ_MALFORMED``
   * - Reserved bits and fields unused by the opcode are zero, and
       ``REQ_RSV_TRK`` is zero unless ``REQ_RESEND`` is set
     - ERR_RESP ``MALFORMED``
     - ``REQ_MALFORMED``
   * - ``REQ_TGT`` is this slice's node id
     - ERR_RESP ``MALFORMED``
     - ``REQ_MALFORMED``
   * - AMO only in a build with ``AMO_EN``
     - ERR_RESP ``DISABLED``
     - ``REQ_MALFORMED``
   * - Line requests (all but AMO) have address bits 5:0 zero. AMO has
       address bits 2:0 zero and ``REQ_AMO_OP`` 0 to 9. WrIO has a non-zero
       ``REQ_MASK``.
     - ERR_RESP ``MALFORMED``
     - ``REQ_MALFORMED``
   * - The slice hash of the address names this slice (or, after promotion,
       its partner), and this slice has not handed its range over
     - ERR_RESP ``WRONG_HOME``
     - ``REQ_WRONG_SLICE``
   * - The agent has fewer than 8 requests open at this slice. CleanEvict is
       neither counted nor checked.
     - ERR_RESP ``TOO_MANY``
     - ``REQ_TOO_MANY``

A CleanEvict that fails a check is logged and dropped without an answer,
because agents expect none. The ERR_RESP carries the request's ``TXN`` and
address. For ``WRONG_HOME`` its ``RSP_NODE`` is the node id of the slice that
is home for the address: the slice named by the hash, or the partner when that
slice has handed its range over.

The slice hash is the XOR of the twelve 4-bit groups of the 46-bit line address
(address bits 51:6, zero-extended to 48 bits). A request is home here when the
hash equals ``strap_slice_id``.

A request is open at the slice from its arrival until the slice sends its final
answer (DataAck, OwnAck, UpgradeAck, IoRdData, WrDone, AMO_RESP or ERR_RESP), or
the InvFwd, DgdFwd or Fill record that makes another node send the grant. Retry
does not close a request. An owner that answers a forward with victim-sent
leaves the grant to the home, and that DataAck or OwnAck closes nothing more,
because the InvFwd or DgdFwd already closed the request.
CleanEvict is never open. Because an agent counts a request open from sending
it until receiving the final answer, an agent that keeps to 8 never trips the
check.

The limit is checked only for a new request. A resend (``REQ_RESEND`` set)
continues a request that is already open and is neither checked nor counted
again, even when it is handled as a new request after ``RSV_TIMEOUT``. An
ERR_RESP from the checks above closes the request when it answers a resend,
and closes nothing when it answers a new request, because a refused request was
never open. For example, an agent with 8 reads open that sends a ninth gets
ERR_RESP ``TOO_MANY``, while its resend of one of the 8 after a RetryGrant is
accepted.

Ingress also checks RSP and DAT flits. A flit whose opcode is not one an agent
or the partner may send, whose ``XID`` names no open transaction expecting that
message from that source, or whose data beats arrive out of order is logged
(``RSP_UNEXPECTED`` or ``DAT_UNEXPECTED``) and dropped. A snooped agent owes
one answer, and a writeback counts as that answer once the slice has taken its
beat 0, or its header when it is header-only. An InvAck or DgdAck that the
agent sends for the same ``XID`` after that is logged and dropped, and the rest
of the writeback is taken. The writeback stays the answer until its header
reaches the transaction or eviction, even when a dropped beat 1 of another
message has ended it (a rule break). A later InvAck, DgdAck or writeback (its
beat 0, or its header when it is header-only) that the agent sends for that
``XID`` is then logged and dropped, and the transaction or eviction keeps
waiting for the writeback. A waiting tracker logs ``TRK_TIMEOUT`` once its
progress timer passes ``PROGRESS_TIMEOUT``, and a waiting eviction keeps its
line Busy. An ack taken first is the answer, and the writeback that follows it
is logged and dropped, each beat or its header. Beat order is judged per
source, and a dropped beat that arrives in order still counts, so a dropped
beat 1 ends its message. A beat 1 is taken only behind the taken beat 0 of the
same message (same ``XID`` and opcode), so the beat 1 of a dropped beat 0 is
dropped as well. A SNP flit that is not a record from the partner, or arrives
in a build without ``MIRROR_EN``, is logged as ``SNP_UNEXPECTED`` and dropped.
A dropped flit still returns its credit.

Home transactions
=================

Requests for one line are served one at a time in the order in which they
reach the pipeline. Requests for different lines are independent and their
order is free. The tables below give what the slice does for each request in
each home line state. R is the requester and Z the owner. "Memory" is a read of
the line over AXI. "Line after" is the home state once the transaction
completes.

In every state, Busy means that a transaction or eviction of the line is open.
A request that finds its line Busy parks and is served when the line is free,
in arrival order with the other parked requests of that line. A request that
can not park because the park list is full is answered Retry. CleanEvict and
VictimWB never park (see `Meeting on one line`_).

RdShared
--------

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - State
     - Action
     - Line after
   * - Unowned
     - Memory, then DataAck (S)
     - Shared {R}
   * - Shared
     - DataAck (S) from memory, or a mirror fill (FillData) when mirroring is
       active, ``CTRL.FILL_EN`` is set and R is in ``NEARBY_MASK``
     - Shared, R added
   * - Exclusive, Z not R
     - Dgd to Z (DgdFwd with ``DCT_EN``). Z's dirty data is written to memory.
       DataAck (S) from Z's data, or FwdData (S) from Z.
     - Shared {Z, R}, or {R} when Z answered victim-sent
   * - Exclusive, Z is R
     - R's VictimWB is in flight. The home waits for it, writes it to memory
       when dirty and grants DataAck (S) from it.
     - Shared {R}
   * - Miss in a tainted set
     - Inv to all 32 agents, R included. Dirty data from any of them is
       written to memory and returned in DataAck (S). Memory is read only
       when none came back.
     - Shared {R}

RdShared is always granted Shared, never Exclusive, even when no other agent
holds the line.

RdOwn
-----

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - State
     - Action
     - Line after
   * - Unowned
     - Memory, then OwnAck (E)
     - Exclusive R
   * - Shared
     - Inv to every sharer other than R, memory, then OwnAck (E) once every
       InvAck is in
     - Exclusive R
   * - Exclusive, Z not R
     - Inv to Z (InvFwd with ``DCT_EN``), then OwnAck from Z's data, or
       FwdData from Z
     - Exclusive R
   * - Exclusive, Z is R
     - R's VictimWB is in flight. The home waits for it, then serves the
       request as from Unowned with the victim's data.
     - Exclusive R

Upgrade
-------

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - State
     - Action
     - Line after
   * - Shared, R a sharer
     - Inv to every other sharer, then UpgradeAck on RSP once every InvAck is
       in. When R is the only sharer, UpgradeAck leaves at once.
     - Exclusive R
   * - Shared without R, or Unowned
     - Served as RdOwn (OwnAck with data)
     - Exclusive R
   * - Exclusive, Z not R
     - Served as RdOwn
     - Exclusive R
   * - Exclusive, Z is R
     - Waits for R's VictimWB as for RdOwn, then served as RdOwn
     - Exclusive R

An agent that receives OwnAck for an Upgrade lost its Shared copy to a snoop
before the home served the Upgrade, and installs the line from the OwnAck.

CleanEvict
----------

CleanEvict has no answer, needs no tracker and is never retried or parked. In
the pipeline it clears R's bit in the line's SF entry and in an eviction entry
of the line, whether the line is Busy or not. A line with no holder left
becomes Unowned, and a line in which R has no bit does not change. An owner
must drop its line with VictimWB instead (see `Agent rules`_), because a
CleanEvict from the owner would clear its bit and lose any dirty data.

RdIO
----

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - State
     - Action
     - Line after
   * - Unowned, Shared
     - Memory, then IoRdData
     - unchanged
   * - Exclusive (Z may be R)
     - Dgd to Z. Z's dirty data is written to memory. IoRdData from Z's data.
     - Shared {Z}, or Unowned when Z answered victim-sent
   * - Miss in a tainted set
     - Inv to all 32 agents, R included. Dirty data from any of them is
       written to memory and returned in IoRdData. Memory is read only when
       none came back.
     - Unowned, no entry

RdIO needs no CompAck. The line stays Busy until the IoRdData has left.

WrIO
----

In every state the home allocates a tracker and sends WrPull (``RSP_XID`` the
tracker). R answers with IoWrData (two beats, ``DAT_XID`` the tracker). At the
same time the home sends Inv to every holder of the line, the requester
included, and to an owner (Z may be R). The owner's dirty data is merged under
the mask, so that the bytes selected by ``REQ_MASK`` come from IoWrData and the
other bytes from the owner's data, or from memory when no owner had dirty data.
The merged line is written to memory, and WrDone is sent when the write
response has arrived. The line is Unowned afterwards.

When the owner's VictimWB crossed the Inv (see `Meeting on one line`_), its
data is written to memory first, as a line write of its own. When that write
has its response, the home reads the line back and merges it under the mask as
above, so memory sees a write, a read and the write of the merged line. This
happens whether the victim arrives before or after the IoWrData. A VictimWB
without data only completes the snoop, and the line is read as usual.

AMO
---

In every state the home recalls every copy of the line, the requester's own
included: Inv to every sharer, or to the owner (Z may be R). It takes the
owner's dirty data, or reads memory. It then executes the operation on the
64-bit word at the request address, writes the line to memory with the write
strobes of that word only, and sends AMO_RESP with the old word in
``RSP_VALUE`` once the write response has arrived. The memory write is issued
even when the word does not change (a CAS that fails). When the owner's data
was dirty, or the line was repaired from the mirror, the write covers the whole
line instead, because memory does not hold the other bytes of that line. The
line is Unowned afterwards.

AMOs to one line are served one at a time in arrival order like any other
request, and AMOs to different lines overlap. An AMO to a line that another
agent holds Exclusive recalls it with Inv like any owned line. It is never
forwarded. The address and operation checks are those of `Request checks`_,
and an AMO always works on 8 aligned bytes.

An AMO whose line is poisoned (and not repaired from the mirror) is not
executed. AMO_RESP carries ``RSP_POISON`` set with the poisoned word in
``RSP_VALUE``, and memory is not written. This is logged as
``POISON_FORWARDED``.

Grants and CompAck
------------------

OwnAck carries ``DAT_STATE`` E, or M when the data it carries is dirty and
memory has not been written with it. That happens only when ownership moves
from one owner to the next and the line is not mirrored. FwdData from an owner
follows the same rule (see `Direct transfer`_). A requester that receives M
installs the line Modified and must write it back when it drops it.

Every grant of a cacheable line (DataAck, OwnAck, UpgradeAck, FwdData and
FillData) is answered by the requester with CompAck on RSP, with ``RSP_XID`` set
to the ``XID`` of the grant (the home tracker). The line stays Busy until the
CompAck arrives. This closes the race in which an Inv for a later request,
sent on SNP, overtakes an earlier grant on DAT.

Snoops
======

A snoop is one SNP flit whose ``SNP_VEC`` names every agent that must answer.
``SNP_XID`` is the home tracker (0 to 63) or the eviction entry (64 to 71) that
collects the answers. ``SNP_MIRRORED`` tells the owner to copy its writeback to
the mirror.

.. list-table:: Agent answers
   :header-rows: 1
   :widths: 28 72

   * - Agent holds the line
     - Answer
   * - Shared
     - InvAck (Inv) or DgdAck (Dgd) on RSP to the home. On Inv the line is
       dropped, on Dgd it is kept.
   * - E or M (owner)
     - InvWB (Inv) or DgdWB (Dgd) on DAT to the home, with the data when the
       line is M and header-only when it is clean. On Dgd the agent keeps the
       line Shared. When ``SNP_MIRRORED`` is set the same message also goes to
       the mirror (the partner of the home).
   * - Not at all, because its VictimWB or CleanEvict of the line is already
       sent
     - InvAck or DgdAck with ``RSP_VICTIM_SENT`` set. The home takes the line's
       data from the VictimWB.
   * - Not at all, otherwise
     - InvAck or DgdAck with ``RSP_VICTIM_SENT`` clear

The home sends InvFwd and DgdFwd (``DCT_EN``) only to an owner, as described
under `Direct transfer`_. Snoops come from RdShared, RdOwn, Upgrade, RdIO, WrIO
and AMO as listed above, and from SF evictions. An eviction sends Inv to every
holder of the victim line with the eviction entry's id, writes the owner's dirty
data to memory and holds the line Busy until every answer is in.

A miss in a set that has lost an SF entry to an uncorrectable ECC error (a
tainted set) can not know who holds the line. Such a miss, when it allocates an
entry, sends Inv (never Dgd) to all 32 agents, the requester included, collects
every answer and any owner's data, and then grants. The new entry lists the
requester alone. For RdShared this means every holder is invalidated and the
requester is granted Shared. A WrIO or AMO that misses in a tainted set takes
no entry but recalls the line in the same way: Inv to all 32 agents, and
memory is read only when no owner answered with dirty data. A RdIO that misses
in a tainted set is served the same way, and the owner's dirty data is written
to memory and returned in IoRdData. It sends Inv rather than Dgd because a
downgraded owner would keep a copy that no entry lists. On a mirrored line a
RdShared or RdIO miss in a tainted set also sends a HomeWrite record (see
`Records per transaction`_). The set stays tainted until reset.

Direct transfer
---------------

With ``DCT_EN``, a RdShared, RdOwn or Upgrade served as RdOwn that finds an
owner Z (other than R) sends Z one InvFwd (for ownership) or DgdFwd (for
RdShared) with ``SNP_FWD_NODE`` R and ``SNP_FWD_TXN`` R's transaction id. Z sends
FwdData to R (``DAT_XID`` the home tracker) and answers the home.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Snoop
     - FwdData to R
     - Answer to the home (and mirror when mirrored)
   * - DgdFwd
     - ``DAT_STATE`` S
     - DgdWB, with the data when dirty, else header-only. Z keeps S.
   * - InvFwd, line not mirrored
     - ``DAT_STATE`` M when Z's copy is dirty, else E
     - InvWB header-only
   * - InvFwd, line mirrored
     - ``DAT_STATE`` E
     - InvWB, with the data when dirty, else header-only

Dirty data that reaches the home in a DgdWB or an InvWB of a mirrored line is
written to memory. ``SNP_FWD_STATE`` carries S for DgdFwd and E for InvFwd.
An owner whose victim was already sent forwards nothing and answers InvAck or
DgdAck with ``RSP_VICTIM_SENT``. The home then grants R itself from the captured
VictimWB data (DataAck or OwnAck). Either way R answers the home with CompAck.

Without ``DCT_EN`` the home collects the owner's data and grants it itself.

Agent rules
===========

The slice relies on the agents to keep these rules. A violation is logged where
the slice can see it, and otherwise has undefined results.

* An agent never drops a line silently. A Shared line leaves with CleanEvict on
  REQ, an E or M line with VictimWB on DAT (header-only when clean, with
  ``DAT_STATE`` E, or M with data when dirty).
* An agent answers every snoop, whether or not it holds the line, and answers
  the snoops of one home in the order in which it received them.
* An agent sends CompAck after every grant of a cacheable line.
* An agent has at most 8 requests open at one slice, with distinct
  transaction ids.
* After Retry, an agent resends the request only when it receives the
  RetryGrant for it.
* When a grant or snoop of the line had its mirrored bit set, the agent marks
  its copy of the line mirrored and keeps the mark until it no longer holds the
  line. A DgdWB that leaves the line Shared keeps the mark, and UpgradeAck,
  which has no mirrored bit, keeps it too. While the mark is set, the agent
  copies every VictimWB, InvWB and DgdWB of that line to the mirror (the home's
  partner). Agents know each slice's partner from the system configuration.
* An agent does not request a line that it already holds in the state it asks
  for. It does send Upgrade for a Shared line.

Retry
=====

Every request except CleanEvict needs a tracker. A request that finds none free
is held by the slice in its retry list and costs the agent nothing: no message
is sent, and the agent waits for the final answer as for any other request. The
list keeps up to 8 requests per agent, oldest first, which is enough because an
agent has at most 8 requests open. A request goes to the pipeline ahead of the
list only when a tracker is free that is not reserved and the list is empty, so
a new request never takes a tracker while older ones wait. CleanEvict is never
held.

Whenever a tracker is free and not reserved, and the list is not empty, the
slice reserves the tracker for the oldest request of the next agent in
round-robin order and replays that request on it. A tracker that completes
while requests wait for its line is first kept for the oldest of them, so only
trackers that free with nothing waiting for their line serve the list.

A request is answered Retry on RSP (``RSP_TXN`` the request's id) only when it
is refused in the pipeline: it finds no park entry left for it, a set whose 16
ways are all pinned by open transactions, the eviction buffer full, no free
data buffer line, or, while mirroring is active, no room in the home's record
queue for the records its transaction sends. This applies to new and replayed
requests. A resend on a live reservation is not refused outside a failover
drain, because its held park entry lets it park or wait (see below). A retried
request goes back
to the head of its agent's list. When its turn comes, the slice reserves a
tracker for it and sends RetryGrant with ``RSP_XID`` the reserved tracker and
``RSP_TXN`` the request's id. The agent resends the request unchanged except
for ``REQ_RESEND`` set and ``REQ_RSV_TRK`` the reserved tracker. A resend whose
reservation is live for its agent and transaction goes straight to the
pipeline, and is never held. During a failover drain every new request for the
home's range is answered with Retry (see `Failover`_).

A RetryGrant also holds one of the 32 park entries for its resend, so a resend
on a reservation that finds its line Busy always parks. Entries that are
neither parked nor held are called spare here. A RetryGrant is sent only while
at least one park entry is spare, and a request without a held entry parks only
while at least two are spare. The second entry is needed because a RetryGrant
and a new park can take an entry in the same cycle. For example, with 31
requests parked and no RetryGrant open, a new request for a Busy line is
answered Retry, and the last entry is kept for the RetryGrant that follows. A
replay holds no park entry and parks like a new request, so a full park list
never stops the replays. While a retried request at the head of its agent's
list waits for a spare entry, the other agents' requests are replayed.

The held park entry is given back when the resend leaves the pipeline, whatever
its outcome (a resend that parks moves into the entry), or when the
reservation times out.

A resend on a live reservation that is short of a resource (a way, an eviction
entry, a data buffer line or record room) is not answered Retry. It moves into
its held park entry and waits there without a message, and so does a parked
request that is woken and finds a resource short. Waiting requests take turns
at a claim, one at a time and round-robin over the 32 entries. While a request
holds the claim, every other request is refused the resources that the claim
holder was short of (a way only in its set), and the claim holder is served as
soon as they are free. A new request for the line of a waiting request parks
behind it. The bound that follows is:

* Outside a failover drain, a request is answered Retry at most once,
  provided the agent resends within ``RSV_TIMEOUT`` of the RetryGrant (as
  counted below).
* A waiting request gets the claim after at most 31 other claims, and a claim
  ends when the open transactions have freed what it lacked. Record room
  counts as free while mirroring is off or draining, so a claim for it ends
  when a drain starts (``STATUS.MIRROR_DRAINING`` set).

While a claim is held, or no data buffer line or (with mirroring active) no
record room is free, the slice reserves no tracker for the retry list. Held
requests then stay in the list in their order rather than being replayed into
a refusal.

The reservation is released and the tracker becomes free again when:

* the request on it leaves the pipeline without allocating, because it parked
  or was retried. A request that is retried goes back to the head of its
  agent's list and gets a Retry.
* the resend after a RetryGrant has not reached the pipeline within
  ``RSV_TIMEOUT`` cycles of the cycle in which the RetryGrant left on
  ``rsp_out``. This is logged as ``RSV_TIMEOUT``
  and the request leaves the list. A resend that arrives later is handled as a
  new request, and is held if it finds no tracker.

A reservation is never released while its request is in the pipeline, and a
replay's reservation does not time out. A resend whose ``REQ_RSV_TRK`` does not
name a tracker reserved for that agent and transaction is handled as a new
request. A resend that names no live reservation while 8 requests of its agent
are held is answered ERR_RESP ``TOO_MANY`` and logged as ``REQ_TOO_MANY``. An
agent that keeps the rules never sees this, because a request leaves the list
when its RetryGrant is sent.

Meeting on one line
===================

These are the outcomes wherever two requests or messages can meet on one line
or one resource. Wherever this section does not name an outcome, requests for
different lines are independent and their order is free.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Two requests for one line
     - Served one at a time in order of arrival at the pipeline. The later one
       parks until the earlier transaction completes. Arrival order between
       different agents is decided by the fabric and ingress and is free.
   * - CleanEvict meets an open transaction of its line
     - The CleanEvict never parks. It clears its sender's bit at once. A snoop
       already sent to that agent is answered with InvAck (victim-sent).
   * - VictimWB crosses a snoop to its sender
     - The agent answers the snoop with victim-sent. The home uses the
       VictimWB data, whichever of the two arrives first.
   * - VictimWB from the agent that an open tracker granted ownership to
     - Waits in that tracker and is applied when the tracker completes.
   * - VictimWB from an agent that the SF does not name as owner
     - Logged as ``DAT_UNEXPECTED`` and dropped.
   * - RdShared, RdOwn or Upgrade from the recorded owner
     - The home waits for the owner's VictimWB and serves the request from its
       data.
   * - AMO, RdIO or WrIO from the recorded owner
     - The home snoops the owner like any other. If the victim crossed, the
       victim-sent answer and the VictimWB complete the snoop.
   * - Trackers all taken
     - Held in the retry list without a message, and replayed on a
       reservation
   * - Park list full (32 entries), or fewer than two spare entries for a
       request without a reservation
     - Retry. A resend after RetryGrant always parks in its held entry.
   * - A resend after RetryGrant, or a woken parked request, finds a resource
       of the rows below short
     - Waits in its park entry for the claim (see `Retry`_), no message
   * - All 16 ways of the set pinned by open transactions or eviction entries
     - Retry
   * - Eviction buffer full (8 entries) when the request needs an eviction
     - Retry
   * - No free data buffer line, or none under the DAT-in cap when the data
       comes over DAT in
     - Retry
   * - No room in the home's record queue for the records of a mirrored
       transaction
     - Retry
   * - SF eviction of a line with an open tracker
     - Can not happen. A way with an open tracker or eviction entry is never
       chosen as victim.
   * - A request for a line in the eviction buffer
     - The line is Busy. The request parks until the back-invalidation ends.
   * - Poison on a line with a writeback pending
     - A VictimWB or owner writeback replaces the poisoned memory data. A grant
       waiting for the owner's data is sent from that data.

Errors and poison
=================

Memory read data is poisoned when a beat has ``m_axi_ruser`` set or ``m_axi_rresp``
is SLVERR or DECERR. Each case is logged (``MEM_POISON``, ``MEM_SLVERR`` or
``MEM_DECERR``) and raises ``IRQ.MEM_POISON``. One event is logged for each
poisoned beat, so a line with both beats poisoned logs two. A poisoned read of
a line that is not mirrored, or whose mirror copy is also poisoned, is granted with
``DAT_POISON`` set on both beats and logged as ``POISON_FORWARDED``. A single
poisoned beat poisons the whole line, unless data from an agent replaces every
byte of that beat (for example a WrIO that selects the whole line). A
mirrored line is repaired from the mirror first (see `Poison recovery`_). A line
that an owner's InvWB or DgdWB brought in with ``DAT_POISON`` is granted with
``DAT_POISON`` as well. Every DataAck, OwnAck and IoRdData that leaves with
``DAT_POISON`` is logged once as ``POISON_FORWARDED``, whatever poisoned it.

A write response other than OKAY is logged as ``MEM_WRITE_ERROR``. A line
written from a poisoned data buffer line carries ``m_axi_wuser`` set on both
beats.

Every request that has a tracker has a progress timer. When it passes
``PROGRESS_TIMEOUT`` cycles, the tracker logs ``TRK_TIMEOUT`` with its id and
line and raises ``IRQ.TRK_TIMEOUT``, once, and keeps waiting.

Memory interface
================

Every AXI transfer is one line: ``len`` 1 (two beats), ``size`` 5 (32 bytes),
``burst`` INCR, the line address with bits 5:0 zero. A home line is at its
physical address with ``addr[52]`` zero. A mirror line (the partner's range, in
this slice's memory) is at its physical address with ``addr[52]`` set. Beat 0
carries bytes 0 to 31 of the line. Line writes assert all 32 strobes of both
beats. An AMO write is a line write whose strobes select only the 8 bytes of its
word, or all of them when it carries an owner's dirty data. A WrIO writes the whole merged line.

The slice has at most 32 reads and 16 writes open. IDs are chosen by the slice,
and read data of different IDs may return in any order. The slice asserts
``m_axi_rready`` and ``m_axi_bready`` whenever it is out of reset. It keeps the
order of writes to one line and does not read a line while a write of it is
open. A write is open from the cycle the memory master accepts it until its B
response, whether it is a home or a mirror write.

Home traffic goes ahead of mirror traffic. Reads and writes of each class are
issued oldest first among those whose line has no open write (for a write, no
older open write), so a request that waits for a write of its own line does not
hold up later requests of other lines. A mirror request whose line has no open
write and that has waited ``STARVE_BOUND`` cycles since it was accepted is
starved, and it goes ahead of home traffic unless home has the turn.

Home and starved mirror requests take turns on each channel. When a starved
mirror request is issued while a home request is ready, the next request issued
on that channel is a home request, provided one is ready then, and after it a
starved mirror request goes first again. While both classes have requests
waiting, AR (and likewise AW) therefore carries one mirror request, then one
home request, and so on. For example, with every mirror-region AW held 16
cycles by the memory and a backlog of starved mirror writes, a home write that
becomes ready waits for the mirror write in the AW register and at most one
more, and not for the whole backlog.

This gives both classes a bound:

* A starved mirror request still goes ahead of home traffic, except for at
  most one home transfer for each starved mirror request issued ahead of it
  while it waits, plus one.
* While a home request is ready, at most one starved mirror request is issued
  on its channel before a home request goes, however long the mirror backlog
  is.

Read data and inbound DAT data share the data buffer's single write port, and
read data always goes first because ``m_axi_rready`` never drops. To keep a
long run of R beats from holding DAT data back, the slice stops issuing reads
once DAT data has been refused the write port in 64 cycles in a row. From
then on no new read is presented on AR until that data has been written. A
read already presented stays valid until it is accepted, as AXI requires. The
hold applies to home and mirror reads alike. Writes are not held.

DAT data at the head of the inbound queue is refused the write port in at
most 128 cycles in a row: 64 before the hold starts, and then at most one for
each R beat of the reads presented on AR before it (32 reads of two beats).
Under the hold the data is written in the first cycle in which no read data
reaches the buffer, so a gap in R ends the wait early. For example, while R
returns a beat every cycle, the data waits 64 cycles, the hold starts, the
beats of the reads already presented drain, and the data is written in the
cycle after the last of them, 128 cycles after it was first refused.

A hold therefore lasts at most 65 cycles. A mirror read that reaches
``STARVE_BOUND`` during a hold waits for the rest of it, and then takes its
turns with home reads as usual.

Reset
=====

A slice reset clears all control state and starts the clear walk, which writes
every SF set (and, with ``MIRROR_EN``, every shadow directory set) invalid. The
walk takes at most ``SF_SETS`` cycles. While ``rst_n`` is asserted and until its
deassertion has passed the synchronizer, no valid is asserted on any output
channel or AXI channel, no credit is returned, ``m_axi_rready`` and
``m_axi_bready`` are low, and ``irq`` is low. The slice leaves reset at the
second rising edge of ``clk`` after ``rst_n`` rises and counts outbound credit
pulses from the cycle after that edge. The fabric returns no outbound credit
before then. After reset, RSP and DAT credits are returned at once. The slice's
first RSP credit pulse, in the second cycle after that edge, shows that it is
out of reset. REQ and SNP credits are returned when the walk ends,
because the SF and the shadow directory behind them are being cleared. No port
accepts a transfer while the logic behind it is in reset or in the clear walk,
because no credit is outstanding for it. APB accesses work from the first cycle after
reset ends, and ``STATUS.INIT_DONE`` shows the end of the walk.

The directory is lost in a reset. A slice reset is therefore defined only
together with a reset or flush of every agent's copies of the slice's lines,
which must be complete before REQ credits return. The AXI memory and the fabric
links are reset with the slice. When mirroring is on, the partner must turn it
off, or abort it, before either slice is reset. All registers return to their
reset values.

Registers
=========

The registers are 32 bits wide at word-aligned offsets on APB. ``PREADY`` is
low while ``rst_n`` is low and until the second rising edge of ``clk`` after it
rises, so an access in that time waits. Every other access completes without
wait states. An access to an offset that is not in the map
returns ``PSLVERR`` and reads zero. Writes to read-only registers and fields are
ignored. Reserved bits read as zero.

The slice registers ``PADDR`` in the setup phase of an access (``PSEL`` high,
``PENABLE`` low) and decides ``PSLVERR`` there. A read returns the value the
register holds in the access cycle, and a write takes effect at the end of its
access cycle. ``PRDATA`` is zero outside the access phase of a read.

.. list-table:: Register map
   :header-rows: 1
   :widths: 24 10 10 14 42

   * - Register
     - Offset
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - 0x000
     - RO
     - 0x5C1A0001
     - Block identifier and version
   * - ``BUILD``
     - 0x004
     - RO
     - build
     - Build options and sizes
   * - ``CTRL``
     - 0x008
     - RW
     - 0
     - Mirroring and failover control
   * - ``STATUS``
     - 0x00C
     - RO
     - see fields
     - Initialization, mode and occupancy
   * - ``NEARBY_MASK``
     - 0x010
     - RW
     - 0
     - Bit ``a`` set: agent ``a`` is near the mirror and gets mirror fills
   * - ``PROGRESS_TIMEOUT``
     - 0x014
     - RW
     - 65536
     - Tracker progress bound in cycles, bits 19:0
   * - ``RSV_TIMEOUT``
     - 0x018
     - RW
     - 1024
     - Reserved-tracker resend bound in cycles, bits 19:0
   * - ``STARVE_BOUND``
     - 0x01C
     - RW
     - 64
     - Cycles after which a waiting mirror memory request is starved and takes
       turns with home requests, bits 19:0
   * - ``MIRROR_TIMEOUT``
     - 0x020
     - RW
     - 65536
     - Cycles without a MirrorAck, with records sent and unretired, before
       ``IRQ.MIRROR_TIMEOUT``, bits 19:0
   * - ``ERR_THRESHOLD``
     - 0x024
     - RW
     - 0
     - Memory error count that starts failover, bits 15:0, zero disables
   * - ``IRQ_STATUS``
     - 0x030
     - W1C
     - 0
     - Interrupt causes, bits 8:0
   * - ``IRQ_ENABLE``
     - 0x034
     - RW
     - 0
     - Interrupt enables, bits 8:0
   * - ``ERRLOG_STATUS``
     - 0x040
     - RO, W1C
     - 0
     - Error log state
   * - ``ERRLOG_CODE``
     - 0x044
     - RO
     - 0
     - Oldest log entry: code, node and id
   * - ``ERRLOG_ADDR_LO``
     - 0x048
     - RO
     - 0
     - Oldest log entry: address bits 31:0
   * - ``ERRLOG_ADDR_HI``
     - 0x04C
     - RO
     - 0
     - Oldest log entry: address bits 51:32 in bits 19:0
   * - ``ERRLOG_POP``
     - 0x050
     - WO
     - 0
     - Any write removes the oldest log entry
   * - ``FIRST_CODE``
     - 0x060
     - RO
     - 0
     - First error since the last clear, same layout as ``ERRLOG_CODE``
   * - ``FIRST_ADDR_LO``
     - 0x064
     - RO
     - 0
     - First error: address bits 31:0
   * - ``FIRST_ADDR_HI``
     - 0x068
     - RO
     - 0
     - First error: address bits 51:32 in bits 19:0
   * - ``FIRST_CLEAR``
     - 0x06C
     - WO
     - 0
     - Any write clears the first-error record
   * - ``ECC_INJECT``
     - 0x0D0
     - RW
     - 0
     - SF ECC error injection
   * - ``ERR_COUNT_CLEAR``
     - 0x0FC
     - WO
     - 0
     - Any write clears every error counter
   * - ``ERR_COUNT[c]``
     - 0x100 + 4c
     - RO
     - 0
     - Count of events with code ``c`` (0 to 31), bits 15:0, saturating

Write-only registers read as zero.

.. list-table:: ``BUILD`` fields
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``MIRROR``
     - 0
     - ``MIRROR_EN``
   * - ``AMO``
     - 1
     - ``AMO_EN``
   * - ``DCT``
     - 2
     - ``DCT_EN``
   * - ``SET_LOG2``
     - 7:4
     - log2 of ``SF_SETS``
   * - ``TRACKERS``
     - 15:8
     - Number of trackers (64)

.. list-table:: ``CTRL`` fields
   :header-rows: 1
   :widths: 20 8 10 62

   * - Field
     - Bit
     - Access
     - Meaning
   * - ``MIRROR_ON``
     - 0
     - RW
     - Set to turn mirroring of this slice's range on, clear to turn it off
       (a drain)
   * - ``FAILOVER_START``
     - 1
     - WO
     - Writing 1 starts the failover drain (see `Failover`_). Reads as zero.
   * - ``MIRROR_ABORT``
     - 2
     - WO
     - Writing 1 while mirroring drains, or during the failover drain,
       aborts the drain. Reads as zero.
   * - ``FILL_EN``
     - 3
     - RW
     - Allow mirror fills for agents in ``NEARBY_MASK``

In a build without ``MIRROR_EN`` the ``CTRL`` fields read as zero and writes to
them are ignored.

.. list-table:: ``STATUS`` fields
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``INIT_DONE``
     - 0
     - The clear walk has ended
   * - ``MIRROR_ACTIVE``
     - 1
     - Mirroring of this slice's range is on
   * - ``MIRROR_DRAINING``
     - 2
     - Mirroring is being turned off (set when ``CTRL.MIRROR_ON`` is cleared,
       cleared when Stop is retired or the drain is aborted)
   * - ``FAILOVER_DRAINING``
     - 3
     - The failover drain is running, from the start until the handover, a
       refusal or an abort
   * - ``HANDED_OVER``
     - 4
     - This slice has handed its range to its partner
   * - ``PROMOTED``
     - 5
     - This slice is home for its partner's range
   * - ``SLICE_ID``
     - 11:8
     - ``strap_slice_id``
   * - ``PARTNER_ID``
     - 15:12
     - ``strap_partner_id``
   * - ``OPEN_TRACKERS``
     - 22:16
     - Trackers in use, 0 to 64

.. list-table:: Interrupt bits (``IRQ_STATUS``, ``IRQ_ENABLE``)
   :header-rows: 1
   :widths: 24 8 68

   * - Bit name
     - Bit
     - Set when
   * - ``ERR_LOGGED``
     - 0
     - An event was written into the error log
   * - ``LOG_OVERFLOW``
     - 1
     - An event found the error log full
   * - ``SF_UNCORRECTABLE``
     - 2
     - An uncorrectable SF or shadow directory ECC error was found
   * - ``TRK_TIMEOUT``
     - 3
     - A tracker passed ``PROGRESS_TIMEOUT``
   * - ``MEM_POISON``
     - 4
     - A memory read returned poison, SLVERR or DECERR
   * - ``MIRROR_TIMEOUT``
     - 5
     - No MirrorAck for ``MIRROR_TIMEOUT`` cycles while records were sent
       and unretired
   * - ``FAILOVER_DONE``
     - 6
     - The failover drain ended and the Handover record was retired
   * - ``MIRROR_OFF_DONE``
     - 7
     - Turning mirroring off ended, normally or by abort
   * - ``FAILOVER_REFUSED``
     - 8
     - A failover drain ended as a refused start (see `Failover at both
       slices`_). A start that is ignored raises only ``ERR_LOGGED``.

Error log
---------

The log keeps the 8 oldest unread events. Every event is also counted in
``ERR_COUNT`` of its code, whether or not it fits in the log. An event that
finds the log full is dropped from the log and sets ``ERRLOG_STATUS.OVERFLOW``.
The first event after ``FIRST_CLEAR`` (or reset) is also kept in the
``FIRST_*`` registers until the next clear.

.. list-table:: ``ERRLOG_STATUS`` fields
   :header-rows: 1
   :widths: 20 10 10 60

   * - Field
     - Bits
     - Access
     - Meaning
   * - ``VALID``
     - 0
     - RO
     - The log holds at least one entry
   * - ``OVERFLOW``
     - 1
     - W1C
     - An event was dropped because the log was full
   * - ``COUNT``
     - 7:4
     - RO
     - Entries in the log, 0 to 8

.. list-table:: ``ERRLOG_CODE`` and ``FIRST_CODE`` fields
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``CODE``
     - 5:0
     - Error code, zero when the entry is empty
   * - ``NODE``
     - 13:8
     - Node involved, as the error code table below gives for each code
   * - ``ID``
     - 23:16
     - Tracker, opcode, way, ``XID`` or reason, as the error code table below
       gives for each code

.. list-table:: ``ECC_INJECT`` fields
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``ARM``
     - 0
     - Flip bits in the next SF entry written. Clears itself when applied.
   * - ``DOUBLE``
     - 1
     - Flip bit B as well as bit A. With ``BIT_B`` equal to ``BIT_A`` the two
       flips cancel and nothing is flipped.
   * - ``BIT_A``
     - 8:2
     - Index of the first bit to flip in the entry's code word
   * - ``BIT_B``
     - 15:9
     - Index of the second bit

The code word of an entry is {tag, state, class, sharers} with the SECDED check
bits above them. Its width depends on ``SF_SETS`` (79 bits at 2048 sets, with a
35-bit tag). An index at or above the width flips nothing.

Each SF lookup that corrects an entry logs ``SF_CORRECTED`` and writes the
entry back corrected. A lookup logs one event for its row, so a row that also
holds an uncorrectable entry logs only ``SF_UNCORRECTABLE``.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 22 7 32 39

   * - Code
     - Value
     - Event
     - ``NODE``, ``ID`` and address
   * - ``REQ_MALFORMED``
     - 1
     - Request failed a field check
     - ``NODE`` the ``REQ_SRC``, ``ID`` the opcode, address the ``REQ_ADDR`` as
       received
   * - ``REQ_WRONG_SLICE``
     - 2
     - Request address not homed here
     - As for ``REQ_MALFORMED``
   * - ``REQ_TOO_MANY``
     - 3
     - Ninth open request from one agent
     - As for ``REQ_MALFORMED``, except that a request refused because its
       agent's retry list is full carries its ``TXN`` in ``ID``
   * - ``RSP_UNEXPECTED``
     - 4
     - RSP flit not expected
     - ``NODE`` the sender, ``ID`` the opcode, address the flit's address. An
       InvAck or DgdAck whose ``XID`` is a tracker or eviction id, and a
       CompAck or FillFail whose ``XID`` is a tracker id, carry that ``XID`` in
       ``ID`` when that tracker or entry is not waiting for that message from
       that sender.
   * - ``DAT_UNEXPECTED``
     - 5
     - DAT flit not expected
     - ``NODE`` the sender, ``ID`` the opcode, address the flit's address. A
       VictimWB from an agent that the SF does not name as owner carries
       ``ID`` zero.
   * - ``SNP_UNEXPECTED``
     - 6
     - SNP flit not expected
     - ``NODE`` the sender, ``ID`` the opcode, address the flit's address
   * - ``SF_CORRECTED``
     - 7
     - Single-bit SF or shadow directory error corrected
     - Set and tag of the reported entry in the address, ``NODE`` 0, ``ID`` the
       way, with bit 4 set when more than one way of the row had an error
   * - ``SF_UNCORRECTABLE``
     - 8
     - Double-bit SF error, way taken out of use and set tainted, or
       double-bit shadow directory error, set lost (see `Shadow directory
       errors`_)
     - As for ``SF_CORRECTED``. The tag of an uncorrectable SF entry is its
       stored tag bits, uncorrected, and that of a shadow entry reads zero.
   * - ``TRK_TIMEOUT``
     - 9
     - Tracker passed the progress bound
     - ``NODE`` the requester, ``ID`` the tracker, address the line
   * - ``RSV_TIMEOUT``
     - 10
     - Reserved tracker not claimed in time
     - ``NODE`` the agent, ``ID`` the reserved tracker, address zero
   * - ``MEM_POISON``
     - 11
     - Memory read beat with ``ruser`` set
     - ``NODE`` 0, address the line without bit 52, ``ID`` undefined
   * - ``MEM_SLVERR``
     - 12
     - Memory read with SLVERR
     - As for ``MEM_POISON``
   * - ``MEM_DECERR``
     - 13
     - Memory read with DECERR
     - As for ``MEM_POISON``
   * - ``POISON_FORWARDED``
     - 14
     - Poisoned data sent to an agent or left in an AMO
     - As for ``TRK_TIMEOUT``
   * - ``MIRROR_ABORT``
     - 15
     - Mirroring drain aborted
     - ``NODE`` the partner, ``ID`` and address zero
   * - ``MIRROR_FILL_FAIL``
     - 16
     - FillFail sent by the mirror
     - ``NODE`` the Fill's requester (the partner for a Fetch), ``ID`` the home
       tracker, address the line
   * - ``MEM_WRITE_ERROR``
     - 17
     - Memory write response not OKAY
     - As for ``MEM_POISON``
   * - ``FAILOVER_REFUSED``
     - 18
     - Failover start ignored, or failover drain ended as a refused start
     - ``NODE`` the partner, ``ID`` the reason (table below), address zero

.. list-table:: Error response codes (``RSP_ERR``)
   :header-rows: 1
   :widths: 22 8 70

   * - Code
     - Value
     - Meaning
   * - ``NONE``
     - 0
     - Not used in ERR_RESP
   * - ``MALFORMED``
     - 1
     - Field check failed
   * - ``WRONG_HOME``
     - 2
     - Address not homed here. ``RSP_NODE`` names the home.
   * - ``TOO_MANY``
     - 3
     - More than 8 requests open from this agent
   * - ``DISABLED``
     - 4
     - AMO sent to a build without atomics

The ``ID`` of a ``FAILOVER_REFUSED`` event tells a start that never ran from a
drain that ended without a handover.

.. list-table:: ``FAILOVER_REFUSED`` reasons
   :header-rows: 1
   :widths: 8 92

   * - ``ID``
     - Reason
   * - 0
     - The start was ignored because the start conditions did not hold (see
       `Failover`_). Nothing changed.
   * - 1
     - The partner answered this slice's Handover with HandoverRefused
   * - 2
     - The drain was ended before Handover was queued, because the mirror
       role took the partner's Handover

Failover is started by ``CTRL.FAILOVER_START`` or, when ``ERR_THRESHOLD`` is not
zero, by any of the counters of ``MEM_POISON``, ``MEM_SLVERR`` or
``MEM_DECERR`` reaching it.

Mirroring
=========

This section applies only to builds with ``MIRROR_EN``. A build without it
sends no record, FillData, RecoveryData or HomeData, never sets a mirrored bit,
and logs any record it receives as ``SNP_UNEXPECTED``.

The home role and the mirror role are both present in every slice built with
``MIRROR_EN``. The home of range H mirrors into its partner P. A line of H is
*mirrored* while ``STATUS.MIRROR_ACTIVE`` is set and ``STATUS.MIRROR_DRAINING``
is clear at the home, and the home then sets ``SNP_MIRRORED`` and
``DAT_MIRRORED`` in every snoop and grant of the line. The whole hashed range
of the home is mirrored this way, and no register selects a part of it.

Record stream
-------------

The home sends records to P on SNP, with ``SNP_TGT`` P's node id, in order and
numbered by ``SNP_SEQ`` (0 after reset and after each turn-on, then one more per
record, modulo 64). At most 32 records may be sent and not yet retired (the
window). The mirror takes records in sequence order, retires them in that order
and returns MirrorAck on RSP with ``RSP_CREDITS`` the number retired since its
last MirrorAck (or HandoverRefused, see `Failover at both slices`_). A snoop or
grant that a record describes is sent only once the record is queued at the
home, behind every earlier record. The record may still
wait there for window credit, so a snoop or grant can reach the agent, and the
writeback copy it causes can reach the mirror, ahead of the record itself. The
mirror keeps such early copies until their record arrives. HomeData leaves the
home after its HomeWrite record, but it can overtake the record in the same
way, and the mirror keeps it until the record arrives. At most 48 records
(16 queued at the home and 32 in the window) can be ahead of any copy, which
bounds how long the mirror holds a copy that a record names.

Right after turn-on the mirror may still be dropping late copies of the last
drain (see `Turning mirroring off and abort`_), and it tells a new copy from a
late one only once it has taken the record with ``SNP_SEQ`` 0. The home
therefore sends no grant of a mirrored line early until it has received the
first MirrorAck after turn-on, so that no copy caused by a grant of the new
period reaches the mirror before that record.

The mirror expects ``SNP_SEQ`` 0 after its own reset and after it retires Stop.
A record with another ``SNP_SEQ`` than the one expected is logged as
``SNP_UNEXPECTED`` and dropped, and no MirrorAck counts it. On retiring Stop
the mirror clears every shadow entry (a walk of ``SF_SETS`` cycles) before it
takes the next record, and it drops writeback copies until the next record with
``SNP_SEQ`` 0 arrives.

The home counts the records it has sent and not yet seen retired. A MirrorAck
whose ``RSP_CREDITS`` exceeds that count, or that arrives while it is zero, is
logged as ``RSP_UNEXPECTED``, and only the count is retired. For example, with
3 records unretired a MirrorAck of 5 retires the 3 and logs one event.

.. list-table:: Records
   :header-rows: 1
   :widths: 16 34 50

   * - Record
     - Sent when, and fields
     - Mirror action
   * - Inv
     - Ownership of a line that no agent owns is going to an agent. ADDR, SET,
       WAY.
     - Make the shadow entry (mirror copy stale), then retire
   * - Grant
     - Ownership is granted to agent Z. ADDR, SET, WAY, REC_OWNER Z.
     - Shadow entry names Z as owner
   * - OwnerSnoop
     - The owner Z is sent Inv, Dgd, InvFwd, DgdFwd or a back-invalidation.
       ADDR, SET, WAY, REC_OWNER Z.
     - Take Z's InvWB, DgdWB or VictimWB of the line and write it. Retire at
       once when the shadow entry no longer names Z.
   * - Fill
     - A nearby agent's RdShared hits a Shared line. ADDR, SET, WAY, XID,
       REC_NODE, REC_TXN.
     - Read the mirror copy and send FillData to REC_NODE, or FillFail to the
       home
   * - Fetch
     - A home read of the line came back poisoned. ADDR, SET, WAY, XID.
     - Read the mirror copy at home priority and send RecoveryData to the
       home, or FillFail
   * - HomeWrite
     - An AMO or WrIO changed the line, or a RdShared or RdIO that missed
       in a tainted set read it. ADDR, SET, WAY, XID. HomeData follows on
       DAT, matched by XID.
     - Write the HomeData into the mirror copy
   * - Stop
     - Mirroring is being turned off
     - Retire after every earlier record, then drop late writeback copies
   * - Handover
     - The failover drain has ended
     - Retire after every earlier record and memory write, then promote, or
       refuse or hold it while the mirror's own failover is under way (see
       `Failover at both slices`_)

The shadow entry of a line exists while the line is Exclusive at the home and
the mirror copy is stale. It is at the home's SF set and way, so the shadow
directory never overflows. The mirror finds the entry of a line by its set and
tag, and the way of an Inv or Grant record places a new entry. In a record for
a line that has no SF entry at the home, WAY is zero. The mirror applies writebacks under three rules:

* A VictimWB copy is written once the shadow entry of its line names its
  sender. Until then it waits for that Grant record.
* An OwnerSnoop of Z takes Z's writeback copy of that line. When the shadow
  entry no longer names Z, the victim was already written and the record
  retires at once.
* Any record that would change a shadow entry naming owner Z (Inv or Grant of
  the line, even to Z again, or another line taking its set and way), and any
  Fill, Fetch or HomeWrite of a line whose entry names Z, first takes Z's
  writeback copy of the line. This is normally a VictimWB. After an
  uncorrectable SF error has lost the entry at the home, the home snoops every
  agent with Inv and sends no OwnerSnoop, so Z's copy is the InvWB or DgdWB
  with which it answers.

Records per transaction
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Transaction on a mirrored line
     - Records, in order
   * - Ownership grant, line Unowned or Shared
     - Inv, then Grant naming R
   * - Ownership grant, line Exclusive to Z
     - OwnerSnoop Z, then Grant naming R
   * - RdShared or RdIO, line Exclusive to Z
     - OwnerSnoop Z
   * - WrIO or AMO
     - OwnerSnoop Z when owned, then HomeWrite
   * - RdShared or RdIO missing in a tainted set
     - HomeWrite
   * - SF eviction of an owned line
     - OwnerSnoop of the owner, queued in the same dispatch as the eviction
       and ahead of any record of the line that takes the way
   * - RdShared hitting Shared from a nearby agent (fills enabled)
     - Fill
   * - Poisoned home read
     - Fetch
   * - Shared grant from memory
     - none

A line Exclusive to the requester (its VictimWB is in flight) counts as
Exclusive to Z with Z = R, so the OwnerSnoop names R and takes R's VictimWB
copy. A miss in a tainted set counts as a line Shared by other agents, so an
ownership grant sends Inv and then Grant and waits for the MirrorAck. A
RdShared or RdIO that misses there sends HomeWrite with the line it returned.
The owner that the lost entry named copies its InvWB to the mirror, and no
OwnerSnoop takes that copy. The HomeWrite takes it, as every record of a line
whose shadow entry names an owner does (see `Record stream`_), and then writes
the HomeData, which holds the same data. Without it the copy would age out
while the shadow entry still named that owner, and the next Fill, Fetch, Inv or
Grant record of the line would wait for it for good. In an SF eviction's
OwnerSnoop, ``SNP_XID`` is the eviction entry.

An ownership grant waits for the MirrorAck that retires the Inv or OwnerSnoop
before it, as for any other invalidation, except when the mirror is the only
copy to invalidate (line Unowned, or Shared by R alone). Then the grant is not
held for the MirrorAck (early grant). For Upgrade from the sole sharer, Inv,
Grant and UpgradeAck leave in the same dispatch, so turning mirroring on adds no
cycle. For RdOwn that reads memory, the Grant record is sent only when the home
holds good data, so a Fetch for the line comes before it, and OwnAck follows
the Grant record. With ``DCT_EN`` the OwnerSnoop and Grant records are sent
ahead of the InvFwd and the forward is not held. In every case the line stays
Busy until every record of the transaction is retired.

Only ownership grants wait for a MirrorAck. DataAck and IoRdData after an
OwnerSnoop leave as soon as the home has the data. The Grant record of an OwnAck
is sent once the grant's data is good, whether it came from memory, from a
recovery or from the old owner, so the OwnerSnoop or Inv always comes first.
The HomeWrite of a WrIO is sent when the merged line is complete, that of a
RdShared or RdIO once its DataAck or IoRdData has left, and the HomeData (two
beats, ``DAT_TGT`` the partner) follows the record. WrDone does not wait for
the MirrorAck.

Mirror fills
------------

When mirroring is active, ``CTRL.FILL_EN`` is set and a RdShared from an agent
in ``NEARBY_MASK`` finds the line Shared, the home adds R as a sharer and sends
a Fill record instead of reading memory. The mirror sends FillData (two beats,
``DAT_STATE`` S, ``DAT_XID`` the home tracker, ``DAT_TXN`` R's id) to R, and R
answers the home with CompAck. When the mirror read is poisoned the mirror sends
FillFail (``RSP_XID`` the tracker) to the home instead, logs
``MIRROR_FILL_FAIL``, and the home reads its own memory and sends DataAck. The
Fill record closed R's request at the home (see `Request checks`_), so this
DataAck closes nothing. The home logs nothing for a FillFail that a tracker is
waiting for, and logs a FillFail that names no tracker waiting on a Fill or
Fetch as ``RSP_UNEXPECTED``. A miss never uses a fill.

Poison recovery
---------------

When a home read of a mirrored line returns poison, the home sends a Fetch
record. The mirror reads its copy at home priority and returns RecoveryData
(``DAT_XID`` the tracker). The home takes it as the line, grants it, and
rewrites its own copy in memory. When the mirror copy is poisoned too, the
mirror answers FillFail and the home sends its poisoned data with
``DAT_POISON`` set and logs ``POISON_FORWARDED``.

The home reads its memory again for that answer, because it gave the poisoned
buffer line back when the read completed. A second poisoned read is forwarded,
and its poisoned beats are logged again. An abort while a Fetch is open does
the same. Fetch repairs the reads behind DataAck, OwnAck and IoRdData. The read
that fills the bytes around a WrIO's data is not repaired, so a poisoned
merge is written to memory, and sent as HomeData, with its poison.

Another read is not repaired. With direct transfer, an RdOwn whose owner answers
InvFwd with "victim already sent" is granted by the home from its own memory,
after its Grant record has already gone to the mirror with the InvFwd. A Fetch
would then wait at the mirror, under its third ordering rule, for a victim from
the requester, which does not hold the line yet. A poisoned read of that kind
is therefore sent with ``DAT_POISON`` set and logged as ``POISON_FORWARDED``.

Shadow directory errors
-----------------------

Every shadow entry is kept under SECDED. A single-bit error is corrected, the
row is written back corrected, and the read is logged as ``SF_CORRECTED``. An
uncorrectable error is logged as ``SF_UNCORRECTABLE``, which also raises
``IRQ.SF_UNCORRECTABLE``. Both events carry the set and the tag of the reported
entry in the address (the tag reads zero for an uncorrectable entry), node 0,
and in ``ID`` the way, with bit 4 set when more than one way of the row had an
error. One event is logged for each row read that finds errors.

An uncorrectable entry could have named any line of its set and any owner, so
the mirror treats the whole set as lost until the shadow directory is next
cleared (after Stop, or by reset). In a lost set:

* The bad entry reads as empty, and records are applied to the other entries
  as usual, so every record retires and the home never waits on the lost
  entry. An OwnerSnoop whose owner no entry names retires at once.
* A writeback copy that no entry takes is held, then logged as
  ``DAT_UNEXPECTED`` and dropped once 48 records have retired, as for any
  unmatched copy. The mirror copy of the lost line can therefore stay stale
  until the line is next written.
* A Fill or Fetch of any line of the set is answered with FillFail and logged
  as ``MIRROR_FILL_FAIL``, because the mirror copy may be stale. The home then
  acts as for a poisoned mirror copy (see `Mirror fills`_ and `Poison
  recovery`_).
* Handover does not wait for the victim of an owner that a lost entry named,
  and still waits for every good entry that names an owner (see below).

Each row also keeps one owned bit per way, set while that way's entry is valid
and names an owner, and these 16 bits are kept under SECDED of their own, with
the same Hamming code and overall parity as the entries. In the shadow RAM row
the entries' code words come first (way 0 lowest), followed by the 5 Hamming
check bits of the owned bits, the owned bits in way order and their parity bit
on top, 22 bits in all. The owned bits are rebuilt from the entries whenever
the row is written. An entry whose valid bit is clear is empty, whatever its
other fields hold, and its owned bit is rebuilt clear. When an entry is lost, its owned bit tells Handover whether
the lost way named an owner. A lost way whose owned bit is set is counted as
owned, so Handover goes without that owner's victim, and a lost way whose bit
is clear is not counted. For example, if agent 8 owns line C and an invalid way
of the same set is lost, Handover still waits for agent 8's VictimWB of C.

An error in the owned bits is handled as follows. The row is written back with
the owned bits rebuilt, and no event is logged for the owned bits themselves.

.. list-table::
   :header-rows: 1

   * - Faults in a row's owned bits
     - Result
   * - One
     - Corrected. Each lost way of the row counts as owned exactly when its
       corrected owned bit is set.
   * - Two
     - Detected. No lost way found by that read counts as owned, so Handover
       never retires ahead of a good owned entry. A row with no lost entry
       loses nothing. If a lost way of the row did name an owner, Handover
       never retires (see below).

Some faults are not covered:

* An uncorrectable entry whose owned bit is set, read together with two faults
  in its row's owned bits, is counted as not owned. Handover then waits for a
  victim that the mirror can no longer match to an entry, so it is never
  retired and the old home keeps answering Retry for its range until the pair
  is reset. The old home raises ``IRQ.MIRROR_TIMEOUT`` as for a partner that
  stopped answering, and the mirror logs only the ``SF_UNCORRECTABLE`` event of
  the entry.
* Three or more faults in a row's owned bits can be miscorrected or missed. A
  lost invalid way can then count as owned, and Handover can retire before the
  victim of a good owned entry is written, so the promoted slice can serve a
  stale line. A lost owned way can also count as not owned, with the outcome of
  the first case.
* The owned bits are corrected only when a record or victim check reads the
  row. Single faults that build up in a row that is not read meanwhile
  therefore act as the multiple faults above.

Turning mirroring off and abort
-------------------------------

Mirroring is turned on by setting ``CTRL.MIRROR_ON`` while no traffic runs, no
agent holds a line of the home's range, and after software has made the two
copies identical. Agents therefore hold only lines granted after the turn-on,
and every such line carries the mirrored mark that the agent rules use. ``STATUS.MIRROR_ACTIVE`` is
set in the next cycle and the first record carries ``SNP_SEQ`` 0. Clearing
``CTRL.MIRROR_ON`` starts a drain and sets ``STATUS.MIRROR_DRAINING``. The home
stops making new records and Fills at once, waits until no transaction decided
before the drain still has a record to send, and then sends Stop behind every
earlier record. Requests decided in the drain need no record, so they are
served while the partner holds its MirrorAcks and the window is full. When
Stop is retired the window is empty, every tracker has had its MirrorAck,
``MIRROR_ACTIVE`` and ``MIRROR_DRAINING`` clear and ``IRQ.MIRROR_OFF_DONE`` is
set. The mirror drops writeback copies that arrive
after Stop. If ``CTRL.MIRROR_ON`` is set again during a drain, mirroring turns
on again once the drain has ended.

A writeback copy waits at the mirror only for a record that the home queued
before the copy was sent. The home queues at most 16 records and sends at most
32 ahead of the mirror, so a complete copy (both beats in) that is still held after
48 records have retired since its last beat arrived can match no record. The mirror logs it as
``DAT_UNEXPECTED`` (node the sender, ID its opcode) and drops it, and HomeData
held that long is treated the same way. When Stop retires, every copy still
held is logged and dropped in the same way and the shadow directory is
cleared. From then until a record with ``SEQ`` 0 is taken,
and from reset until the first record, the mirror drops arriving copies without
logging them, because late copies of lines granted before the drain are
normal. When the record with ``SNP_SEQ`` 0 arrives between the two beats of
such a copy, the second beat is dropped as well. HomeData is never dropped
this way. Its HomeWrite may be the first record of the new period and still be
on its way, while no HomeData of the last period can be late, because Stop
retires only after every HomeWrite before it has taken its data. A copy flit out of beat
order for its sender is logged as ``DAT_UNEXPECTED`` and dropped.

Transactions that the home decides in a drain send no records, but an agent
still copies the writebacks of lines it holds marked, so their snoops send the
mirror copies that no record names, and few records retire to age them. Once the mirror has taken Stop and
fewer than two lines of its data pool are free, it may therefore log and drop
earlier any held copy that no record before Stop names, as Stop's retirement
would. A record names the copies of its own line, and an Inv or Grant also
names every copy of a line in its set. HomeData is never dropped this way, and
neither is a VictimWB whose check against the shadow directory is still due.

``IRQ.MIRROR_TIMEOUT`` is raised once when sent records are unretired and no
MirrorAck has arrived for ``MIRROR_TIMEOUT`` cycles. It is raised again only
after a MirrorAck, or after the window has been empty. If the partner does not
answer, software may write ``CTRL.MIRROR_ABORT``. The write takes effect while
the drain runs, or when the same write clears ``CTRL.MIRROR_ON``, and is ignored
otherwise. The home then treats every awaited MirrorAck as received, turns open
Fetches into home reads, clears the window and the records not yet sent, logs
``MIRROR_ABORT`` and ends the drain as above. Open Fills are ended as described
in `Fills at an abort`_. MirrorAcks that arrive after an abort, or at any time
while mirroring is off, are logged as ``RSP_UNEXPECTED`` and dropped, and so
are FillFails that no Fill waits for.

An abort also drops a Stop that has not left, and a partner that is still
running then keeps expecting the next ``SNP_SEQ`` of the old stream. It would
log and drop the first record of a new turn-on, whose ``SNP_SEQ`` is 0. The
partner must therefore be reset after an abort before mirroring is turned on
again, unless Stop had already left the home when the abort took effect.

Fills at an abort
-----------------

A Fill record closes R's request at the home, so R expects its answer from the
mirror. At an abort the home cannot tell whether a partner that has stopped
answering will still send FillData for a Fill record that has left, and R must
get exactly one answer. An open Fill is therefore ended by where its record is:

* A Fill record that had not left the home is dropped with the other unsent
  records. The home reads its own memory and sends DataAck at once, and that
  DataAck closes R's request, because the Fill never did.
* A Fill record that had left stays with the mirror. Its tracker waits for R's
  CompAck, for a FillFail naming it, or for the end of the fill wait,
  ``MIRROR_TIMEOUT`` cycles after the abort, whichever comes first. A CompAck
  ends the transaction as for any fill. A FillFail (taken without logging, as
  before the abort) or the end of the wait makes the home read its own memory
  and send DataAck. That DataAck closes nothing, and R's CompAck for it ends
  the transaction.

The line stays Busy until the transaction ends. The drain itself ends at the
abort as above. A ``MIRROR_ABORT`` write during the wait is ignored while
mirroring is off, and an abort after mirroring has turned on again starts the
wait again.
Software must make sure that a partner it aborts sends no FillData so late
that R's CompAck for it could reach the home after the wait has ended, for
example by resetting the partner well within ``MIRROR_TIMEOUT`` cycles of the
abort. Otherwise R can get two answers for one request, and the outcome is not
defined. A wait longer than ``PROGRESS_TIMEOUT`` logs ``TRK_TIMEOUT`` for the
tracker, as for any tracker that waits that long. For example, with
``MIRROR_TIMEOUT`` at 4,096 a partner that serves a sent Fill 300 cycles after
the abort gives R its FillData and the home sends nothing, while a partner
held in reset gives R the home's DataAck 4,096 cycles after the abort.

Failover
--------

Failover is started at the home whose memory is failing. The home sets
``STATUS.FAILOVER_DRAINING``, answers every new request for its range with
Retry, answers every request held in its retry list with Retry, and replays
nothing and sends no RetryGrant until the failover has ended. A resend that
arrives during the drain is answered Retry as well, and its reservation is
released. CleanEvicts and writebacks are taken as usual, and parked requests
and open transactions run to their end. Mirroring stays active during the
drain, so every decision still sends its records, and a poisoned home read uses
Fetch. The drain takes effect in the cycle in which ``FAILOVER_DRAINING`` is
set, a few cycles after the start, so a request or RetryGrant that the slice
handled before that cycle is served as usual.

The slice decides about a request when it takes it from its REQ input queue,
and during the drain that can be well after the request arrived. The requests
held in the retry list are answered first, one a cycle, and a new request of an
agent that still has held requests waits at the head of the queue until they
have been answered, because the list keeps every agent's requests in order.
A request that arrives during the drain is therefore answered Retry if the
slice takes it before the drain ends. A drain that ends as a refused start or
by an abort can leave requests in the queue, and they are served as after the
drain. Seen at the ports, a request that arrives during the drain and passes
the request checks is answered Retry, or it is not served (granted, forwarded
or filled) until ``FAILOVER_DRAINING`` has cleared. For example, with 40
requests held when the drain starts, a resend that arrives 10 cycles later
waits behind about 30 Retry answers, and if the partner's Handover makes the
slice yield within those cycles, the resend is served after the drain instead.

Once its trackers are idle, the home recalls every line it tracks. It walks the
SF set by set and moves every valid entry into the eviction buffer, which
back-invalidates the holders and writes the owner's data as for any SF
eviction (an owned mirrored line sends its OwnerSnoop record). A set is left
once it holds no valid entry. When the walk has ended and the eviction buffer
and the trackers are empty, the home queues the Handover record behind every
earlier record.

The mirror retires Handover once it has applied every earlier record, has
taken every VictimWB that a shadow entry still waits for (as for ordering rule
3) and its memory writes are done. When its own failover is not under way it
then accepts the Handover. It sends the MirrorAck that counts Handover, sets
``STATUS.PROMOTED`` and from then on is home for the old home's range as well
as its own:

* Its hash check accepts addresses whose slice hash names either slice.
* Lines of the old home's range are kept in its mirror region (``addr[52]``
  set), where the mirror copies already are, and its SF tracks them from empty.
* Writebacks and other DAT of those lines from agents are home data, no longer
  mirror copies.
* Its own mirroring is turned off by a drain, exactly as if software had cleared
  ``CTRL.MIRROR_ON`` (which then reads as zero), because its partner can no
  longer hold a copy.

Until the answer to its Handover arrives, the old home keeps its range and
answers it with Retry as during the drain. On the MirrorAck of Handover it sets
``STATUS.HANDED_OVER``, clears ``FAILOVER_DRAINING`` and ``MIRROR_ACTIVE`` and
``CTRL.MIRROR_ON``, raises ``IRQ.FAILOVER_DONE`` and lets its retry list run
again. Every agent that was answered Retry therefore gets its RetryGrant in
turn, and its resend, like every later request for the former range, is
answered with ERR_RESP ``WRONG_HOME`` naming the partner (see `Request
checks`_). The reservation of such a resend is released with the answer.
``HANDED_OVER`` and ``PROMOTED`` stay set until reset, and a slice with either
set ignores a write that sets ``CTRL.MIRROR_ON``, because the pair no longer has
two working memories. The old home keeps its mirror role until the promoted
slice's drain has retired Stop.

A failover start (a ``CTRL.FAILOVER_START`` write or the error threshold) is
ignored and logged as ``FAILOVER_REFUSED`` (``ID`` 0) unless
``STATUS.MIRROR_ACTIVE`` is set, ``MIRROR_DRAINING`` and ``FAILOVER_DRAINING``
are clear, and the slice has neither handed over nor been promoted. A second
failover, one started while mirroring is off or being turned off, and one
started in either slice of a pair that has already failed over are therefore
all refused. A failover started at both slices of a pair follows `Failover at
both slices`_. ``CTRL.MIRROR_ON`` cleared during the failover drain has no
effect while the drain runs. If the slice hands over, the handover turns
mirroring off anyway. If the drain ends as a refused start, the clear takes
effect then and starts the mirroring drain.

If the partner stops answering during the drain (``IRQ.MIRROR_TIMEOUT``),
software can write ``CTRL.MIRROR_ABORT``. The abort acts as for the mirroring
drain (awaited MirrorAcks count as received, open Fetches become home reads,
open Fills end as in `Fills at an abort`_, and ``MIRROR_ABORT`` is logged), and
it also ends the failover without a handover. ``FAILOVER_DRAINING``,
``MIRROR_ACTIVE`` and ``CTRL.MIRROR_ON`` clear, ``IRQ.MIRROR_OFF_DONE`` is
raised and ``FAILOVER_DONE`` is not, the SF walk stops, and the slice stays home
for its range with mirroring off. Its retry list runs again, so the retried
agents are granted and served here. Once the Handover record has been sent the
abort is ignored and the home keeps waiting for the answer, because the partner
may already be promoting and a record on its way cannot be called back.

A reset of either slice during the drain follows the rule for mirroring: the
drain is aborted at the old home first, and then either slice may be reset
(with the agents' copies of its lines, as for any reset). A reset clears
``HANDED_OVER`` and ``PROMOTED``, and a slice that comes out of reset is home
for its own range only. A slice that has handed over must therefore not be
reset while its partner is promoted, because it would then be home for its old
range again beside the partner.

Failover at both slices
-----------------------

Software that reacts to memory errors on both sides of a pair can start a
failover at both slices, at once or one after the other. Only one of them may
hand over, and we let the slice with the lower slice id win. A slice's own
failover is *under way* from the cycle in which its start is taken until it
ends by the handover, by a refusal or by an abort. When the partner's Handover
retires at the mirror, the mirror answers it by its own failover in that cycle:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Own failover of the mirror
     - Answer to the partner's Handover
   * - Not under way
     - Accept. Promote and count Handover in a MirrorAck, as in `Failover`_.
   * - Under way, own slice id lower than the partner's
     - Refuse. No promotion, one HandoverRefused instead of the MirrorAck.
   * - Under way, own slice id higher than the partner's
     - Yield. Hold Handover until the own failover has ended as a refused
       start, then accept.

A refusing mirror sends one HandoverRefused to the partner, in place of the
MirrorAck that would have counted Handover. Its ``RSP_CREDITS`` is the number of
records retired and not yet acknowledged, Handover included, so it empties the
home's window. The mirror keeps its shadow directory and takes the next
record of the stream, whose ``SNP_SEQ`` follows that of Handover.

The home whose Handover is refused keeps its range. It retires the credits,
clears ``FAILOVER_DRAINING``, logs ``FAILOVER_REFUSED`` with ``ID`` 1, raises
``IRQ.FAILOVER_REFUSED`` and lets its retry list run, so every agent that was
answered Retry gets its RetryGrant and is served here. Mirroring stays active
as it was before the start, with ``CTRL.MIRROR_ON`` set, and the next record
carries the ``SNP_SEQ`` after that of Handover. ``FAILOVER_DRAINING`` clears at
most 40 cycles after the HandoverRefused is taken from ``rsp_in``. The SF holds
no line at that point and fills again with the requests that follow.

A HandoverRefused is taken only while the home waits for the answer to a
Handover that has left, and only when its ``RSP_CREDITS`` equals the number of
records sent and not yet retired. Any other HandoverRefused is logged as
``RSP_UNEXPECTED`` and changes nothing.

A yielding mirror holds the partner's Handover without retiring it, and its home
ends its own failover as a refused start first:

* If its own Handover record has not been queued yet, the home ends the drain
  at once. The SF walk stops as at an abort, records already queued are sent as
  usual, ``FAILOVER_DRAINING`` clears, ``FAILOVER_REFUSED`` is logged with
  ``ID`` 2, ``IRQ.FAILOVER_REFUSED`` is raised and the retry list runs again.
  Mirroring stays active.
* If its own Handover record has been queued, it cannot be called back. The
  partner, whose failover is under way and whose slice id is lower, will refuse
  it, and the home ends its failover on that HandoverRefused as above (``ID``
  1).

Once the own failover has ended, the mirror accepts the partner's Handover and
is promoted, and the promotion turns its own mirroring off by a drain as for any
promoted slice. A start taken in the cycle in which the partner's Handover
retires counts as under way, so the mirror yields and the new drain ends at
once (``ID`` 2). The same holds for a start taken while the mirror still holds
that Handover. A start after the accept is ignored (``ID`` 0), because the
slice is promoted.

A failover started at both slices, at once or skewed by any time, therefore
completes for the lower slice id alone whenever both starts are taken before
either Handover has been accepted. Every range has exactly one home at every
moment, because a home whose Handover waits for its answer still holds its
range. In the table, slice L has the lower slice id and slice H the higher.

.. list-table:: Outcomes of a failover started at both slices
   :header-rows: 1
   :widths: 26 44 30

   * - Starts
     - Sequence
     - Outcome
   * - Same cycle, or skewed by a few cycles or a few hundred cycles, either
       slice first
     - Both drain. If H's Handover retires at L first, L refuses it and H
       serves its range again. If L's Handover retires at H first, H yields
       and ends its drain (or waits for the refusal of a Handover it has
       queued). L's Handover is then accepted.
     - L handed over, ``IRQ.FAILOVER_DONE``. H promoted, home of both
       ranges, ``FAILOVER_REFUSED`` (``ID`` 1 or 2) and
       ``IRQ.FAILOVER_REFUSED``.
   * - L first, skewed by a whole drain (L's Handover has left and is not yet
       retired at H when H's start is taken)
     - H's drain runs until L's Handover retires at H. H yields as in the
       first row and then accepts L's Handover.
     - As above
   * - H first, skewed by a whole drain (H's Handover has left and is not yet
       retired at L when L's start is taken)
     - L refuses H's Handover. H serves its range again while L drains, and
       then accepts L's Handover.
     - As above, ``ID`` 1 at H
   * - Crossing Handovers (both queued or in flight)
     - L refuses H's Handover. H holds L's Handover until that refusal has
       ended its own failover, then accepts it.
     - As above, ``ID`` 1 at H
   * - The second start comes after the first Handover was accepted
     - The first failover completes as a single one. The second slice is
       promoted and its start is ignored.
     - First slice handed over, second promoted and ``FAILOVER_REFUSED``
       (``ID`` 0)
   * - L's failover is aborted before its Handover left, after L refused H's
       Handover
     - Both drains end without a handover.
     - Each slice home for its own range. Mirroring off at L and on at H.

A refused failover leaves the slice able to start a failover again later,
under the usual start conditions. When the partner goes on to hand over, as in
the first four rows, the refused slice is promoted and a later start is
ignored. When the partner's failover was aborted instead, as in the last row, a
new start at H runs as a single failover and L accepts its Handover.

Build options
=============

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Built without
     - Removed
   * - ``MIRROR_EN``
     - Mirror role, record stream, mirror fills, poison recovery and failover.
       ``CTRL`` reads zero, mirrored bits are zero, records received are
       logged. Poisoned reads are always forwarded with poison.
   * - ``AMO_EN``
     - Atomics. AMO is answered ERR_RESP ``DISABLED``.
   * - ``DCT_EN``
     - InvFwd and DgdFwd. The home collects an owner's data and grants it.

Performance targets
===================

The targets are measured in the testbench with the harness fabric at its
nominal latency of F = 20 cycles one way and memory at a fixed 40 cycles. The
results are kept in the README, each with the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Measured
   * - AR within 6 cycles
     - Unloaded RdShared or RdIO miss. From the cycle in which ``req_in_valid``
       carries the request to the cycle in which ``m_axi_arvalid`` is first
       asserted for it, at most 6 cycles.
   * - First DAT beat within 3 cycles
     - Unloaded RdShared or RdIO miss. From the cycle of the handshake of the
       last R beat of the line to the cycle in which ``dat_out_valid`` first
       carries beat 0 of its grant, at most 3 cycles.
   * - 0.45 lines per cycle
     - 32 agents issuing random-address reads that all miss the SF, memory
       latency 40 cycles, mirroring on. Lines granted on ``dat_out`` per cycle
       over the measured window, at least 0.45.
   * - Mirror-on upgrade at most 2 cycles slower
     - Upgrade from the sole sharer, from ``req_in_valid`` to the UpgradeAck on
       ``rsp_out_valid``, with mirroring on, at most 2 cycles longer than with
       it off. Measured once the home has received its first MirrorAck after
       turn-on, because no grant leaves early before it.
   * - Poison recovery within 150 cycles
     - Read miss of a mirrored line whose home read has a poisoned beat. From
       the R handshake of the poisoned beat to ``dat_out_valid`` carrying beat
       1 of the correct data, at most 150 cycles, and the home copy is
       rewritten.
