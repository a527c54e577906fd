==============
Formal proofs
==============

We prove the slot-allocation invariants of the sharer encoder and of the
directory pipeline at four caching agents, two pointers and four sets, both
for every reachable state, and
the home buffer line table and the fill queue of the far-atomic engine. The
directory and encoder jobs run at this size, and the engine's jobs at the
sizes given in their sections:

.. list-table::
   :header-rows: 1

   * - NUM_CA
     - NUM_IO
     - NUM_PTRS
     - NUM_SETS
     - NUM_WAYS
     - NUM_TRK
     - MAX_RD
   * - 4
     - 1
     - 2
     - 4
     - 2 (4 in the testbench)
     - 16
     - 14

Each proof has a harness in ``formal/`` that drives the unit with legal
stimulus and keeps an abstract model of the entries beside it. The directory
harness drives tracker and admission ops only. The ports of the RAS unit's
scrub and flush ops, the far-atomic engine's replacement op and error
injection are tied off, so those ops are not covered by the directory proofs. The harness
states every property as a clocked assertion of one expression, which is the
form the proof front end accepts. A random testbench (``tb_formal``) runs the
same harnesses in the simulator, with the properties written again as
concurrent assertions in bound checkers, so every property is also checked
over many thousands of cycles and after resets in mid-traffic.

Results
=======

.. list-table::
   :header-rows: 1

   * - Job
     - Unit
     - Engine
     - Result
     - Run time
   * - ``sharer_enc.sby prove``
     - sharer encoder
     - abc pdr
     - full proof, passes
     - 20 s
   * - ``sharer_enc.sby cover``
     - sharer encoder
     - smtbmc yices, depth 12
     - all 6 cover points reached by step 6
     - 5 s
   * - ``dir.sby induct``
     - directory pipeline, 2 ways
     - smtbmc bitwuzla, k-induction depth 2
     - full proof, passes
     - 3 min 0 s
   * - ``dir.sby bmc``
     - directory pipeline, 2 ways
     - abc bmc3
     - bounded proof to depth 20, passes, not part of ``make formal``
     - 4 min 26 s
   * - ``dir.sby pdr``
     - directory pipeline, 2 ways
     - abc pdr
     - 7 of 34 properties proved after 11 min, not part of ``make formal``
     - stopped
   * - ``dir.sby cover``
     - directory pipeline, 2 ways
     - smtbmc yices, depth 21
     - all 7 cover points reached, the first victim at step 19
     - 5 min 30 s
   * - ``amo_slots.sby pair``
     - home buffer line table, 32 slots
     - smtbmc yices, k-induction depth 1
     - full proof of ``a_line_once``, passes
     - 8 s
   * - ``amo_slots.sby prove``
     - home buffer line table, 32 slots
     - smtbmc yices, k-induction depth 1
     - full proof, passes
     - 41 s
   * - ``amo_slots.sby cover``
     - home buffer line table
     - smtbmc yices, depth 8
     - all 7 cover points reached by step 4
     - 14 s
   * - ``fill_queue.sby bmc``
     - fill queue, 4 trackers
     - abc bmc3
     - bounded proof to depth 16, passes
     - 1 min 45 s
   * - ``fill_queue.sby prove``
     - fill queue, 4 trackers
     - abc pdr
     - no result after 19 min, not part of ``make formal``
     - stopped
   * - ``fill_queue.sby cover``
     - fill queue
     - smtbmc yices, depth 16
     - all 4 cover points reached by step 3
     - 1 s
   * - ``tb_formal``, seeds 1 to 3
     - both, 2 and 4 ways
     - simulator, 8 segments of 2,500 cycles
     - passes, every scenario count above zero
     - 2 to 6 s per seed

Depth counts clock cycles from reset. The directory's init sweep takes the
first 10 of them, since no op is accepted until ``init_done``, and an op
issued at D0 writes its entry 4 cycles later. The bounded directory job
therefore checks the D4 result of every sequence of up to 6 ops issued back
to back after the sweep. It is kept as a cross-check of the induction.

Run times are wall times on the shared machine (8 cores). The encoder
and ``tb_formal`` rows come from ``make -j3 formal-enc formal-dir
formal-sva`` at a load average of 80 to 110. The directory's induction and
cover rows come from ``make formal-dir`` at a load average of 35 to 50,
its bounded row from the same target before the induction replaced it, at
about 60, and its pdr row from a single run at about 80. The line table and fill queue
rows come from ``make formal-slots`` and ``make formal-fill``, rerun after
the job unit became a pipeline, at a load average of 2 to 60. A sequential
``make formal`` needs the sum of the jobs, well past five minutes, most of
it in the directory's jobs.

Sharer encoder
==============

