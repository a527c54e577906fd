=======================
Manukau-HN interface
=======================

Manukau-HN is one home node slice of a 64-cluster coherent fabric. Sixteen
slices are interleaved on line address bits. A slice owns the lines whose
slice bits equal its ``slice_id`` strap, keeps a sparse directory of every
cached copy of them, serializes all requests to a line, and reaches memory
through one AXI4 master. Caching agents (the cluster L2 caches) and I/O agents
talk to it over four credited mesh channels. Configuration and error logs sit
behind an APB slave.

The protocol is our own MESI with forwarding from the owner. This document
gives everything seen at the ports: signals, flits, encodings, message flows,
the rules that agents must follow, the outcome wherever requests meet, errors,
reset and the bounds we guarantee. The register map is in the document
"Manukau-HN registers".

Everything runs on one clock ``clk`` (400 MHz) with one synchronous,
active-high reset ``rst``. There are no clock crossings.

Build status
============

The far-atomic engine, the RAS and configuration unit, cache stashing and
the coarse-vector overflow mode of release 1.2 are all part of the current
build, and every flow of this document is served.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 60

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_CA``
     - 64
     - 8 to 256
     - Caching agents, IDs ``0 .. NUM_CA-1``
   * - ``NUM_IO``
     - 16
     - 1 to 16
     - I/O agents, IDs ``NUM_CA .. NUM_CA+NUM_IO-1``
   * - ``NUM_PTRS``
     - 4
     - 1 to 8
     - Pointer slots per directory entry
   * - ``NUM_TRK``
     - 64
     - 16 to 128
     - Trackers, of which the top two are victim trackers
   * - ``NUM_SETS``
     - 4096
     - 64 to 4096, power of two
     - Directory sets
   * - ``NUM_WAYS``
     - 16
     - 4 to 16, power of two
     - Directory ways
   * - ``MAX_RD``
     - 48
     - 1 to ``NUM_TRK-2``
     - AXI reads outstanding
   * - ``AMO_LINES``
     - 32
     - fixed
     - Lines of the home buffer

We build and test four parameter sets.

.. list-table::
   :header-rows: 1

   * - Set
     - ``NUM_CA``
     - ``NUM_IO``
     - ``NUM_PTRS``
     - ``NUM_TRK``
     - ``NUM_SETS``
     - ``NUM_WAYS``
     - ``MAX_RD``
   * - default
     - 64
     - 16
     - 4
     - 64
     - 4096
     - 16
     - 48
   * - min
     - 8
     - 1
     - 1
     - 16
     - 64
     - 4
     - 14
   * - max
     - 256
     - 16
     - 8
     - 128
     - 4096
     - 16
     - 126
   * - layout
     - 64
     - 16
     - 4
     - 32
     - 512
     - 16
     - 30

Derived widths follow. ``clog2`` is the ceiling of the base-2 logarithm.

.. list-table::
   :header-rows: 1
   :widths: 18 42 10 10 10

   * - Name
     - Formula
     - default
     - min
     - max
   * - ``AGENT_W``
     - ``clog2(NUM_CA+NUM_IO)``
     - 7
     - 4
     - 9
   * - ``PTR_W``
     - ``clog2(NUM_CA)``
     - 6
     - 3
     - 8
   * - ``CNT_W``
     - ``clog2(NUM_CA+1)``
     - 7
     - 4
     - 9
   * - ``TRK_W``
     - ``clog2(NUM_TRK)``
     - 6
     - 4
     - 7
   * - ``TXN_W``
     - 8
     - 8
     - 8
     - 8
   * - ``LINE_W``
     - 48 - 6 = 42
     - 42
     - 42
     - 42
   * - ``SET_W``
     - ``clog2(NUM_SETS)``
     - 12
     - 6
     - 12
   * - ``TAG_W``
     - ``42 - 4 - SET_W``
     - 26
     - 32
     - 26
   * - ``WAY_W``
     - ``clog2(NUM_WAYS)``
     - 4
     - 2
     - 4

Ports
=====

Clock, reset and strap
----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz. Every port is sampled on its rising edge.
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high
   * - ``slice_id``
     - in
     - 4
     - Slice number, static while out of reset. The slice owns byte
       addresses whose bits [9:6] equal it.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high level, low in reset

Mesh channels
-------------

Each channel carries one flit per cycle. A flit is valid in a cycle in which
its ``_valid`` is high, and it is never stalled: flow control is by credits
alone. The credit signal of a channel runs against the flit and pulses high
for one cycle per credit.

.. list-table::
   :header-rows: 1
   :widths: 18 6 16 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_req_valid``
     - in
     - 1
     - Request flit valid
   * - ``s_req_flit``
     - in
     - ``REQ_FLIT_W``
     - Request flit, agent to home
   * - ``s_req_credit``
     - out
     - 1
     - Request credit returned by the home
   * - ``m_snp_valid``
     - out
     - 1
     - Snoop flit valid
   * - ``m_snp_flit``
     - out
     - ``SNP_FLIT_W``
     - Snoop flit, home to caching agent
   * - ``m_snp_credit``
     - in
     - 1
     - Snoop credit returned by the mesh
   * - ``s_rsp_valid``
     - in
     - 1
     - Response flit valid
   * - ``s_rsp_flit``
     - in
     - ``RSPI_FLIT_W``
     - Response flit, agent to home
   * - ``s_rsp_credit``
     - out
     - 1
     - Response credit returned by the home
   * - ``m_rsp_valid``
     - out
     - 1
     - Response flit valid
   * - ``m_rsp_flit``
     - out
     - ``RSPO_FLIT_W``
     - Response flit, home to agent
   * - ``m_rsp_credit``
     - in
     - 1
     - Response credit returned by the mesh
   * - ``s_dat_valid``
     - in
     - 1
     - Data flit valid
   * - ``s_dat_flit``
     - in
     - ``DATI_FLIT_W``
     - Data flit, agent to home
   * - ``s_dat_credit``
     - out
     - 1
     - Data credit returned by the home
   * - ``m_dat_valid``
     - out
     - 1
     - Data flit valid
   * - ``m_dat_flit``
     - out
     - ``DATO_FLIT_W``
     - Data flit, home to agent
   * - ``m_dat_credit``
     - in
     - 1
     - Data credit returned by the mesh

Credit protocol
^^^^^^^^^^^^^^^

The three input channels (request, response and data in) end in input
buffers of 8 flits each (``REQ_DEPTH``, ``RSP_DEPTH``, ``DAT_DEPTH``). The
sender keeps one credit counter per channel, which is zero after reset, adds
one for each credit pulse, and subtracts one for each flit sent. It may send a
flit only while the counter is above zero, and a credit received in cycle
*k* can be used from cycle *k+1*. The home returns a credit each time it
removes a flit from the buffer, at most one pulse per cycle and channel. The
first credits of each input channel are described under Reset.

The three output channels (snoop, response and data out) work the other way
round. The home counter is ``CRD_W`` = 5 bits wide, is zero after reset, and
counts the mesh's credit pulses. The home sends a flit only while it holds a
credit, so the mesh must return its initial credits after reset and may hold
at most 31 credits toward the home at any time.

The home never refuses a response or data flit, because those buffers drain
unconditionally. Only requests can be held back, by withholding request
credits or by a protocol retry. Agents must likewise always sink snoops,
responses and data.

The mesh keeps the order of flits sent on one channel from one source to one
destination. Nothing is assumed about order across channels or across sources.

AXI4 master
-----------

The memory port is an AXI4 master with 256-bit data and 48-bit addresses.
Signals that the slice does not drive (``AxLOCK``, ``AxCACHE``, ``AxPROT``,
``AxQOS``, ``AxREGION``, user signals) are tied at the integration level.

