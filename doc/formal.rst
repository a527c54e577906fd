==============
Formal proofs
==============

We prove the slot-allocation invariants of the sharer encoder and of the
directory pipeline at four caching agents, two pointers and four sets, with
counted and coarse entries side by side, the directory for every reachable
state, the home buffer line table and the fill order of the far-atomic
engine, and the set queues of the trackers. The directory and encoder jobs
run at this size, with a second task of each at one pointer (section Coarse
entries), and the engine's and the trackers' jobs at the sizes given in
their sections:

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
over many thousands of cycles and after resets in mid-traffic. It runs the
encoder at the three sizes of section Coarse entries and the directory with
2 ways, with 4 ways and at one pointer with 2 ways. The overflow mode is
drawn again at random on about one cycle in ten for the encoders and one in
twenty for the directory benches. Four in five Evicts and encoder removes
name an agent that holds the line in the model, since the harnesses hold
back most of the others on a counted or coarse entry. The testbench fails unless
every scenario it counts was reached in every bench, and unless a coarse
entry with a clear group was seen at one pointer and at five agents and
never at two pointers and four agents.

Results
=======

.. list-table::
   :header-rows: 1

   * - Job
     - Unit
     - Engine
     - Result
     - Run time
   * - ``sharer_enc.sby prove``, ``prove_one``, ``prove_odd``
     - sharer encoder, at 2 pointers, 1 pointer and 5 agents
     - abc pdr
     - full proof, passes
     - 2 s, 1 s and 3 s
   * - ``sharer_enc.sby cover``, ``cover_one``, ``cover_odd``
     - sharer encoder, at 2 pointers, 1 pointer and 5 agents
     - smtbmc yices, depth 12
     - all 17, 18 and 19 cover points reached by step 7, 6 and 7
     - 2 s each
   * - ``dir.sby induct``
     - directory pipeline, 2 ways
     - smtbmc bitwuzla, k-induction depth 2
     - full proof, passes
     - 2 min 22 s
   * - ``dir.sby induct_one``
     - directory pipeline, 2 ways, 1 pointer
     - smtbmc bitwuzla, k-induction depth 2
     - full proof, passes
     - 1 min 20 s
   * - ``dir.sby bmc``
     - directory pipeline, 2 ways
     - abc bmc3
     - bounded proof to depth 20, passes, not part of ``make formal``
     - 4 min 10 s
   * - ``dir.sby pdr``
     - directory pipeline, 2 ways
     - abc pdr
     - 7 of 34 properties proved after 11 min, not part of ``make formal``
     - stopped
   * - ``dir.sby cover``
     - directory pipeline, 2 ways
     - smtbmc yices, depth 18
     - all 3 entry and 2 stash cover points reached by step 17
     - 16 s
   * - ``dir.sby cover_victim``
     - directory pipeline, 2 ways
     - smtbmc yices, step 19 only
     - ``c_victim`` reached at step 19
     - 13 s
   * - ``dir.sby cover_held``
     - directory pipeline, 2 ways
     - smtbmc yices, step 20 only
     - ``c_held_bounce`` reached at step 20
     - 12 s
   * - ``dir.sby cover_race``
     - directory pipeline, 2 ways
     - smtbmc yices, step 19 only
     - ``c_race`` reached at step 19
     - 9 s
   * - ``dir.sby cover_coarse``
     - directory pipeline, 2 ways
     - smtbmc yices, depth 20
     - all 5 coarse cover points reached by step 19
     - 25 s
   * - ``dir.sby cover_one``
     - directory pipeline, 2 ways, 1 pointer
     - smtbmc yices, depth 21
     - all 3 coarse and the counted free cover points reached by step 20
     - 31 s
   * - ``amo_slots.sby pair``
     - home buffer line table, 32 slots
     - smtbmc yices, k-induction depth 1
     - full proof of ``a_line_once``, passes
     - 43 s
   * - ``amo_slots.sby prove``
     - home buffer line table, 32 slots
     - smtbmc yices, k-induction depth 1
     - full proof, passes
     - 4 min 8 s
   * - ``amo_slots.sby cover``
     - home buffer line table
     - smtbmc yices, depth 8
     - all 7 cover points reached by step 4
     - 44 s
   * - ``mutants/amo_read_return.sby home``, ``data``
     - home buffer and data buffer read returns
     - abc pdr
     - full proof, passes
     - 2 s and 3 s
   * - ``mutants/amo_read_return.sby home_cover``, ``data_cover``
     - home buffer and data buffer read returns
     - smtbmc yices, depth 8
     - a return reached at step 3 and step 4
     - 1 s and 4 s
   * - ``fill_queue.sby bmc``
     - fill order, 4 trackers
     - abc bmc3
     - bounded proof to depth 16, passes
     - 7 min 30 s
   * - ``fill_queue.sby prove``
     - fill order, 4 trackers
     - abc pdr
     - no result after 15 min, not part of ``make formal``
     - stopped
   * - ``fill_queue.sby cover``
     - fill order
     - smtbmc yices, depth 16
     - all 3 cover points reached by step 4
     - 6 s
   * - ``setq.sby induct``
     - set queues, 4 request trackers
     - smtbmc yices, k-induction depth 4
     - full proof, passes
     - 46 s
   * - ``setq.sby cover``
     - set queues
     - smtbmc yices, depth 24
     - all 8 cover points reached, three waiters at step 9
     - 4 min 4 s
   * - ``tb_formal``, seeds 1 to 3
     - encoder at 3 sizes, directory with 2 and 4 ways and at 1 pointer
     - simulator, 8 segments of 20,000 cycles
     - passes, every scenario count above zero
     - 1 to 3 s per seed

Depth counts clock cycles from reset. The directory's init sweep takes the
first 10 of them, since no op is accepted until ``init_done``, and an op
issued at D0 writes its entry 4 cycles later. The bounded directory job
therefore checks the D4 result of every sequence of up to 6 ops issued back
to back after the sweep. It is kept as a cross-check of the induction.

Run times are wall times on a machine of 8 cores, from the ``.ci/run`` of
the release commit ``46f7f0a`` on a clean checkout, with nothing else
running on the machine. There ``make ci`` starts the proofs 8 at a time
beside the test step (8 simulations at a time) and the coverage build (2
compiler jobs), so the one-minute load average at the end of the jobs,
which each step prints, was 8 to 53, all of it from ``.ci/run`` itself. An
earlier ``.ci/run`` of commit ``4753361``, with the same proofs, took 1.2 to
2.5 times as long for each job under the same kind of load. Every job
finished well inside its limit of 1,800 s of processor time. Two jobs
outside ``make formal`` (the directory's pdr row and the fill order's prove
row) were not rerun and keep the figures of earlier runs on a loaded
machine: the directory's pdr row from a single run at a load average of
about 80, and the fill order's prove row from its ``sby`` command at 60 to
80.