The harness feeds one entry through ``mkh_sharer_enc`` and back into a
register every cycle, so a sequence of ops runs on one entry. The abstract
model holds the mode and the exact set of caching agents that hold the line,
counted mode included, plus the adds and removes since the last overflow.
Ops follow the protocol. In counted mode an add comes only from an agent that
does not hold the line and a remove only from one that does, because the
encoder cannot tell them apart there. A home-owned line takes no add. In
pointer mode an add of a listed agent and a remove of an unlisted one are
allowed, and must change nothing.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_no_duplicate``
     - A pointer or owner entry never lists one agent in two slots.
   * - ``a_mode``
     - The entry state equals the model's mode (invalid, pointer, counted,
       owned, home).
   * - ``a_pointer_exact``
     - A pointer or owner entry lists exactly the agents added and not
       removed.
   * - ``a_owner_form``
     - An owned entry holds its owner in slot 0 and nothing else.
   * - ``a_count_ops``
     - A counted entry's count equals NUM_PTRS + 1 plus the adds minus the
       removes since it overflowed.
   * - ``a_count_holders``
     - The same count equals the number of agents that hold the line.
   * - ``a_free_at_zero``
     - The entry is invalid exactly when no agent holds the line and the
       home does not own it.
   * - ``a_frees``
     - ``frees`` is high exactly on the op that takes the last sharer away.
   * - ``a_member``, ``a_targets``, ``a_bcast``, ``a_any_target``
     - Membership and snoop targets match the model, with the requester left
       out of the list.

Set owner always gives the owned state, which is pointer mode with one slot,
whatever the entry held before. Overflow happens on the add that would need
slot NUM_PTRS + 1. The cover points show overflow, a full count (NUM_CA), a
counted entry freed by its last remove, counted to owned, owned to shared and
a list freed by its last remove.

Directory pipeline
==================

The harness drives ``mkh_dir`` on both op sources. Tracker ops (``s_top``)
are lookups, removes and clears, and admission ops (``s_aop``) are lookups
and Evicts. Any op can be issued on any cycle after ``init_done``. An
admission op held by a tracker op keeps its payload until it is taken.
ReadShared, ReadUnique, Upgrade, WriteBack, Evict and remove come from caching
agents, and ReadOnce and WritePartial from the I/O agent. Lines differ in the
set and in the low 2 tag bits (3 with 4 ways), so sets fill and replace
quickly.

The tracker side is free but legal. The busy-way mask is a free input. Each
victim tracker becomes live when D4 creates a victim in it, keeps the victim's
line, and frees at any later cycle. Reservations are free on victim trackers
that are not live.

The set-queue answers of the busy-way query (``bw_held``, ``bw_own_wait``)
follow the trackers' side of the interface ("Manukau-HN architecture", Set
queues). The harness keeps a wait bit and a set for every tracker number,
taken from the lookup results as a tracker takes them. A lookup result
bounced for any cause but a victim match sets the bit, unless it is set
already, and an accepted lookup result clears it. ``bw_own_wait`` is the bit
of the tracker named by ``bw_trk``. ``bw_held`` is high when another tracker
waits in the queue of ``bw_set`` and the asking tracker does not, low when no
other tracker waits there, and free (input ``held_pick``) when both wait
there, because the queue order decides who heads it. The bounce check then
allows a lookup that would claim a way to bounce when its D1 query reported
another head, or when a same-set lookup joined the queue in the four cycles
before and its own tracker waited in no queue. Such a bounce writes nothing,
and the order inside a queue is left to the simulation assertions of
``mkh_set_queue_sva``.

We do not serialize tracker lookups per line in the harness, which is more
than the trackers ever issue. We do hold back a ReadShared that could take a
line past NUM_CA sharers, counting every lookup on the line still in flight
ahead of it, because a legal system never has more sharers than caching
agents and the count is not specified past that point.

