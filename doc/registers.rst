=====================
Manukau-HN registers
=====================

The slice has one APB register block with a 12-bit byte address and 32-bit
data. Registers are word aligned. Bits not listed read as zero and ignore
writes. A write to a read-only register or field is ignored without an error.
An access to an offset not listed returns ``PSLVERR`` with read data zero, and
such a write changes nothing.

An event that sets a log, a count or an interrupt bit in the same cycle as a
write that clears that register is kept, so the register reads the event
afterwards.

Access types:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only
   * - RW
     - Read and write
   * - W1C
     - Reads the bit, writing 1 clears it, writing 0 leaves it
   * - W1S
     - Writing 1 starts an action, reads as 0
   * - WC
     - Any write clears every field of the register

Map
===

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4D48_0102
     - Block identification and version
   * - 0x004
     - ``PARAM0``
     - RO
     - build
     - Agent, pointer and group parameters
   * - 0x008
     - ``PARAM1``
     - RO
     - build
     - Tracker, directory and memory parameters
   * - 0x00C
     - ``STATUS``
     - RO
     - see fields
     - Slice number and init sweep
   * - 0x010
     - ``QOS``
     - RW
     - 0x0002_0004
     - Low-class weight, high-class reservation
   * - 0x014
     - ``FEATURE_CTRL``
     - RW
     - 0x0000_0001
     - Feature enables and overflow mode
   * - 0x020
     - ``SCRUB_CTRL``
     - RW
     - 0x0000_0400
     - Scrub enable and wait interval
   * - 0x024
     - ``SCRUB_STATUS``
     - RO
     - 0x0000_0000
     - Scrub position and completed passes
   * - 0x030
     - ``FLUSH_CTRL``
     - W1S
     - 0x0000_0000
     - Flush start
   * - 0x034
     - ``FLUSH_STATUS``
     - RO, W1C
     - 0x0000_0000
     - Flush busy and done
   * - 0x040
     - ``ECC_COUNT``
     - WC
     - 0x0000_0000
     - Corrected and uncorrected error counts
   * - 0x044
     - ``ECC_CE_LOG``
     - WC
     - 0x0000_0000
     - Last corrected error
   * - 0x048
     - ``ECC_UE_LOG``
     - WC
     - 0x0000_0000
     - Last uncorrected error
   * - 0x04C
     - ``ECC_FIRST_LOG``
     - WC
     - 0x0000_0000
     - First error of either kind since the last clear
   * - 0x050
     - ``AXI_ERR_LOG``
     - WC
     - 0x0000_0000
     - Last memory error response
   * - 0x054
     - ``AXI_ERR_ADDR_LO``
     - RO
     - 0x0000_0000
     - Address of the last memory error, bits [31:0]
   * - 0x058
     - ``AXI_ERR_ADDR_HI``
     - RO
     - 0x0000_0000
     - Address of the last memory error, bits [47:32]
   * - 0x05C
     - ``AXI_ERR_COUNT``
     - WC
     - 0x0000_0000
     - Memory read and write error counts
   * - 0x060
     - ``REQ_ERR_LOG``
     - WC
     - 0x0000_0000
     - Last refused request
   * - 0x064
     - ``REQ_ERR_ADDR_LO``
     - RO
     - 0x0000_0000
     - Address of the last refused request, bits [31:0]
   * - 0x068
     - ``REQ_ERR_ADDR_HI``
     - RO
     - 0x0000_0000
     - Address of the last refused request, bits [47:32]
   * - 0x06C
     - ``REQ_ERR_COUNT``
     - WC
     - 0x0000_0000
     - Refused request count
   * - 0x070
     - ``ERR_INJECT``
     - RW
     - 0x0000_0000
     - Error injection into the next directory write
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0x0000_0000
     - Interrupt causes
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0x0000_000A
     - Interrupt enables

Fields
======