The encoder rows come from ``make formal-enc`` on the harness with coarse
entries, and the directory's induction and cover rows and the
``tb_formal`` row from ``make formal-dir formal-dir-one formal-sva`` on the
harness with coarse entries and atomic fills. Both ran one job at a time,
at load averages of 18 to 28 from other work on the machine. The
directory's bounded row is from its ``sby`` command on the same harness,
beside one other solver job, at a load average of about 40.

Before the directory's cover job was split into its three tasks, the single
job reached the five entry points by step 17 within 4 minutes in a
``.ci/run`` at a load average of 40 to 53, then searched step 18 for over 25
minutes and was stopped at ``FORMAL_TIMEOUT``. The three tasks took 200 s
together in the ``.ci/run`` of the release commit and 297 s in the earlier
one.

Sharer encoder
==============

The harness feeds one entry through ``mkh_sharer_enc`` and back into a
register every cycle, so a sequence of ops runs on one entry. The abstract
model holds the mode and the exact set of caching agents that hold the line,
counted and coarse mode included, plus the adds and removes since the last
overflow and the groups that a coarse entry must have set. The overflow mode
input is free in every cycle. Ops follow the protocol. In counted and coarse
mode an add comes only from an agent that does not hold the line and a
remove only from one that does, because the encoder cannot tell them apart
there. A home-owned line takes no add. In pointer mode an add of a listed
agent and a remove of an unlisted one are allowed, and must change nothing.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_no_duplicate``
     - A pointer or owner entry never lists one agent in two slots.
   * - ``a_mode``
     - The entry state equals the model's mode (invalid, pointer, counted,
       coarse, owned, home). An overflow gives coarse S when the mode input
       is high in that cycle and counted S when it is low.
   * - ``a_pointer_exact``
     - A pointer or owner entry lists exactly the agents added and not
       removed.
   * - ``a_owner_form``
     - An owned entry holds its owner in slot 0 and nothing else.
   * - ``a_count_ops``
     - A counted or coarse entry's count equals NUM_PTRS + 1 plus the adds
       minus the removes since it overflowed.
   * - ``a_count_holders``
     - The same count equals the number of agents that hold the line.
   * - ``a_free_at_zero``
     - The entry is invalid exactly when no agent holds the line and the
       home does not own it.
   * - ``a_frees``
     - ``frees`` is high exactly on the op that takes the last sharer away.
   * - ``a_member``, ``a_targets``, ``a_bcast``, ``a_any_target``
     - Membership and snoop targets match the model, with the requester left
       out of the list. ``tgt_bcast`` is high for a counted entry and
       ``tgt_coarse`` for a coarse one.
   * - ``a_count_targets``
     - A counted entry leaves out exactly the requester, when it is a
       caching agent that the op names.

Set owner always gives the owned state, which is pointer mode with one slot,
whatever the entry held before. Overflow happens on the add that would need
slot NUM_PTRS + 1. The cover points show overflow, a full count (NUM_CA), a
counted entry freed by its last remove, counted to owned, owned to shared and
a list freed by its last remove. The coarse properties and cover points are
given in section Coarse entries.

Directory pipeline
==================

The harness drives ``mkh_dir`` on both op sources. Tracker ops (``s_top``)
are lookups, removes and clears, and admission ops (``s_aop``) are lookups
and Evicts. Any op can be issued on any cycle after ``init_done``. An
admission op held by a tracker op keeps its payload until it is taken.
ReadShared, ReadUnique, Upgrade, WriteBack, atomic fill lookups (AtomicALU),
Evict and remove come from caching agents, and ReadOnce and WritePartial from
the I/O agent. Lines differ in the
set and in the low 2 tag bits (3 with 4 ways), so sets fill and replace
quickly.

The tracker side is free but legal. The busy-way mask is a free input. Each
victim tracker becomes live when D4 creates a victim in it, keeps the victim's
line, and frees at any later cycle in which no Evict or remove of that line
is offered or in flight. Reservations are free on victim trackers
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
than the trackers ever issue. Sharer ops (ReadShared lookups, Evicts and
removes) are held to the protocol instead, because counted and coarse
entries keep no list and their count equals the holders only if every add
comes from a new sharer and every remove from a holder. When a sharer op is
issued, the harness takes the holder status of its agent from the model
and lets it through in one of three cases:

- It comes from a new sharer (ReadShared) or a holder (Evict, remove), and
  every op ahead of it on the line in the pipeline, or in the same cycle on
  the other source, is a sharer op of another agent. Those leave its own
  agent's status alone.
- The line's entry is not counted or coarse, and no ReadShared of the line
  is ahead of it. The entry then cannot become counted or coarse before the
  op reaches it, so a ReadShared of a listed agent and an Evict of an
  unlisted one (an Evict crossing a snoop) are still allowed, and must
  change nothing.
- It is an Evict or remove of a line that is now the line of a live victim.

A tracker op waits while an admission sharer op of its line is held,
because it would pass that op. A victim tracker does not free while an
Evict or remove of its line is offered or in flight, as the victim's
back-invalidation waits for the holder's snoop answer, which follows its
Evict's Comp. The count never passes NUM_CA under these rules, so the
earlier hold-back of a ReadShared that could take a line past NUM_CA
sharers is no longer needed.

The abstract model keeps state, tag, holders, count and groups for every
(set, way), with the exact holders in every state.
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
     - Every way written in counted or coarse state holds the model's count,
       which is NUM_PTRS + 1 plus the adds minus the removes since it
       overflowed.
   * - ``a_count_holders``
     - That count equals the number of the model's holders.
   * - ``a_frees_at_zero``
     - A written way is invalid exactly when the model's list or count has
       reached zero (or the action frees it).
   * - ``a_mode``, ``a_tag``, ``a_owner_form``
     - A written valid way has the model's state and tag, an owned way
       holds only its owner, and a home-owned way has an empty sharer field.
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
       ``a_tags_unique``
     - Invariants of the init sweep, the op pipe and the model. In the
       model a counted or coarse entry's count is above zero and equals its
       holders, and a coarse entry's holders lie in its groups.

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
owned. Since a remove or Evict that changes an entry must come from a
holder whose own lookup has reached D4 (section Directory pipeline), a
race needs step 19 and a counted entry freed by its last Evict step 21 at
two pointers. ``c_race`` therefore has a task of its own
(``cover_race``), and the counted free is covered at one pointer in
``dir.sby cover_one``, where the count starts at 2.