.. list-table::
   :header-rows: 1
   :widths: 20 6 12 62

   * - Signal
     - Dir
     - Width
     - Value or use
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - ``TRK_W``
     - Tracker index
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 48
     - Line aligned, ``{line, 6'b0}``
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - 1 (two beats)
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_wdata``
     - out
     - 256
     - Beat 0 carries bytes 0 to 31 of the line. A byte whose strobe is
       low is zero.
   * - ``m_axi_wstrb``
     - out
     - 32
     - All ones for a full-line write, the requester's byte mask for a
       partial write (a beat may have no strobe set)
   * - ``m_axi_wlast``
     - out
     - 1
     - High on beat 1
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_bid``
     - in
     - ``TRK_W``
     - Write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY, EXOKAY, SLVERR or DECERR
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_rid``
     - in
     - ``TRK_W``
     - Read data ID
   * - ``m_axi_rdata``
     - in
     - 256
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - OKAY, EXOKAY, SLVERR or DECERR
   * - ``m_axi_rlast``
     - in
     - 1
     - High on beat 1
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake

Rules at the AXI port:

- At most one transaction is outstanding per ID, because a tracker index is
  reused only after its last response (B, or the last R beat).
- At most ``MAX_RD`` reads are outstanding.
- W beats may be sent before, with or after their AW.
- The memory may return R beats of different IDs interleaved and in any order
  across IDs.
- The home may hold ``RREADY`` and ``BREADY`` low for a while (see Stalls).
- SLVERR and DECERR are errors. OKAY and EXOKAY are success.

APB slave
---------

The APB slave has a 12-bit address and 32-bit data. Every transfer has one
wait state: ``PREADY`` is high in the second cycle of the access phase, with
``PRDATA`` and ``PSLVERR``. A write takes effect at the end of the first cycle
of the access phase. ``PREADY`` is low in reset, and the first transfer may
have its setup phase in cycle 0 (see Reset).

.. list-table::
   :header-rows: 1
   :widths: 20 6 8 66

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``
     - in
     - 1
     - Select
   * - ``s_apb_penable``
     - in
     - 1
     - Access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - Write when high
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address, bits [1:0] ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, zero for a write or an unmapped address
   * - ``s_apb_pready``
     - out
     - 1
     - Ready
   * - ``s_apb_pslverr``
     - out
     - 1
     - High with ``PREADY`` for an access to an offset that the register map
       does not list. Such a write is ignored. A write to a read-only
       register or field completes without ``PSLVERR`` and changes nothing.

Encodings
=========

Request opcodes (``REQ_OP_W`` = 4)
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 18 50

   * - Code
     - Name
     - Sent by
     - Meaning
   * - 0
     - ReadShared
     - caching
     - Read a copy that may be shared
   * - 1
     - ReadUnique
     - caching
     - Read a writable copy, others invalidated
   * - 2
     - Upgrade
     - caching
     - Make the requester's S copy writable
   * - 3
     - WriteBack
     - caching
     - Write a dirty line back and drop it
   * - 4
     - Evict
     - caching
     - Notice that a clean copy (S or E) was dropped
   * - 5
     - ReadOnce
     - I/O
     - Read a snapshot that is not kept
   * - 6
     - WritePartial
     - I/O
     - Write bytes of a line under byte enables
   * - 7
     - AtomicAlu
     - both
     - Far atomic ALU operation
   * - 8
     - AtomicCas
     - both
     - Far compare-and-swap
   * - 9
     - WriteStash
     - I/O
     - Write bytes of a line under byte enables and offer the new line to
       the caching agent ``stash_tgt``

Codes 10 to 15 are not defined.

Snoop types (``SNP_OP_W`` = 3)
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - SnpInv
     - Invalidate, no data to the home
   * - 1
     - SnpInvData
     - Invalidate and send dirty data to the home
   * - 2
     - SnpFwdShared
     - Forward a copy to the requester, keep S
   * - 3
     - SnpFwdUnique
     - Forward the line with ownership to the requester, go to I
   * - 4
     - SnpFwdOnce
     - Forward a snapshot to the requester, keep the current state
   * - 5
     - SnpStash
     - Offer the line in M to the target of a WriteStash, which accepts or
       declines

Response opcodes
----------------

.. list-table::
   :header-rows: 1
   :widths: 14 10 22 54

   * - Channel
     - Code
     - Name
     - Meaning
   * - agent to home (``RSPI_OP_W`` = 1)
     - 0
     - SnpResp
     - Snoop response without data, or the answer to SnpStash
   * - agent to home
     - 1
     - CompAck
     - Requester has its data or Comp
   * - home to agent (``RSPO_OP_W`` = 3)
     - 0
     - Comp
     - Request complete
   * - home to agent
     - 1
     - DBIDResp
     - Send write data or operand to ``htxn``
   * - home to agent
     - 2
     - CompDBIDResp
     - WriteBack accepted, send its data to ``htxn``
   * - home to agent
     - 3
     - RetryAck
     - Request refused, wait for a CreditGrant
   * - home to agent
     - 4
     - CreditGrant
     - Resend one retried request of class ``qos``

Data opcodes, agent to home (``DATI_OP_W`` = 1)
-----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - WriteData
     - WriteBack, WritePartial or WriteStash data, or an atomic operand
   * - 1
     - SnpRespData
     - Snoop response with dirty data

The home-to-agent data channel carries only CompData, so its flit has no
opcode field.

Line states, status, QoS and atomics
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Code
     - Meaning
   * - state (``LST_W`` = 2)
     - 0, 1, 2, 3
     - I, S, E, M
   * - status (``STS_W`` = 2)
     - 0
     - ``STS_OK``
   * - status
     - 1
     - ``STS_DATA_ERR``, memory returned an error, the data is not valid
   * - status
     - 2
     - ``STS_REQ_ERR``, request refused as malformed, nothing was done
   * - status
     - 3
     - not used
   * - qos (1 bit)
     - 0, 1
     - low class, high class
   * - granted (1 bit)
     - 1
     - The request uses a CreditGrant
   * - fwd (1 bit)
     - 1
     - The snooped agent sent CompData to the requester
   * - evicting (1 bit)
     - 1
     - The snooped agent had a WriteBack of the line outstanding
   * - beat (1 bit)
     - 0, 1
     - Bytes 0 to 31, bytes 32 to 63 of the line

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Code
     - Meaning
   * - amo_op (``AMO_OP_W`` = 4)
     - 0
     - SWAP
   * - amo_op
     - 1
     - ADD
   * - amo_op
     - 2
     - AND
   * - amo_op
     - 3
     - OR
   * - amo_op
     - 4
     - XOR
   * - amo_op
     - 5
     - MIN (signed)
   * - amo_op
     - 6
     - MAX (signed)
   * - amo_op
     - 7
     - MINU
   * - amo_op
     - 8
     - MAXU
   * - amo_size (``AMO_SIZE_W`` = 2)
     - 0, 1, 2
     - 32, 64, 128 bits. Code 3 is not defined.

Flit layouts
============

Bit offsets are given as formulas, with ``A`` = ``AGENT_W`` and ``T`` =
``TRK_W``, and as bit ranges at the default sizes (``A`` = 7, ``T`` = 6).
Fields are packed from bit 0 upward in the order listed. In every flit that
the home sends, a field that has no meaning in that message is zero.

Request flit, agent to home
---------------------------

``REQ_FLIT_W`` = 68 + 2A (82 at the default).

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 14 46

   * - Field
     - LSB
     - Width
     - default
     - Use
   * - opcode
     - 0
     - 4
     - [3:0]
     - Request opcode
   * - src
     - 4
     - A
     - [10:4]
     - Requesting agent
   * - txn
     - 4 + A
     - 8
     - [18:11]
     - Requester's transaction ID, echoed in every reply
   * - addr
     - 12 + A
     - 48
     - [66:19]
     - Byte address. Line requests use bits [47:6] and ignore [5:0].
   * - qos
     - 60 + A
     - 1
     - [67]
     - QoS class
   * - granted
     - 61 + A
     - 1
     - [68]
     - Resent under a CreditGrant
   * - amo_op
     - 62 + A
     - 4
     - [72:69]
     - AtomicAlu operation, ignored otherwise
   * - amo_size
     - 66 + A
     - 2
     - [74:73]
     - Atomic operand size, ignored otherwise
   * - stash_tgt
     - 68 + A
     - A
     - [81:75]
     - WriteStash: the caching agent offered the line. Zero in every other
       request, where the home ignores it.

Snoop flit, home to caching agent
---------------------------------

``SNP_FLIT_W`` = 53 + 2A + T (73 at the default).

.. list-table::
   :header-rows: 1
   :widths: 16 18 10 14 42

   * - Field
     - LSB
     - Width
     - default
     - Use
   * - opcode
     - 0
     - 3
     - [2:0]
     - Snoop type
   * - tgt
     - 3
     - A
     - [9:3]
     - Snooped caching agent
   * - htxn
     - 3 + A
     - T
     - [15:10]
     - Tracker, returned in the snoop response
   * - line
     - 3 + A + T
     - 42
     - [57:16]
     - Line address (byte address [47:6])
   * - fwd_id
     - 45 + A + T
     - A
     - [64:58]
     - Requester to forward to (forward snoops, else zero)
   * - fwd_txn
     - 45 + 2A + T
     - 8
     - [72:65]
     - Requester's txn (forward snoops, else zero)

Response flit, agent to home
----------------------------

``RSPI_FLIT_W`` = 13 + A + T (26 at the default).

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 14 46

   * - Field
     - LSB
     - Width
     - default
     - Use
   * - opcode
     - 0
     - 1
     - [0]
     - SnpResp or CompAck
   * - src
     - 1
     - A
     - [7:1]
     - Sending agent
   * - htxn
     - 1 + A
     - T
     - [13:8]
     - Tracker from the snoop, or from the CompData or Comp acknowledged
   * - state
     - 1 + A + T
     - 2
     - [15:14]
     - SnpResp: the agent's final state. SnpResp to SnpStash: M accepts,
       I declines. CompAck: zero.
   * - fwd
     - 3 + A + T
     - 1
     - [16]
     - SnpResp: CompData was sent to the requester. Zero in the answer to
       SnpStash.
   * - evicting
     - 4 + A + T
     - 1
     - [17]
     - SnpResp: a WriteBack of the line was outstanding. Zero in the answer
       to SnpStash.
   * - txn
     - 5 + A + T
     - 8
     - [25:18]
     - SnpResp accepting a SnpStash: the target's own txn for the transfer,
       returned in the CompData. Zero in every other response, where the
       home ignores it.

Response flit, home to agent
----------------------------

``RSPO_FLIT_W`` = 16 + A + T (29 at the default).

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 14 46

   * - Field
     - LSB
     - Width
     - default
     - Use
   * - opcode
     - 0
     - 3
     - [2:0]
     - Response opcode
   * - tgt
     - 3
     - A
     - [9:3]
     - Destination agent
   * - txn
     - 3 + A
     - 8
     - [17:10]
     - Requester's txn (no meaning in CreditGrant)
   * - htxn
     - 11 + A
     - T
     - [23:18]
     - Tracker. Meaningful in DBIDResp, CompDBIDResp and in the Comp that
       grants an Upgrade. Zero in responses sent by admission (RetryAck,
       CreditGrant, request errors) and in every other Comp, all of which
       are in state I (Evict, WriteBack, WritePartial, the writer's Comp of
       a WriteStash).
   * - state
     - 11 + A + T
     - 2
     - [25:24]
     - Granted state: E in the Comp that grants an Upgrade, I otherwise
       (including a request error for an Upgrade)
   * - status
     - 13 + A + T
     - 2
     - [27:26]
     - Status of a Comp, DBIDResp or CompDBIDResp. No meaning in RetryAck
       and CreditGrant.
   * - qos
     - 15 + A + T
     - 1
     - [28]
     - Class of the retried request in RetryAck, class of the grant in
       CreditGrant, zero in Comp, DBIDResp and CompDBIDResp

Data flit, agent to home
------------------------

``DATI_FLIT_W`` = 294 + A + T (307 at the default).

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 14 46

   * - Field
     - LSB
     - Width
     - default
     - Use
   * - opcode
     - 0
     - 1
     - [0]
     - WriteData or SnpRespData
   * - src
     - 1
     - A
     - [7:1]
     - Sending agent
   * - htxn
     - 1 + A
     - T
     - [13:8]
     - Tracker from the DBIDResp, CompDBIDResp or snoop
   * - beat
     - 1 + A + T
     - 1
     - [14]
     - Half of the line
   * - state
     - 2 + A + T
     - 2
     - [16:15]
     - SnpRespData: final state. WriteData: zero.
   * - fwd
     - 4 + A + T
     - 1
     - [17]
     - SnpRespData: CompData was sent to the requester
   * - evicting
     - 5 + A + T
     - 1
     - [18]
     - SnpRespData: a WriteBack of the line was outstanding
   * - be
     - 6 + A + T
     - 32
     - [50:19]
     - Byte enables, bit *i* for byte *i* of the beat
   * - data
     - 38 + A + T
     - 256
     - [306:51]
     - Data, byte *i* in bits [8i+7:8i]

Data flit, home to agent (CompData)
-----------------------------------

``DATO_FLIT_W`` = 301 + A + T (314 at the default). An owner that forwards
data to a requester sends the same flit over the mesh.

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 14 46

   * - Field
     - LSB
     - Width
     - default
     - Use
   * - tgt
     - 0
     - A
     - [6:0]
     - Requester, or the target of a stash
   * - txn
     - A
     - 8
     - [14:7]
     - Requester's txn, or the txn of the target's accept
   * - htxn
     - 8 + A
     - T
     - [20:15]
     - Tracker, to be returned in the CompAck
   * - beat
     - 8 + A + T
     - 1
     - [21]
     - Half of the line
   * - state
     - 9 + A + T
     - 2
     - [23:22]
     - Granted state, M for a stash, I for an atomic. No meaning with ``STS_DATA_ERR``
       for line data.
   * - status
     - 11 + A + T
     - 2
     - [25:24]
     - Status
   * - be
     - 13 + A + T
     - 32
     - [57:26]
     - All ones for line data, also with ``STS_DATA_ERR``. The result bytes
       for an atomic.
   * - data
     - 45 + A + T
     - 256
     - [313:58]
     - Data. No meaning with ``STS_DATA_ERR`` or outside ``be``.

Messages
========

Every message that answers a request carries the requester's ``txn``. The
home transaction ID (``htxn``) is the index of the tracker that serves the
request. It travels in snoops, DBIDResp, CompDBIDResp and CompData, and
comes back in snoop responses, write data and CompAck. The CompData of a
stash is the exception to the first rule: it carries the ``txn`` that the
target chose in its accept.

A tracker can take a new request before the CompData of its last ReadOnce
has reached the port, so that CompData can leave after a message of the
tracker's next transaction with the same ``htxn``. Agents match replies
by ``txn``, never by ``htxn``.

A line is sent as two data flits, beat 0 and then beat 1. The two beats of one
message need not be in consecutive cycles.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Message
     - Channel
     - Content
   * - ReadShared, ReadUnique, Upgrade, WriteBack, Evict, ReadOnce
     - request
     - opcode, src, txn, addr, qos, granted
   * - WritePartial
     - request
     - as above. The bytes written are given by the data's byte enables.
   * - WriteStash
     - request
     - as WritePartial, with stash_tgt
   * - AtomicAlu, AtomicCas
     - request
     - as above with amo_op (AtomicAlu) and amo_size
   * - SnpInv, SnpInvData, SnpStash
     - snoop
     - tgt, htxn, line
   * - SnpFwdShared, SnpFwdUnique, SnpFwdOnce
     - snoop
     - tgt, htxn, line, fwd_id, fwd_txn
   * - SnpResp
     - response in
     - src, htxn, state, fwd, evicting, and txn when it accepts a SnpStash
   * - CompAck
     - response in
     - src, htxn
   * - Comp
     - response out
     - tgt, txn, htxn (Upgrade), state, status
   * - DBIDResp, CompDBIDResp
     - response out
     - tgt, txn, htxn, status ``STS_OK``
   * - RetryAck
     - response out
     - tgt, txn, qos
   * - CreditGrant
     - response out
     - tgt, qos
   * - WriteData
     - data in
     - src, htxn, beat, be, data. Two beats for WriteBack, WritePartial and
       WriteStash, one for an atomic operand.
   * - SnpRespData
     - data in
     - src, htxn, beat, state, fwd, evicting, be (all ones), data. Two beats.
   * - CompData
     - data out, or owner to requester
     - tgt, txn, htxn, beat, state, status, be, data. Two beats for line
       data (a stash included), one for an atomic result.

Flows
=====

In the flows below R is the requester, O the owner listed in the entry, L the
pointer list, H the home and t the tracker that serves the request. Memory
means one AXI read (AR, two R beats) or write (AW, two W beats, B) of the line.

Serialization
-------------

Admission takes one request per cycle in arrival order. A request that needs
a tracker gets one (or a RetryAck, see Retry and QoS) and is looked up in the
directory once it is the oldest tracker on its line. Trackers on one line form
a chain in arrival order, and each one holds the line from its accepted
lookup until it completes.
While a line is held no other request looks it up and no snoop is sent for it
by another tracker, so every snoop, and every reply not yet queued, belongs
to the one transaction in progress.

A tracker writes the final directory entry at its lookup. The Evict, the
only request without a tracker, acts on the entry as it stands, including on a
held line. A transaction completes, and its successor may look up, when:

- ReadShared, ReadUnique, Upgrade: the CompAck has arrived, every snoop has
  been answered and any second directory pass is done.
- ReadOnce: the CompData has left, or the owner's forwarding SnpResp has
  arrived.
- WriteBack, WritePartial, an atomic fill: the memory write has been taken by
  the memory port in order (the memory port guarantees that a later read of
  the line sees it), or no write is needed and the reply has left. An atomic
  fill also waits until every snoop of its lookup has been answered, whether
  or not its read fails.
- WriteStash: after an accept, the target's CompAck has arrived and the
  confirm pass is done. After a decline or a read error, the free pass is
  done and the memory write has been taken in order. A WriteStash served as
  a WritePartial completes as one.

A reply has left once its tracker has queued it for the output, so under
backpressure it can reach the port after messages of the line's next
transaction.

Directory outcomes
------------------

Requests are served as in the tables below. "Memory" reads the line. "+R"
adds R to the list. When every slot is full the add overflows instead, to
counted S or to coarse S as ``OVERFLOW_MODE`` selects, with count
``NUM_PTRS+1`` (see Overflow modes). Coarse S is served wherever counted S
is, with a smaller snoop set. Its "set groups" are the caching agents below
``NUM_CA`` whose group bit is set in the entry (see Directory entry).

A request that a legal agent cannot send from the state that the entry shows
(a ReadShared or ReadUnique from the listed owner, for example) is served
from memory with the entry unchanged. Counted and coarse S list no agent, so
this never applies to them, whatever the group bits say.

ReadShared (caching agent in I):

.. list-table::
   :header-rows: 1
   :widths: 16 26 20 20 18

   * - Entry
     - Snoops
     - Data to R
     - New entry
     - R sends
   * - none
     - none
     - memory, CompData E
     - owner R (allocates a way)
     - CompAck
   * - pointer S, L
     - none
     - memory, CompData S
     - L+R
     - CompAck
   * - counted S, c
     - none
     - memory, CompData S
     - counted, c+1
     - CompAck
   * - coarse S, c
     - none
     - memory, CompData S
     - coarse, c+1, R's group bit set
     - CompAck
   * - owner O
     - SnpFwdShared to O
     - O forwards CompData S
     - {O}+R, which is pointer S {O, R} unless ``NUM_PTRS`` is 1
     - CompAck
   * - home owned
     - none
     - recall, CompData E
     - owner R
     - CompAck

ReadUnique (caching agent in I) and Upgrade (caching agent in S):

.. list-table::
   :header-rows: 1
   :widths: 22 24 24 14 16

   * - Entry
     - Snoops
     - Reply to R
     - New entry
     - R sends
   * - none
     - none
     - memory, CompData E
     - owner R (allocates a way)
     - CompAck
   * - pointer S, Upgrade with R in L
     - SnpInv to L without R
     - Comp E, no data
     - owner R
     - CompAck
   * - pointer S, ReadUnique, or Upgrade with R not in L
     - SnpInv to L without R
     - memory, CompData E
     - owner R
     - CompAck
   * - counted S
     - SnpInv to every caching agent but R
     - memory, CompData E
     - owner R
     - CompAck
   * - coarse S
     - SnpInv to the set groups but R
     - memory, CompData E
     - owner R
     - CompAck
   * - owner O
     - SnpFwdUnique to O
     - O forwards CompData E, or M if dirty
     - owner R
     - CompAck
   * - home owned
     - none
     - recall, CompData M
     - owner R
     - CompAck

Apart from the error reply of a failed atomic fill (see Far atomics), data or
Comp that follows an invalidation is sent only once every SnpInv has been
answered, and memory data only once both beats are in.

WriteBack (caching agent in M) and Evict (caching agent in S or E):

.. list-table::
   :header-rows: 1
   :widths: 18 22 32 28

   * - Request
     - Entry
     - Reply to R
     - New entry
   * - WriteBack
     - owner R
     - CompDBIDResp, R sends two WriteData beats, memory write of the line
     - none (freed)
   * - WriteBack
     - anything else
     - Comp. No data is taken (the WriteBack is stale).
     - unchanged
   * - Evict
     - pointer S with R in L
     - Comp
     - L without R, freed when empty
   * - Evict
     - counted S
     - Comp
     - c-1, freed at zero
   * - Evict
     - coarse S
     - Comp
     - c-1 with the group bits unchanged, freed at zero
   * - Evict
     - owner R
     - Comp
     - none (freed)
   * - Evict
     - none, other owner, R not listed, home owned, stash offered, line
       under replacement
     - Comp
     - unchanged

ReadOnce and WritePartial (I/O agent):

.. list-table::
   :header-rows: 1
   :widths: 18 16 24 24 18

   * - Request
     - Entry
     - Snoops
     - Reply and memory
     - New entry
   * - ReadOnce
     - none, pointer S, counted S, coarse S
     - none
     - memory, CompData I
     - unchanged
   * - ReadOnce
     - owner O
     - SnpFwdOnce to O
     - O forwards CompData I
     - unchanged
   * - ReadOnce
     - home owned
     - none
     - copy of the home buffer line, CompData I
     - unchanged
   * - WritePartial
     - none
     - none
     - partial memory write, Comp
     - unchanged
   * - WritePartial
     - pointer S
     - SnpInv to L
     - partial memory write, Comp
     - none (freed)
   * - WritePartial
     - counted S
     - SnpInv to every caching agent
     - partial memory write, Comp
     - none (freed)
   * - WritePartial
     - coarse S
     - SnpInv to the set groups
     - partial memory write, Comp
     - none (freed)
   * - WritePartial
     - owner O
     - SnpInvData to O
     - merged full-line write if O sent data, partial write if not, Comp
     - none (freed)
   * - WritePartial
     - home owned
     - none
     - merge into the home buffer line, Comp
     - unchanged

A partial memory write sends the line with ``WSTRB`` equal to the byte enables
that R sent. The Comp of a WritePartial is sent once the memory port has taken
the write in order. A later error on its B is logged (see Errors) and is not
reported to R. ReadOnce and WritePartial need no CompAck.

Atomics are served as in Far atomics, and WriteStash as in Cache stashing
below.

Overflow modes
--------------

A pointer S entry with every slot full overflows on its next add, to one of
two kinds that ``OVERFLOW_MODE`` of the ``FEATURE_CTRL`` register selects
(see "Manukau-HN registers"). With the bit at 0, its reset value, the entry
becomes counted S. With the bit at 1 it becomes coarse S. Both kinds hold
the number of holders, which starts at ``NUM_PTRS+1``. Coarse S also holds a
group vector with one bit per group of ``GROUP_SIZE`` agent IDs, and agent
*a* belongs to group *a* >> ``GROUP_SHIFT``. The overflow sets the bits of
the groups of the listed agents and of R. At one pointer an owned entry
overflows as well, on a ReadShared that its owner forwards, and the bits of
the groups of O and R are set.

Neither kind lists agents. An add raises the count by one, up to
``NUM_CA``, and in coarse S sets the group bit of the agent added, whether
that bit was set already or not. A remove (an Evict, the was-evicting
fix-up, or the removal after a read error) lowers the count by one and
leaves the group bits as they are, and the entry frees when the count
reaches zero. Every invalidation rewrites the entry as owned, home owned or
stash offered, or frees it, as it does for counted S. An Upgrade on a coarse
entry is served as a ReadUnique, with memory data, even when the requester's
group bit is set.

An invalidation of a coarse entry sends SnpInv to every caching agent in a
set group and leaves out exactly the agent that the broadcast of the same
request to a counted entry leaves out:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invalidation of a coarse entry
     - Left out of the set groups
   * - ReadUnique or Upgrade from R
     - R
   * - WritePartial
     - nobody
   * - WriteStash lookup
     - nobody, T included
   * - Atomic fill, from either kind of agent
     - nobody, the requester included
   * - Victim, from a replacing miss or the flush walk
     - nobody, the agent whose miss made the victim included

Only agents below ``NUM_CA`` are snooped, so when ``NUM_CA`` is not a power
of two the last group in use has fewer agents than ``GROUP_SIZE``. The
snoops of one coarse or broadcast job leave in ascending agent ID. Those of
a pointer-list job leave in any order.
An agent in a set group that holds nothing answers SnpResp with state I, as
for any SnpInv. An agent whose group bit is clear holds no copy and gets no
snoop.

Group bits are cleared only when an invalidation or a free rewrites the
entry, so they cover every group that held the line since it last
overflowed, and not only the groups of its present holders. At the default
size an invalidation of a coarse entry with *k* set groups therefore sends
at most 4 *k* snoops instead of 63, and waits for as many answers. An entry
whose sharers keep changing can drift toward the broadcast set, but its
snoop set never exceeds that of a broadcast.

Software may write ``OVERFLOW_MODE`` at any time, in the middle of traffic
included, and the write is safe. It converts no entry. An entry keeps its
kind until an invalidation rewrites it or it frees, so counted and coarse
entries can be present together, and each op acts on the kind of the entry
that it finds. Transactions in flight are not disturbed.

The home decides the kind when it applies the add, which the ports do not
show, and an add can wait in its line's chain for any time. At the ports a
write of the bit therefore acts as follows. The register holds the new value
from the APB access cycle in which ``PREADY`` is high.

- Every request flit presented at the request input in a later cycle sees
  the new mode if its add overflows an entry.
- An overflowing add whose request had any answer at the ports (its forward
  snoop, its AXI AR, its CompData or Comp) before the write's setup cycle
  (the first cycle of ``PSEL``) saw the old mode.
- For every other overflowing add the kind is free.

When writes of ``FEATURE_CTRL`` follow one another closely, each write is
judged alone by these rules. Relative to an overflowing add, a write whose
``PREADY`` cycle comes before the add's request flit has taken effect, one
whose setup cycle comes after the request's first answer has not, and any
other write may or may not have. The add may see the value left by the
last write that has taken effect (the reset value if there is none) or the
value of any write that may or may not have.

An entry that an add of free kind overflowed may be counted or coarse. Its
next invalidation may send either snoop set, the broadcast of counted S or
the set groups of coarse S (the groups of the agents listed at the overflow
and of every agent added since), and tests must accept both. The freedom
ends when that invalidation rewrites the entry or the entry frees.

Message sequences
-----------------

Read served from memory (ReadShared, ReadUnique or Upgrade on a miss)::

    R -> H   ReadShared (txn)
    H -> mem AR (ID t), two R beats
    H -> R   CompData beat 0, beat 1 (txn, htxn t, state E)
    R -> H   CompAck (htxn t)

Forwarding from the owner (ReadShared on a line owned by O)::

    R -> H   ReadShared (txn)
    H -> O   SnpFwdShared (htxn t, fwd_id R, fwd_txn txn)
    O -> R   CompData beat 0, beat 1 (txn, htxn t, state S)   over the mesh
    O -> H   SnpResp (state S, fwd 1)             if O was in E
             or SnpRespData beat 0, 1 (S, fwd 1)  if O was in M
    R -> H   CompAck (htxn t)
    H -> mem write of O's dirty data              if SnpRespData came

The home never sees the forwarded data. The CompAck and the snoop answer can
arrive in either order. SnpFwdUnique and SnpFwdOnce run the same way. After
SnpFwdUnique the owner goes to I, forwards state E or M, and never sends data
to the home. After SnpFwdOnce it keeps its state, forwards state I, and R
(an I/O agent) sends no CompAck.

Owner did not forward (the "I, not forwarded" fallback). The owner answers
``SnpResp`` with state I and fwd 0, which it may do only when its copy was
clean (its Evict had completed, or was outstanding and it chose not to
forward). Memory is then valid::

    H -> O   SnpFwdShared / SnpFwdUnique / SnpFwdOnce
    O -> H   SnpResp (state I, fwd 0)
    H -> mem AR, two R beats
    H -> R   CompData (state S, E or I as for the request)
    R -> H   CompAck (not for ReadOnce)

The entry keeps the value written at lookup. For ReadShared it lists O, which
is harmless because O's Evict removes it (rule 7).

Was-evicting fix-up. The owner had a WriteBack of the line outstanding when
SnpFwdShared arrived. It forwards from its write-back buffer, goes to I, and
sends its dirty data with the evicting flag::

    H -> O   SnpFwdShared
    O -> R   CompData (state S)
    O -> H   SnpRespData beat 0, 1 (state I, fwd 1, evicting 1)
    R -> H   CompAck
    H        memory write of the data, and one directory pass that removes O
             (pointer S {O, R} becomes {R})
    ...      O's WriteBack then looks up, finds that O is not the owner,
             and gets Comp with no data taken

Memory read error. Any R beat with SLVERR or DECERR makes the read fail::

    H -> R   CompData beat 0, 1 (status STS_DATA_ERR, state I, data zero)
    R -> H   CompAck (not for ReadOnce)
    H        for ReadShared, ReadUnique and Upgrade: one directory pass that
             removes R from the entry

R drops any copy of the line that it held before the request, including the
S copy of an Upgrade (rule 6), so after the removal pass the entry is still a
superset of the holders.

Recall from the home buffer. A ReadShared, ReadUnique or Upgrade that finds
the line home owned takes the line's lock. Atomics already queued on the line
finish first, later atomics wait behind the recall. Then the line leaves the
home buffer::

    H        ReadShared: memory write of the line, then CompData E
             ReadUnique, Upgrade: CompData M, no memory write
    H        entry becomes owner R, the home buffer line is released
    R -> H   CompAck

Victim (replacement of a directory entry). A miss that allocates a way may
displace a valid entry for line X. The displaced entry moves to a victim
tracker at once, and the new line takes the way. The victim tracker holds X
as if it were a request::

    pointer S:   SnpInv to every listed agent
    counted S:   SnpInv to every caching agent
    coarse S:    SnpInv to the set groups
    owner O:     SnpInvData to O, memory write if O sends data
    home owned:  the home buffer line is written to memory and released

Requests to X that arrive meanwhile wait until the victim finishes and then
find no entry.

Far atomics
===========

Atomics run at the home on a buffer of ``AMO_LINES`` = 32 lines that the
home holds in M. Both kinds of agent may send them.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Request
     - Sizes
     - Result written to memory
   * - AtomicAlu SWAP
     - 32, 64
     - operand
   * - AtomicAlu ADD
     - 32, 64
     - old + operand, modulo 2^size
   * - AtomicAlu AND, OR, XOR
     - 32, 64
     - bitwise old op operand
   * - AtomicAlu MIN, MAX
     - 32, 64
     - smaller or larger of old and operand, two's complement
   * - AtomicAlu MINU, MAXU
     - 32, 64
     - smaller or larger of old and operand, unsigned
   * - AtomicCas
     - 32, 64, 128
     - swap value if old equals the compare value, else old (unchanged)

Values are little-endian, as in the RISC-V A extension. The address must be
naturally aligned (a multiple of 4, 8 or 16 bytes). Every atomic returns the
old value.

Sequence for an atomic whose line is already in the home buffer::

    R -> H   AtomicAlu or AtomicCas (txn, addr, amo_op, amo_size)
    H -> R   DBIDResp (htxn t)
    R -> H   WriteData, one beat (htxn t): the operand
    H -> R   CompData, one beat (state I, status OK): the old value

R sends no CompAck and keeps no copy. The operand beat has ``beat`` =
addr[5]. The operand (the ALU operand, or the CAS swap value) is placed at
byte offset addr[4:0] of the beat. The CAS compare value is placed at byte
offset addr[4:0] XOR *n*, where *n* is the operand size in bytes, that is in
the other half of the naturally aligned block of 2 *n* bytes. ``be`` is set on
exactly these bytes. The home takes the operand by position and does not check
``be``. The result beat has ``beat`` = addr[5], the old value at byte offset
addr[4:0], ``be`` set on those *n* bytes, and zero in every other byte.

Each tracker has an operand row of 256 bits apart from its line. The operand
beat goes into that row, and the tracker's requester-byte mask stays empty,
so fill data writes the whole line.

An atomic on a line that is not in the home buffer first brings it there,
then executes as above:

.. list-table::
   :header-rows: 1
   :widths: 18 34 26 22

   * - Entry
     - Snoops
     - Fill from
     - New entry
   * - none
     - none
     - memory
     - home owned (allocates a way)
   * - pointer S
     - SnpInv to L
     - memory
     - home owned
   * - counted S
     - SnpInv to every caching agent
     - memory
     - home owned
   * - coarse S
     - SnpInv to the set groups
     - memory
     - home owned
   * - owner O
     - SnpInvData to O
     - O's data if sent, else memory
     - home owned
   * - home owned
     - none
     - (resident)
     - unchanged

When all 32 home buffer lines are in use, the least recently used line that
has no atomic queued is written back to memory and its entry cleared before
the fill. A fill read error gives CompData with ``STS_DATA_ERR``, the atomic is
not performed, and the home-owned entry is cleared.

Atomics on one resident line execute in arrival order, one per cycle at
most. A line in the home buffer leaves it only by recall, by replacement in the
home buffer, by directory victimization (written to memory) or by flush.

Every atomic receives DBIDResp as soon as it has a tracker, whatever the entry
holds, and its result or error reply comes only after its operand beat has
arrived. The error reply of a failed fill need not wait for the snoop
answers of its lookup. The error reply of a failed fill is one CompData beat on ``beat`` =
addr[5] with status ``STS_DATA_ERR``, state I, ``be`` on the *n* bytes at
addr[4:0] and zero data.

Invariant 3 holds for resident-line atomics in this form. An atomic that
arrives on a resident line whose trackers, if any, end in an atomic joins the
line's queue behind them and does not look the line up. The queue holds the
line as a tracker would: an atomic issues only when every other tracker of
the line waits behind it, one per cycle, and queued atomics never enter the
directory. When the line starts to leave the home buffer, by a victim or by
a recall, the atomics still queued look the line up in order, as any other
request would.

Replacement works through the victim path. The engine sends the least
recently used resident line that has no atomic queued to the directory, which
clears its entry and hands it to a free victim tracker. The victim tracker
writes the line to memory and releases the home buffer line, and requests to
that line wait for it as for any victim. When the entry is held by a
transaction or no victim tracker is free, the replacement is tried again
after a few cycles. A line refused because its entry is held is passed over
until another replacement has been taken or every other candidate has been
refused as well (tested by ``top_amo_replace_pass``). A replacement refused
because no victim
tracker is free waits for one in the same oldest-first order as the lookups
(see Stalls).

Fills take home buffer lines in the order in which they become ready, both
when a line is free and when they wait for one. A fill is ready once the home
holds its data and every snoop answer of its lookup, and its ready cycle is
the latest of these events at the home's ports:

- the last snoop answer of its lookup (SnpResp, or the SnpRespData flit with
  ``beat`` = 1), in the cycle in which it reaches the home;
- the last R beat of its memory read, or of the fallback read when the owner
  sent no data.

An R beat counts in the first cycle, from its handshake on, that is later
than the cycle of the previous R beat and in which no data flit reaches the
home, not counting the WriteData of an atomic. Data flits take the data
buffer first and R beats wait in order behind them, so an R beat counts in
its handshake cycle unless data flits have held up the R beats. Fills that
become ready in the same cycle take lines in increasing order of their
``htxn``. A fill whose read fails takes no line.

The ports do not show which line a fill takes. When lines free one at a time
and each only after the result of the fill that took the previous one, the
results leave in the order above.

Cache stashing
==============

An I/O agent W that writes a line can name a caching agent T, the target,
that should receive the new line in its own cache. W sends WriteStash with
``stash_tgt`` = T. The home invalidates every cached copy, T's included,
builds the whole new line in the tracker's buffer line and offers it to T
with SnpStash. T accepts and receives the line in M, and memory is not
written. T may also decline, and the line then goes to memory as a full-line
write. W's Comp does not wait for T's answer, because the tracker holds the
line until the stash ends and every later request of the line therefore sees
W's data.

Stashing is enabled by ``STASH_EN`` of the ``FEATURE_CTRL`` register (see
"Manukau-HN registers"), which is set at reset. While it is clear, a
WriteStash that passes the request checks (see Errors) is served exactly as
a WritePartial. Admission samples the bit when it takes the request.

Accepted stash on a line with no entry::

    W -> H   WriteStash (txn, addr, stash_tgt T)
    H -> W   DBIDResp (htxn t)
    W -> H   WriteData beat 0, beat 1 (htxn t, any be)
    H -> mem AR (ID t), two R beats          only if some byte is not enabled
    H -> W   Comp (txn, status STS_OK)
    H -> T   SnpStash (htxn t)
    T -> H   SnpResp (state M, txn u)
    H -> T   CompData beat 0, beat 1 (txn u, htxn t, state M, status STS_OK)
    H        confirm pass, the entry becomes owner T
    T -> H   CompAck (htxn t)

The confirm pass follows the accept and may finish before or after the
CompAck arrives.

Declined stash, from the answer on::

    T -> H   SnpResp (state I, txn 0)
    H        free pass, the entry is freed
    H -> mem write of the full line (WSTRB all ones)

The Comp to W and the SnpStash to T are both sent once the full line is in
the buffer and every invalidation has been answered, and neither waits for
the other. DBIDResp is sent as soon as the WriteStash has a tracker, as for
WritePartial. The full line is built from W's bytes over the owner's data when
the owner answered with SnpRespData, and over memory data otherwise. The
memory read is issued only once both WriteData beats are in and every
invalidation has been answered without data. A WriteStash whose byte
enables are all ones reads nothing.

Lookup of a WriteStash (W an I/O agent, T the target):

.. list-table::
   :header-rows: 1
   :widths: 18 26 30 26

   * - Entry
     - Snoops
     - Line built from
     - Entry written at lookup
   * - none
     - none
     - W's bytes over memory
     - stash offered to T (allocates a way)
   * - pointer S, T not in L
     - SnpInv to L
     - W's bytes over memory
     - stash offered to T
   * - pointer S, T in L
     - SnpInv to L, T included
     - W's bytes over memory
     - stash offered to T
   * - counted S
     - SnpInv to every caching agent, T included
     - W's bytes over memory
     - stash offered to T
   * - coarse S
     - SnpInv to the set groups, T included when T's group bit is set
     - W's bytes over memory
     - stash offered to T
   * - owner O, clean (SnpResp)
     - SnpInvData to O
     - W's bytes over memory
     - stash offered to T
   * - owner O, dirty (SnpRespData)
     - SnpInvData to O
     - W's bytes over O's data, no memory read
     - stash offered to T
   * - owner T
     - SnpInvData to T
     - W's bytes over T's data if T sent it, else over memory
     - stash offered to T
   * - home owned
     - none
     - merge into the home buffer line, Comp, no offer
     - unchanged

A home-owned line is served exactly as a WritePartial on it, because the
line is in use by atomics at the home. A miss allocates a way as a read miss
does, with the same victim and the same delays (see Stalls). The directory
issues no memory access for a WriteStash lookup. Every read and write of a
stash comes from its tracker.

End of the stash:

.. list-table::
   :header-rows: 1
   :widths: 18 16 22 18 26

   * - Case
     - Directory pass
     - Memory
     - To T
     - Transaction ends when
   * - T accepts (SnpResp, state M)
     - confirm, owner T
     - none
     - CompData, state M
     - T's CompAck has arrived and the confirm pass is done
   * - T declines (SnpResp, state I)
     - free, no entry
     - full-line write
     - nothing more
     - the free pass is done and the memory port has taken the write in
       order
   * - The merge read fails
     - free, no entry
     - partial write of W's bytes, ``WSTRB`` equal to W's byte enables
     - no SnpStash
     - the free pass is done and the memory port has taken the write in
       order

After a read error W gets Comp with ``STS_OK`` once the memory port has taken
its partial write, and the read error is logged as every read error is (see
Errors). The partial write is correct because the line had no dirty owner,
so memory held the other bytes.

Stash-offered entry
-------------------

The lookup writes the entry in state stash offered (code 5), with T in slot 0
as the owner to be, in the same layout as an owned entry (see Directory
entry). The confirm pass turns it into owner T, and the free pass frees it. No
request looks the entry up while it is in this state, because the stash
holds its line and its way until one of the two passes has replaced it.
Victim choice and the flush walk therefore never take it. An Evict that finds
the entry stash offered, from T or from any other agent, gets Comp and
changes nothing. A confirm or free pass that finds the entry invalid, which
happens only after an uncorrectable ECC error, writes nothing (see Errors).

Offer and answer
----------------

SnpStash carries ``tgt`` = T, ``htxn`` = t and ``line``, with ``fwd_id`` and
``fwd_txn`` zero. T answers with SnpResp, ``fwd`` 0 and ``evicting`` 0. State
M with a ``txn`` of T's own accepts, and state I with ``txn`` zero declines.
The agent rules for T are rules 17 and 18 under Agent obligations. After an
accept the CompData carries T's ``txn``, the tracker as ``htxn``, state M,
status ``STS_OK`` and ``be`` all ones, and T's CompAck returns that ``htxn``.
A declined stash sends nothing more to T.

Agent obligations
=================

The home relies on these rules. An agent model must follow every one of them.

1. An agent has at most one request outstanding per line. A request that got
   RetryAck stays outstanding until its resent copy completes. An accepted
   stash counts as an outstanding request of its target (rule 18).
2. An agent's ``txn`` values are unique among its outstanding requests,
   accepted stashes included.
3. Caching agents send only ReadShared (from I), ReadUnique (from I),
   Upgrade (from S), WriteBack (from M), Evict (from S or E) and atomics. I/O
   agents send only ReadOnce, WritePartial, WriteStash and atomics, and keep
   no copy. The ``stash_tgt`` of a WriteStash is a caching agent.
4. A caching agent never drops an S or E line silently (it sends Evict) and
   never drops an M line without WriteBack. A line in E may become M without
   telling the home.
5. After ReadShared, ReadUnique or Upgrade, the requester sends CompAck once
   it has both CompData beats, or the Comp, quoting their ``htxn``. This
   holds for CompData forwarded by an owner too.
6. A requester that receives CompData with ``STS_DATA_ERR`` installs nothing,
   drops any copy of the line it already held (the S copy of an Upgrade), and
   still sends CompAck.
7. An agent with an Evict outstanding keeps its clean copy, may forward it,
   and sends its snoop answer for that line only after the Evict's Comp has
   arrived. If the Comp arrived before the snoop, it answers state I, fwd 0.
   From the moment it sends the Evict it no longer reads or writes the copy,
   which it keeps only to answer a snoop. The home may grant the line to
   another agent, E included, before that Comp arrives.
8. An agent with a WriteBack outstanding answers every snoop of the line from
   its write-back buffer with final state I and the evicting flag set (table
   below). The exception is SnpStash, which it declines with the evicting
   flag clear (rule 17). It keeps the buffer until the WriteBack's reply. On
   CompDBIDResp it sends the data, on Comp it discards the buffer.
9. An Upgrade may be answered with CompData. The agent installs the data and
   the granted state. An agent with an Upgrade outstanding answers snoops as
   an agent in S.
10. A caching agent completes the Evict or WriteBack of its own copy (has the
    Comp or has sent the data) before it sends an atomic to that line, and
    holds no copy while the atomic is outstanding.
11. Write data and operands are sent only after DBIDResp or CompDBIDResp, to
    the ``htxn`` given there. WriteBack sends two beats with ``be`` all ones.
    WritePartial and WriteStash send two beats, beat 0 first, with any
    ``be`` (all ones is a full write). An atomic sends one operand beat.
12. The beats of one message are sent beat 0 first.
13. An agent answers a snoop as the table below says. It may answer "I, fwd
    0" to a forward snoop only when its copy is clean. For SnpFwdUnique it
    never sends data to the home.
14. An owner that forwards sends CompData to ``fwd_id`` with ``txn`` =
    ``fwd_txn``, ``htxn`` of the snoop, the state the table gives, status
    ``STS_OK`` and ``be`` all ones.
15. After RetryAck the agent resends the request only after a CreditGrant of
    the same class, with ``granted`` set and the same ``qos``. Each
    CreditGrant is used by exactly one resent request. An agent with several
    retried requests of a class resends them in the order they were retried.
    Evicts are never retried and never carry ``granted``. An agent has at
    most 31 retried requests of one class waiting for a grant. A resent
    request that gets RetryAck again (during a flush) is waiting for a
    grant once more and is resent after a later CreditGrant in the same way.
16. Agents and the mesh always sink snoops, responses and data, and return
    credits for them.
17. A caching agent answers every SnpStash with SnpResp, ``fwd`` 0 and
    ``evicting`` 0. It accepts with state M and a ``txn`` of its own, or
    declines with state I and ``txn`` zero. It declines when, as it answers,
    it has a request of the line outstanding (an Evict until its Comp, a
    WriteBack until its Comp or its data, any other request until it
    completes). It also declines whenever it cannot place the line without
    sending a request of its own, because a snoop answer must never wait for
    the request channel. Rule 7 holds for SnpStash as for every snoop, so
    with an Evict outstanding the answer follows the Evict's Comp.
18. After accepting, the target takes both CompData beats, installs the line
    in M and sends CompAck with their ``htxn``. From its accept until that
    CompAck the stash counts as its outstanding request of the line, so it
    sends no request of the line in between.

Snoop answers of a caching agent (the requester gets nothing when no CompData
is listed):

.. list-table::
   :header-rows: 1
   :widths: 18 22 18 28 14

   * - Snoop
     - Agent holds
     - CompData to requester
     - Answer to home
     - Final state
   * - SnpInv
     - S, E, I
     - none
     - SnpResp
     - I
   * - SnpInvData
     - M
     - none
     - SnpRespData, dirty line
     - I
   * - SnpInvData
     - S, E, I
     - none
     - SnpResp
     - I
   * - SnpFwdShared
     - M
     - state S
     - SnpRespData (S, fwd 1), dirty line
     - S
   * - SnpFwdShared
     - E
     - state S
     - SnpResp (S, fwd 1)
     - S
   * - SnpFwdUnique
     - M
     - state M
     - SnpResp (I, fwd 1)
     - I
   * - SnpFwdUnique
     - E
     - state E
     - SnpResp (I, fwd 1)
     - I
   * - SnpFwdOnce
     - M or E
     - state I
     - SnpResp (M or E, fwd 1)
     - unchanged
   * - any forward
     - I (Evict completed, or outstanding and not forwarding)
     - none
     - SnpResp (I, fwd 0)
     - I
   * - any forward
     - E, Evict outstanding, forwarding
     - as for E
     - SnpResp (I, fwd 1)
     - I
   * - SnpInv
     - write-back buffer
     - none
     - SnpResp (I, evicting 1)
     - I
   * - SnpInvData
     - write-back buffer
     - none
     - SnpRespData (I, evicting 1), dirty line
     - I
   * - SnpFwdShared
     - write-back buffer
     - state S
     - SnpRespData (I, fwd 1, evicting 1), dirty line
     - I
   * - SnpFwdUnique
     - write-back buffer
     - state M
     - SnpResp (I, fwd 1, evicting 1)
     - I
   * - SnpFwdOnce
     - write-back buffer
     - state I
     - SnpResp (I, fwd 1, evicting 1)
     - I
   * - SnpStash
     - I, nothing of the line outstanding, room for the line
     - none
     - SnpResp (M, txn) to accept, or SnpResp (I) to decline
     - M once CompData is in, or I
   * - SnpStash
     - I, a request of the line outstanding, or no room without a request
     - none
     - SnpResp (I)
     - I
   * - SnpStash
     - write-back buffer
     - none
     - SnpResp (I, evicting 0)
     - I

SnpRespData always carries both beats with ``be`` all ones. The home counts
a SnpRespData as answered when its beat 1 arrives.

Where requests meet
===================

The outcomes below follow from serialization and the rules above. Where the
order is free, any order is correct and tests must accept each of them.

Two agents on one line
  Requests that take a tracker are served in the order they leave the request
  input buffer. A request looks up the entry that the previous transaction on
  the line left. For example, A's ReadUnique on a line with no entry allocates
  owner A, and B's ReadShared that follows finds owner A and is forwarded by A.

Evict passing a waiting request
  An Evict takes no tracker and never waits behind the line lock, so it acts
  on the entry as soon as it reaches the directory. A request that is waiting
  in the line's chain (for example behind a tracker that still waits for
  CompAck) looks up after the Evict, even if it left the input buffer first.
  A ReadShared sent just before the owner's Evict is therefore either
  forwarded by the owner or, when it waited in the chain, served from memory
  with grant E. Both are correct, and the order is free.