Identification and parameters
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 50

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ID``
     - [31:16]
     - ``PART``
     - 0x4D48
   * - ``ID``
     - [15:8]
     - ``MAJOR``
     - 1
   * - ``ID``
     - [7:0]
     - ``MINOR``
     - 2
   * - ``PARAM0``
     - [8:0]
     - ``NUM_CA``
     - Caching agents
   * - ``PARAM0``
     - [15:10]
     - ``GROUPS``
     - Group bits of a coarse entry (``G``)
   * - ``PARAM0``
     - [20:16]
     - ``NUM_IO``
     - I/O agents
   * - ``PARAM0``
     - [27:24]
     - ``NUM_PTRS``
     - Pointers per entry
   * - ``PARAM0``
     - [31:28]
     - ``GROUP_SHIFT``
     - Agent *a* is in group *a* >> ``GROUP_SHIFT``
   * - ``PARAM1``
     - [7:0]
     - ``NUM_TRK``
     - Trackers
   * - ``PARAM1``
     - [11:8]
     - ``SET_BITS``
     - log2 of ``NUM_SETS``
   * - ``PARAM1``
     - [20:16]
     - ``NUM_WAYS``
     - Ways
   * - ``PARAM1``
     - [30:24]
     - ``MAX_RD``
     - Reads outstanding
   * - ``STATUS``
     - [3:0]
     - ``SLICE_ID``
     - Value of the ``slice_id`` strap
   * - ``STATUS``
     - [31]
     - ``INIT_DONE``
     - The init sweep has finished. Reset 0.

QoS
---

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [3:0]
     - ``LOW_WEIGHT``
     - 4
     - Most high-class grants since the last low-class grant before a
       pending low-class retry wins. 0 lets a pending low retry always win.
   * - [23:16]
     - ``HIGH_RESERVE``
     - 2
     - Request trackers held back for the high class. Low-class requests
       and grants need more than this many free. Bits at and above
       ``TRK_W`` read as zero.

A write takes effect for requests admitted from the next cycle.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``STASH_EN``
     - 1
     - WriteStash offers its line to the target. While clear, a WriteStash
       is served exactly as a WritePartial.
   * - [1]
     - ``OVERFLOW_MODE``
     - 0
     - Kind of entry that a full pointer entry overflows to on its next
       add. 0 gives counted S, whose invalidations snoop every caching
       agent, and 1 gives coarse S, whose invalidations snoop only the
       groups of agents that held the line since the overflow.

Admission samples ``STASH_EN`` when it takes a WriteStash, so a write takes
effect for requests admitted from the next cycle and a stash already taken
runs to its end. The request checks of WriteStash (code 3 of
``REQ_ERR_LOG``) apply whatever the bit says. Stashing is described in
"Manukau-HN interface", section Cache stashing.

The directory reads ``OVERFLOW_MODE`` when it applies an add that
overflows, and an add can wait in its line's chain for any time. Which
requests a write binds is therefore stated in port terms in "Manukau-HN
interface", section Overflow modes. A write converts no entry and is safe
in the middle of traffic. ``GROUPS`` and ``GROUP_SHIFT`` of ``PARAM0`` give
the group mapping of coarse entries.

Scrub
-----

Scrub reads every directory set in turn, from set 0 upward and then around
again, and rewrites each row in which it found an error. Corrected ways are
written corrected, and uncorrectable ways are written invalid. Each read
reports its error like any other directory op (see "Manukau-HN interface",
section Errors).

