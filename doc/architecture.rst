=========================
Manukau-HN architecture
=========================

The slice is a chain of units around one directory pipeline. Requests enter
through the mesh port, admission gives each one a tracker, the tracker looks
its line up in the directory, and the directory's decision launches snoops and
memory reads in the same cycle. Trackers then collect snoop answers, data and
acknowledgements, send the replies, and write to memory. The whole slice runs
on ``clk`` at 400 MHz (2.5 ns) with one synchronous reset.

What is seen at the ports is specified in "Manukau-HN interface". These notes
say how the inside meets it.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 38 42

   * - Unit
     - Files
     - Job
   * - Top level
     - ``mkh_home.v``, ``mkh_defs.vh``
     - Instances and wiring, shared widths and encodings
   * - Mesh port
     - ``mkh_mesh_port.v``
     - Input buffers with credit return, output credit counters and
       registers, flit pack and unpack, response output arbitration, Evict
       completion queue
   * - Admission
     - ``mkh_admit.v``
     - Request checks, CAM probe, tracker allocation, retry and grants, QoS,
       Evict completion reservation
   * - Trackers
     - ``mkh_trk.v``, ``mkh_trk_entry.v``, ``mkh_trk_oarb.v``
     - Line CAM, wait chains, line locks, busy-way mask, set queues,
       per-tracker flows, round-robin output stages
   * - Victim engine
     - ``mkh_victim_eng.v`` (inside the tracker unit)
     - The two victim trackers
   * - Directory pipeline
     - ``mkh_dir.v``, ``mkh_dir_match.v``, ``mkh_dir_resolve.v``,
       ``mkh_dir_commit.v``
     - D0 to D4, forwarding, bounces, victim creation, init sweep
   * - Sharer encoder
     - ``mkh_sharer_enc.v``
     - Pointer, counted and coarse sharer updates, in D3
   * - ECC and replacement
     - ``mkh_secded_enc.v``, ``mkh_secded_syn.v``, ``mkh_secded_cor.v``,
       ``mkh_plru.v``
     - SECDED check bits, syndrome and correction per way, tree PLRU
   * - Snoop engine
     - ``mkh_snoop_eng.v``
     - Snoop jobs, list, broadcast and coarse fan-out, ack counting
   * - Line data buffer
     - ``mkh_dbuf.v``
     - One line per tracker, requester-byte merge, CompData and W reads
   * - Memory port
     - ``mkh_mem_port.v``
     - AXI4 master, per-line ordering, error reporting
   * - Common
     - ``mkh_ram_1r1w.v``, ``mkh_fifo.v``, ``mkh_rr_arb.v``,
       ``mkh_rr_arb_below.v``, ``mkh_find_first.v``, ``mkh_find_first_tree.v``
     - RAM wrapper, FIFO, round-robin arbiter and its prefix OR, rotating
       find-first tree (used by admission and the snoop engine)
   * - Far-atomic engine
     - ``mkh_amo.v``, ``mkh_amo_slots.v``, ``mkh_amo_job.v``,
       ``mkh_amo_issue.v``, ``mkh_amo_exec.v``, ``mkh_amo_alu.v``, and
       ``mkh_amo_flow.v`` inside each request tracker
     - Resident-line CAM and LRU, operand rows, jobs between the data buffer
       and the home buffer, issue, result queue, home buffer and ALU
       pipeline, replacement
   * - RAS and configuration
     - ``mkh_ras.v``, ``mkh_ras_seq.v``, ``mkh_sat_count.v``
     - APB registers, logs, saturating counts, interrupt, error injection,
       scrub and flush sequencers

Timing budget
=============

Cycle numbers count from the cycle in which a request flit is valid at
``s_req``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - The flit is written into the request input buffer.
   * - 1
     - Admission sees the buffer head, probes the tracker CAM, allocates a
       tracker and registers its directory op.
   * - 2
     - D0. The directory picks its op, and the winner's set drives the RAM
       read address.
   * - 3
     - D1. RAM data out and SECDED syndromes of every way. The busy-way query
       for the set goes to the trackers, and its answer is registered into D2.
   * - 4
     - D2. Correction, patching of newer writes, tag compare, membership,
       free slots, busy-way mask, snoop targets.
   * - 5
     - D3. Way select, sharer encoder, victim choice, bounce, action decode.
       The snoop job and the memory read leave combinationally in this cycle.
   * - 6
     - D4. ECC encode, RAM write, results to the trackers, victim creation,
       Evict completion. The snoop engine passes a single-target job through
       an idle engine to the snoop output register, so ``m_snp_valid`` is high
       in cycle 6. The memory port registers the AR, so ``ARVALID`` is high in
       cycle 6 or 7, and by cycle 8 at the latest.

The D3 to snoop-register path is the tightest. To keep it short, D2 computes
the snoop targets and D3 only selects among them.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Figure
     - Target
     - How it is met
   * - Read miss to ARVALID
     - ≤ 8
     - Input register 0, admission 1, D0 to D3 in 2 to 5, AR register 6
   * - Dirty read to forward snoop
     - ≤ 6
     - Input register 0, admission 1, D0 to D3 in 2 to 5, snoop register 6
   * - Directory acceptance
     - ≥ 0.9 per cycle
     - One op per cycle with no structural stall. In the test mix of equal
       Evicts and Upgrades, each Upgrade on a pointer line with one other
       sharer, the snoop channel carries 0.45 flits per cycle.
   * - AXI R busy
     - ≥ 90 %
     - 0.45 lines per cycle needs about 19 reads in flight at 40 cycles
       latency, against ``MAX_RD`` = 48. Trackers live about 65 cycles, so
       about 30 of 62 are busy. The data buffer takes one write and one read
       per cycle.
   * - Atomic throughput
     - 1 per 2 cycles
     - Resident-line atomics skip the directory and queue on the tracker
       chain. Each needs one request, one DBIDResp, one operand beat and one
       result beat, each channel carries one per cycle, and the ALU takes one
       per cycle. Operands go to the engine's operand rows and results to the
       data-out merge, so the data buffer is not used. ``top_amo_throughput``
       in ``make test`` measures 0.969 completions per cycle with 64 agents.