Same set, different lines
  Two transactions that update lines of one set in consecutive cycles, and an
  allocation racing a removal on one line, both take effect. No sharer is
  lost, duplicated or counted twice.

Evict crossing a snoop
  The evicting agent answers the snoop only after its Evict's Comp. The Evict
  acts on the entry that the snooping tracker wrote at lookup, so an Evict
  never removes or decrements anything that a later lookup wrote. A
  ReadShared whose owner evicts ends with pointer S {R}. A ReadUnique whose
  owner or sharer evicts ends with owner R, and the Evict changes nothing.
  Whether the owner forwards or answers "I, fwd 0" is its choice.

WriteBack crossing a snoop
  The snooped owner answers from its write-back buffer (rule 8). After
  SnpFwdShared the home writes the data to memory, removes the old owner in a
  fix-up pass, and answers the WriteBack with Comp. After SnpFwdUnique the
  data went to R in M and the WriteBack gets Comp. After SnpFwdOnce the entry
  still names the old owner, so the WriteBack gets CompDBIDResp and its data
  is written to memory. After SnpInvData (victim, WritePartial, atomic) the
  data came with the snoop answer and the WriteBack gets Comp. SnpInv is
  answered with I and evicting, and the WriteBack gets Comp.

Upgrade that lost its copy
  An Upgrade from an agent that was invalidated while its Upgrade waited is
  served as a ReadUnique: memory data, or forwarding by the new owner. The
  agent gets CompData, E or M.