Scrub takes only D0 cycles that no tracker, admission or flush op wants, and
never delays them. After each scrub op it waits ``INTERVAL`` times 256 cycles
before it asks for the next one. With ``INTERVAL`` 0 it takes every free
cycle. Because scrub has the lowest priority, a fully loaded directory can
hold it back for as long as the load lasts. Scrub pauses while a flush runs
and resumes at ``NEXT_SET`` afterwards. Clearing ``ENABLE`` stops it after the
op in progress, and setting it again resumes at ``NEXT_SET``.

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 10 40

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``SCRUB_CTRL``
     - [0]
     - ``ENABLE``
     - 0
     - Scrub runs while set
   * - ``SCRUB_CTRL``
     - [15:8]
     - ``INTERVAL``
     - 4
     - Wait of ``INTERVAL`` times 256 cycles after each scrub op. 0 gives
       no wait.
   * - ``SCRUB_STATUS``
     - [11:0]
     - ``NEXT_SET``
     - 0
     - Next set that scrub reads, ``SET_W`` bits
   * - ``SCRUB_STATUS``
     - [31:16]
     - ``PASSES``
     - 0
     - Completed passes over every set, wraps at 2^16

Flush
-----

Writing 1 to ``START`` begins a flush. While it runs, admission answers every
request except Evict with RetryAck and sends no CreditGrant. A request with
``granted`` 1 is retried too and gives its reservation back, so the flush
never waits for an agent to resend. Evicts are served as usual.

The flush runs these steps in order:

1. It waits until every tracker is free.
2. It asks the far-atomic engine to write every home-buffer line back to
   memory and clear it, and waits until that is done and the trackers are
   free again.
3. It walks every set and victimizes every valid entry, which invalidates the
   sharers, recalls a dirty owner and writes dirty data to memory.
4. It waits until the victim trackers are free, then sets ``DONE`` and the
   ``FLUSH_DONE`` interrupt bit.

Admission resumes in the cycle in which ``DONE`` is set, starting with grants
for the retries that it refused. ``START`` is ignored while ``BUSY`` is set.
When ``DONE`` is set the directory holds no valid entry. The length of a
flush is bounded in "Manukau-HN interface", section Bounds.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 10 46

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - ``FLUSH_CTRL``
     - [0]
     - ``START``
     - W1S
     - Start a flush
   * - ``FLUSH_STATUS``
     - [0]
     - ``BUSY``
     - RO
     - Flush in progress
   * - ``FLUSH_STATUS``
     - [1]
     - ``DONE``
     - W1C
     - Flush finished, also cleared by ``START``

ECC logs
--------

Each directory ECC event (see "Manukau-HN interface", section Errors) adds one
to its count and overwrites the log of its kind. ``ECC_FIRST_LOG`` takes the
first event of either kind after reset or after a write to it, and keeps it
until the next write. Counts saturate at 0xFFFF.

.. list-table::
   :header-rows: 1
   :widths: 18 12 16 54

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ECC_COUNT``
     - [15:0]
     - ``CORRECTED``
     - Correctable events
   * - ``ECC_COUNT``
     - [31:16]
     - ``UNCORRECTED``
     - Uncorrectable events
   * - ``ECC_CE_LOG``, ``ECC_UE_LOG``, ``ECC_FIRST_LOG``
     - [11:0]
     - ``SET``
     - Set of the logged event, ``SET_W`` bits
   * - ``ECC_CE_LOG``, ``ECC_UE_LOG``, ``ECC_FIRST_LOG``
     - [15:12]
     - ``WAY``
     - Way of the logged event
   * - ``ECC_CE_LOG``, ``ECC_UE_LOG``, ``ECC_FIRST_LOG``
     - [23:16]
     - ``SYNDROME``
     - Syndrome of the logged event, ``ECC_W`` bits
   * - ``ECC_FIRST_LOG``
     - [30]
     - ``FATAL``
     - 1 for an uncorrectable event
   * - ``ECC_CE_LOG``, ``ECC_UE_LOG``, ``ECC_FIRST_LOG``
     - [31]
     - ``VALID``
     - An event was logged since the last clear

Memory and request error logs
-----------------------------

A memory error is an R beat or a B with SLVERR or DECERR. A read counts once
even when both beats fail, and the log keeps the first failing response of the
read. A refused request is one that admission answered with ``STS_REQ_ERR``.
Writing a log register also clears its address registers.