Directory pipeline
==================

The directory RAM has one row per set, read at the end of D0 and written in
D4, so the read and write ports never compete and one op issues per cycle.
Every op writes at most one way plus the replacement bits, and rewrites any
way in which it found an ECC error. Forwarding therefore patches single ways
rather than whole rows.

D0 takes its op in this order of priority:

1. Init sweep, one row per cycle after reset.
2. Fix-up, removal and clear passes of active trackers.
3. Woken chain heads and replays.
4. Admission (new lookups and Evicts).
5. Scrub and flush ops from the RAS unit, only in cycles that no other
   source wants.

Tracker ops (2 and 3) reach D0 through a round-robin stage that registers the
pick and then the op, so every tracker gets its turn. The order drains work in flight before it takes
new work.

Bypasses
--------

We use exactly these:

- The row read at the end of D0 misses the writes of the ops that were in D1
  to D4 at the time. D2 patches in the ways written by the op in D4 and by
  the two ops that wrote in the two cycles before. D3 patches in the way
  written by the op one stage ahead. The youngest write wins. This covers two
  trackers finishing on one set in consecutive cycles, and an allocation
  racing a removal on one line.
- Busy-way claims come from the same window as the rows, so a claim made by
  any op that passed D4 after the tracker registers were read is merged into
  the busy-way mask.
- Replacement bits follow the same rule. D3 takes the bits written by the op
  one stage ahead when it is on the same set.
- ECC errors found and rewritten by an op in the window are not reported
  again by a later op on the same set.

Stalls
------

We use exactly these:

- An op waits in its source until D0 picks it.
- A tracker op is bounced, with no write, no snoop and no read, when it must
  replace a valid entry and no usable victim tracker is free (``BNC_NO_VICTIM``),
  when it must allocate and every way of its set is busy, or when it would
  claim a way of a set whose queue another tracker heads (both
  ``BNC_SET_BUSY``), or when its line equals a live victim's line or the
  victim being created by the op in D4 (``BNC_VICTIM_MATCH``). The tracker
  replays the op when the cause clears.
- An Evict is never bounced and never dropped. On a victim match or a miss it
  gets Comp and changes nothing, which is right because the victim already
  holds the removed sharers. ECC correction is done in D2 on the way through,
  so no op, Evict or otherwise, is ever replayed for it.
- Nothing else stalls the pipeline. D4 results go to sinks that always accept.

A victim tracker *v* is usable by tracker *t* when it is free and either
unreserved or reserved for *t*, and it is not the one claimed by the op now in
D4. A freed victim tracker is reserved for the tracker that has waited longest
after a ``BNC_NO_VICTIM`` bounce, until that tracker's replay claims it.

Set queues
----------

A lookup that would claim a way (a hit, or a miss that allocates) and is
bounced with ``BNC_SET_BUSY`` or ``BNC_NO_VICTIM`` joins the queue of its set,
unless it waits there already. Each queue is a chain through the request
trackers, like a line's wait chain:

- A joining tracker links behind the tail of its set's queue. Every waiting
  tracker compares its set with the set of the D4 result, so the tail is
  found in the cycle of the bounce, and two joins on one set in consecutive
  cycles link in order.
- The head is the waiting tracker whose predecessor no longer waits. Only the
  head's lookup can be accepted, and acceptance takes it out of the queue.
- Only the head replays on a release in its set. A release counts from the
  head's last issue, so a way that frees while the head's replay is in the
  pipeline makes it replay again once that replay bounces. The others replay
  when they become the head.

Beside the busy-way query, D1 asks the trackers whether another tracker heads
the queue of the op's set and whether the op's own tracker waits in a queue.
D2 adds the joins made by the ops in the forwarding window, which the query
did not see, and D3 the join of the op one stage ahead. D3 bounces a lookup
that would claim a way with ``BNC_SET_BUSY`` when another tracker heads its
set's queue, or when an op in the window joined that queue and the op's own
tracker waits in none. A lookup that claims no way is never held back. A
tracker's place therefore binds every later op from the cycle of its first
bounce, and a way that frees in a queued set stays free until the head takes
it.

The queues cannot deadlock against the victim-tracker reservation. A victim
tracker always frees, because it waits only for snoop answers, engine copies
and memory writes. A victim reservation ends with the next lookup result of
its holder, whatever the result, and the holder replays once the victim
tracker is free (or once a victim of its own line finishes). A holder that a
set queue bounces therefore gives its reservation back within one pass, and
the oldest-first order moves on to the next waiter. A head is never bounced
by its own queue, only by a full set, for want of a victim tracker, or by a
victim of its line, and each of these ends with a release of a held way, a
reservation, or the victim's end. A held way is released within one
transaction, because a tracker that has looked up needs no further way or
victim tracker. Every other tracker in a queue waits only for those ahead of
it. A lookup bounced for a head that was accepted in the window joins the
queue, possibly as its new head. Because that head may have taken no way (a
ReadOnce or WritePartial whose home-owned entry was replaced meanwhile), a
tracker that joins as the head replays once at once instead of waiting for a
release.

Lookup results
--------------

A tracker writes the final directory entry at its lookup, in D4, and holds the
line lock until it completes. A broadcast or coarse invalidation therefore
writes the new owner at once, and no request sees the line until every ack
is in. Only Evicts and victim choice look at a locked line. Evicts act on
the final state, and victim choice skips busy ways. The only second passes
are the was-evicting fix-up, the removal after a memory read error, and the
clear when a line leaves the home buffer. Stashing adds its confirm and free
passes (see Cache stashing).

D3 decides the action with the table of "Manukau-HN interface", section
Directory outcomes, and D4 hands the tracker its reply kind (``RPL_*``), the
granted state, and whether a snoop, a memory read or a memory write follows.