WritePartial against an owner
  With a clean owner (E, or Evict crossing) the answer carries no data and
  the write goes to memory with the requester's strobes only. With a dirty
  owner the home merges: bytes enabled by the requester come from the
  requester, all others from the owner, and the full line is written. The
  WriteData beats and the SnpRespData beats may arrive in any order and
  interleaved, and the result is the same.

WriteStash against its target
  The home resolves every meeting of a stash with its target's own traffic
  on the line as follows.

  - A stale Evict from T. T's Evict of an old S or E copy that reaches the
    directory before the lookup acts on the old entry as usual. One that
    arrives after it finds the entry stash offered, gets Comp and changes
    nothing. T answers any SnpInv of the lookup and the SnpStash only after
    that Comp (rule 7), so the Evict is always applied before the confirm
    pass, and no stale Evict of T can meet the entry as owner T.
  - T's WriteBack outstanding at the lookup. SnpInvData finds T evicting,
    and its dirty data is merged under W's bytes. T declines the SnpStash
    (rule 17), the free pass frees the entry and the full line is written.
    T's WriteBack then finds that T is not the owner and gets Comp with no
    data taken.
  - T's own request before its answer. A request of T that is ahead of the
    stash in the line's chain completes first, and the stash then looks the
    line up as usual. One that waits behind the stash, or is still on its
    way, makes T decline, and it is served normally after the stash.
  - T's requests after an accept. T sends none until its CompAck (rule 18).
    A request of the line sent after the CompAck waits behind the stash and
    finds owner T.
  - Evicts of other agents that cross the invalidation find the entry stash
    offered, or no entry after a decline, and change nothing.