A replacement needs the set full and the replaced way outside the claim window
of the three ops ahead. The cover point ``c_victim`` shows a victim created
at step 19, and ``c_held_bounce`` a bounce held by the set-queue answers at
step 20. The induction covers these, the Evict-on-victim case and ops issued
after a victim is live at any depth. The testbench reaches each of them
hundreds of times per seed.

Each of these two points has a cover task of its own that searches only its
step (``cover_victim`` and ``cover_held``, sby option ``skip``). The other
three entry points and the two stash points stay in ``dir.sby cover``,
which searches every step to depth 18. One cover job over all seven points found the first victim at step 19
and the first held bounce at step 20 on the release RTL. On the current RTL
the same job reached the five entry points by step 17 within 4 minutes in
``.ci/run``, then searched step 18 for over 25 minutes and was stopped at
``FORMAL_TIMEOUT``. A rerun of it beside fewer jobs (load average 18 to 50)
had waited over 5 minutes for the solver on step 18, 9 minutes in all, when
we stopped it. Each of the two tasks needs one satisfiable query, and that
neither point can be reached before its step is no longer checked.

Stash offers
------------

The harness also issues WriteStash lookups for a caching agent target T and
the tracker's confirm and free passes on the offered line. It keeps the
stash line lock that the trackers give, so while an offer stands no other
lookup, remove or clear of the line is issued, and a pass is issued only
after its lookup, once. Evicts of any agent stay free. The model writes the
stash-offered state with T in slot 0 at the lookup, owner T at the confirm
and an invalid entry at the free, and leaves an offered entry alone on an
Evict.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_stash_pass``
     - A confirm or free pass is never bounced and reports the way exactly
       when it finds its offer.
   * - ``a_stash_memory``
     - A stash lookup asks for no memory read or write.
   * - ``a_claim_held``
     - A lookup that would claim a way on a set held by another tracker's
       queue is bounced.
   * - ``a_lock``
     - No lookup, remove or clear in flight reaches an offered line (lemma
       of the induction).

The slot properties above (``a_pointer_exact``, ``a_owner_form``,
``a_frees_at_zero``, ``a_no_lost_update``) cover the offered state as every
other state. ``a_claim_held`` is the directory's side of the held set, which
the set queue proof takes as given (see "What the proofs leave out"). The
cover points ``c_stash_evict`` (an Evict of the line in D3 right behind the
stash lookup, on the offered entry) and ``c_stash_confirm`` are in the entry
group of ``dir.sby cover``. In the sharer encoder harness the offer is made
as D3 makes it, and ``a_offer_targets``, ``a_offer_quiet`` and
``a_offer_written`` state that the offer's snoop job reaches every holder
with no requester left out, that an offered entry names no member and no
snoop target, and that the offer writes the offered state in owner form.
The set queue harness takes the trackers' stash pass ports, with the lemma
``l_pass_kind`` that a fix-up pass never carries the lookup kind.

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
   * - ``a_sharer_ops``
     - Every sharer op in the op pipe, and a held admission op, still meets
       one of the three cases under which it was issued, against the model
       and the ops now ahead of it.
   * - ``a_victim_line``
     - The line of a live victim has no entry in the model, and an op of
       that line in D4 saw the victim match in D3.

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

Coarse entries
==============