Victim choice takes the lowest-numbered invalid way, or else the tree PLRU way
among the ways that are not busy. A lookup that claims a way touches the
replacement bits. A miss that displaces a valid entry creates a victim in D4
(old line, state and sharers, one-hot victim tracker select). Admission's CAM
probe sees the new victim in the same cycle. If a tracker on the victim's line
has not yet looked up (waiting in a source, or a woken chain head), the victim
is placed at the head of that line's chain, and the tracker replays after the
victim finishes.

Sharer encoder
--------------

The encoder sits in D3. Its ops are add, remove, set owner, set home and
clear.

- Pointer mode is exact. An add with every slot full overflows with count
  ``NUM_PTRS+1``. With ``cfg_overflow_mode`` low the entry becomes counted
  (``DIR_CNT``). With it high the entry becomes coarse (``DIR_COARSE``),
  and the group bits of the listed pointers and of the new agent are set.
- An owned entry is read as a list holding its owner in slot 0, so at one
  pointer a forwarded ReadShared overflows it in the same way.
- In pointer mode, adding an agent already listed and removing one not
  listed change nothing.
- Counted and coarse entries have no membership. An add always increments
  the count, saturating at ``NUM_CA``, and in a coarse entry always sets the
  agent's group bit. A remove always decrements and leaves the group bits
  alone, and the entry frees at zero.
- Set owner, the result of any invalidation, gives an owned entry from
  every kind, so an invalidation is the only op besides a free that clears
  group bits.

The encoder reads ``cfg_overflow_mode`` in D3 of every op, but the bit only
matters to an add that overflows a pointer entry. Every other op acts on the
kind that it reads, so a change of the bit converts nothing, and counted and
coarse entries coexist.

The encoder also reports membership, the snoop targets (a slot list, all
caching agents but one, or the set groups less one), and whether the entry
frees. Membership comes only from the slots of a pointer or owned entry. No
rule that asks whether an agent is listed reads a group bit, so an Upgrade
on a coarse entry is served as a ReadUnique with data, exactly as on a
counted one, and a ReadShared from an agent in a set group is an add like
any other.

The sharer field is ``SHR_W`` = max(``LIST_W``, ``CNT_W`` + 2) bits, where
``LIST_W`` = ``NUM_PTRS`` ``SLOT_W`` holds the pointer slots. Counted and
coarse entries keep the count in bits [``CNT_W-1`` : 0]. A coarse entry
keeps its group vector of ``NUM_GROUPS`` bits at ``SHR_GROUP_LSB`` =
``CNT_W``, and every bit above it is zero. ``NUM_GROUPS`` is the largest
power of two that fits in ``SHR_W`` - ``CNT_W`` bits and is not above
2^``PTR_W``, and the group of agent *a* is *a* >> ``GROUP_SHIFT`` with
``GROUP_SHIFT`` = ``PTR_W`` - log2(``NUM_GROUPS``). A group therefore
holds ``GROUP_SIZE`` = 2^``GROUP_SHIFT`` agent IDs, and its decode is the
top bits of the pointer, with no divide. Group bits at and above
``GROUPS_USED`` = ((``NUM_CA`` - 1) >> ``GROUP_SHIFT``) + 1 are never set.

At the default size the field is 28 bits, and a coarse entry holds the
count in bits [6:0] and 16 groups of 4 agents in bits [22:7]. Only
``NUM_PTRS`` = 1 widens the field, at the minimum set from 4 to 6 bits. The
default, maximum and layout sets keep their entry, RAM and check bit
widths. The values at every set are in "Manukau-HN interface", section
Directory entry.

The overflow's group vector is a one-hot decode of the top bits of each
slot's pointer and of the new agent, ORed together, which D3 absorbs beside
the slot update. A coarse entry's snoop job needs no decode, because the
stored vector is the job's list. Coarse writes are forwarded through the
same D2 and D3 patches as every other way write. The agents whose groups
an overflow sets are ``NUM_PTRS`` + 1 distinct caching agents, so a coarse
job always has at least one snoop, even with the requester left out.

ECC
---

D1 computes the syndrome of every way. D2 corrects single errors and replaces
uncorrectable ways with an invalid entry before the tag compare, and marks
every erroneous way for rewriting in D4. One event per op is passed on, the
lowest-numbered uncorrectable way first. The replacement bits carry no code,
because a flipped bit only changes a replacement choice.

Trackers
========

``NUM_TRK`` trackers, of which the top two (``NUM_TRK-2`` and ``NUM_TRK-1``)
serve victims. Tracker *t* owns line *t* of the data buffer and AXI ID *t*, so
write-back space is claimed with the tracker. Each tracker holds the line
address, requester and txn, opcode, QoS, set and way, chain link and flow
state.

A tracker goes through these steps:

1. Allocation by admission. On a CAM hit it becomes the tail of its line's
   chain and waits, otherwise it is the head. A WritePartial sends its
   DBIDResp now.
2. Lookup, when it is the chain head. Bounced lookups replay when their cause
   clears.
3. After the lookup, in parallel as needed: the snoop job runs to its
   summary, the memory read returns, write data arrives.
4. Fallbacks on the summary. A forward answered "not forwarded" issues a
   memory read and replies itself. SnpFwdShared answered was-evicting
   issues one removal pass for the old owner. Dirty data received from
   SnpFwdShared or SnpInvData is written to memory. A read error sends
   CompData with ``STS_DATA_ERR`` and, for ReadShared, ReadUnique and Upgrade,
   one removal pass for the requester.
5. Reply. Data or Comp that follows an invalidation leaves only after every
   ack.
6. Lock release, on CompAck for ReadShared, ReadUnique and Upgrade, when the
   memory port has taken the write for a write, and at the reply otherwise.
   The successor in the chain is then woken.
7. Free, after the last AXI response (B or the last R beat) and once the data
   buffer line has no pending read, so an AXI ID is never reused early.

The busy-way mask of a set, queried from D1, has a bit for every way locked by
an active tracker or claimed by a lookup in the forwarding window.

The directory ops, responses, CompData requests and memory requests of the
trackers leave through round-robin output stages of two registers. The first
holds the one-hot pick and the second the payload, which is selected from the
registered pick, so the wide payload select never follows the arbiter. A
tracker is granted when its payload is taken, and one that has dropped its
request by then leaves an empty cycle. Each of these streams therefore takes
one cycle more than the way release bus and the victim trackers' snoop jobs,
which keep a single register.