Atomic against a recall
  Atomics queued on a resident line before a ReadShared, ReadUnique or
  Upgrade execute first, in order. The recall then moves the line to R.
  Atomics that arrive after the recall wait behind it and find owner R, so
  they recall the line with SnpInvData and fill the home buffer again. A
  ReadOnce, WritePartial or WriteStash behind queued atomics likewise waits
  for them, and atomics behind it see its data.

Atomic against a victim
  A victim created on a line whose atomic has a tracker but has not yet
  looked up (for example a broadcast entry) is placed ahead of that atomic.
  The atomic then misses and fills from memory after the victim's write-back.
  The same holds for a victim of a home-owned entry, including a home buffer
  replacement: atomics already issued finish first, the line is written back,
  and queued atomics that had not issued look the line up after the victim.

Misses on a held set
  See Stalls. Requests that wait for a way of one set get its ways in the
  order in which they first waited. Requests that wait behind no other
  request of their line, and that each find every way of their set held, or
  another request already waiting there, at their first lookup, therefore get
  the ways in the order in which the home accepted them (the request flit
  that was not retried), and each miss reads memory in that order, except a
  WriteStash. A WriteStash miss takes its way in that order but reads memory
  only once its data beats and every invalidation answer are in, so its read
  can follow the reads of misses accepted after it. A WriteStash whose byte
  enables are all ones never reads. Requests of the set that take no way are
  served around them in any order.