.. list-table::
   :header-rows: 1
   :widths: 20 12 14 54

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``AXI_ERR_LOG``
     - [6:0]
     - ``ID``
     - AXI ID (tracker), ``TRK_W`` bits
   * - ``AXI_ERR_LOG``
     - [29:28]
     - ``RESP``
     - 2 SLVERR, 3 DECERR
   * - ``AXI_ERR_LOG``
     - [30]
     - ``WRITE``
     - 1 for a write, 0 for a read
   * - ``AXI_ERR_LOG``
     - [31]
     - ``VALID``
     - An error was logged since the last clear
   * - ``AXI_ERR_ADDR_LO``
     - [31:0]
     - ``ADDR``
     - Byte address [31:0] of the line, bits [5:0] zero
   * - ``AXI_ERR_ADDR_HI``
     - [15:0]
     - ``ADDR``
     - Byte address [47:32]
   * - ``AXI_ERR_COUNT``
     - [15:0]
     - ``READS``
     - Failed reads, saturating
   * - ``AXI_ERR_COUNT``
     - [31:16]
     - ``WRITES``
     - Failed writes, saturating
   * - ``REQ_ERR_LOG``
     - [8:0]
     - ``SRC``
     - Source agent, ``AGENT_W`` bits
   * - ``REQ_ERR_LOG``
     - [23:16]
     - ``TXN``
     - Requester's txn
   * - ``REQ_ERR_LOG``
     - [25:24]
     - ``CODE``
     - 0 address outside the slice, 1 opcode not allowed, 2 atomic not
       supported, 3 WriteStash from a caching agent or with ``stash_tgt`` at
       or above ``NUM_CA``
   * - ``REQ_ERR_LOG``
     - [31]
     - ``VALID``
     - A refusal was logged since the last clear
   * - ``REQ_ERR_ADDR_LO``
     - [31:0]
     - ``ADDR``
     - Request address [31:0] as received
   * - ``REQ_ERR_ADDR_HI``
     - [15:0]
     - ``ADDR``
     - Request address [47:32]
   * - ``REQ_ERR_COUNT``
     - [15:0]
     - ``COUNT``
     - Refused requests, saturating

Error injection
---------------

With ``ARM`` set, the next directory write of an entry flips one or two bits
of the code word stored in that way. An entry write is the one way that a
lookup, Evict, removal, clear or flush op writes in D4. The rewrite of a way in
error and the init sweep never take an injection. The hardware clears ``ARM``
in the cycle after the write, unless a new write to ``ERR_INJECT`` arrives in
that cycle. A bit position at or above ``CODE_W`` flips nothing.

Ops that read the set before the write reached the RAM take the entry as
written from the forwarding window. Later ops read the flipped code word
until an op writes that way again. An op in the forwarding window that
writes the same way therefore removes the injection, and no ECC event is
raised for it.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``ARM``
     - Inject into the next directory write, cleared when done
   * - [1]
     - ``DOUBLE``
     - Flip ``BIT_B`` as well as ``BIT_A``
   * - [14:8]
     - ``BIT_A``
     - First bit position in the code word (entry bits from 0, check bits
       from ``ENTRY_W``)
   * - [22:16]
     - ``BIT_B``
     - Second bit position

Interrupts
----------

``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. Status bits are set by their events whatever the enables say.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bit
     - Field
     - Set by
   * - [0]
     - ``ECC_CE``
     - A correctable directory ECC event
   * - [1]
     - ``ECC_UE``
     - An uncorrectable directory ECC event
   * - [2]
     - ``AXI_RD_ERR``
     - A failed memory read
   * - [3]
     - ``AXI_WR_ERR``
     - A failed memory write
   * - [4]
     - ``REQ_ERR``
     - A refused request
   * - [5]
     - ``FLUSH_DONE``
     - The end of a flush

At reset ``IRQ_ENABLE`` selects ``ECC_UE`` and ``AXI_WR_ERR``, the two events
that no agent is told about.