The abstract model keeps state, tag, holders and count for every (set, way).
It is updated when an op reaches D4, in issue order, from the op, the model's
own entry and the directory action table of the specification. The pipeline's
reported way (``res_way``) is taken only where the specification leaves the
choice free, which is the way given to an allocating miss. Bounces of lookups
are taken from ``res_bounce`` and checked against their causes. An Evict on a
line that matches a live victim, or the victim created in the same cycle,
changes nothing.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_no_duplicate``
     - Every way written in D4 in pointer or owner state lists each agent at
       most once.
   * - ``a_pointer_exact``
     - Every way written in D4 in pointer or owner state lists exactly the
       model's holders, which are the agents added and not removed.
   * - ``a_count_exact``
     - Every way written in counted state holds the model's count, which is
       NUM_PTRS + 1 plus the adds minus the removes since it overflowed.
   * - ``a_frees_at_zero``
     - A written way is invalid exactly when the model's list or count has
       reached zero (or the action frees it).
   * - ``a_mode``, ``a_tag``, ``a_owner_form``
     - A written valid way has the model's state and tag, and an owned way
       holds only its owner.
   * - ``a_no_lost_update``
     - Every op that changes the model's entry writes that way of that set in
       D4.
   * - ``a_hit_way``, ``a_alloc_way``
     - A lookup that hits reports the model's way, and an allocating miss
       takes a free way when the set has one.
   * - ``a_victim``
     - A victim is created exactly when an allocating miss finds the set
       full, and carries the model's line, state and sharers of the replaced
       way.
   * - ``a_bounce_cause``, ``a_bounce_match``
     - A lookup bounces only on a victim match, when it needs a victim, or
       behind a same-set lookup bounced in the four cycles before, and always
       bounces on a victim match.
   * - ``a_result``
     - Lookups, removes and clears give one result, 4 cycles after issue.
   * - ``a_evict_comp``
     - Every Evict issued at D0 gives exactly one Comp, 4 cycles later, to
       the same agent and transaction ID.
   * - ``a_rows``, ``a_codes``
     - After ``init_done`` every stored way equals the model's entry and has
       a clean SECDED code.
   * - ``a_sweep``, ``a_pipe``, ``a_states``, ``a_count_range``,
       ``a_tags_unique``, ``a_load``
     - Invariants of the init sweep, the op pipe and the model.

The last two rows, and the pipeline invariants below, are checked in the
testbench and in the induction job. The bounded job leaves them out,
because they compare the whole RAM every cycle and slow it several times
over, and the rows above already compare every write.

Because the model is updated in op order and every D4 write is compared with
it, two ops finishing on one set in consecutive cycles and an allocate racing
a free on one line are both checked by the properties above. The cover
points ``c_same_set`` (two different lines of one set written in consecutive
cycles) and ``c_race`` (a ReadShared add and a remove on one line in
consecutive cycles, in either order) show that both are reachable. The
others reach overflow, a counted entry freed by an Evict, and counted to
owned.

A replacement needs the set full and the replaced way outside the claim window
of the three ops ahead. The cover point ``c_victim`` shows the first victim
created at step 19, and a bounce held by the set-queue answers
(``c_held_bounce``) is first reached at step 20. The induction covers these,
the Evict-on-victim case and ops issued after a victim is live at any depth.
The testbench reaches each of them hundreds of times per seed.

The bounded job runs abc bmc3 on the bit-level model, which the job script
prepares by mapping memories and setting undefined bits to free values. At
depth 20 smtbmc with boolector had not finished step 18 after 15 minutes on
the loaded machine, where bmc3 needed 13 to 19 minutes.

Induction
---------

``dir.sby induct`` proves every property of the table above, lemmas
included, by k-induction of depth 2 with all of them as assertions. Nothing
is assumed beyond the harness's reset. The base case is a bounded run from
reset to depth 2, and the step shows that no path of that length through
states that meet every assertion ends in one that breaks one. The pipeline
invariants below tie the design's stage registers to the model, so that the
step needs no earlier history:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_sweep_match``
     - Until ``init_done``, stage Dk holds exactly the init op of set
       (cycles since reset - k), and nothing reads, writes a way or creates a
       victim. ``init_done`` rises NUM_SETS + 4 cycles after reset.
   * - ``a_ops_legal``
     - Every op in the harness's op pipe, and a held admission op, has a
       kind, opcode and agent that its source can issue.
   * - ``a_read1``, ``a_read2``
     - The RAM read data of the op in D1 and the row register of the op in
       D2 equal the stored row, with a clean code, in every way that the
       last one or two writes did not rewrite.
   * - ``a_history``
     - The entries of the last two way writes are still stored, unless the
       newer one rewrote the same way, and no way is marked for repair.
   * - ``a_read3``, ``a_clean3``
     - The code row of the op in D3 equals the stored row. Its valid mask,
       hit, hit way, hit state and sharers follow from that row and the op's
       tag, and no way is marked for repair or report.
   * - ``a_flags3``
     - The same-set and same-line flags of the op in D3, its agent class
       and its set-queue answers match the op pipe and the join history.
   * - ``a_flags4``
     - A D4 write or victim has a valid op, a bounced lookup reports a
       victim match exactly when the model saw one, a victim goes to one
       victim tracker that is not live, and the queue joins of the write
       history match the harness.
   * - ``a_write4``
     - A D4 way write is an action of the model and lands on the way of
       the op's own line.

