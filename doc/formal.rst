==============
Formal proofs
==============

We prove the slot-allocation invariants of the sharer encoder and of the
directory pipeline at four caching agents, two pointers and four sets, and
the home buffer line table and the fill order of the far-atomic engine. The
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
   * - ``dir.sby bmc``
     - directory pipeline, 2 ways
     - abc bmc3
     - bounded proof to depth 20, passes
     - 13 min 16 s
   * - ``dir.sby cover``
     - directory pipeline, 2 ways
     - smtbmc yices, depth 21
     - all 7 cover points reached, the first victim at step 19
     - 5 min 0 s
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
     - fill order, 4 trackers
     - abc bmc3
     - bounded proof to depth 16, passes
     - 10 min 38 s
   * - ``fill_queue.sby prove``
     - fill order, 4 trackers
     - abc pdr
     - no result after 15 min, not part of ``make formal``
     - stopped
   * - ``fill_queue.sby cover``
     - fill order
     - smtbmc yices, depth 16
     - all 3 cover points reached by step 4
     - 4 s
   * - ``tb_formal``, seeds 1 to 3
     - both, 2 and 4 ways
     - simulator, 8 segments of 2,500 cycles
     - passes, every scenario count above zero
     - 2 to 6 s per seed

Depth counts clock cycles from reset. The directory's init sweep takes the
first 10 of them, since no op is accepted until ``init_done``, and an op
issued at D0 writes its entry 4 cycles later. A bound of 20 cycles
therefore checks the D4 result of every sequence of up to 6 ops issued back
to back after the sweep, from both sources, with any mix of lines, sets,
agents, busy ways, victim tracker states and set-queue answers.

Run times are wall times on the shared machine (8 cores). The encoder,
directory and ``tb_formal`` rows come from ``make -j3 formal-enc formal-dir
formal-sva`` at a load average of 80 to 110. The line table rows come from
``make formal-slots``, rerun after the job unit became a pipeline, at a load
average of 2 to 60. The fill order rows come from the ``sby`` commands of
``make formal-fill`` on the arrival-group unit, at a load average of 60 to
80, where the bounded job used 2 min 33 s of processor time. A sequential
``make formal`` needs the sum of the jobs, well past five minutes, most of
it in the directory's bounded job.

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

The last two rows are checked in the testbench and in the induction job. The
bounded job leaves them out, because they compare the whole RAM every cycle
and slow it several times over, and the rows above already compare every
write.

Because the model is updated in op order and every D4 write is compared with
it, two ops finishing on one set in consecutive cycles and an allocate racing
a free on one line are both checked by the properties above. The cover
points ``c_same_set`` (two different lines of one set written in consecutive
cycles) and ``c_race`` (a ReadShared add and a remove on one line in
consecutive cycles, in either order) show that the bound reaches both. The
others reach overflow, a counted entry freed by an Evict, and counted to
owned.

A replacement needs the set full and the replaced way outside the claim window
of the three ops ahead. The cover point ``c_victim`` shows the first victim
created at step 19, inside the bound of 20, so ``a_victim`` and
``a_victim_entry`` are proved for the first victim of any set. A bounce held
by the set-queue answers (``c_held_bounce``) is first reached at step 20, one
step past the bound of the proof, so that case is checked by the testbench.
The Evict-on-victim case and an op issued after a victim is live lie beyond
the bound as well, and the testbench reaches both hundreds of times per seed.

The bounded job runs abc bmc3 on the bit-level model, which the job script
prepares by mapping memories and setting undefined bits to free values. At
depth 20 smtbmc with boolector had not finished step 18 after 15 minutes on
the loaded machine, where bmc3 needed 13 to 19 minutes.

We also tried k-induction at depth 8 (smtbmc with yices and with boolector)
with the lemmas above (``dir.sby induct``, not part of ``make formal``). The
base case passes, but the last induction step had not finished after 15
minutes with either solver, so the pipeline proof stays bounded. We did not
try it again with the set-queue answers free.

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

The fill order lives in ``mkh_amo_job``, and the harness drives that unit at
4 trackers with free inputs. Fills are seen at the ports: a fill waits from
the first cycle in which its tracker requests it until its job starts
(``start``, ``pick_idx``), and the harness keeps for every fill the set of
fills that are ahead of it, those that arrived in an earlier cycle or in the
same cycle at a lower index. The unit sees a request one cycle after the
port, so this is the order of the unit's own arrivals. The tracker in the
lookup stage (``trk_reg``) is read inside the unit because a take carries no
tracker number, and so are the group stamps, which the harness checks
against its own order.