Two fields are cleared behind the output registers, from their registered
contents, so the arbiters and payloads are unchanged:

- A Comp in state I leaves with ``htxn`` zero. These are the Comps of
  WriteBack and WritePartial (a WriteStash served as one included) and the
  writer's Comp of a WriteStash. The Comp that grants an Upgrade is the only
  Comp in state E, and it keeps its tracker for the CompAck. The mesh port
  builds the Comps of Evicts and of request errors with ``htxn`` zero.
- A CompData request with ``STS_DATA_ERR`` carries state I.

Admission
=========

Admission takes one request per cycle, in order, from the request buffer.
The buffer keeps a copy of its head entry in a register of its own, so the
decode, the CAM probe and the allocation start from flops and not from the
buffer's read multiplexer. The copy is loaded as the entry becomes the head,
from the input flit when the buffer is empty, and costs no cycle.

- It checks the source and opcode against the source kind, the source and
  target of a WriteStash, the slice bits, and the atomic operation, size and
  alignment, in that order. A failure gets Comp
  with ``STS_REQ_ERR`` and is logged.
- An Evict goes straight to the directory as ``DOP_EVICT``, after reserving a
  place in the Evict completion queue (``ECOMP_DEPTH`` = 8 places, freed by
  ``ecomp_release`` when the Comp leaves).
- Any other request probes the tracker CAM, which includes live victims, and
  takes a free request tracker. A chain head's lookup goes to D0, a
  chain member waits.
- A request without a tracker for its class gets RetryAck. Per agent and
  class, a pending-retry count is kept. A freed tracker is reserved for a
  grant while retries pend, and CreditGrant goes to the next agent in round
  robin within the class chosen by the low-class weight.
- The engine's resident-line CAM is probed in the same cycle as the tracker
  CAM. An atomic whose line is resident, and whose line has no tracker or an
  atomic at the tail, joins the queue and sends no lookup.
- While a flush holds it (``admit_hold``), every request but an Evict gets
  RetryAck and no grant is committed. A granted request gives its
  reservation back and counts as a pending retry again, so the flush never
  waits on a reservation. Under the hold admission takes a request only
  while its op register is empty, which leaves every other D0 cycle to the
  flush walk when Evicts arrive back to back.

The round-robin pickers are rotating find-first trees, one mux level per index
bit, so the pick stays within the cycle at 128 trackers and 272 agents.

Snoop engine
============

Jobs come from D3 (always accepted, so a forward snoop leaves one cycle after
the decision) and from the victim trackers, and with stashing also from the
request trackers (see Cache stashing). Each tracker has at most one job.

- A single-target job that finds the engine idle passes straight to the snoop
  output register.
- A job's mode is two bits (``SJOB_MODE_W``): ``SJOB_LIST``,
  ``SJOB_BCAST`` or ``SJOB_COARSE``, on both job inputs.
- Other jobs wait in the list queue (single and pointer-list jobs) or the
  broadcast group (broadcast and coarse jobs). When both wait, they take the
  channel in turn. The jobs of the broadcast group share their turns round
  robin. A broadcast job steps through caching agents ``0 .. NUM_CA-1``,
  skipping the excluded one.
- The channel carries one snoop per cycle under credit.
- The broadcast cursor and skip flags of a job from D3 are loaded one cycle
  after the job, from registered copies, because the excluded agent leaves
  the sharer encoder late. The broadcast group registers its candidate, so a
  job is served two cycles after it starts at the earliest.
- The expected ack count is set when the job starts (valid slots less the
  excluded agent, or ``NUM_CA`` less one if the excluded agent is a caching
  agent), so early answers cannot underflow it. SnpResp counts on arrival,
  SnpRespData once, on beat 1.
- When the count reaches zero the tracker gets a one-cycle done pulse and a
  summary that holds until the tracker's next job: data received, not
  forwarded, was-evicting, and a copy kept (some answer with a final state
  other than I).

A coarse job brings its group vector in bits [``NUM_GROUPS-1`` : 0] of the
job's list field and its exclusion in ``excl_valid`` and ``excl``, exactly
as a broadcast job does. D3 leaves out the requester of a caching agent's
ReadUnique or Upgrade and nobody else, as for a broadcast. The engine keeps
a group vector per job beside the broadcast cursor. The cursor starts at the
first agent of the lowest set group and steps by one within a group. From
the last agent of a group it jumps to the first agent of the next set group
above, found by a find-first over the vector, so a clear group costs no
cycle. It skips the excluded agent as a broadcast does and never passes
agent ``NUM_CA-1``, so the job ends with the highest agent below ``NUM_CA``
in its highest set group. A coarse job therefore sends one snoop in each of
its turns, in ascending agent order, and never more snoops than a broadcast
of the same request. Because coarse jobs take the broadcast group's turns,
the alternation with the list queue and the broadcast bound of "Manukau-HN
interface" hold unchanged. Its cursor is loaded a cycle after the job from
registered copies, for the same reason as a broadcast's.

A coarse job needs no count of its agents when it starts. It counts each of
its snoops as the snoop enters the issue stage, a cycle after its serve,
lowers the count for each answer, and closes once it has nothing left to
issue, no snoop in flight and a count of zero. An answer can never come
before its snoop is counted, so the count cannot underflow, and the done
pulse and summary behave as for every other job. This keeps a popcount of
``NUM_GROUPS`` bits out of the D3 handover and out of the load cycle. The
engine keeps a group vector and two state bits per tracker, which is
``NUM_TRK`` times (``NUM_GROUPS`` + 2) flops plus ``NUM_GROUPS`` + 2 for the
load copy: 1,170 at the default size, 4,386 at the maximum and 68 at the
minimum. A coarse job costs no extra cycle. Like a broadcast, a coarse job
from D3 is first served two cycles after it starts. The find-first that
jumps to the next set group feeds only the per-tracker cursors, so it
stays off the path from the group select to the job RAM.