The first induction run (depth 2, earlier lemmas only) failed in 20 s. Its
step started before ``init_done`` with a scrub op in D4 and a flush op
behind it creating a victim, which ``a_victim`` rejects. No source issues
either op, and before ``init_done`` only the sweep's init ops are in the
pipeline. We removed each class of counterexample with an invariant and ran
again:

- a flush op creating a victim before ``init_done`` (``a_sweep_match``),
- a way write in D4 with no valid op, which the D2 patch still applied
  (``a_flags4``),
- a ReadShared in the op pipe from agent 7, which no source issues
  (``a_ops_legal``),
- an Evict in D4 rewriting the unchanged entry of another line of its set.
  The D3 line patch took the written way for the Evict's own line, and the
  Upgrade behind it hit there instead of creating a victim (``a_write4``),
- the sweep's cycle count outside its range, so that ``init_active`` and
  ``init_done`` were both low with the count about to wrap
  (``a_sweep_match``).

The row invariants (``a_read1`` to ``a_read3``, ``a_history``,
``a_clean3``) and ``a_flags3`` were written from the RTL after the first
run, not from counterexamples. After the last
class above no counterexample remained, but the step with yices had no
result after 32 minutes. With the invariants assumed, yices proved the 16
properties of the first table in 16 s, and the clean-code part of
``a_read2`` turned out to be the slow part of the rest. bitwuzla proves the
whole step in about 3 minutes on the loaded machine, and boolector had no
result after 5 minutes. The job flattens the design and maps the RAM to
registers first.

abc pdr on the same harness (``dir.sby pdr``) proved ``a_result``,
``a_evict_comp``, ``a_pipe``, ``a_ops_legal``, ``a_states``,
``a_sweep_match`` and ``a_tags_unique`` in 11 minutes and was stopped. A run
on the earlier lemmas proved 6 of 24 properties in 40 minutes.

We checked once that the job can fail. With the D2 patch from the write two
cycles back removed in a copy of ``mkh_dir_match.v``, the step fails on
``a_clean3`` after 28 s.

Home buffer line table
======================

The harness drives ``mkh_amo_slots`` with free inputs and keeps its own table
beside it, built from the port events alone: the line, valid, reserved and
leaving bits of every slot, and the number of atomics bound to each line.
A bind counts from the cycle after it, a fill restarts the count with the
binds of its own cycle, and a release clears it. The unit's 32 slots are
kept (``AMO_LINES`` is fixed), with 16 trackers. Lines differ in their low
6 bits, so 64 lines compete for the 32 slots.

The inputs are held to the promises of the engine's job unit and admission
("Manukau-HN architecture", Far-atomic engine), each stated as an assumption:

- A fill takes a line only while one is free. Any number of takes can be
  open at once.
- A fill writes a slot that was taken and not yet filled, and its line is in
  no slot. Fills need not come back in the order of their takes.
- A copy and release names a resident line, in a cycle with no fill. It can
  come while takes are open.
- Admission binds an atomic only to a resident line, and the job unit only
  to a job hit or to the line it fills in that cycle.
- An issue names a line with an atomic bound to it.

The proof is split in two jobs. ``amo_slots.sby pair`` proves by k-induction
that two slots, chosen freely at reset and then kept, never hold the same
valid line, which proves ``a_line_once`` for every pair. ``amo_slots.sby
prove`` then assumes ``a_line_once`` in every cycle and proves the other
properties by k-induction, with lemmas that tie the design's registers to the
table (``-D LEMMAS``). Without the split, the induction step had not finished
after 25 minutes with either yices or boolector, and abc pdr had no result
after 20 minutes. ``a_line_once`` and the lemmas read the unit's registers.
All other properties use its ports.