Reads and writes of one line at the memory port
  An AR for a line is not issued while an AW for it waits for its B. An AW is
  not issued while an AR for the line waits for its last beat or another AW
  waits for its B. Two reads of one line may be outstanding together. The
  memory model therefore never sees a write outstanding together with another
  access to its line.

Retries and grants
  A tracker that frees while retries pend is reserved for a CreditGrant. A
  new request can never take it, and the resent request is accepted unless
  it reaches admission while a flush runs (see Retry and QoS).

QoS classes
  See Retry and QoS. Between classes the high class wins, limited by
  ``QOS_LOW_WEIGHT``. Within a class, agents are granted round robin.

Snoop channel
  Pointer-list jobs and the broadcast group, which holds the broadcast and
  coarse jobs, alternate when both wait. The jobs of the broadcast group
  take turns round robin. Owner snoops and SnpStash offers count as
  pointer-list jobs.

Overflow mode write crossing an overflow
  See Overflow modes. An overflow decided near a write of
  ``OVERFLOW_MODE`` may take either kind, and tests must accept the snoop
  set of either kind for that entry where that section allows it.

Free orders
  The order of the CompAck and the snoop answers of one transaction, the
  order of a stash's Comp to the writer and its SnpStash to the target, the
  order of answers from different agents, the order between an Evict's Comp
  and a snoop at the evicting agent, the order of replies to different agents
  and transactions, and the interleaving of beats of different messages on
  any data channel.

The five corner cases of the requirements come out as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - A fifth sharer arrives while a broadcast invalidation is in flight
     - The invalidating ReadUnique or Upgrade already wrote owner R and
       holds the line. The fifth ReadShared waits, then finds owner R and is
       forwarded. Evicts of the old sharers that cross the broadcast find
       owner R and change nothing. A coarse invalidation behaves the same.
   * - A clean evict crosses a snoop to the same line
     - See Evict crossing a snoop.
   * - A broadcast entry is victimized while an AMO waits on it
     - The victim sends SnpInv to every caching agent (to the set groups
       for a coarse entry) ahead of the atomic, then the atomic misses,
       allocates and fills from memory.
   * - An AMO to a line held dirty by another agent
     - SnpInvData to the owner, which sends its dirty line. The home fills
       with it, takes the line in M, executes, and returns the old value
       from the owner's data.
   * - A partial I/O write merged with a dirty owner's data
     - See WritePartial against an owner.

Retry and QoS
=============

``NUM_TRK-2`` trackers serve requests, and the top two serve victims. Each
request carries a class in ``qos`` (1 high, 0 low). Evicts take no tracker
and are never retried.

- A new request (``granted`` 0) is accepted only while no retry of either
  class is pending. A high-class one then needs at least one request tracker
  that is free and not reserved for a grant, and a low-class one more than
  ``HIGH_RESERVE`` of them. Otherwise it gets RetryAck with its ``txn`` and
  ``qos``, and the home counts one pending retry for the agent and class.
- While retries are pending, the home reserves a free request tracker and
  sends one CreditGrant for it. It grants the high class, unless no high
  retry is pending or at least ``QOS_LOW_WEIGHT`` high grants have been given
  since the last low grant, in which case it grants the low class. A low
  grant, like a new low request, needs more than ``HIGH_RESERVE`` free
  trackers. With ``QOS_LOW_WEIGHT`` = 0 a pending low retry always wins.
  ``HIGH_RESERVE`` must be below ``NUM_TRK-2``. At ``NUM_TRK-2``, once a
  low-class retry pends, the home takes no new request but Evicts, and after
  at most ``QOS_LOW_WEIGHT`` more high grants it grants none.
- Within a class, the agent granted is the next agent after the last one
  granted in that class, in ID order, that has a pending retry. After reset
  no high grant is counted, and the search of each class starts at agent 0.
- A request with ``granted`` 1 is accepted and uses the reserved tracker.
- While a flush runs (see "Manukau-HN registers", section Flush), every
  request except Evict gets RetryAck and no CreditGrant is sent. A request
  with ``granted`` 1 then gives its reservation back, and the home counts a
  pending retry for it as for a new request, so it is granted again after
  the flush.

``QOS_LOW_WEIGHT`` and ``HIGH_RESERVE`` are fields of the QOS register in
the document "Manukau-HN registers".

Errors
======

Admission checks every request in this order and reports the first failure.
The checks come first, so a malformed request gets its Comp with
``STS_REQ_ERR`` even while retries pend or a flush runs.
A failing request gets Comp with ``STS_REQ_ERR`` and its ``txn``, and nothing
else happens: no tracker, no directory change, no data taken. A granted
request that fails releases its reserved tracker.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Check
     - Code
     - Failing request
   * - Opcode not allowed
     - 1
     - Opcode 10 to 15, an opcode that the sender's kind may not send
       (rule 3) other than WriteStash, or a source at or above
       ``NUM_CA+NUM_IO``
   * - Stash source or target
     - 3
     - WriteStash from a caching agent, or with ``stash_tgt`` at or above
       ``NUM_CA``
   * - Address outside the slice
     - 0
     - addr[9:6] differs from ``slice_id``
   * - Atomic not supported
     - 2
     - AtomicAlu with amo_op above 8 or amo_size other than 32 or 64 bits,
       AtomicCas with amo_size 3, or an address that is not a multiple of
       the operand size

The agent treats such a Comp as the end of the request and sends no CompAck
or data. Each failure is logged (code, source, address) and counted. The
stash checks apply whether stashing is enabled or not.

Other errors:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Effect
   * - SLVERR or DECERR on a read for ReadShared, ReadUnique, Upgrade or
       ReadOnce (first read or fallback)
     - CompData with ``STS_DATA_ERR``. For the first three, one pass removes
       R from the entry. Logged as a read error.
   * - SLVERR or DECERR on an atomic fill
     - CompData with ``STS_DATA_ERR``, the atomic is not performed, the
       home-owned entry is cleared. Logged as a read error.
   * - SLVERR or DECERR on the merge read of a WriteStash
     - No SnpStash is sent. W's bytes are written to memory with ``WSTRB``
       equal to its byte enables, a free pass removes the stash-offered
       entry, and W gets Comp with ``STS_OK`` once the memory port has taken
       the write. Logged as a read error.
   * - SLVERR or DECERR on any write (WriteBack, WritePartial, WriteStash,
       dirty data after a snoop, victim, home buffer write-back)
     - Logged as a write error against the line. No agent is told. The
       memory contents of the line are then not defined.
   * - Correctable directory ECC error
     - The entry is corrected for the op, counted and logged. The flows are
       unaffected.
   * - Uncorrectable directory ECC error
     - The entry is treated as invalid, counted and logged as fatal. The
       coherence of that line is lost: agents may still hold copies (M
       included) that the directory no longer knows about, a later request
       can be granted E beside them, and dirty data can be lost. A stash
       whose stash-offered entry is lost this way still ends as in the
       table of Cache stashing, and its confirm or free pass writes
       nothing.

Each op reads a whole directory row. For every op that finds errors the home
reports one event: the lowest-numbered way with an uncorrectable error if
there is one, else the lowest-numbered way with a correctable error. The same
op rewrites every way that it found in error, corrected or, if uncorrectable,
as an invalid entry, so one error is reported once. Ops on the same set that
follow within the forwarding window do not report it again. The registers,
counts, syndromes and interrupt bits are given in the document "Manukau-HN
registers".

Reset
=====

The slice has one clock domain and one reset. A reset clears every control
register: trackers, chains, queues, credit counters, pending retries, the
snoop engine, the memory port and the APB registers, which take their reset
values. A scrub or flush in progress stops and is not resumed, and scrub
starts again from set 0 once it is enabled. RAM contents are not reset. A reset in mid-traffic drops every
transaction without a message, so the whole fabric (agents, mesh, memory) is
reset together with the slice.

While ``rst`` is high the slice accepts no transfer on any port. Every valid
and credit output, ``RREADY``, ``BREADY``, ``PREADY``, ``PSLVERR`` and ``irq``
are low, and every input is ignored. An APB transfer that reset interrupts is
lost.

Cycle 0 is the first cycle with ``rst`` low.

- The init sweep issues one directory row per cycle, rows 0 to
  ``NUM_SETS-1`` in cycles 0 to ``NUM_SETS-1``. Each row is written with every
  way invalid under a valid check code and the replacement bits zero.
- The response and data input channels return their 8 credits in cycles 1
  to 8, one per cycle, so their first flits can arrive in cycle 2.
- The request channel returns its 8 credits only after the sweep, one per
  cycle, the first in a cycle from ``NUM_SETS`` to ``NUM_SETS+8``. The first
  request after it is accepted and served normally.
- The output channels send nothing until the mesh has returned credits.
- The APB slave accepts a transfer whose setup phase is cycle 0.
- The AXI master issues nothing before the first request.

Stalls
======

The home may delay traffic only in these ways:

- It withholds request credits while its request buffer is full. Admission
  stops taking requests while the sweep runs, while the directory takes
  tracker ops ahead of new requests, and while an Evict at its head waits for
  completion space. While a flush runs it also takes no request in the cycle
  after it passed an Evict to the directory, so Evicts leave at least every
  other directory cycle to the flush.
- It answers a request that needs a tracker with RetryAck (see Retry and QoS),
  and every request except Evict while a flush runs, granted ones included.
- It issues an Evict to the directory only after reserving one of the
  ``ECOMP_DEPTH`` = 8 places of the Evict completion queue. The place is
  released when the Comp leaves on the response channel, so Evict completions
  are never lost under response backpressure, and Evicts wait at admission
  instead.
- A tracker's lookup is delayed when it needs a victim tracker and none is
  free, when every way of its set is held by other transactions, when an
  older delayed lookup waits for a way of its set, or when its line is being
  victimized. A freed victim tracker is reserved for the tracker, or the
  home buffer replacement, that has waited longest for one, until its retry
  takes it.
- A lookup that would take a way (a hit, or a miss that allocates) and is
  delayed for want of a way or of a victim tracker waits in the queue of its
  set, in the order of its first such delay. Only the oldest lookup in a
  set's queue may take a way of that set, and any other lookup that would
  take one waits behind it in the same queue. A lookup that takes no way (a
  ReadOnce, WriteBack or WritePartial that misses) is never delayed by a
  queue. A WriteStash that misses allocates a way and waits as a read miss
  does. A way is held from the lookup that takes it until that transaction
  completes. A request whose lookup waits, in its line's chain or in a set
  queue, holds no way. The entry of a way whose transaction has completed
  can therefore be replaced while a hit on it waits in the queue, and that
  request then misses (see Victim).
- It holds ``RREADY`` low in cycles in which data from the mesh writes the
  data buffer, and may hold ``BREADY`` low.
- It sends on an output channel only with a credit.

Bounds
======