Line data buffer
================

Line *t* is rows 2 *t* and 2 *t* + 1 of a 1R1W RAM of 256-bit rows with byte
write enables.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Port
     - Users
     - Rule
   * - Write
     - data in, AXI R, atomic engine
     - Data in is never refused, so it wins, and AXI R waits with ``RREADY``
       low. The engine's copies take the cycles left over.
   * - Read
     - CompData out, AXI W, atomic engine
     - Round robin. ``dbuf_busy[t]`` is high while a CompData or W read of
       line *t* is pending.

A requester-byte mask per line is cleared at allocation. WriteData sets the
mask for its enabled bytes. SnpRespData and memory read data write only the
bytes outside the mask, so a partial write merges the same way whichever data
arrives first.

Two reads are cleared on their way from the RAM to the output queues. A
CompData beat with ``STS_DATA_ERR`` is zero, and a W beat is zero in every byte
whose strobe is low. The error flag and the strobes are loaded into registers
with the read request, so only an AND follows the RAM output. We clear the data
here and not as it is written, because a failed read may have written a good
beat 0 before the error on beat 1.

An atomic's operand beat is not written here. The buffer marks atomic
trackers at allocation and drops their WriteData, which the engine keeps in
its operand rows, so the line's mask stays empty, fill data writes the whole
line, and the old value is never overwritten by the operand. Engine copies
from the home buffer write only the bytes outside the mask, so a WritePartial
on a home-owned line merges the same way whichever arrives first.

Memory port
===========

The memory port takes reads from D3 (always accepted, queued behind the
``MAX_RD`` limit) and reads and writes from trackers (accepted once held in
order). A CAM over outstanding transactions keeps per-line order:

- A read waits for an older write's B to the same line.
- A write waits for an older read's last beat or an older write's B to the
  same line.