Three promises are assumed. A tracker holds its job request, kind and line
until its ``job_done`` (the trackers' job handshake), and ``free_any`` falls
only after a take, because fills are the only users of free lines
(``mkh_amo_slots``). The data buffer and the home buffer return only reads
that were asked for, and the home buffer returns the beats of its reads in
order. The ready signals, the job probe and the busy mask are free.
``mkh_fill_queue_order_sva`` states the order, take and promise properties
again as concurrent assertions, and ``mkh_fill_queue_sva`` the group stamp
properties. The proofs run on the bit-level model, prepared like the
directory's bounded job.

``make formal-fill`` runs the bounded job (abc bmc3, depth 16) and the cover
job. The bounded job checks every sequence of 16 cycles from reset, which
includes two groups of fills served in turn and a fill that starts while a
younger one waits (the cover points reach them by step 4). A longer sequence,
such as four fills that each wait for a line, is not checked. On a copy of
the RTL in the build folder whose arrival pick starts at the round-robin
base instead of tracker 0, the bounded job fails within depth 10. The full
proof
(abc pdr, the ``prove`` task of ``fill_queue.sby``) had no result after
15 minutes on this unit at a load average of about 70. A second run of 11
minutes at a load average of about 45 proved one of the 13 assertions and
had no result on the others. The job is not part of ``make formal``.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_fill_order``
     - A fill starts only when no waiting fill arrived before it, or in the
       same cycle at a lower index.
   * - ``a_fill_started_waited``
     - A fill starts only after the cycle of its arrival at the port.
   * - ``a_fill_line_free``
     - A fill starts only while a line is free.
   * - ``a_fill_one_ahead``
     - A fill starts only when no started fill is still before its take, so
       lines are taken in start order.
   * - ``a_fill_take_trk``
     - A take belongs to the fill that started last, at least two cycles
       before, and comes from its lookup stage.
   * - ``a_fill_take_free``
     - A take comes only while a line is free, which is the line table's
       first promise.
   * - ``a_fill_done_taken``
     - A started fill is not done before its take.
   * - ``a_fill_groups_bound``, ``a_fill_groups_open``
     - At most ``NUM_TRK`` groups are open, and groups are open exactly when
       the unit holds a fill from an earlier cycle.
   * - ``a_fill_head_group``, ``a_fill_stamps_open``
     - The head group has a member, and every waiting fill holds the stamp of
       an open group.
   * - ``a_fill_unit_view``
     - The unit's waiting fills are the fills that wait at the ports and did
       not arrive in this cycle, and its queued fills are those that arrived
       two or more cycles ago.
   * - ``a_fill_stamp_order``
     - For two queued fills, one is ahead of the other in the harness's order
       exactly when its group is older, or the group is the same and its
       index is lower.

Lines reach the fills only as fast as replacements and recalls free them, so
the order is stated in starts, not in cycles. The time for one line is the
specification's ``A`` term and is not proved here.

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
- The directory pipeline beyond the stated depth, including a held bounce
  and ops that meet a live victim, except through the random testbench.
- The order inside a set queue. The directory proof only takes the answers
  that the trackers' queues can give, and no proof runs on ``mkh_trk``.
- The far-atomic engine outside the line table and the fill order: the job
  unit's data moves, the issue stage, the ALU and the recall and flush
  sequences. The promises that the two proofs assume are asserted in
  simulation, not proved.
- The line table at other sizes than 32 slots, lines that differ beyond
  their low 6 bits, and the fill order at other sizes than 4 trackers.
- The path from the ports to a fill request. The fill order proof starts at
  the job unit's inputs. That a fill request reaches the unit the same number
  of cycles after its ready cycle for memory data and for snoop answers was
  read from the RTL of the trackers, the snoop engine, the memory port and
  the data buffer, and is not proved. A monitor bound to ``mkh_home`` in a
  copy of the testbench computed each fill's ready cycle from the ports as
  "Manukau-HN interface" defines it, and in ``top_amo_random`` and
  ``top_amo_dirty_owner`` (default set) and ``top_amo_replace_order``
  (minimum set) all 860 fills reached the unit exactly four cycles later.
  In these runs 233 R beats waited behind data flits. The monitor is not
  part of the testbench.

Running
=======

``make formal`` runs the four job files and the random testbench, in the
groups ``formal-enc``, ``formal-dir``, ``formal-slots``, ``formal-fill`` and
``formal-sva``, which ``make -j`` runs side by side. Each job writes its work
folder below ``build/formal/`` and fails when it has no result after
``FORMAL_TIMEOUT`` seconds (1,800 by default). A failing job leaves its
counterexample there as a VCD file, except the abc jobs, whose traces cannot
be mapped back through the memory mapping of their scripts. Their
counterexamples are found again with the smtbmc cover or a bounded run of
the same harness.

The checkers ``mkh_amo_slots_sva`` and ``mkh_fill_queue_order_sva`` run in
every top-level test. The arrival-order form of ``mkh_fill_queue_order_sva``
ran in the 84 ``top_amo_`` lines of ``dv/regress.list`` at the three sets,
and all pass. On the earlier job unit we ran ``top_amo_random`` (default set, seeds 1 and 6,
and minimum set), ``top_amo_replace``, ``top_amo_recall`` and
``top_busy_set_bound`` at the default set with them, and all six pass. The
earlier fill queue held a fill in ``top_amo_replace`` but never in
``top_amo_random`` at the default set, which we checked by making one
property fail whenever a fill was queued. This was not repeated for the
arrival groups.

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