We guarantee the bounds below under these assumptions about the agents, the
mesh and the memory. All figures are in cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Symbol
     - Assumption
   * - ``Ts``
     - A snoop, SnpStash included, is answered (SnpResp, or beat 1 of
       SnpRespData, at the home's input) within ``Ts`` of leaving the home.
       For an agent with an Evict outstanding, ``Ts`` counts from the later
       of the snoop and the Evict's Comp leaving the home.
   * - ``Ta``
     - CompAck arrives within ``Ta`` of the last CompData beat or Comp
       reaching the requester, or of the last CompData beat of a stash
       reaching its target. The last write data or operand beat arrives
       within ``Ta`` of its DBIDResp or CompDBIDResp leaving the home.
   * - ``Tm``, ``Tr``, ``Tw``
     - The memory raises each ready within ``Tm`` of the valid, returns the
       last R beat within ``Tr`` of the AR handshake, and returns B within
       ``Tw`` of the last W beat.
   * - ``Tc``
     - The mesh returns each output credit within ``Tc`` of its flit.
   * - ``Ti``
     - The data input channel is idle at least once in every ``Ti``
       consecutive cycles.

Terms, each with a short derivation (``NA`` = ``NUM_CA+NUM_IO``, ``W`` =
``QOS_LOW_WEIGHT``):

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - Term
     - Bound
     - Derivation
   * - ``P``
     - 2 ``NUM_TRK`` + 8
     - One directory pass. D0 takes tracker ops round robin ahead of
       admission, every other tracker has at most two ops ahead, at most two
       scrub and flush ops take only cycles that no other source wants, and
       the pass has five stages.
   * - ``O``
     - 3 ``NUM_TRK`` ``Tc``
     - One reply leaving the home. The response output alternates round robin
       among admission, Evict completions and trackers, and the trackers and
       CompData beats queue round robin behind it, one flit per credit.
   * - ``B``
     - 2 ``NUM_TRK`` ``NUM_CA`` ``Tc``
     - Last snoop of any snoop job sent. The broadcast group gets at least
       every second snoop slot, each broadcast job at least every
       ``NUM_TRK``-th group slot, and a job has at most ``NUM_CA`` snoops.
       Coarse jobs take their turns in the broadcast group, and a coarse job
       is never longer than a broadcast job, so the broadcast term stays the
       worst case. List jobs are bounded the same way with ``NUM_PTRS``
       snoops.
   * - ``S``
     - ``B`` + ``Ts``
     - Every snoop of a job answered
   * - ``M``
     - ``NUM_TRK`` (3 ``Tm`` + ``Tr`` + ``Tw`` + 2 ``Ti``)
     - One memory read complete, or one write taken in order. At most one
       access per tracker is ahead of it, each done within its handshakes,
       its data and its B. An R beat waits at most ``Ti`` for data in.
   * - ``X``
     - 3 ``P`` + 2 ``S`` + 3 ``M`` + 2 ``O`` + 2 ``Ta`` + 2 ``NUM_TRK``
     - One transaction from the lookup of the head of its line's chain to
       completion: lookup, snoops and read in parallel, a fallback read, the
       reply, CompAck, one second pass, the memory write, and for an atomic a
       home buffer replacement (queued atomics, write-back, clear pass). A
       WriteStash adds the offer: its SnpStash waits at most ``NUM_TRK``
       cycles for its turn among the trackers' snoop jobs and is answered
       within ``S``, and after an accept the CompData leaves within ``O``
       and the CompAck follows within ``Ta``. Its data beats arrive within
       ``Ta`` of the DBIDResp, in parallel with its invalidations.
   * - ``V``
     - ``X``
     - One victim tracker from creation to free
   * - ``Y``
     - ``ceil((NUM_TRK-1)/2)`` (``V`` + ``P``)
     - Wait after bounces for lack of a victim tracker. Freed victim trackers
       go to the longest waiter first, two at a time, and the waiters are the
       request trackers and at most one home buffer replacement.
   * - ``R``
     - ``X`` + ``Y`` + ``V`` + 4 ``P`` + ``NUM_TRK``
     - One lookup at the head of its set's queue, from becoming the head to
       its accepted lookup. A held way of the set is released within ``X`` of
       the lookup that took it and announced within ``NUM_TRK``, a victim
       tracker follows within ``Y``, a victim of the request's own line
       finishes within ``V``, and each wait ends with a pass. No other lookup
       can take the way meanwhile.
   * - ``Q``
     - (``NUM_TRK`` - 2) ``R``
     - Wait in a set's queue. A lookup with *k* lookups ahead of it in the
       queue is accepted within (*k* + 1) ``R`` of joining it, and *k* is at
       most ``NUM_TRK`` - 3, one per other request tracker.
   * - ``A``
     - (``NUM_TRK`` - 2) (``Y`` + ``V`` + ``Ta`` + 4 ``P`` + ``NUM_TRK``)
     - Wait of an atomic's fill for a home buffer line. Only fills that
       became ready before it, or in the same cycle with a lower ``htxn``,
       take a line ahead of it. At most ``NUM_TRK`` - 3 of them wait, and a
       line frees for each within one term: a resident line with no queued
       atomic exists within ``Ta`` + ``NUM_TRK`` (each queued atomic issues
       once its operand is in, one per cycle), the replacement is sent within
       ``P``, takes a victim tracker within ``Y``, the victim releases the
       line within ``V``, and the fill starts within ``P``.
   * - ``C``
     - ``min(NA, NUM_TRK-2)`` + 1
     - Transactions that can be ahead on one line: one request per agent,
       bounded by the request trackers, and the two victims, less the request
       itself.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Bound
     - Formula
     - Derivation
   * - Retry to grant, high class
     - ``Gh`` = 2 *j* ``NA`` (``X`` + ``Y`` + ``O``), for ``W`` ≥ 1
     - The agent's *j*-th pending high retry (rule 15) is granted within
       *j* ``NA`` high grants (round robin), at least one of every two grants
       is high, and a request tracker frees at least once per
       ``X`` + ``Y`` + ``O`` while all are busy. With ``W`` = 0 the high class
       has no bound while low retries keep coming.
   * - Retry to grant, low class
     - ``Gl`` = (``W`` + 1) *j* ``NA`` (``X`` + ``Y`` + ``O``) + (``NUM_TRK``
       - 2) ``X``
     - As above, with at most ``W`` high grants between two low grants,
       after waiting for ``HIGH_RESERVE`` + 1 trackers to be free
   * - Request completion
     - ``G`` + (``C`` + 1) (``X`` + ``Y`` + ``Q`` + ``A`` + ``P``)
     - ``G`` is ``Gh``, ``Gl`` or 0 if the request was not retried. Every
       transaction ahead on the line and the request itself take at most
       ``X`` after their bounces, which end within ``Y`` for a victim tracker
       and within ``Q`` in a set's queue, and after an atomic's wait ``A``
       for a home buffer line.
   * - Evict completion
     - 8 ``P`` + 9 ``O``, plus 8 while a flush runs
     - Eight requests ahead in the request buffer, a place in the Evict
       completion queue, one pass, one reply. During a flush admission
       waits one cycle after each Evict.
   * - Broadcast duration
     - 2 ``J`` ``Nb`` ``Tc`` + 1 to the last snoop, plus ``Ts`` to the last
       answer
     - ``J`` broadcast and coarse jobs active (at most ``NUM_TRK``), ``Nb``
       snoops in the job (``NUM_CA``, or ``NUM_CA-1`` with the requester
       excluded). A coarse job is bounded the same way with ``Nb`` the agents
       of its set groups less any excluded one, which is never more than for
       a broadcast. Alone on the channel with credits a job takes ``Nb``
       cycles.

The completion bound covers any load. A request alone in the slice (no
other transaction in flight, its line idle, every output channel holding
credits) completes much sooner. A ReadShared, ReadUnique or ReadOnce that
the home answers with CompData sends its last CompData beat within the
longer of two paths from its request flit:

- memory, 8 + ``Tm`` + ``Tr`` + 8: ``ARVALID`` within 8 cycles (the
  unloaded latency target), then the AR wait and the read, and the last R
  beat becomes the last CompData beat within 8;
- snoops, 8 + *n* + ``Ts`` + 12 for *n* snoops: the first snoop leaves
  within 8 cycles, one more in every cycle while the home holds a snoop
  credit, and the last CompData beat leaves within 12 of the last answer.

The wait ``Q`` covers any load. Under a stream of lookups that take ways of
one set, the set's queue also keeps a rate that follows from its mechanism:
lookups are accepted in queue order, each takes one of ``NUM_WAYS`` ways and,
when the set is full, one of the two victim trackers. Number the lookups in
the order of acceptance. Lookup *k* is accepted no later than the latest of
these times:

- the arrival of its request flit, plus 4 cycles;
- the acceptance of lookup *k* - 1, plus 8 cycles for the next head's
  replay;
- the acceptance of lookup *k* - 2 plus ``Vq`` (*k* - 2), the life of the
  victim it created, plus 10 cycles for the freed victim tracker to reach the
  reserved head and its pass;
- the acceptance of lookup *k* - ``NUM_WAYS`` plus ``Hq`` (*k* -
  ``NUM_WAYS``), the time it held its way, plus 10 cycles for the release to
  be announced and the head's pass. For the first ``NUM_WAYS`` lookups this
  is the *k*-th completion (CompAck and snoop answers in) of the
  transactions that held the set, plus the same 10 cycles.

A miss reads memory within 4 cycles of its acceptance plus its AR wait.
``Vq`` is ``Ve`` below. For a miss, ``Hq`` = 12 + ``Tm`` + ``Tr`` + ``Ta``:
12 cycles of its own (acceptance to AR, last R beat to CompData, CompAck to
release) and its AR wait, read and CompAck. A WriteStash miss is the
exception. It reads memory only after its last data beat, if at all, and
holds its way until its stash ends, so its ``Hq`` is its whole transaction
and is bounded only by ``X``. The latencies hold while only the
queue's head and the victim trackers send tracker ops, as in a stream to one
set. With other tracker ops each of the three grows by up to ``P``, and
while other trackers offer stashes a victim's snoop job can wait up to
``NUM_TRK`` cycles more for its turn.

The wait ``A`` likewise covers any load. Under a stream of misses to ``Ns``
full sets that keeps both victim trackers busy, fills that wait for a home
buffer line also keep a rate. Fills are served in the order in which they
became ready (here the last R beat), and each needs a replacement. The
replacement waits in the victim trackers' queue behind at most one lookup
per set of the stream, and each tracker frees within ``Vs`` + 10, where
``Vs`` is the longest life of a victim in the stream (``Ve``, or ``Vh`` for
a home-owned line). Fill *n* in ready order therefore completes, with its
result at the requester, within ``Rf`` of the later of its ready cycle plus
4 and the completion of fill *n* - 1, where

``Rf`` = 2 ``P`` + 8 + ``ceil((Ns+1)/2)`` (``Vs`` + 10) + (``Vh`` - 3
``Tm`` - ``Tw``) + 24.

The two passes are the replacement's bounce and its retry, 8 is the hold
between them, the home-owned victim copies and releases the line within
``Vh`` less its memory write, and 24 cycles take the line to the result at
the requester (fill job, issue, ALU and reply). These figures depend on the
latency of the far-atomic engine's job unit, which also sets ``Jc``.

A flush (see "Manukau-HN registers", section Flush) waits only for trackers
and memory, never for an agent to resend a granted request, because admission
retries every request that arrives while it runs. Its length from the
``START`` write to ``DONE`` is bounded by ``F`` below. The bound counts the
work that the flush finds:

- ``H`` home buffer lines resident when the drain ends, at most
  ``AMO_LINES`` = 32.
- ``E`` valid directory entries when the walk starts, at most ``NUM_SETS``
  ``NUM_WAYS``. Entry *k* needs *n_k* snoops (1 for an owner, one per listed
  sharer, ``NUM_CA`` for a counted entry, the caching agents of its set
  groups for a coarse entry) and is dirty when its owner
  returns data.
- ``Ne`` Evicts reaching the home during the walk.

The agent, mesh and memory figures are the assumptions above. The design's
own step times are constants.

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - Term
     - Bound
     - Derivation
   * - ``Pf``
     - 12
     - One pass during a flush. Only the two victim trackers send tracker
       ops (two each ahead), and the pass has five stages.
   * - ``Ve`` (*k*)
     - 10 + 2 *n_k* (``Tc`` + 1) + ``Ts``, plus 8 + 3 ``Tm`` + ``Tw`` if
       dirty
     - One walk victim from creation to free. It takes 10 cycles of its own
       for the snoop job, the answer summary and the free. The two victim
       jobs alternate on the snoop channel, so each snoop leaves within two
       cycles while the home holds a snoop credit, and within 2 (``Tc`` + 1)
       in any case. The write of a dirty line adds 8 cycles of its own
       (request, two W beats, B to free) to its handshakes and its B.
   * - ``Vh``
     - 16 + ``Jc`` + 3 ``Tm`` + ``Tw``
     - One home-owned victim. ``Jc`` = 8 is the copy and release job of the
       far-atomic engine.
   * - ``Fd``
     - (``C`` + 1) (``X`` + ``Y`` + ``Q`` + ``A`` + ``P``) + ``V`` + ``P`` + 8
     - Drain. Admission gives no request a tracker, so the trackers busy at
       ``START`` finish within the completion bound of their requests, and
       the victims they created within ``V`` after that. The drain ends
       within ``P`` + 8 of the last snoop answer, data beat or memory
       response of these transactions.
   * - ``Fh``
     - ``H`` (``Pf`` + 9) + ``H`` (``Vh`` + ``Pf`` + 10) / 2 + ``Vh`` +
       ``Pf`` + 18
     - Home buffer, worst case of the chain below. One replacement op at a
       time, each through a pass and a hold of 8 cycles. The two victim
       trackers write the lines back, and a replacement refused for want of
       one is served first when one frees.
   * - ``Fw``
     - ``NUM_SETS`` + 2 ``Ne`` + ``E`` (12 + ``Ve`` / 2) + 16
     - Walk, worst case of the chain below. A flush op issues in every
       cycle that no Evict takes, and each Evict costs at most two. Every
       valid entry adds its op's pass and one rewind, and waits for a victim
       tracker.
   * - ``Ff``
     - max ``Ve`` + 8
     - Finish. The last victims of the walk.
   * - ``F``
     - ``Fd`` + ``Fh`` + ``Fw`` + ``Ff``
     - Whole flush. Each term includes the sequencer's sampling, up to three
       cycles in each of its states.

The steps after the drain are bounded more closely by chains over the work
found. Number the home buffer lines in the order of their write-backs and the
valid entries in walk order (by set), and let *s_k* be the set of entry *k*.

- Replacement *k* creates its victim no later than the latest of: the end of
  the drain plus ``Pf`` + 2; the creation of replacement *k* - 1 plus
  ``Pf`` + 9 (its pass, result and hold); the creation of replacement *k* - 2
  plus its ``Vh`` plus ``Pf`` + 10 (the freed tracker, the hold and a pass).
  The home buffer step ends within 8 of the latest end (creation plus
  ``Vh``) of its victims.
- Entry *k* gets its victim no later than the latest of: the start of the
  walk plus 2 ``Ne`` + *s_k* + 6; the victim of entry *k* - 1 plus *s_k* -
  *s_(k-1)* + 6; the victim of entry *k* - 2 plus its ``Ve`` plus 12 (the
  freed tracker and a rewind). The walk ends within ``NUM_SETS`` - 1 -
  *s_last* + 16 of the last victim's creation.
- ``DONE`` is set within 8 of the later of the walk's end and the latest
  end (creation plus ``Ve``) of its victims.

With every term at its worst (``H`` = ``AMO_LINES``, ``E`` = ``NUM_SETS``
``NUM_WAYS`` counted and dirty entries, ``Ne`` = ``NUM_SETS``), ``F`` is
millions of cycles at the minimum set and more at the others, almost all of
it in the drain and in the walk over a full directory. The terms after the
drain depend on the work found and not on the load that came before, so a
flush of a lightly used directory is short.

A request that reaches admission while a flush runs gets RetryAck, whether
or not it carries ``granted``, and no CreditGrant is sent until the flush
ends. Its retry to grant bound (``Gh`` or ``Gl``, with *j* its place among
the agent's retries of its class) therefore counts from the end of the
flush, and it completes within ``F`` + ``G`` + (``C`` + 1) (``X`` + ``Y`` +
``Q`` + ``A`` + ``P``) of the cycle in which it reached the home, not
counting the time the agent takes to resend it. A request that held a
tracker when the flush began is not delayed by it, because flush ops take
only directory cycles that no other source wants.

Directory entry
===============

A directory row holds one set. Way *w* is stored at row bits
[*w* ``CODE_W`` + ``CODE_W`` - 1 : *w* ``CODE_W``], and the ``NUM_WAYS-1``
replacement bits sit on top, at [``ROW_W-1`` : ``NUM_WAYS`` ``CODE_W``]. A
code word is the entry in its low ``ENTRY_W`` bits with the ``ECC_W`` check
bits above it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 10 10 10 10

   * - Name
     - Formula
     - default
     - min
     - max
     - layout
   * - ``SLOT_W``
     - ``PTR_W`` + 1
     - 7
     - 4
     - 9
     - 7
   * - ``LIST_W``
     - ``NUM_PTRS`` ``SLOT_W``
     - 28
     - 4
     - 72
     - 28
   * - ``SHR_W``
     - max(``LIST_W``, ``CNT_W`` + 2)
     - 28
     - 6
     - 72
     - 28
   * - ``ENTRY_W``
     - 3 + ``TAG_W`` + ``SHR_W``
     - 57
     - 41
     - 101
     - 60
   * - ``ECC_W``
     - *r* + 1, *r* the least with 2^r ≥ ``ENTRY_W`` + *r* + 1
     - 7
     - 7
     - 8
     - 8
   * - ``CODE_W``
     - ``ENTRY_W`` + ``ECC_W``
     - 64
     - 48
     - 109
     - 68
   * - ``ROW_W``
     - ``NUM_WAYS`` ``CODE_W`` + ``NUM_WAYS`` - 1
     - 1039
     - 195
     - 1759
     - 1103
   * - ``G`` (``NUM_GROUPS``)
     - the largest power of two not above ``SHR_W`` - ``CNT_W`` and not
       above 2^``PTR_W``
     - 16
     - 2
     - 32
     - 16
   * - ``GROUP_SHIFT``
     - ``PTR_W`` - log2(``G``)
     - 2
     - 2
     - 3
     - 2
   * - ``GROUP_SIZE``
     - 2^``GROUP_SHIFT``
     - 4
     - 4
     - 8
     - 4
   * - ``GROUPS_USED``
     - ((``NUM_CA`` - 1) >> ``GROUP_SHIFT``) + 1
     - 16
     - 2
     - 32
     - 16

``TAG_W`` is 48 - 6 - 4 - ``SET_W``. The widest entry allowed by the ranges
(256 agents, 8 pointers, 64 sets) has 107 data and 8 check bits.

The sharer field is wide enough for the pointer slots and for a count with
at least two group bits above it. It is wider than the slots only at one
pointer, where the minimum set's field grows from 4 to 6 bits. The default,
maximum and layout sets keep the widths that they had with pointer slots
alone. A group holds ``GROUP_SIZE`` consecutive agent IDs (see Overflow
modes), and groups ``GROUPS_USED`` and above hold no caching agent.

Entry fields:

.. list-table::
   :header-rows: 1
   :widths: 16 38 46

   * - Field
     - Bits
     - Content
   * - sharers
     - [``SHR_W-1`` : 0]
     - Depends on the state
   * - tag
     - [``SHR_W+TAG_W-1`` : ``SHR_W``]
     - Line address bits [41 : 4 + ``SET_W``]. The set index is line
       address bits [3 + ``SET_W`` : 4].
   * - state
     - [``ENTRY_W-1`` : ``SHR_W+TAG_W``]
     - 0 invalid, 1 pointer S, 2 counted S, 3 owned, 4 home owned, 5 stash
       offered, 6 coarse S. Code 7 is read as invalid.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Sharer field
   * - invalid
     - Zero. A whole invalid entry is zero.
   * - pointer S
     - Slot *i* at [*i* ``SLOT_W`` + ``PTR_W`` : *i* ``SLOT_W``], a valid bit
       (bit ``PTR_W`` of the slot) above a ``PTR_W``-bit agent ID. At least
       one slot is valid, and no agent appears twice. Any bits above the
       slots (at one pointer) are zero.
   * - counted S
     - Count of holders in bits [``CNT_W-1`` : 0], from 1 to ``NUM_CA``,
       the other bits zero
   * - coarse S
     - Count of holders in bits [``CNT_W-1`` : 0], from 1 to ``NUM_CA``.
       Group vector in bits [``CNT_W`` + ``G`` - 1 : ``CNT_W``], bit *g*
       for group *g*. Any bits above the vector are zero.
   * - owned
     - Slot 0 holds the owner with its valid bit set, the rest of the
       field zero
   * - home owned
     - Zero
   * - stash offered
     - As owned, with the stash target in slot 0 as the owner to be. Only a
       WriteStash lookup writes this state, and its confirm or free pass
       replaces it (see Cache stashing).

At the default size a coarse entry keeps the count in sharer bits [6:0] and
groups 0 to 15 in bits [22:7], and bits [27:23] are zero.

Every valid entry keeps these invariants whenever no transaction holds its
line. An agent counts as a holder of the line until its Evict or WriteBack
has been applied to the entry.

- In pointer S the list is exact.
- In counted and coarse S the count equals the number of holders.
- In coarse S every holder lies in a set group.
- A coarse entry's count is never zero, and its group bits at and above
  ``GROUPS_USED`` are zero.

The check code is an extended Hamming code. Hamming positions 1 to
``ENTRY_W`` + *r* hold check bit *j* at position 2^j and the entry bits, bit 0
first, at the other positions in ascending order. Check bit *j* (0 to *r*-1)
is the XOR of the entry bits at positions with bit *j* set, and check bit *r*
is the XOR of every entry bit and check bits 0 to *r*-1. The syndrome has the
same width as the check field: bits 0 to *r*-1 are the stored check bits XOR
the recomputed ones, and bit *r* is the XOR of the whole code word. A zero
syndrome is clean. Bit *r* set is a single error (at the position given by the
low bits, or in check bit *r* if they are zero), which is corrected. Bit *r*
clear with the low bits nonzero is uncorrectable. An all-zero code word is
valid, which is what the init sweep writes.

The replacement bits form a binary tree in heap order (bit 0 the root, node
*n* with children 2 *n* + 1 and 2 *n* + 2, the leaves the ways in order). A
node at 0 points to its lower half. The victim is the lowest-numbered invalid
way. If there is none, it is found by following the pointers from the root,
taking the other child wherever the pointed half has no way that is free of a
transaction. A lookup that hits or allocates way *w* sets every node on the
path to *w* to point away from it. Other ops leave the bits unchanged.

Performance targets
===================

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Figure
     - Target
     - Measured on
   * - Directory acceptance
     - ≥ 0.9 per cycle
     - 20,000 cycles of Upgrades and Evicts that all hit, one request per
       cycle. Every Upgrade is on a pointer S line with one other sharer.
       Once the first Upgrades complete, Upgrades and Evicts alternate, and
       each Evict drops the copy that a completed Upgrade gave, on a line
       with no request in flight. Agents answer snoops and send CompAck
       with no added delay.
   * - AXI R busy
     - ≥ 90 % of cycles
     - A random read-miss stream against memory with a 40-cycle latency
   * - Read miss to ARVALID
     - ≤ 8 cycles
     - Unloaded. Cycle 0 is the cycle ``s_req_valid`` carries the request,
       and the count ends at the first cycle with ``m_axi_arvalid`` high.
   * - Dirty read to forward snoop
     - ≤ 6 cycles
     - Unloaded, counted from the same cycle 0 to the first cycle with the
       snoop on ``m_snp_valid``
   * - Atomic throughput
     - ≥ 1 per 2 cycles
     - 64 agents issuing ADD to one line that is resident in the home buffer

Unloaded means that the sweep has finished, no transaction is in flight, and
every output channel holds credits.