A coarse entry holds the holder count in the low ``CNT_W`` bits of its
sharer field and one bit per group of agents above it ("Manukau-HN
interface", Overflow modes). Both harnesses drive the overflow mode as a
free input in every cycle, so counted and coarse entries meet in one run
and each op acts on the kind it reads. In the directory harness the op
takes the mode in D3, where the sharer encoder reads
``cfg_overflow_mode``, and the model takes it from there when the op
reaches D4. The register write that sets the mode and its timing at the
ports are not part of these proofs.

The sizes fix the groups. At four caching agents and two pointers there
are two groups, {0, 1} and {2, 3}, and any three agents span both, so
every coarse entry of the main tasks has both bits set. The tasks at one
pointer keep the two groups with a 5-bit sharer field, and there an
overflow of agents 0 and 1 leaves {2, 3} clear, as finding CV-4 of
"Manukau-HN design review" asks. The encoder also runs at five caching
agents, where group 3 is never used, so the rule on unused group bits can
fail there.

.. list-table::
   :header-rows: 1

   * - Tasks
     - NUM_CA
     - NUM_PTRS
     - SHR_W
     - NUM_GROUPS
     - GROUP_SHIFT
     - GROUPS_USED
   * - ``sharer_enc.sby prove``, ``cover``, ``dir.sby induct``,
       ``cover_coarse``
     - 4
     - 2
     - 6
     - 2
     - 1
     - 2
   * - ``sharer_enc.sby prove_one``, ``cover_one``, ``dir.sby
       induct_one``, ``cover_one``
     - 4
     - 1
     - 5
     - 2
     - 1
     - 2
   * - ``sharer_enc.sby prove_odd``, ``cover_odd``
     - 5
     - 2
     - 8
     - 4
     - 1
     - 3

The one-pointer and five-agent tasks read the same harness with
``-G NUM_PTRS=1`` or ``-G NUM_CA=5``. All other sizes are those of the
first table.

Encoder ops
-----------

The model's groups start at the overflow as the groups of the listed
agents and the new one, and every add to a coarse entry sets the group of
its agent. The properties of the encoder section cover coarse entries as
well: an add raises the count and a remove lowers it (``a_count_ops``),
the count equals the holders (``a_count_holders``), the entry frees when
the last holder leaves (``a_free_at_zero``, ``a_frees``) and set owner
gives the owned state (``a_mode``). Beside them:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_groups``
     - A coarse entry has set exactly the model's groups.
   * - ``a_groups_cover``
     - Every holder of a coarse entry lies in a set group.
   * - ``a_groups_used``
     - No group bit at or above GROUPS_USED is set.
   * - ``a_coarse_count``, ``a_coarse_written``
     - A coarse entry's count is never zero, and no op writes a coarse
       entry with a zero count or an unused group bit.
   * - ``a_coarse_member``
     - A coarse entry names no member, whatever its group bits.
   * - ``a_coarse_targets``
     - The snoop targets of a coarse entry are its group vector in the low
       bits of the list, with ``tgt_coarse`` high and ``tgt_any`` high. The
       requester is left out exactly when the op names a caching agent, as
       for a counted entry, and a stash offer leaves nobody out.

The checker ``mkh_sharer_enc_fv_sva`` also states the single ops:
overflow to the kind that the mode input selects with count NUM_PTRS + 1
(``a_overflow``), add to coarse (``a_coarse_add``), remove without the
last holder (``a_coarse_remove``) and remove of the last holder
(``a_coarse_free``).

The cover points reach overflow to coarse S, an add whose group is
already set, a remove, a free by the last remove, set owner, a full count
(NUM_CA), a snoop of a coarse entry and a stash offer of one, by step 7 at
every size. At one pointer and at five agents they also reach a coarse
entry with a clear group and an add that sets a new group, by step 4 and
step 5. Neither is reachable at two pointers and four agents.

Directory entries and jobs
--------------------------

The model keeps the groups of every coarse entry as the encoder harness
does, and the exact holders in every state. An invalidation of a coarse
entry gives owner, offered, home-owned or invalid, as for counted S, and an
Upgrade on a coarse entry is modelled as a ReadUnique. The harness also
issues atomic fill lookups, so that the exclusion rule of their jobs is
checked. An atomic fill makes the entry home-owned, a ReadShared,
ReadUnique or Upgrade recalls it to an owner, and other ops leave it alone.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_count_exact``, ``a_count_holders``
     - Every way written in counted or coarse state holds the model's count,
       which equals the model's holders (section Directory pipeline).
   * - ``a_groups``
     - Every way written in coarse state has the model's groups.
   * - ``a_groups_cover``
     - Every holder of a way written in coarse state lies in a set group
       of the written way.
   * - ``a_coarse_form``
     - A way written in coarse state has a count above zero and no group
       bit at or above GROUPS_USED.
   * - ``a_coarse_job``
     - A ReadUnique, Upgrade, WritePartial, WriteStash or atomic fill lookup
       taken on a coarse entry gives a coarse snoop job in D3, with the
       model's groups in the low bits of the list. The job leaves out the
       requester of a caching agent's ReadUnique or Upgrade and nobody else.
       No other op gives a coarse job.
   * - ``a_coarse_upgrade``
     - An Upgrade taken on a coarse entry reads memory and answers with
       CompData.
   * - ``a_victim``
     - A victim of a coarse entry carries its count and groups.

The rows of the stored RAM (``a_rows``) now compare count and groups of
coarse ways too, and ``a_count_range`` holds the model's counts equal to
its holders. The same-set and allocate-free cases need no new property.
The model takes coarse entries through the same D4 comparison, and the
testbench counts coarse writes of one set in consecutive cycles and coarse
add and remove races on one line.

``dir.sby cover_coarse`` (depth 20) reaches overflow to coarse S at step
16, a coarse add, an invalidation of a coarse entry and an atomic fill on a
coarse entry at step 17 and a coarse remove at step 19. ``dir.sby cover_one`` (one pointer, depth 21)
reaches a coarse entry with a clear group at step 15, the invalidation of
such an entry, which snoops only group {0, 1}, at step 16, and a coarse
and a counted entry freed by their last Evict at step 20. At two pointers
the first such free needs step 21, because each Evict may be issued only
after its agent's ReadShared has reached D4, so those covers are left to
the one-pointer task and the testbench.

Induction with coarse entries
-----------------------------

``dir.sby induct`` and ``dir.sby induct_one`` prove every property with
the two lemmas ``a_sharer_ops`` and ``a_victim_line`` added, by
k-induction of depth 2 with bitwuzla, as before. Two runs failed on
faults of the harness, which we fixed:

- ``a_coarse_job`` in the step, with the job registers loaded while reset
  was high. They now load only out of reset.
- ``a_sharer_ops`` in the step, with an Evict of a victim's line offered
  and held while the victim freed in the same cycle. The victim tracker
  now also waits for an Evict or remove that is offered, not only for one
  in flight.

No other counterexample came up. Removing the ReadShared hold-back also
took one lemma (``a_load``) out of the step. The job at two pointers took
between 1 min 43 s and 2 min 41 s of wall time in four runs, and the job at
one pointer between 1 min 8 s and 3 min 5 s in four, at load averages of
16 to 50.

Atomic fill lookups were added to the harness after these runs. Their
first induction failed in the step twice, on ``a_victim_entry`` and then on
``a_rows``, because nothing held the sharer field of a stored or written
home-owned entry at zero. ``a_rows`` and ``a_owner_form`` now do, and both
inductions pass.

Planted faults
--------------

Each fault below was applied to a copy of the RTL in the build folder,
and the copy was run through the encoder proofs at all three sizes, both
directory inductions and ``tb_formal`` with seed 1. These runs used the
harnesses before atomic fills were added, except the second runs of
``job_excl_write`` and the bounded runs below.

.. list-table::
   :header-rows: 1

   * - Fault
     - Encoder proofs
     - Directory inductions
     - ``tb_formal``
   * - ``enc_add_group``: an add to a coarse entry keeps the old group bits
       (``mkh_sharer_enc.v``)
     - pass at two pointers, where every group is set already. ``a_groups``
       and ``a_groups_cover`` fail at one pointer (step 5) and at five
       agents (step 6)
     - the step fails on ``a_groups`` and ``a_groups_cover`` at both sizes
     - fails in the one-pointer and five-agent benches, passes in the
       others
   * - ``enc_remove_count``: a remove from a coarse entry leaves the count
       (``mkh_sharer_enc.v``)
     - ``a_count_ops`` and ``a_count_holders`` fail at all three sizes (step
       5 to 7)
     - the step fails on ``a_count_exact`` and ``a_count_holders``
     - fails in every bench
   * - ``enc_overflow_agent``: the overflow sets only the groups of the
       listed agents (``mkh_sharer_enc.v``)
     - ``a_groups`` and ``a_groups_cover`` fail at all three sizes (step 4
       or 5)
     - the step fails on ``a_groups`` and ``a_groups_cover``
     - fails in every bench, ``a_coarse_job`` too
   * - ``enc_overflow_mode``: an overflow always gives counted S
       (``mkh_sharer_enc.v``)
     - ``a_mode`` fails at all three sizes (step 4 or 5)
     - the step fails on ``a_mode``
     - fails in every bench
   * - ``enc_group_member``: a coarse entry names the agent as a member when
       its group bit is set (``mkh_sharer_enc.v``)
     - ``a_coarse_member`` fails at all three sizes (step 4 or 5)
     - both pass, since D3 reads no membership of a coarse entry
     - fails in the encoder benches
   * - ``d3_patch_groups``: the D3 line patch clears the group bits of a
       forwarded coarse entry (``mkh_dir_resolve.v``)
     - pass (the encoder is unchanged)
     - the step fails on ``a_groups`` and ``a_groups_cover`` (two pointers)
       and on ``a_coarse_job`` (one pointer)
     - fails in every directory bench
   * - ``job_excl_unique``: a coarse job never leaves out the requester
       (``mkh_dir_resolve.v``)
     - pass
     - the step fails on ``a_coarse_job`` at both sizes
     - fails in every directory bench
   * - ``job_excl_write``: a coarse job leaves out the requester of an
       atomic fill (``mkh_dir_resolve.v``)
     - pass
     - both passed while the harness issued no atomic. With atomic fills
       the step fails on ``a_coarse_job`` at both sizes
     - passed without atomic fills, fails with them in every directory
       bench

A failing induction step shows only that the properties no longer close,
not a run from reset. ``dir.sby bmc`` on the copies with
``d3_patch_groups``, ``job_excl_unique`` and ``job_excl_write`` fails
``a_coarse_job`` at step 17 from reset in each, which abc reports without
a trace (section Running). Each faulty induction failed within 15 to 44 s of
wall time. The testbench and the encoder proofs, which are full runs from
reset, confirm that every fault can be reached, and that
``enc_add_group`` cannot be reached at two pointers and four agents. Its failing step at two pointers starts from a coarse entry with a
clear group, which is unreachable there, so only the one-pointer and
five-agent tasks find that fault.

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

The abstract table is written once, as the module ``mkh_amo_slots_model``
in ``dv/sva/mkh_amo_slots_model.sv``. The harness and the checker both
instantiate it, so the proof and the top-level tests compare the design
against the same table. It holds the table's registers and the vectors the
properties read (probe, job, fill and candidate matches, free slots, lines
with no atomic bound and the lines that start to leave). The testbench file
list and ``amo_slots.sby`` both read it. The harness keeps only what the
proof needs beyond the table, which is the room left for binds, the slot
pair of the ``pair`` job and the lemmas.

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
   * - ``a_fill_groups_bound``, ``a_fill_groups_open``, ``a_fill_groups_kept``
     - At most ``NUM_TRK`` groups are open, a group is open while the unit
       holds a fill from an earlier cycle, and two or more are open only
       while it does.
   * - ``a_fill_head_group``, ``a_fill_stamps_open``
     - The head group has a member, except while a started fill in the line
       or lookup stage holds back every other fill, and every waiting fill
       holds the stamp of an open group.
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
- Init, scrub and home buffer replacements. The sources never issue
  ``DOP_INIT``, ``DOP_SCRUB`` or ``DOP_REPLACE``, so a home-owned entry,
  which an atomic fill makes, leaves only by a recall, a clear or a victim.
- Replies, grants, snoop jobs and memory reads. Their values are not checked
  here, only that a bounced op has none of them.
- Replacement order. Victim choice is checked to take a free way first, not
  to follow the PLRU bits or to skip busy ways.
- Lock rules. The busy-way mask is free, so a victim on a line that a tracker
  still holds is not a failure here.
- Parameter sets other than the one above and the one-pointer and
  five-agent tasks, tags beyond the low bits, and counts past NUM_CA. An
  add never meets a full count, because adds come only from new sharers,
  so the saturation of the count at NUM_CA is not exercised. Groups of 4
  and 8 agents (GROUP_SHIFT 2 and 3, as at the three sets) are not run,
  and the directory runs only at sizes where every group is used.
- The coarse jobs of victims and flushes. The directory harness issues no
  flush op and the victim engine is outside it, so that these jobs leave
  nobody out is not proved here. Nor is the snoop engine's walk of a coarse
  job (agent order, clear groups skipped, the ack count).
- The overflow mode in port terms. The proofs take the mode that an op
  sees in D3, not the register write and its timing at the ports.
- The set queues in cycles. Their proof bounds the wait in accepted
  lookups, and the directory's choices in it are free rather than taken from
  a directory state. It runs at 4 request trackers and 4 sets only, without
  atomics queued on a resident line. The directory proof still takes the
  set-queue answers as free inputs within what the queues can give.
- The link between the two held-set proofs. The directory proof shows
  that every claim on a held set is bounced (``a_claim_held``), with the
  set-queue answers as free inputs, and the set queue proof takes that
  bounce as given. The two are not composed in one proof.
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

Set queues
==========

The harness drives the whole of ``mkh_trk`` with its real RTL: the request
tracker entries with their atomic steps, the victim engine, the op arbiters
and the victim reservation queue. It runs with 4 request trackers and the 2
victim trackers (NUM_TRK = 6), 4 sets and 2 ways, and the other sizes of the
first table. Lines have a zero slice and two free tag bits, so each set has
four lines, and a victim leaves from another line of the op's set. Fewer
lines would not allow three waiters in one queue, because the later trackers
of a line wait in its chain and look it up only after the first is done.

The harness models the directory as its four stages. An op taken from
``m_top`` is in D1 in the next cycle and gives its result from D4 three
cycles later. D1 puts the busy-way query with the op's set and tracker, and
its answers travel down the pipeline together with the joins of the next
three cycles on the same set, which the directory adds as its window
("Manukau-HN architecture", Set queues). Each D4 result takes four free
choices: the line matches a victim, the lookup would claim a way (a hit or
an allocating miss), the allocation replaces a valid entry, and every way of
the set is busy. The harness then bounces as the directory does:

- A victim match bounces with ``BNC_VICTIM_MATCH``.
- A full set bounces with ``BNC_SET_BUSY``, and so does a claim when the D1
  answer showed another head, or when a same-set lookup joined in the window
  and the op's tracker waited in no queue.
- An allocation that must replace an entry bounces with ``BNC_NO_VICTIM``
  when no victim tracker is usable by the op in D3.
- Any other lookup is accepted, with ``res_way_valid`` when it claims a way.
  An accepted allocation that replaces an entry creates a victim in the
  lowest usable victim tracker.

The other inputs are free within the promises of the other units:

- Admission allocates only free request trackers. It probes the admitted
  line in the same cycle and chains the new tracker behind the line's tail
  on a hit. A tracker that chains behind none gets its first lookup from
  admission, which holds that op until the directory takes it and admits
  nothing meanwhile. The directory takes it only in a cycle without a
  tracker op, after a free delay.
- Evicts take no tracker, and no atomic is queued on a resident line
  (``alloc_res`` is 0).
- Idle slots of the pipeline may carry home buffer replacements and flush
  steps. A replacement is refused (``BNC_SET_BUSY``), bounced for want of a
  victim tracker (``BNC_NO_VICTIM``) or creates a victim, and a flush step
  may create a victim.
- Responses, data, snoop completions and memory completions name only
  trackers that hold a transaction. The atomic engine grants only an issue
  or error request, one per cycle, finishes only requested jobs, reports a
  result only after a grant and drops nothing.
- ``m_top_ready``, the other ready signals, ``dbuf_busy``, ``eop_want``, the
  snoop summaries and the reply fields are free.

The model is kept from the lookup results alone. A lookup bounced for any
cause but a victim match makes its tracker join, unless it waits already.
The join records the set of the result, the trackers that wait at that
moment and the number of them in that set. An accepted lookup takes the
tracker out. For every waiter the model also counts the lookups accepted
from its set's queue since it joined. The harness reads the wait, link and
successor registers of each entry, its head signal and its line.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_setq_members``
     - The trackers' wait bits equal the model, so no waiter is lost and
       none joins twice.
   * - ``a_setq_busy``
     - A waiting tracker holds a transaction.
   * - ``a_setq_set``
     - A waiter's line lies in the set of the queue it joined.
   * - ``a_setq_head``
     - A tracker heads its queue exactly when it waits and no waiter of its
       set joined before it. A queue with waiters has one head.
   * - ``a_setq_link``
     - Every other waiter links to the waiter of its set that joined just
       before it. The links of a set form one chain from the youngest waiter
       to the head, without a cycle.
   * - ``a_setq_tail``
     - A waiter has its successor bit exactly when a later waiter of its set
       exists, so a queue has one tail, its youngest waiter.
   * - ``a_setq_served``
     - A waiter that had *k* waiters ahead of it when it joined is the head
       after exactly *k* lookups have been accepted from its queue, and *k*
       is at most NUM_TRK - 3.
   * - ``a_setq_accept_head``
     - A waiter has its lookup accepted only as the head.
   * - ``a_setq_claim``
     - A lookup accepted with a way on a set whose queue has waiters comes
       from the head of that queue.
   * - ``a_setq_one_join``
     - At most one tracker joins in a cycle.

``a_setq_head`` and ``a_setq_served`` together give the bounce order. The
bound counts accepted lookups, not cycles. The time between two acceptances
is the specification's ``R`` term and is not proved here.

``setq.sby induct`` proves all ten properties by k-induction at depth 4,
which holds for every reachable state, so queues of any length up to the
four request trackers are covered. We also ran the job once on copies of the
harness with 6 request trackers (NUM_TRK = 8) and with 2 sets, and both
passed, in 3 min 29 s and 14 s. Those sizes are not part of ``make
formal``. The job reads the harness with
``-D LEMMAS``, which adds 13 lemmas, proved in the same run:

- A waiter is busy and live and has had no accepted lookup. A live tracker
  is busy, and a free one has no lookup pending or in flight. A lookup in
  flight is pending, and a pending tracker has neither an issued atomic nor
  an expected memory read.
- A waiter linked to a predecessor was bounced with ``BNC_SET_BUSY`` and has
  no lookup in flight.
- A tracker's lookup is in flight exactly when admission holds it, the
  output stage of ``u_top`` holds it or a directory stage holds it, and it
  is in one of these places at most, on the tracker's own line. The pick
  register of ``u_top`` is one-hot or empty.
- The D1 answers carried in D2 to D4, together with the window, still
  report every waiter of the op's set when the op's tracker waits in no
  queue, and the own-wait answer equals the op's tracker's wait bit.
- The model's join order is consistent between any two waiters of a set.

The cover task reaches every cover point within its depth of 24:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Scenario
     - Step
   * - ``c_join_behind``
     - A lookup joins behind a waiter.
     - 7
   * - ``c_joins_back_to_back``
     - Two lookups join one queue in consecutive cycles.
     - 7
   * - ``c_window_bounce``
     - A claim is bounced only because of a join in the window.
     - 7
   * - ``c_victim_ahead``
     - A victim is created ahead of a waiter on its line.
     - 7
   * - ``c_three_waiters``
     - A queue holds three waiters.
     - 9
   * - ``c_rebounce``
     - A waiter is bounced again.
     - 13
   * - ``c_head_claims``
     - The head takes a way while another waiter stays behind it.
     - 13
   * - ``c_join_as_head_window``
     - A lookup joins an empty queue as its head after a bounce for the
       window.
     - 14

We checked that the proof can fail, with faults applied to copies of
``rtl/`` in the build folder. Each copy ran the bounded job ``setq.sby bmc``
(abc bmc3, depth 20), which stops at the first failing property:

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - ``bw_held`` tied to 0 in ``mkh_trk.v``
     - ``a_setq_claim`` fails at step 10
   * - ``set_head`` without the case of a predecessor that has just left
       (``set_wait_reg && !set_chained_reg``) in ``mkh_trk_entry.v``
     - ``a_setq_head`` fails at step 14
   * - ``set_tail_match`` without ``!set_succ_reg`` in ``mkh_trk_entry.v``
     - ``a_setq_head`` fails at step 9

``setq.sby bmc`` is kept for such checks and is not part of ``make
formal``. The checker ``mkh_set_queue_sva`` states every property above
again as a concurrent assertion (see "Manukau-HN top-level verification",
Set queue checker).

Running
=======

``make formal`` runs the six job files and the random testbench, in the
groups ``formal-enc``, ``formal-dir-prove``, ``formal-dir-covers``,
``formal-dir-one``, ``formal-slots``, ``formal-fill``, ``formal-setq``,
``formal-return`` and ``formal-sva``, which ``make -j`` runs side by side
(``.ci/run`` runs them 8 at a time beside the test step). ``formal-enc``
names the six encoder jobs at the three sizes, ``formal-dir`` the
directory's induction job and its four cover jobs, and ``formal-dir-one``
the induction and cover jobs at one pointer. Each job writes its work folder below
``build/formal/`` and fails when it has no result after ``FORMAL_TIMEOUT``
seconds of processor time (1,800 by default) in any of its processes, or
after four times as much wall time, and an undecided induction step fails
it. The limit counts processor time because the machine is shared. In a
``.ci/run`` at a load average of 85 to 126, most of it from other work on
the machine, the directory's induction and the fill order's bounded job
had used about 40 s of processor time each after 20 minutes and were
stopped at 1,800 s of wall time. A failing job leaves its counterexample there as a VCD file,
except the abc jobs whose scripts map memories, because their traces cannot
be mapped back through that step. Their counterexamples are found again with
the smtbmc cover or a bounded run of the same harness.

The checkers ``mkh_amo_slots_sva`` and ``mkh_fill_queue_order_sva`` run in
every top-level test. The arrival-order form of ``mkh_fill_queue_order_sva``
ran in the 84 ``top_amo_`` lines that ``dv/regress.list`` then held at the three sets,
and all pass. On the earlier job unit we ran ``top_amo_random`` (default set, seeds 1 and 6,
and minimum set), ``top_amo_replace``, ``top_amo_recall`` and
``top_busy_set_bound`` at the default set with them, and all six pass. The
earlier fill queue held a fill in ``top_amo_replace`` but never in
``top_amo_random`` at the default set, which we checked by making one
property fail whenever a fill was queued. This was not repeated for the
arrival groups.

Since the abstract table became a module of its own, we ran the 29
``top_amo_`` lines that ``dv/regress.list`` then held at the default set and
``top_amo_random``, ``top_amo_replace`` and ``top_amo_copy_behind_queue``
at the minimum and maximum sets, with ``top_amo_recall_queued`` at the
minimum set. All 36 pass in the simulator. In a copy of the table module
that no longer marks a slot reserved on a take, ``top_amo_ops`` at the
minimum set fails ``a_slots_state``, so the checker reads the shared table.
Verilator 5.052 accepts the testbench with it (``--lint-only`` with the
coverage build's warning options). We did not run ``make coverage``.

Equivalent mutants
==================

Ten mutants of the mutation runs survive every test. We try to prove them
equivalent to the design instead of killing them with a new test. The
proofs are SymbiYosys jobs rather than eqy or mcy runs, because five of them
need an assumption about the unit's environment, which eqy's partitioned
checks cannot take. All ten close. M103 and M113 come from the release 1.1
draw.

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
   * - M60
     - ``mkh_amo_job.v``, reset branch of the beat requests
     - ``next_base_reg <= {JOB_ENTRY_W{1'b0}}`` becomes all ones
   * - M81
     - ``mkh_plru.v``, default of the victim walk
     - ``victim_way = {WAY_W{1'b0}}`` becomes all ones
   * - M83
     - ``mkh_ram_1r1w.v``, pad bits of a written row
     - ``wr_data_row = {ROW_W{1'b0}}`` becomes all ones
   * - M85
     - ``mkh_rr_arb.v``, reset value of the round-robin mask
     - ``mask_reg <= {N{1'b1}}`` becomes all zeros
   * - M103
     - ``mkh_trk.v``, CompData state of the victim slots
     - ``{(NUM_VIC * LST_W) {1'b0}}`` becomes all ones
   * - M113
     - ``mkh_snoop_eng.v``, victim test of a tracker job
     - ``s_tjob_trk >= VIC_FIRST`` becomes ``>``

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
like the rest of this document, with the other values above. The M60 jobs
set NUM_PTRS to 1, which none of their units reads. M60 has no miter, as
its section explains.

Why the mutants are unseen
==========================

M81, M83 and M85 need no assumption beyond the unit's own ports:

- M81 changes the value that the pseudo-LRU walk starts from. The walk sets
  every bit of the result before it is read, so ``plru_start.sby`` proves
  the two modules equal at their ports at 2, 4, 8 and 16 ways.
- M83 sets the pad bits of a row that is narrower than its register file.
  ``ram_pad.sby`` proves every pin of the register files equal except
  write-data bits whose write-mask bit is clear, at each padded geometry of
  the three sets and the layout set. The proof treats the register files as
  black boxes, so it rests on a register file ignoring data under a clear
  mask bit, as the models in ``dv/macros`` do.
- M85 resets the round-robin mask to zero instead of all ones.
  ``arb_reset.sby`` proves grant and index equal from the cycle after reset
  at 2, 3, 4 and 16 requesters.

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

M103 sets the CompData state field of the two victim slots in the payload of
the tracker's CompData output stage. The tracker ties the CompData requests
of those slots to zero and reads the field nowhere else. ``cd_idle.sby``
runs two copies of the unmodified ``mkh_trk_oarb`` with the victim slots'
requests tied to zero and their payloads free and different in each copy,
and proves the grants, held bits and valid equal, and the class, index and
data equal while valid. This holds for any payload in those slots, the
mutant's included. The tasks ``min``, ``default`` and ``max`` run at the
widths of the three sets. That the data buffer queues the request only
while it is valid is read from the RTL.

M60 resets the round-robin base of the job unit's beat pick
(``next_base_reg``) to the last table entry instead of the first. The base
is read only in a cycle in which a job starts its beats (``cur_start``),
and that start loads it with one past the picked entry. The mutant and the
design therefore agree until the first start after a reset, and from then
on if both make the same first pick. That pick sees a single ready entry
for these reasons:

- A copy or merge enters the job table only on a job hit, and the line
  table reports no hit before its first fill after a reset. The first
  entry is therefore a fill.
- A fill is ready as soon as it is in the table, and with no job running
  the pick starts in the next cycle, before a second entry can arrive.
- No entry is moved or drained before the first start, provided that no
  read data arrives unasked. In the counterexample that pdr finds without
  this assumption, data buffer beats that nobody asked for mark entries as
  moved. Their drains report fills that no fill job made, the line table
  may then hit, and two ready entries meet the first start.

``amo_job_base.sby job`` runs the unmodified job unit with a second
round-robin pick beside it whose base is all ones, and asserts that the two
picks agree at the first start after every reset. With the argument above
this proves M60 equal to the design at every port. The job rests on two
assumptions, each proved by a job of its own on the unit that drives the
signal:

- No job hit before the first fill after a reset (``amo_job_base.sby
  slots`` on ``mkh_amo_slots``).
- Neither buffer returns read data before its first accepted read after a
  reset (``amo_read_return.sby home`` on ``mkh_amo_exec``, which holds the
  home buffer and its read pipeline, and ``amo_read_return.sby data`` on
  ``mkh_dbuf``).

The read-return assumption is written on the nets between the job unit and
the buffers. The job harness counts a read as accepted when the job unit's
``m_rd_valid`` and ``m_rd_ready`` (or ``m_erd_valid`` and ``m_erd_ready``)
are both high, and the buffer harnesses assert the same expression on the
buffer's own request and return ports. ``mkh_amo`` connects the home
buffer's read port to the job unit alone, and ``mkh_home`` connects the data
buffer's engine read port to the engine alone, with one reset for all
three units. That connection is read from the RTL. The first form of the
assumption tied the silence of both buffers to the job unit's first beat
start, an internal event that the buffers cannot see. The form used now
is weaker, and the job proof passes with it.

The job task cuts the fill queue off the rest of the unit. ``fill_allowed``,
the queue's only output into the request pick, is a free input (yosys
``cutpoint``), so the proof holds for any fill queue and survives changes to
the order in which waiting fills join it. The script fails if that net is
not found. The harness reads ``cur_start``, ``entry_ready`` and ``next_idx``
of the unit.

Without the read-return assumption, pdr finds that counterexample for the
job task in 10 steps. Each buffer proof fails, as it must, on a copy of its
unit with one planted change: the home buffer's output stage valid on every
cycle, and the data buffer's engine output queue filled by every RAM read.
The cover tasks reach a return at step 3 (home buffer) and step 4 (data
buffer).

M113 turns the victim test of the snoop engine's job input from ``>=`` to
``>``, so a job of the first victim tracker is also written to that
tracker's row of the request-job RAM (``u_rjob_ram``). The issue stage
takes a victim's job from ``vic_job_reg`` and reads the RAM's data only for
a request tracker, so the row is written but never used.
``snoop_vic_job.sby`` runs the original and the mutant of ``mkh_snoop_eng``
with both job RAMs behind ``mkh_ram_1r1w`` and compares every output in
every cycle. pdr did not close it (one run was stopped at frame 4 after
about 6 minutes), so the miter also asserts that every register and RAM row
is equal in both copies, except that RAM row and the RAM's read data while
``issue_trk_reg`` names the first victim tracker. smtbmc then proves all
assertions by induction at depth 2, at the miter size above (task ``min``)
and at the default set, where the job RAM is built from register files
(task ``default``). The script maps the indexed part-selects first and
gives the undefined bits of an out-of-range index free values in each copy,
because the AIGER model takes no undefined constants. At both sizes every
index stays in range, as read from the RTL.

The engine maps the RAMs to registers (``--nomem``) and hands the steps to
bitwuzla. With yices the ``min`` task took about 4 minutes, and ``default``
had no result. yices had not answered step 1 of the base case when a 330 s
limit stopped it with the RAMs as arrays, nor when a limit of 300 s of
processor time stopped it with them mapped. bitwuzla answers that step in
about 2 s. With the RAMs as arrays, bitwuzla also closes ``default``, but in
389 s of processor time instead of 131 s. The engine changes nothing that
the miter assumes or asserts.

Task ``read_fault`` checks the check: on a copy whose issue stage takes the
first victim tracker for a request tracker, the output assertion fails at
step 4, and sby counts that expected failure as a pass. Task
``read_fault_default`` does the same at the default set and also fails at
step 4, so the power-up assumptions of the larger miter still leave runs in
which it can fail.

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
   * - ``amo_job_base.sby job``
     - M60 first beat pick is the same for both bases, given no hit before
       the first fill and no unasked read data
     - abc pdr
     - full proof, passes
     - 46 s
   * - ``amo_job_base.sby slots``
     - no job hit before the first fill after a reset
     - abc pdr
     - full proof, passes
     - 3 min 3 s
   * - ``amo_read_return.sby home``, ``data``
     - no read data from either buffer before its first accepted read
     - abc pdr
     - full proof, passes
     - 7 s and 18 s
   * - ``snoop_vic_job.sby min``, ``default``
     - M113 snoop engine equals the original, all outputs
     - smtbmc bitwuzla (k-induction, RAMs as registers)
     - full proof, passes
     - 15 s and 2 min 24 s
   * - ``snoop_vic_job.sby read_fault``, ``read_fault_default``
     - the miter fails when issue reads the first victim tracker's RAM rows
     - smtbmc bitwuzla (RAMs as registers)
     - fails at step 4 in both, as expected
     - 19 s and 2 min 23 s

The proofs of M81, M83, M85, M103 and M113 have no row here. Their results
are given in "Manukau-HN top-level verification", section Mutants.

The M60 rows are wall times of ``dv/mutants/run.sh`` on a table that holds
only M60, which runs the row as ``make mutants`` does. The mutant survived
``top_amo_miss_flows`` at the minimum set and all four jobs passed, at a
load average of 75 to 88 on the shared machine.

The M113 rows are wall times of the four jobs as ``dv/mutants/run.sh``
calls them, but with ``sby -j 1`` so that the base case and the induction
step run one after the other on one solver thread. The load average was 85
to 123. ``default`` used 131 s of processor time and 1.2 GB, well inside
the 900 s that the script allows each job.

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
   sby -f -d build/mutproof/amo_job_base_job formal/mutants/amo_job_base.sby job
   sby -f -d build/mutproof/amo_job_base_slots formal/mutants/amo_job_base.sby slots
   sby -f -d build/mutproof/amo_return_home formal/mutants/amo_read_return.sby home
   sby -f -d build/mutproof/amo_return_data formal/mutants/amo_read_return.sby data

``formal/mutants/run.sh`` runs all of them but the pdr job on ``ptr_slot``,
which does not finish, and the four M60 jobs, which it does not list. It
also runs the proofs of M81, M83, M85 and M113 (``plru_start.sby``,
``ram_pad.sby``, ``arb_reset.sby`` and ``snoop_vic_job.sby``, each with
every task that ``dv/mutants/proved.tsv`` names), but not ``cd_idle.sby``
of M103.
``make formal-return`` (part of ``make formal``) runs the two read-return
proofs and their cover tasks, and ``make mutants`` runs the jobs of every
row of ``dv/mutants/proved.tsv`` whose mutant survives its tests, the four
M60 jobs and the three tasks of ``cd_idle.sby`` included. Yosys's abc can hang with a long ``TMPDIR``, so the
script sets it to ``/tmp``.