A line is one INCR burst of two 32-byte beats at ``{line, 6'b0}``. Read data
goes to the data buffer through a two-entry R buffer whose head is a register
of its own, for the same reason as the request buffer: the data buffer's
write select, byte mask and read hazard check start from flops. The read
completion is reported once the last beat is in the buffer, with an error
flag if any beat had SLVERR or DECERR.
Write completions are reported on B. Every error response is also logged.

Victim engine
=============

A miss that replaces a valid entry moves the old entry into a free victim
tracker in D4, and the new line takes the way at once. The victim tracker
invalidates the sharers (the list, a broadcast, or the set groups of a coarse
entry, with no exclusion), recalls an owner with SnpInvData, writes dirty data
from its own buffer line to memory, and frees. A home-owned victim instead
asks the engine to copy the home buffer line into its buffer line and release
it, then writes it to memory. The engine's own replacement of a resident line
runs the same way: a ``DOP_REPLACE`` op clears the entry in D3 and creates the
victim in D4. Victims need only snoop answers, engine copies and memory
writes, which always drain, so they always finish.

Far-atomic engine
=================

The engine holds ``AMO_LINES`` = 32 lines in M. ``mkh_amo_slots`` keeps the
resident-line CAM (line, valid, reserved for a fill, leaving), a count of
atomics bound to each line, and an age matrix for LRU. A use reaches the age
matrix one cycle late to keep the issue pick off its update, which changes no
choice, because the used line is busy in the issue stage or still holds its
filling tracker in that cycle. Admission probes the CAM beside the tracker
CAM.

The use counts are also updated one cycle late, from registered bind and
issue events, so neither the admission decision nor the issue pick reaches a
counter. The lag is covered in the replacement choice:

- A line with a bind registered and not yet counted is not a candidate, so a
  line that has just been bound is never chosen.
- A late issue leaves the count one too high for a cycle, which only holds the
  line back from replacement for that cycle.
- A fill restarts the count and drops a late event of its slot in the same
  cycle, which belongs to the line that left.

Atomics use the tracker chain as their per-line queue. Every atomic gets
DBIDResp at allocation, and its operand beat goes to a per-tracker operand
row. A queued atomic (one that joined a resident line) issues once it heads
the chain and its operand is in, and it releases the line's lock in the same
cycle, so the next atomic of the line can issue one cycle later. Any other
request on the line chains behind the atomics and waits for them. An atomic
that is not queued looks the line up like any other request:

- Home owned: a bind job tells the engine its line, then it issues.
- Anything else: D3 writes the entry home owned and starts the snoops and the
  memory read of the fill table. An owner's data arrives with its
  SnpRespData, otherwise the tracker reads memory after the summary. A fill
  job copies the tracker's buffer line into a free home buffer line and adds
  the line to the CAM, then the atomic issues.
- A read error sends the error reply once the operand is in, and a
  ``DOP_CLEAR`` pass. Nothing is filled, and the line stays held until
  every snoop of the lookup has been answered.

``mkh_amo_issue`` picks one ready tracker per cycle round robin and reads its
operand row and request fields. The issue goes to ``mkh_amo_exec`` in the next
cycle with a place in the result queue already reserved. Results come back in
issue order, take the requester fields from a queue kept in the same order,
and alternate with the data buffer's CompData beats toward the mesh port.

The error reply of a failed fill has a single register, in which it waits
for a cycle without a result. No error pick is made while a reply is in the
issue stage or in that register. The error pick leaves its own result slot
empty, so the wait lasts at most four cycles.

``mkh_amo_job`` moves data between the data buffer and the home buffer for
the trackers. Jobs are bind, fill, copy, copy and release, and merge. The
unit is a pipeline, so the next job's lookup overlaps the current job's
beats:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - Pick
     - Round robin over the trackers that request a job and are not in the
       unit, with only the oldest waiting fill taking part. The requests and
       their kinds are registered at the unit's input, which keeps the
       trackers' state off the pick and the fill order.
   * - Line
     - Reads the tracker's line.
   * - Lookup
     - Probes the resident lines, or takes a free line for a fill. Binds,
       and copies or merges of a line that is not resident, end here.
   * - Table
     - Four entries hold fills, copies and merges until they are done. A
       copy or merge waits in its entry until no atomic is in flight on its
       line.
   * - Beats
     - One job at a time requests its two beats, one per cycle, from the
       data buffer (fill, merge) or from the home buffer (copy).
   * - Done
     - One job per cycle sends its slot update (fill, release, bind), and
       its tracker sees it done one cycle later.

A copy or merge that waits for its line does not hold up the jobs behind
it, because any entry with a ready job can request its beats next. The beat
requests go round robin over the ready entries. A waiting job starts its
beats once its line has no atomic in flight, and a copy checks this again at
each home buffer read. While a copy has its turn at the read port, atomic
issue is blocked, so the read gets the port and a busy line drains.
Back-to-back fills take a line every three cycles, and their beats take two. A tracker's request drops in the cycle
after its job is done, so the unit keeps the tracker marked as in the unit for
one more cycle and never picks it again from the registered copy.

We keep the jobs of one line in order by holding a job in the lookup stage
while the table holds a job of the same line. The probe then also sees the
line as the earlier job leaves it. A job in the lookup stage also waits for a
free table entry and for room in the stage that ends short jobs.

Each stream of beats is in order. Data buffer reads return in request order,
so a queue of table entries in that order gives each returning beat its home
buffer slot. Home buffer reads return a fixed time later and cannot wait,
so they land in a four-beat skid queue, and a read is requested only while
the queue has room for every read on its way. Each port has one user in the
unit, so two jobs never meet on a port.

A fill is passed over while no home buffer line is free, so it never blocks
the copy that frees one. A fill is also not picked while another fill is in
the line or lookup stage, because the free-line flag does not yet count that
fill's line. Recalls use the jobs as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Request on a home-owned line
     - Steps after the lookup
   * - ReadShared
     - Copy and release, memory write, CompData E
   * - ReadUnique, Upgrade
     - Copy and release, CompData M
   * - ReadOnce
     - Copy, CompData I
   * - WritePartial
     - Copy outside the requester's bytes, both WriteData beats in, merge
       back into the home buffer, Comp
   * - Home-owned victim
     - Copy and release, memory write

When a fill finds every line taken and no line leaving, the engine sends the
least recently used line with no atomic bound to D0 as ``DOP_REPLACE``. A
replacement that the directory refuses is tried again after a short hold.
``mkh_amo_slots`` marks a line refused with ``BNC_SET_BUSY`` and leaves it out
of the choice. The marks are dropped when a replacement is taken or every
candidate is marked. D3 reports ``BNC_NO_VICTIM`` for a replacement refused
only for want of a victim tracker, and ``BNC_SET_BUSY`` for one refused for
its entry. The first kind takes one place in the victim trackers' queue under
the index the op carries (``NUM_TRK-1``). The victim tracker reserved for it
is kept until the next replacement result, or until no fill or flush needs a
line (``eop_want`` low), so a reservation never waits for a replacement that
will not come. The replacement holds at most one victim tracker that way, and
the other one keeps serving the queue, so the trackers that the engine waits
for (the atomics queued on resident lines) still finish.

Fills take lines in the order in which their requests reach
``mkh_amo_job``. Every tracker's path from the data buffer write, the memory
read completion and the snoop summary to its fill request has the same
length. A fill request therefore reaches the unit's input register four
cycles after the fill's ready cycle at the ports, and this is the order in
which the fills became ready. Fills whose requests reach the unit in the same
cycle go from the lowest tracker index up.

- A fill request seen for the first time is an arrival. Only one fill may be
  picked at a time, the oldest one.
- When no fill waits from an earlier cycle, the oldest is the arrival with
  the lowest index, and it can be picked in its arrival cycle. A fill that
  finds a free line therefore gets no extra cycle.
- Every arrival of the cycle gets the same group stamp, taken from a counter
  that steps once per cycle with arrivals. The head stamp names the oldest
  open group, and the oldest fill is the lowest-index waiting member of that
  group, found by a prefix OR rather than an index encode.
- The stamps, the head flags and the queue-open flag are kept from
  registered state alone, so the pick never feeds them. A head group whose
  last member was picked, or whose only member was picked as it arrived, is
  empty for one cycle and is passed over. In that cycle the picked fill sits
  in the line stage and holds back every other fill anyway, so the pass
  costs no cycle. Only the head group can be empty.
- At most ``NUM_TRK`` groups are open, so stamps of ``TRK_W`` + 1 bits are
  compared for equality only. Each tracker's head flag is compared against
  the current and the next head stamp a cycle ahead, so the pick sees no
  stamp compare. The stamps, flags and arrival flags take about ``NUM_TRK``
  (``TRK_W`` + 3) registers, against ``NUM_TRK`` squared for an age matrix.

The ready cycle of a memory fill is the cycle in which its last R beat
counts, which can be later than its handshake. A handshake in the cycle of
beat 0 of an owner's SnpRespData, with beat 1 in the next cycle, counts in the
cycle after beat 1. The owner's fill is then ready first, although the R
handshake came one cycle before the owner's beat 1. The testbench checker
``mkh_fill_ready_sva`` follows the R beats under this rule and fails any fill
request that reaches the job unit at another distance from its ready cycle.

A fill that has been started holds its reserved line and no longer counts as
waiting, so taking the last free line sends no replacement.

When the victim of a home-owned entry is created, the engine marks its line
leaving. Atomics bound to that line and not yet issued drop back to a lookup,
and so do atomics bound to a line that a recall's copy releases, before that
home buffer line can be filled again. No atomic issues in the cycle of the
creation, and a successor whose predecessor leaves in that cycle counts as a
head, so the victim is placed ahead of the line's first waiting tracker and
the line keeps one tail. Because the replacement clears the entry in D3 and
creates the victim in D4 of the same op, a miss cannot pick the way in
between, and D3's comparison with live victims and the one in D4 keeps a
second victim of the line from being created. No atomic issues in the cycle
after the creation either, in which the line is marked leaving, so the issue
pick reads only registered leaving lines and not the victim's line compare.

No replacement starts while a home-owned victim is in D4 or in the cycle
after it, and the replacement candidate leaves out a line from its first
leaving cycle. The leaving mark and the candidate are both registered, so
without this a fill could send a second line out although one is already
leaving, or send the leaving line itself, which D3 only bounces.

The flush hook is ``flush_req`` in and ``flush_done`` out. While
``flush_req`` is high the CAM reports no resident line to admission and the
engine replaces every resident line in turn. ``flush_done`` is high while
``flush_req`` is high, no line is resident or being filled, no job runs and
no atomic is in flight. ``DOP`` code 6 is left to the RAS unit's flush walk.

The home buffer in ``mkh_amo_exec`` is 64 rows of 256 bits (row = slot and
beat) behind ``mkh_ram_1r1w``, read data one cycle after the read. The ALU
pipeline has five stages:

- Issue (cycle 0) reads the row.
- Load (1) picks the 128-bit lane of addr[4] and aligns the operand and the
  compare value.
- Execute (2) runs the ALU on 8-bit blocks of the lane in place, so no word
  is moved and no carry crosses a block edge in this stage. Each block gives
  its sum without and with a carry in, with a generate and a propagate term.
  For MIN and MAX the same terms are the borrows of old value minus operand,
  and for CAS the block's masked equality.
- Commit (3) chains the block terms within a word, or within a double word
  for a 64-bit op, picks each block's sum, or the old or new lane for MIN,
  MAX and CAS, then writes the op's *n* bytes and drives the result, so the
  result latency is 3 cycles. Beat reads take 2 cycles. The add is split this
  way because the forwarding loop from commit back to the ALU input met the
  clock only when synthesis happened to build a fast adder. With the block
  terms registered ahead of the chain, that loop holds one block's add,
  whatever adder synthesis builds.
- Retire (4) keeps the written lane one more cycle.

An atomic one cycle behind another on the same lane takes the commit lane's
bytes at the ALU input, two behind merges the commit lane in load, and three
behind merges the retire lane in load, because its read met the lane write in
the same cycle. ``busy`` of a line is high from the cycle after an issue
through its lane write, so the engine counts the issue cycle and the next as
busy itself. An error reply holds no line and marks none busy.

Cache stashing
==============

Stashing adds one flow to the request trackers and a few fields, ops and
paths to the units around them. The flow is specified in "Manukau-HN
interface", section Cache stashing. This section is the design that the
stashing RTL follows.

- Mesh port. The request unpack adds ``stash_tgt`` and the response unpack
  adds ``txn``, at the offsets of ``mkh_defs.vh``. No outgoing flit changes.
- Admission. WriteStash passes the opcode check from an I/O source only. A
  WriteStash from a caching agent, or with ``stash_tgt`` at or above
  ``NUM_CA``, fails with ``AERR_STASH``. That check follows the opcode check
  and comes before the slice check, and it does not look at the enable. The
  enable ``cfg_stash_en`` comes from a flop of the RAS unit (``STASH_EN``).
  While it is low, admission allocates a WriteStash with the opcode
  ``REQ_WRITE_PARTIAL``, so no unit behind admission sees the stash. The
  tracker keeps ``stash_tgt`` with its other request fields.
- Directory. D3 decides a WriteStash lookup as a WritePartial for its snoops
  (SnpInv to the list, to every caching agent or to the set groups of a coarse
  entry with no exclusion, SnpInvData to an owner), and as a read miss for its
  way (allocation, victim, bounces and set queue). It writes ``DIR_STASH``
  with the target in slot 0 and launches no memory read. A home-owned line is
  decided exactly as for WritePartial. ``DOP_STASH_CONFIRM`` rewrites the
  tracker's held way from ``DIR_STASH`` to ``DIR_OWN`` with the same slot, and
  ``DOP_STASH_FREE`` writes it invalid. Both are tracker passes, decided in D3
  on the entry as the forwarding window leaves it, and a pass that does not
  find ``DIR_STASH`` on its line writes nothing. An Evict that finds
  ``DIR_STASH`` gets its Comp and writes nothing, and D3 decodes that case
  ahead of the sharer encoder's remove. ``DOP_W`` is 4 bits for the two new
  ops.
- Trackers. After the lookup a stash tracker waits for its snoop summary and
  both data beats. It then reads memory through its memory request stage
  unless the owner sent data or the requester-byte mask is full. Once the
  line is complete it sends Comp to the writer and its offer job. The answer
  comes back in the summary, where ``SUM_KEPT`` set means an accept, and the
  tracker takes the target's ``txn`` from the SnpResp that carries its own
  ``htxn``. An accept sends the CompData request and the confirm pass and
  waits for the CompAck. A decline sends the free pass and the full-line
  write. A read error skips the offer and sends the free pass, the write
  with the mask as strobes, and the Comp once the write is held in order.
- Snoop engine. The tracker job input takes jobs from the request trackers
  as well as from the two victim trackers, through a round-robin arbiter
  with one job per cycle. A tracker has at most one job at a time. The offer
  is a single-target job with opcode ``SNP_STASH`` and no exclusion, so it
  is counted and summarized like any list job.
- Line data buffer. Memory read data already writes only the bytes outside
  the requester mask, which merges the writer's bytes over memory with no
  new logic. The CompData to the target is read from the tracker's line
  like any CompData, with state M and every byte enable set.

RAS and configuration
=====================

The unit holds the registers of "Manukau-HN registers" and sits beside the
pipeline rather than in it. Every signal that it sends to admission and the
directory leaves a register, so it adds at most one gate to their paths (the
admission hold and the injection mask).

- APB. The decode and read mux work in the first cycle of the access phase,
  and ``PREADY``, ``PSLVERR`` and ``PRDATA`` leave registers in the second.
- Configuration. ``QOS`` drives ``cfg_low_weight`` and ``cfg_high_reserve``
  of admission directly. ``FEATURE_CTRL`` drives ``cfg_stash_en`` of
  admission and ``cfg_overflow_mode`` of the directory, where the sharer
  encoder reads it in D3.
- Logs. The ECC events come from D4, the memory errors from the memory port
  (tracker, line, response, once per read) and the refusals from admission
  (code, source, txn, address). Each event updates its count, log and
  interrupt bit in the next cycle.
- Error injection. ``ERR_INJECT`` holds a flip mask over the code word,
  decoded when the register is written. The D4 commit XORs it into the code
  word of the next entry write and returns ``inj_taken``, which clears
  ``ARM``. The window keeps the clean entry.

Scrub and flush share one op port into D0 (``s_rop``), which the directory
serves only when no tracker op, home buffer replacement or admission op wants
the cycle. A scrub op (``DOP_SCRUB``) reads a row and does nothing else, so the
D2 repair rewrites its error ways and D4 reports the event.

The flush sequencer goes through four states:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Work
   * - Drain
     - ``admit_hold`` is high. Admission retries every request but an Evict
       and sends no grant. The state ends once every tracker is free.
   * - Engine
     - ``amo_flush_req`` is high until the engine answers ``amo_flush_done``
       and the trackers are free again.
   * - Walk
     - One ``DOP_FLUSH`` op per set, issued back to back.
   * - Finish
     - Waits for both victim trackers to be free, then sets ``DONE`` and the
       interrupt bit and drops ``admit_hold`` on the same clock edge.

A flush op reads its row in D0 to D2 like any op. D3 takes the lowest valid
way that no transaction holds, writes it invalid and creates a victim for the
old entry, as a replacing miss does. The result tells the sequencer
whether the set needs another op: more valid ways are left, a valid way was
busy, or no victim tracker was free. Such a result rewinds the walk to that
set. The ops issued behind it are repeated, which costs only cycles, because
a flushed way reads invalid. The walk ends when the last set has been issued
with no rewind and no op is in flight. With two victim trackers the walk
takes about one cycle per set plus the victim time of every valid entry.

A flush op carries tag zero, so its line compare with the op behind it means
nothing, and D3 ignores the line patch from a flush op ahead. The way patch
still applies, so an Evict right behind a flush op finds the way invalid and
sees the new victim. The flush victim is selected beside the replacement
victim and merged after the D4 registers, so the flush adds no logic to the
way select path of D3.

On the release 1.0 RTL, ``make synth-unit UNIT=mkh_ras`` met 2.5 ns at the
default size with 498 ps of slack and no failing endpoint (2,124 cells, 483
registers). No run on the release 1.1 RTL, which added ``FEATURE_CTRL``,
is recorded.

Reset and init
==============

Reset clears every control register. After reset, D0 issues ``DOP_INIT`` for
one row per cycle, and D4 writes the row as all zeros, which is every way
invalid with a clean code. ``init_done`` rises after the last row, and only
then does the mesh port return request credits. Response and data credits are
returned right after reset.

Storage
=======

An entry is 3 state bits, a tag of ``48 - 6 - 4 - clog2(NUM_SETS)`` bits and
``SHR_W`` sharer bits (see Sharer encoder), plus the SECDED check bits for
that width. At the default sizes that is 57 data bits and 7 check bits, and
one more data bit would need 8. At the minimum set it is 41 data bits and 7
check bits, two data bits more than with pointer slots alone.

.. list-table::
   :header-rows: 1
   :widths: 28 20 22 30

   * - Array
     - Size (default)
     - Bits
     - Macros (default, layout)
   * - Directory
     - 4096 x 1039
     - 4.26 Mbit
     - 1088 of 64x64, 144 of 64x64
   * - Line data buffer
     - 128 x 256
     - 32 Kbit
     - 8 of 64x64, 4 of 64x64
   * - Snoop job payloads
     - 64 x 88
     - 5.6 Kbit
     - 2 of 64x64, flops at the layout size
   * - Operand rows (engine)
     - 64 x 256
     - 16 Kbit
     - 4 of 64x64, 6 of 32x46
   * - Atomic request fields (engine)
     - 64 x 28
     - 1.8 Kbit
     - flops
   * - Home buffer
     - 64 x 256
     - 16 Kbit
     - 4 of 64x64

Synthesis counted 29,980 registers at the default size (``make synth``) in
an early build without the far-atomic engine and the RAS unit, mostly
tracker, admission and data buffer state. On the release 1.1 RTL ``make
synth`` counts 49,955 registers, and we have not broken that count down by
unit.

``mkh_ram_1r1w`` is the only module that knows about macros. An array of up
to 4,096 bits stays in flops. A larger one is tiled from the PDK's 1R1W
register-file macros with a bit write mask: 64 words of 64 bits, or 32x46 for
32 rows or fewer. Columns are the width divided by the macro width, rounded up,
and banks the depth divided by the macro depth. Reads return the old contents
when the same address is written in the same cycle, which is what the
directory's forwarding assumes.

At 512 sets the tag is 29 bits and an entry 60 data and 8 check bits, so a row
is 1,103 bits and the directory takes 18 columns by 8 banks, 144 macros (about
33,700 square microns).

The PDK also has a 128x64 register file, which we do not use. Its M4 signal
pins end 24 nm from the 96 nm wide M4 power rails inside the abstract, and the
technology asks for 72 nm between a wide rail and any other M4 shape. Every
wire or via that reaches such a pin is therefore a spacing violation, whatever
the floorplan, grid or orientation. The 64x64 abstract keeps 72 nm there. With
128x64 banks, ``make pnr`` had 8,508 router violations after its third
iteration, 6,294 of them at directory macro pins beside a rail.

In the layout the directory columns stand in pairs, the left one mirrored, so
that the pin edges of both face one channel of standard-cell rows 15 um wide.
The read mux and write fan-out of the two columns are placed in that channel,
next to the pins. We first tried the columns side by side with their pins in
gaps of 0.6 um beyond the halos, which hold no cells. At eight banks the
global router of ``make pnr`` was then left with about 165,000 tracks of
overflow after five rounds, and the read path from the bank select missed
the clock by 2.9 ns after placement, before timing repair. The arrays are
placed by bank and column from their instance names
(``syn/macro_placement.tcl``), so a RAM that is added needs no new layout
settings.