The job unit is a pipeline with a four-entry job table ("Manukau-HN
architecture", Far-atomic engine, Job unit). A fill takes its line in the
lookup stage and writes it when its beats are done, so up to four fills can
hold taken lines, and one that finishes first writes first. Earlier forms of
these promises allowed one open take and tied each fill to it. They described
the serial job unit and fail on the pipeline. The table properties below did
not change. The cover points ``c_two_taken``, ``c_fill_passes`` and
``c_release_taken`` show two takes open, a fill that passes an older take and
a release while a take is open.

The checker ``mkh_amo_slots_sva`` states every property below again as a
concurrent assertion (with the prefix ``a_slots_``) and asserts the same
promises, so a top-level test fails if the engine breaks one of them.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_line_once``
     - No two valid slots of the design hold the same line.
   * - ``a_state``
     - ``slot_valid``, ``slot_leaving``, ``leaving_any``, ``reserved_any`` and
       ``leave_start`` match the table.
   * - ``a_probe_hit``, ``a_probe_miss``
     - An admission probe hits exactly when a valid slot that is not leaving
       holds the line and no flush runs, and ``probe_slot`` names that slot.
   * - ``a_job_hit``
     - A job probe hits exactly when a valid slot holds the line, and
       ``job_slot`` names it.
   * - ``a_free``
     - ``free_any`` is high exactly when a slot is neither valid nor
       reserved, and ``free_slot`` names such a slot.
   * - ``a_cand_unbound``
     - The replacement candidate is a line that, in the cycle it was chosen,
       was resident, not leaving, not busy in the issue stage and had no
       atomic bound, or a flush ran.
   * - ``a_free_drops``
     - A slot that stops being valid raises its ``slot_drop`` in the same
       cycle, so atomics still bound to a recalled line go back to a lookup.

Fill queue
==========

The fill queue lives in ``mkh_amo_job``, and the harness drives that unit at
4 trackers with free inputs. The queue has no ports, so the harness reads the
joins (``join_push``, ``join_idx``), the head and the queued bits inside the
unit, the job starts from ``start`` and ``pick_idx``, and the tracker in the
lookup stage (``trk_reg``), because a take carries no tracker number.
Everything else is taken at the ports. The abstract queue takes joins at the
back, and a fill whose job starts leaves it from wherever it is, so a start
by any fill but the front one shows up as a broken order.

Three promises are assumed. A tracker holds its job request, kind and line
until its ``job_done`` (the trackers' job handshake), and ``free_any`` falls
only after a take, because fills are the only users of free lines
(``mkh_amo_slots``). The data buffer and the home buffer return only reads
that were asked for, and the home buffer returns the beats of its reads in
order. The ready signals, the job probe and the busy mask are free.
``mkh_fill_queue_order_sva`` states the properties again as concurrent
assertions and asserts the three promises. ``a_fill_line_free`` is
``a_fill_needs_line`` of ``mkh_fill_queue_sva``. The proofs run on the
bit-level model, prepared like the directory's bounded job.

The full proof (abc pdr) passed on the serial job unit. On the pipelined
unit it had no result after 19 minutes at a load average of 2 to 60, so
``make formal-fill`` runs the bounded job (abc bmc3, depth 16) instead. It
checks every sequence of 16 cycles from reset, which includes queues of two
fills served in turn (the cover points reach them by step 3), but a longer
sequence, such as four queued fills each waiting for a line, is not checked.
The pdr job stays in ``fill_queue.sby`` as the ``prove`` task.

The pipeline kept the queue as it was, popped when the head's job starts,
so the queue properties did not change. The serial unit's take property
required the take exactly two cycles after the start of the one job in
flight and read the fill's tracker from ``bind_trk``. In the pipeline a take
can wait in the lookup stage while other jobs run, and ``bind_trk`` names
the job that ends in that cycle, so the take properties below replace it.

The buffer promise is new with the pipelined job unit. A return that no read
asked for would finish a job table entry that is not valid, and the
resulting ``job_done`` would end a fill before its take, which
``a_fill_done_taken`` reports. The proof of the serial unit passed with
free returns.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_fill_members``, ``a_fill_queued_waits``
     - The design's queued bits equal the abstract queue, and every queued
       tracker still waits for its fill, so nothing is lost or held twice.
   * - ``a_fill_join_once``
     - A join names a waiting fill that is not queued.
   * - ``a_fill_head``
     - The head is the front of the abstract queue.
   * - ``a_fill_front_only``
     - While fills are queued, only the front one starts, so only the head
       takes a freed line.
   * - ``a_fill_line_free``
     - A fill starts only while a line is free.
   * - ``a_fill_position``
     - A fill that had *k* fills ahead of it when it joined starts with the
       (*k* + 1)th line given to the queue after its join.
   * - ``a_fill_joined``
     - A waiting fill joins the queue within NUM_TRK + 1 cycles in which the
       queue is open (no line free, or fills queued). One of these cycles is
       the job unit's input register of the trackers' requests.
   * - ``a_fill_one_ahead``
     - A fill starts only when no started fill is still before its take.
   * - ``a_fill_take_trk``
     - A take belongs to the fill that started last, at least two cycles
       before, and comes from its lookup stage.
   * - ``a_fill_take_free``
     - A take comes only while a line is free, which is the line table's
       first promise.
   * - ``a_fill_done_taken``
     - A started fill is not done before its take.

Lines reach the queue only as fast as replacements and recalls free them, so
the bound is stated in lines given, not in cycles. The time for one line is
the specification's ``A`` term and is not proved here.

The queue keeps join order, and joins are taken one per cycle in round-robin
order. The cover point ``c_join_passes_older`` shows a fill joining ahead of
one whose request rose a cycle earlier and which has not joined yet, at step
3: trackers 0, 1 and 3 request fills in one cycle with no line free, tracker
2 one cycle later, and the queue order is 0, 1, 2, 3. The interface promises
lines in the order in which the fill data arrived, which would put 3 ahead of
2. The order inside one arrival cycle is free, and the lag is at most one
round of joins, but it is a departure from the interface and is listed in
the known issues.

What the proofs leave out
=========================

- ECC errors. The RAM is written only by the design, so correction, fatal
  entries and the ECC reports are not exercised.
- Init, scrub and the home-owned state. The sources never issue
  ``DOP_INIT`` or ``DOP_SCRUB``, and D3 ties ``op_home`` low. The encoder
  proof covers set home.
- Replies, grants, snoop jobs and memory reads. Their values are not checked
  here, only that a bounced op has none of them.
- Replacement order. Victim choice is checked to take a free way first, not
  to follow the PLRU bits or to skip busy ways.
- Lock rules. The busy-way mask is free, so a victim on a line that a tracker
  still holds is not a failure here.
- Parameter sets other than the one above, tags beyond the low bits, and
  counts past NUM_CA.
- The order inside a set queue. The directory proof only takes the answers
  that the trackers' queues can give, and no proof runs on ``mkh_trk``.
- The far-atomic engine outside the line table and the fill queue: the job
  unit's data moves, the issue stage, the ALU and the recall and flush
  sequences. The promises that the two proofs assume are asserted in
  simulation, not proved.
- The line table at other sizes than 32 slots, lines that differ beyond
  their low 6 bits, and the fill queue at other sizes than 4 trackers.

Running
=======

``make formal`` runs the four job files and the random testbench, in the
groups ``formal-enc``, ``formal-dir``, ``formal-slots``, ``formal-fill`` and
``formal-sva``, which ``make -j`` runs side by side. ``formal-dir`` runs the
directory's induction and cover jobs. Each job writes its work
folder below ``build/formal/`` and fails when it has no result after
``FORMAL_TIMEOUT`` seconds (1,800 by default). The directory's induction job
also stops itself after 900 s, and an undecided step fails it. A failing job leaves its
counterexample there as a VCD file, except the abc jobs, whose traces cannot
be mapped back through the memory mapping of their scripts. Their
counterexamples are found again with the smtbmc cover or a bounded run of
the same harness.

The checkers ``mkh_amo_slots_sva`` and ``mkh_fill_queue_order_sva`` run in
every top-level test. We ran ``top_amo_random`` (default set, seeds 1 and 6,
and minimum set), ``top_amo_replace``, ``top_amo_recall`` and
``top_busy_set_bound`` at the default set with them, and all six pass. The
fill queue holds a fill in ``top_amo_replace`` but never in
``top_amo_random`` at the default set, which we checked by making one
property fail whenever a fill is queued.

Equivalent mutants
==================

Four mutants of the mutation run survive every test. We try to prove them
equivalent to the design instead of killing them with a new test. The
proofs are SymbiYosys miters rather than eqy or mcy runs, because three of them
need an assumption about the unit's environment, which eqy's partitioned
checks cannot take. All four close.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Place
     - Change
   * - M18
     - ``mkh_victim_eng.v``, first assignment of ``vc_any_slot``
     - ``vc_any_slot = 1'b0`` becomes ``1'b1``
   * - M21
     - ``mkh_trk_entry.v``, issue of the was-evicting fix-up pass
     - ``fix_ev_sent_reg <= 1'b1`` becomes ``1'b0``
   * - M29
     - ``mkh_trk_entry.v``, reset branch
     - ``fix_which_reg <= 1'b0`` becomes ``1'b1``
   * - M71
     - ``mkh_trk_oarb.v``, high-class index of a one-class stage
     - ``idx_hi = {IDX_W{1'b0}}`` becomes all ones

``formal/mutants/make_mutants.py`` writes each mutant as a renamed copy of its
file below ``build/mutproof/src``, and stops if the original line is not found
exactly once. Every equivalence proof is a miter. The original module and its
mutant run side by side on shared inputs, power up in the same state and are
reset in the first cycle. The reset may come again at any later cycle. An
immediate assertion then requires every output to match in every cycle after
the first. abc pdr proves the assertion for all reachable states, so a pass is
a full proof. The unit miters run at this size:

.. list-table::
   :header-rows: 1

   * - NUM_CA
     - NUM_IO
     - NUM_PTRS
     - NUM_TRK
     - NUM_SETS
     - NUM_WAYS
     - MAX_RD
   * - 8
     - 1
     - 2
     - 16
     - 64
     - 4
     - 14

The directory proofs that justify the assumptions run at 4 sets and 2 ways,
like the rest of this document, with the other values above.

Why the mutants are unseen
==========================

M18 changes ``vc_job`` alone, which the victim engine stores when a victim
is created. The two differ only for a victim in pointer mode with no valid
slot, and the directory never hands one over, because a pointer-mode entry
frees itself when its last slot is removed. The victim miter assumes this
of its creation input (``vc_valid`` and pointer mode imply a valid slot).
The assumption holds by induction over the entries that the directory keeps:

- ``enc_slot.sby`` proves that the sharer encoder never turns an entry into a
  pointer-mode entry without a valid slot unless it was one already, for
  every op (at most one at a time, as in D3), agent and entry. It runs at the
  miter size and at the default and maximum parameter sets. With the
  assumption on the input entry removed it fails, as it must for an op that
  leaves the entry alone.
- Every entry that the directory writes to its RAM or hands to a victim
  tracker is the init entry (all zero, which is invalid), an encoder output
  of D3, or a copy of an earlier such entry. Copies come out of the RAM
  through SECDED, which returns the written entry for one flipped bit and an
  invalid entry for two, and from the D2 and D3 patches of newer writes. The
  encoder's own input is such a copy, or the invalid entry on a miss.

The first item is a full proof. The second is read from the RTL, as for M21
and M29. Three or more flipped bits in one code word can be miscorrected into
any entry, the one that M18 tells apart included. SECDED does not cover that
case, and we do not count it against the equivalence.

Since the far-atomic engine and the RAS unit joined, the miters give the new
ports of the tracker entry and the victim engine free inputs shared by both
copies and compare the new outputs, and ``dir_env`` gives the engine's and the
RAS unit's op ports free inputs. Error injection is tied off in ``dir_env``,
so its results hold for a directory without injected errors.

``dir_env.sby`` states the creation property as an assertion on the outputs
of ``mkh_dir`` with every input free, which would make the second item a
proof as well. pdr does not close it. One run was stopped after 8 minutes at
frame 19 and another ended after 70 minutes on a loaded machine at frame 18,
both without a result. BMC passes to depth 22, and the first pointer-mode victim
can appear at step 19 (cover task ``ptr_slot_cover``). We keep the bounded
run as a cross-check.

M21 and M29 touch the fix-up pass bookkeeping of a tracker entry. Both
become invisible only if a fix-up result for the entry arrives while that
entry's pass is in flight, that is, issued since the entry was last allocated
and not yet answered. A fix-up result is a remove result, or a clear result
for an atomic, whose second pass is a ``DOP_CLEAR`` ("Manukau-HN
architecture", Lookup results and Far-atomic engine). The entry miter assumes
exactly this, tracked from the entry's own ports. It holds in the design for
these reasons:

- ``dir_env.sby remove_result`` proves that ``mkh_dir`` gives a remove or
  clear result 4 cycles after each remove or clear it accepts, and at no
  other time, with the tracker number and kind of that op.
- ``mkh_home`` connects the tracker's op stream and the result bus straight
  to the directory. The tracker sends removes and clears only from the
  fix-up class of its op arbiter. Admission sends only lookups and Evicts,
  the far-atomic engine only replacements, and the RAS unit only scrub and
  flush ops.
- An entry raises ``fix_fly_reg`` on the grant of a pass and requests no
  other pass until the result. It cannot free while ``fix_fly_reg`` is set,
  and admission allocates only entries that ``trk_free`` shows free, so an
  entry is not allocated again with a pass in flight.

The first item is a full proof. The other two are read from the RTL.

M21 leaves ``fix_ev_sent_reg`` low while the pass is in flight, which makes
the entry's ``top_agent`` pick ``snp_src_reg`` instead of ``src_reg``. With
``top_agent`` compared in every cycle, pdr finds this difference in 4 cycles.
The tracker reads ``top_agent`` only as part of the payload of its op arbiter
``u_top``, and an entry with a pass in flight requests neither a lookup nor a
pass. The entry miter therefore compares ``top_agent`` only while the entry
requests, and ``oarb_payload.sby`` proves that the outputs of
``mkh_trk_oarb`` never depend on the payload of a slot that requests in
neither class. Together these give equal outputs of ``mkh_trk``. M29 passes
with ``top_agent`` compared in every cycle (task ``m29_strict``).

Each assumption was also removed once to check that it is needed. Without
it, pdr finds a counterexample for M18, M21 and M29 alike.

The ports that the far-atomic engine added to the tracker entry stay free
inputs in the entry miter, and the proofs close without any assumption on
them. Before, the miter's assumption covered remove results only. pdr then
sent a clear result to a non-atomic entry with no pass in flight, in the
cycle that its read-error pass was granted and again one cycle later. The
result was routed as if it answered the pass, and from step 5 the two copies
disagreed on ``top_agent`` while the entry requested its next pass. The
directory never sends such a result, so we extended the assumption and the
directory proof to clears rather than kill M21 and M29 with a test. With the
extended assumption removed again, pdr finds this counterexample for both.

M71 ties the high-class index of ``mkh_trk_oarb.v`` to all ones when the
stage has one class. That index is read only while a high request is present,
and every one-class instance (four in ``mkh_trk.v``, one in
``mkh_victim_eng.v``) ties ``req_hi`` to zero. ``oarb_one_class.sby`` runs the
original and the mutant with ``req_hi`` tied the same way, with the pick stage
off (``direct``) and on (``staged``, and ``wide`` at 64 requesters). With
``req_hi`` left free, pdr finds a counterexample at step 1.

Results
-------

.. list-table::
   :header-rows: 1

   * - Job
     - Proves
     - Engine
     - Result
     - Run time
   * - ``m18_victim.sby``
     - M18 victim engine equals the original, given the creation property
     - abc pdr
     - full proof, passes
     - 5 s
   * - ``enc_slot.sby small``, ``default``, ``max``
     - the sharer encoder keeps a valid slot in every pointer-mode entry
     - smtbmc yices (k-induction)
     - full proof, passes
     - under 15 s each
   * - ``dir_env.sby ptr_slot``
     - no pointer-mode victim without a valid slot
     - abc pdr
     - no result, stopped at frame 19 and at frame 18
     - 8 min and 70 min
   * - ``dir_env.sby ptr_slot_bmc``
     - the same property
     - smtbmc yices
     - bounded, passes to depth 22
     - 3 min 17 s
   * - ``dir_env.sby ptr_slot_cover``
     - a pointer-mode victim is created within the bound
     - smtbmc yices
     - reached at step 19
     - 33 s
   * - ``dir_env.sby remove_result``
     - remove and clear results answer accepted removes and clears
     - abc pdr
     - full proof, passes
     - 1 s
   * - ``fix_entry.sby m21``
     - M21 entry equals the original, ``top_agent`` while requesting
     - abc pdr
     - full proof, passes
     - 3 s
   * - ``oarb_payload.sby``
     - the op arbiter ignores the payload of idle slots
     - abc pdr
     - full proof, passes
     - 17 s
   * - ``fix_entry.sby m29``, ``m29_strict``
     - M29 entry equals the original, all outputs
     - abc pdr
     - full proof, passes
     - 3 s and 2 s
   * - ``oarb_one_class.sby direct``, ``staged``, ``wide``
     - M71 output stage equals the original, all outputs
     - abc pdr
     - full proof, passes
     - 3 s, 4 s and 17 s

Running
-------

The jobs run from the repository root and write their work folders below
``build/mutproof/``:

.. code-block:: sh

   python3 formal/mutants/make_mutants.py build/mutproof/src
   sby -f -d build/mutproof/m18_victim formal/mutants/m18_victim.sby
   sby -f -d build/mutproof/enc_slot_small formal/mutants/enc_slot.sby small
   sby -f -d build/mutproof/enc_slot_default formal/mutants/enc_slot.sby default
   sby -f -d build/mutproof/enc_slot_max formal/mutants/enc_slot.sby max
   sby -f -d build/mutproof/dir_ptr_slot formal/mutants/dir_env.sby ptr_slot
   sby -f -d build/mutproof/dir_ptr_slot_bmc formal/mutants/dir_env.sby ptr_slot_bmc
   sby -f -d build/mutproof/dir_ptr_slot_cover formal/mutants/dir_env.sby ptr_slot_cover
   sby -f -d build/mutproof/dir_remove_result formal/mutants/dir_env.sby remove_result
   sby -f -d build/mutproof/m21 formal/mutants/fix_entry.sby m21
   sby -f -d build/mutproof/oarb_payload formal/mutants/oarb_payload.sby
   sby -f -d build/mutproof/m29 formal/mutants/fix_entry.sby m29
   sby -f -d build/mutproof/m29_strict formal/mutants/fix_entry.sby m29_strict
   sby -f -d build/mutproof/oarb_one_class_direct formal/mutants/oarb_one_class.sby direct
   sby -f -d build/mutproof/oarb_one_class_staged formal/mutants/oarb_one_class.sby staged
   sby -f -d build/mutproof/oarb_one_class_wide formal/mutants/oarb_one_class.sby wide

``formal/mutants/run.sh`` runs all of them but the pdr job on ``ptr_slot``,
which does not finish. Yosys's abc can hang with a long ``TMPDIR``, so the
script sets it to ``/tmp``.
