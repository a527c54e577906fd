Protocol and pipeline models
============================

We model-check the coherence protocol and the directory pipeline with Rumur
before their RTL is written. There are three Murphi models, all in ``model/``:

- ``protocol.m`` holds the messages. Every agent is a state machine, the home
  is the directory plus one tracker and one wait chain per line, and a
  message that a state does not expect stops the run with an error.
- ``pipeline.m`` holds the directory pipeline cycle by cycle, with the RAM
  row, stages D0 to D4, the forwarding window, busy-way claims, the tracker
  CAM, the victim trackers, home-owned entries and home buffer replacements.
- ``setq.m`` holds the same pipeline cut down to the set queue, which decides
  which lookup gets a way in a fully busy set.

Before the far atomics were added, neither of the first two models found a
counterexample against the architecture. With the atomics, the models showed
four gaps in the atomic text of the architecture, which are listed under
Findings. The architecture has since closed each of them, partly with other
rules than the ones we first modelled, and both models now follow its current
text. Where the architecture was silent we had to choose, and those choices
are listed per model. The set queue model found one more gap, in the replay
rule of the queue head, which is also listed under Findings.

Cache stashing of I/O writes (release 1.1) was added to the protocol and
pipeline models before its RTL. Neither model found a counterexample against
the stashing rules of the architecture. What we had to decide, and what the
fault copies show, is listed under the two models and under Findings.

Coarse-vector overflow (release 1.2) was added to the protocol and pipeline
models before its RTL. No run found a counterexample against the coarse
rules of the architecture, and every coarse fault copy failed. The pipeline
model holds coarse entries with the mode bit read in D3 and ReadUnique to
set the owner. The protocol model's one-pointer run did find two snoops
that the model had declared impossible, which counted broadcast sends at
that size as well, and both are listed under Findings.

Running the models
------------------

``make model`` runs ten checks, ``model-protocol``, ``model-protocol-stash``,
``model-protocol-coarse``, ``model-protocol-clear-group``,
``model-pipeline``, ``model-pipeline-live``, ``model-pipeline-stash``,
``model-pipeline-coarse``, ``model-pipeline-coarse-live`` and
``model-setq``. It is not part of CI. Each model is copied to
``build/model``, translated to C, compiled and run, and a run
that reports an error, a failed liveness property, an unreached cover, a
deadlock or that passes five minutes fails. The limit is ``MODEL_TIMEOUT``
(300 seconds), and the steps are::

   mkdir -p build/model
   sed -e 's/^\(  WRITE_STASH:\).*/\1 false;/;s/^\(  COARSE:\).*/\1 false;/' \
       model/protocol.m >build/model/protocol.m
   rumur --threads 4 --pack-state off --scalarset-schedules off \
         --output build/model/protocol.c build/model/protocol.m
   cc -O2 -mcx16 -o build/model/protocol build/model/protocol.c -lpthread
   timeout 300 build/model/protocol

and the same for the others. Each model file has every feature on at its
full size, which is too large to finish in time, so the checks run cut-down
copies of the same two files:

- ``model-protocol`` runs the protocol model with stashing and coarse
  overflow off (``WRITE_STASH`` and ``COARSE`` false), which is the release
  1.0 model.
- ``model-protocol-stash`` runs it with stashing on and coarse overflow off.
  The atomics of the caching agents, the I/O agent's ReadOnce and
  WritePartial, and the full-line WriteStash are off (``CA_ATOMICS``,
  ``READ_ONCE``, ``WRITE_PARTIAL`` and ``STASH_FULL`` false). The I/O agent
  still sends atomics, so a line can be home owned when a WriteStash
  reaches it.
- ``model-protocol-coarse`` runs it with coarse overflow on at two pointers,
  with stashing, the atomics of the caching agents and ReadOnce off
  (``WRITE_STASH``, ``CA_ATOMICS`` and ``READ_ONCE`` false). Every agent is
  in one group (``GROUP_COUNT`` 1), see Coarse overflow below.
- ``model-protocol-clear-group`` runs it with coarse overflow on at one
  pointer (``PTR_COUNT`` 1) with groups {0, 1} and {2}. Stashing, the
  atomics of the caching agents, ReadOnce and WritePartial are off
  (``WRITE_STASH``, ``CA_ATOMICS``, ``READ_ONCE`` and ``WRITE_PARTIAL``
  false). The I/O agent still sends atomics.
- ``model-pipeline`` runs the pipeline model at three lines and two agents
  (``AGENT_COUNT`` 2) with stashing off (``STASH`` false) and
  ``DRAIN_CHECK`` false. The drain property is then true in every state, so
  the liveness pass has nothing to prove. Every invariant, the deadlock
  check and every cover are checked at three lines. Coarse entries and
  ReadUnique are off (``COARSE`` and ``UNIQUE`` false) in this run and the
  next two, which are the release 1.1 runs.
- ``model-pipeline-stash`` runs it at three lines with stashing and the
  drain property on, one agent (``AGENT_COUNT`` 1) and the atomics off
  (``ATOMICS`` false).
- ``model-pipeline-live`` runs it with ``LINE_COUNT`` set to 2, with two
  agents and with atomics, stashing and the drain property on, so liveness
  is proved at that smaller size. Both lines then fit in the two ways, so
  no miss creates a victim, and only home buffer replacements do. The
  covers of a
  miss in D3 behind a replacement and of a stash lookup that creates a
  victim need a third line and are true at once at two lines, so they count
  only in the three-line runs.
- ``model-pipeline-coarse`` runs it with three agents in two groups, at two
  lines, with the mode bit held at coarse (``COARSE_ONLY`` true), and with
  ReadUnique, atomics, stashing and the drain property off. It holds the
  two pipeline cases of coarse entries, two trackers finishing on coarse
  lines in consecutive cycles and an allocate racing a free.
- ``model-pipeline-coarse-live`` runs it with three agents at one line,
  with every feature and the drain property on, and the mode bit free to
  change at every step. The covers that need a second line are true at
  once at one line.

A cover that a cut makes unreachable is written to be true at once in that
run, and names the constant that does it. The copy step applies the edits
(``MODEL_EDIT_*`` in the Makefile), and a run whose edits change no line
fails. Rumur comes from the Debian package ``rumur``. The settings trade
memory and the readability of traces for speed, as Rumur describes them. We
did not time them against the defaults.

- The verifier runs four threads (``MODEL_THREADS`` in the Makefile).
- States are stored unpacked, which takes more memory and saves the bit
  extraction on every access.
- Scalarset schedules are off. A counterexample trace then prints scalarset
  values as the verifier stored them after symmetry reduction, so an agent or
  a line can seem to change its name between two steps. To read a trace,
  rerun with ``--scalarset-schedules on``.
- Symmetry reduction is Rumur's heuristic one, over every scalarset. It can
  keep more than one state of a symmetry class, which costs time and never
  coverage.

Rumur keeps every state in full. It has no hash compaction and no bit-state
search, so no state can be lost to a hash collision, and the counts below are
the states that the verifier stored. Deadlock detection is Rumur's default (a
state whose every enabled rule leads back to itself is a deadlock).

In the two coarse checks the rule that writes ``OVERFLOW_MODE`` is enabled in
every state and always changes it, so the deadlock check can find nothing
there. The drain property still fails in any state from which a line can
never drain, which covers every stuck tracker, victim or chain. The fault
copy of a coarse victim that waits for a broadcast's answers shows that it
does.

Rumur proves liveness after the search, in one thread, by expanding every
state that has not yet been seen to reach the goal. At the full size of the
pipeline model that pass took most of the run, which is why the pipeline
model now proves liveness at a smaller size.

.. list-table:: Results of ``make model``, one row per target
   :header-rows: 1
   :widths: 14 38 12 12 12 12

   * - Target
     - Size
     - States
     - Rules fired
     - Verifier time
     - Result
   * - ``model-protocol``
     - 3 caching agents and 1 I/O agent, every one sending atomics, ReadOnce
       and WritePartial, 2 pointers, 1 way, 1 home buffer slot, 1 full line
       and a second line that takes and frees the way and the slot, no
       stashing and no coarse overflow
     - 1,531,177
     - 6,070,187
     - 61 s
     - no error, every cover reached (those of stashing and coarse overflow
       true at once), liveness proved
   * - ``model-protocol-stash``
     - as ``model-protocol`` with partial WriteStash, atomics from the I/O
       agent only, and no ReadOnce or WritePartial
     - 1,794,980
     - 7,058,771
     - 70 s
     - no error, every cover reached (five true at once by the cut, and
       those of coarse overflow), liveness proved
   * - ``model-protocol-coarse``
     - as ``model-protocol`` with coarse overflow and mode writes at any
       step, one group, atomics from the I/O agent only, and no ReadOnce
     - 1,406,712
     - 7,149,238
     - 61 s
     - no error, every cover reached (those of stashing, and seven that the
       cut or two pointers rule out, true at once), liveness proved
   * - ``model-protocol-clear-group``
     - as ``model-protocol-coarse`` with 1 pointer, groups {0, 1} and {2},
       and no WritePartial
     - 1,179,258
     - 5,566,686
     - 54 s
     - no error, every cover reached (those of stashing, and five that the
       cut rules out, true at once), liveness proved
   * - ``model-pipeline``
     - 2 ways, 3 lines in the set, 2 agents with one request outstanding
       each, 1 pointer, 2 request and 2 victim trackers, one atomic at a
       time, a home buffer of one line, no stashing, counted overflow
       only, drain property off
     - 3,487,179
     - 12,882,927
     - 120 s
     - no error, every cover reached (the stashing and coarse ones true at
       once)
   * - ``model-pipeline-live``
     - as ``model-pipeline`` with 2 lines, one atomic or WriteStash at a
       time, drain property on
     - 308,712
     - 889,937
     - 20 s
     - no error, every cover reached (two true at two lines and the coarse
       ones true at once), liveness proved
   * - ``model-pipeline-stash``
     - as ``model-pipeline-live`` with 3 lines, 1 agent and no atomics
     - 23,539
     - 68,220
     - 1 s
     - no error, every cover reached (the seven that need atomics and the
       coarse ones true at once), liveness proved
   * - ``model-pipeline-coarse``
     - as ``model-pipeline`` with 3 agents in groups of 2 and 1, 2 lines,
       coarse overflow only, no atomics
     - 1,432,209
     - 4,927,699
     - 64 s
     - no error, every cover reached (21 true at once by the cut)
   * - ``model-pipeline-coarse-live``
     - 3 agents in groups of 2 and 1, 1 line, ReadUnique, atomics and
       WriteStash, the mode bit free at every step, drain property on
     - 30,129
     - 76,681
     - 2 s
     - no error, every cover reached (11 true at one line), liveness
       proved
   * - ``model-setq``
     - 1 set of 2 ways, 5 lines, 3 request and 2 victim trackers
     - 527,801
     - 1,855,277
     - 39 s
     - no error, every cover reached, liveness proved

The figures come from one ``make model`` run with two verifier threads
(``MODEL_THREADS=2`` on the command line, because the machine is shared) on
the 8-core build machine, which other jobs kept busy throughout. The
one-minute load average was 95 at the start, between 84 and 128 when read
every 20 s during the run, and 92 at the end. The whole target took 575 s of
wall time and 636 s of processor time, from ``time``. The verifier times are
the search times that each model prints, and the times of the files it wrote
agree with them. Translation and compilation are outside the time limit and
took, from the times of the files they wrote, 83 s for ``model-protocol``
(at the peak of the load), 22 to 27 s for each other model and 10 s for
``model-setq``.

The two coarse rows come from a later run of the five pipeline targets one
after another, with two threads at a load average of 27 to 47. There the
three release 1.1 pipeline runs stored the same states and fired the same
rules as in the table, with the coarse fields and the two new directory
invariants added, in 153 s, 19 s and 1 s.

The four protocol rows come from a later run of those four targets alone
(``make model-protocol-clear-group model-protocol-coarse model-protocol
model-protocol-stash MODEL_THREADS=2``), while the load average read every
20 s stayed between 13 and 26. The command took 331 s of wall time, of
which translation and compilation took about 20 s per check. The search
alone took 30 s, 39 s, 34 s and 32 s in the order of the table, and the
liveness pass the rest. An earlier run of the same four checks at a load
average of 30 to 46 took 72 s, 85 s, 76 s and 59 s. With
one thread, the verifier took 134 s for ``model-protocol-coarse`` and 83 s
for ``model-protocol-clear-group`` at a load average of 30 to 45.
``model-protocol`` stores 5,250 more states than before, because an
atomic's invalidation no longer leaves out its requester (see Decisions of
the protocol model). ``model-protocol-stash`` is unchanged.

The longest run, ``model-pipeline``, used two fifths of its 300 s at that
load. The two admission rules of the pipeline model were then folded into
one procedure, and its three checks were run again one at a time with two
threads at a load average of about 25: the same states and rules fired as
in the table, in 86 s, 17 s and 1 s. The run before the target's held stash answer was added used four
threads at a load average of 81 to 116, and the verifier took 90 s, 105 s
(1,773,624 states), 154 s, 21 s, 1 s and 41 s in the order of the table.
Release 1.0 ran the same protocol, pipeline and set queue models on an idle
machine (load average below 3), where the verifier took 51 s, 54 s
and 33 s, and at a load average of 48 to 75, where it took 74 s, 145 s and
32 s.

An earlier run of the same protocol and pipeline models, with a set queue
model that announced every release at once (477,300 states), saw a load
average of 80 to 92. There the verifier took 162 s for the protocol model, 192
s for ``model-pipeline`` and 52 s for the set queue model, and the whole
target 534 s of wall time. ``model-pipeline`` therefore used nearly two thirds
of its 300 s at that load. The pipeline run with liveness at full size, before
the split, took 613 s at a load average of 39 to 47, and its liveness pass
alone took 475 s.

Protocol model
--------------

Contents
~~~~~~~~

Each caching agent keeps its own MESI state per line and the transient states
of its one outstanding request: ReadShared, ReadUnique, Upgrade (with the copy
still held or already lost to a SnpInv), Evict from S or E, Evict after an
early forward, WriteBack before and after its buffer has been snooped, and an
atomic. A store moves E to M silently. The I/O agent issues ReadOnce,
WritePartial, WriteStash and atomics.

Every request but an Evict joins the wait chain of its line in arrival order,
and the head of the chain looks the line up once no tracker or victim holds
it. The lookup is one atomic pass through the directory, which writes the
final entry at once as D4 does, and starts the snoops and memory read. The
tracker then collects snoop responses, replies, waits for CompAck on
ReadShared, ReadUnique and Upgrade, and takes write data. Every row of the
directory action table is modelled, with these rules:

- the owner forwards straight to the requester and the requester sends
  CompAck to the home,
- "I, not forwarded" makes the tracker read memory and reply itself,
- a was-evicting response to SnpFwdShared makes the tracker remove the old
  owner in one fix-up pass,
- a WriteBack from an agent that is not the owner is stale and gets Comp,
- Evict takes no tracker and acts on the current entry, locked or not, and on
  a miss or a live victim it changes nothing,
- an agent with an Evict outstanding holds its snoop response until the
  Evict's Comp and answers "I, not forwarded" after it, though an agent
  evicting from E may forward first and hold only the response,
- an agent with a WriteBack outstanding answers every snoop from its
  write-back buffer, goes to I and sets was-evicting,
- Upgrade is answered without data only when the entry is in pointer mode and
  lists the requester.

The directory has one way, so a miss that needs a way replaces the entry of
the other line and creates a victim. The victim sends SnpInv to every sharer
(every caching agent in counted mode) or SnpInvData to the owner, writes dirty
data to memory and frees. A request on the victim's line waits until the
victim is done, which is the victim-match bounce and replay. With two
pointers, a third sharer turns the entry to counted mode, or to coarse mode
(see Coarse overflow).

Line data has two lanes of one bit. Caching agents and atomics write the high
lane and the I/O agent writes the low lane, so a partial write always has to
be merged with the rest of the line. A ghost copy holds the latest value of
each line. The bit values are scalarsets, because the checks only compare
them, so states that differ by flipping every copy of a lane are one state.

Checks:

- single writer or multiple readers, over S, E, M and the write-back buffer,
- every valid copy equals the latest value,
- every read of memory and every forward to the I/O agent returns the latest
  value,
- on a quiet line (no tracker, victim, message, Evict or WriteBack in flight)
  the pointer list equals the set of sharers, the count equals the number of
  sharers in counted mode, and an owned entry names the only holder,
- no line has a live victim and an active tracker, and a victim's line has no
  entry,
- a counted or coarse entry is never at zero,
- every line can always drain to no tracker, no victim and an empty chain
  (Rumur liveness), and no deadlock.

Sending a second message into an occupied slot is an error too, which makes
the one-request-per-line rule and the one-snoop-per-line rule checked
assumptions instead of silent ones.

Far atomics
~~~~~~~~~~~

Every agent sends atomics. Admission, DBIDResp and the operand are one step.
An atomic joins the chain as a queued atomic, bound to the resident line, when
the line is in the home buffer, no victim is live on it, and the line has no
tracker or an atomic at the tail of its chain. Any other atomic joins as a
request that looks the line up. A queued atomic at the head of the chain
issues without a lookup once no tracker or victim holds the line, and the
engine executes it on the home buffer line, flips the high lane and returns
the old value. Atomics of one line therefore execute in arrival order.

An atomic that looks the line up and finds it home owned binds and issues at
once. Any other lookup makes the entry home owned, sends SnpInv to the sharers
or SnpInvData to the owner, claims the home buffer slot, and fills it with the
owner's data or, when the owner sent none, with memory. The fill and the
tracker's own atomic are one step, because the tracker holds the line between
them.

A ReadShared, ReadUnique or Upgrade that finds the line home owned holds the
line until its copy and release, a separate step. The ReadShared writes the
line to memory and gets CompData E, and ReadUnique and Upgrade get CompData M.
A ReadOnce on a home-owned line gets the home buffer line at its lookup, and a
WritePartial waits for its data and merges it into the home buffer line.

A line leaves the home buffer in one of three ways:

- recall by a ReadShared, ReadUnique or Upgrade,
- replacement, when the second line needs the slot. The engine takes a
  resident line with no atomic queued and no tracker on it, and the clear,
  the copy and the write-back are one step,
- directory victimization by a miss of the second line. The copy and the
  write-back are one step with the victim's creation.

Atomics still queued on a line that leaves drop back to requests that look
the line up, in their places in the chain.

Added checks and covers:

- no caching agent holds a copy while the line is in the home buffer,
- the home buffer line holds the latest value, and a fill from memory reads
  the latest value,
- a home-owned entry has its home buffer line, and a home buffer line has its
  entry,
- atomics queue only on a resident line, and an atomic executes only on a
  line in the home buffer,
- covers, each of which must be reached: an atomic queued behind a chained
  atomic, both behind a recall (the case of review finding TR-2), three
  atomics queued on a resident line, an atomic fill with a dirty owner's data
  on its way, a broadcast victim with an atomic waiting, a WritePartial
  waiting to merge into the home buffer line, and a WritePartial with a dirty
  owner's data on its way.

Cache stashing
~~~~~~~~~~~~~~

The I/O agent sends WriteStash with any caching agent as its target. It gets
its tracker and DBIDResp at once, as a WritePartial does, and waits in the
line's chain. Its data writes the low lane, or both lanes when every byte is
enabled (``STASH_FULL``).

The lookup invalidates every holder as a WritePartial does, the target
included, and writes the stash-offered state, which names the target. A line
with no entry takes the way as a read miss does and may create a victim. A
home-owned line takes the write into the home buffer line in its copy and
release step, and no offer is made.

Once the data is in and every invalidation is answered, one step builds the
line and sends Comp to the I/O agent and SnpStash to the target. The line is
the writer's data over the owner's SnpRespData, over memory, or the writer's
data alone when every byte is enabled. When memory must be read, the step
may take a read error instead: the low lane goes to memory, the entry is
freed, the I/O agent gets Comp and no offer is made.

The target answers SnpStash with a SnpResp that accepts or declines. A
target with an Evict of the line outstanding holds the answer until the
Evict's Comp, as it holds every snoop answer, and then answers from I. It may
accept only from I with nothing of the line outstanding, and it may always
decline, which stands for a target that cannot place the line. An accepting
target waits for CompData in a state of its own, from which it
sends no request of the line, and sends CompAck after it. At the home, an
accept is one step that sends CompData M from the tracker's line and makes
the target the owner, and the tracker then waits for CompAck. A decline is
one step that frees the entry and writes the line to memory, and the tracker
ends. An Evict acts on the entry as it stands, and on a stash-offered entry
it gets its Comp and changes nothing.

Added checks and covers:

- the line built for the offer holds the latest value outside the writer's
  bytes, and a partial write after a failed read goes over memory that holds
  it too,
- no SnpStash reaches an agent that holds the line, and no Evict of the
  target is pending when the offer goes out, so a held answer waits only for
  a Comp that is already on its way,
- the answer of a target with an Evict outstanding leaves only after that
  Evict's Comp,
- from the offer to the CompData of an accept the target holds no copy of
  the line, so it never holds M before that CompData,
- the answer comes from the target, carries neither data nor a forward, and
  finds its stash-offered entry,
- a stash-offered entry on a quiet line fails the exact-directory check, so
  every stash must end with its directory pass,
- the existing checks cover the rest: the stashed copy must hold the latest
  value, a later read of memory or a forward must return it, no write of
  the I/O agent may be lost, and every line must drain. The stash's tracker
  waits for the answer, so the drain property and the deadlock check also
  require that a held answer is given,
- covers, each of which must be reached: an accepted stash waiting for its
  CompData, a stale Evict of the target on a stash-offered entry, an offer
  to a target whose Evict Comp is on its way, an accept and a decline that
  were held for that Comp, an offer to a target with its WriteBack
  outstanding and to one whose own request waits behind the stash, a
  WriteStash waiting to merge into the home buffer line, and a full-line
  and any WriteStash with a dirty owner's data on its way.

A ghost bit per agent and line records an offer that found its target with
an Evict outstanding, and the two covers of a held answer read it.

Coarse overflow
~~~~~~~~~~~~~~~

A directory entry can be coarse S beside pointer S and counted S. A coarse
entry holds the number of holders and a group vector. The variable
``overflow_mode`` is the ``OVERFLOW_MODE`` bit, and one rule writes it in any
state. Only an add that finds every pointer slot taken reads the bit. At 0
the entry becomes counted S, at 1 coarse S, both with a count of
``PTR_COUNT + 1``, and a coarse entry gets the groups of the listed pointers
and of the new sharer. An entry keeps its kind until it frees or an
invalidation rewrites it, so a counted entry made before a mode write stays
counted, and each op acts on the kind it reads.

A coarse entry has no membership:

- an add (ReadShared) increments the count and sets the agent's group bit,
  whatever the bits already say,
- a remove (Evict, the was-evicting fix-up) decrements the count, leaves the
  groups, and frees the entry at zero,
- Upgrade is served as ReadUnique, with data from memory,
- an invalidation (ReadUnique, Upgrade, WritePartial, the WriteStash lookup,
  an atomic fill and a victim) sends SnpInv to every caching agent of a set
  group in one step and writes the owner in pointer mode, or the
  home-owned, stash-offered or free entry as before. Only ReadUnique and
  Upgrade leave out their requester. An agent of a set group that holds
  nothing answers I.

A ReadShared that is forwarded from an owner now writes the owner into a
pointer entry and then adds the requester, so at one pointer the forward
itself overflows to the kind that the mode selects.

The group of each caching agent is a variable that is set in the start state
and never changes. With ``GROUP_COUNT`` 2 one agent is alone in group 1 and
the other two share group 0, which is groups {0, 1} and {2} up to renaming.
The start state lets any agent be the lone one, so agents stay a scalarset
and symmetry reduction still applies, but only the two permutations that
keep the grouping merge states. With ``GROUP_COUNT`` 1 every agent is in the
one group. The tracker keeps the group vector of a coarse entry that its
lookup invalidated, for the covers only.

At two pointers an overflow needs all three agents, so every coarse entry
has every group set whatever the grouping, and no snoop set can differ
between one group and two. ``model-protocol-coarse`` therefore runs with
one group, which keeps all six permutations of the agents. A clear group
needs one pointer, and ``model-protocol-clear-group`` runs there with
groups {0, 1} and {2}, so a second sharer from group 0 makes a coarse entry
that leaves the third agent unsnooped.

Added checks and covers:

- the exact-directory check of a quiet line covers coarse entries: the
  count equals the number of holders and no holder is in E or M,
- in every state, every agent that holds a copy of a line with a coarse
  entry, or whose Evict of it is still to be applied, lies in a set group,
- a coarse entry, like a counted one, is never at zero,
- single writer, latest data, memory reads and draining are checked as
  before, with entries of both kinds and mode writes at any step,
- covers, each of which must be reached: a coarse SnpInv to a group member
  that holds nothing, a clean Evict that crosses a coarse invalidation (its
  Evict not yet applied when the SnpInv arrives), a new sharer during a
  coarse invalidation (a ReadShared waiting behind it, since the lock
  holds every other request of the line back), a request and an Evict of an agent in a
  clear group during a coarse invalidation, a coarse entry with a clear
  group, an Upgrade served as ReadUnique on a coarse entry, an atomic fill
  and a WritePartial that invalidate a coarse entry, and a counted entry
  kept while the mode selects coarse and a coarse entry kept while it
  selects counted,
- covers of a WriteStash lookup on a coarse entry, with a clear group and
  without, which count only in runs with stashing,
- covers of the two snoops found at one pointer (see Findings): SnpInv to
  an agent evicting from E after its Evict was applied, and to an agent
  whose write-back buffer was snooped. Both are true at once at two
  pointers, where an overflow leaves no third agent.

The covers that need a clear group are true at once when ``CLEAR_GROUP`` is
false, which holds at two pointers (an overflow then names every agent) and
with one group. The covers of coarse entries are true at once when
``COARSE`` is false.

Left out
~~~~~~~~

- The second line in full. With both lines in full, an earlier version of
  the model passed 27 million states in five minutes without finishing, so
  the second line only takes the way (replacing an unlocked entry of the
  first line exactly as a real miss does), frees it again, and takes the
  home buffer slot. Its own victims and trackers touch nothing that the
  first line sees.
- The ALU operations. Every atomic flips the high lane, so the model checks
  where and in which order atomics execute, not what they compute.
- The engine's issue pipeline. An atomic executes in the step that issues it,
  so no atomic is ever in flight when a copy or a write-back runs.
- The window between a replacement's choice and its clear pass, and between
  the creation of a home-owned victim and its write-back. They are one step
  here, and the replacement window is in the pipeline model.
- Fill read errors, memory errors and the removal pass after a failed read.
- Protocol retry and credit grants. Admission always finds a tracker.
- ECC, scrub, flush and init.
- The I/O agent's full-line write (a WritePartial with every byte enabled).
  A WriteStash does write the full line.
- Stashing together with the atomics of the caching agents, the I/O agent's
  ReadOnce and WritePartial, and the full-line WriteStash. ``model-protocol``
  has no stashing and ``model-protocol-stash`` has none of these, so an
  offer never meets a caching agent's atomic in the chain, no resident line
  has more than one atomic queued while a WriteStash waits, and the stash
  that reads nothing and overwrites a dirty owner's whole line is not in
  ``make model``. We ran the whole model file by hand with the flags of
  ``make model`` and two threads. It passed 6,181,942 states without an
  error, with every cover reached and liveness proved, in 305 s of search
  while the load average fell from 66 to 15, which is past the limit. The
  model before the held stash answer passed 6,052,924 states in 463 s with
  four threads at a load average of 94 to 120.
- The gap between the CompData and the confirm pass of an accept, which are
  one step. The pipeline model has the pass as an op of its own.
- The stash enable bit, the request errors of a WriteStash (a source that is
  not an I/O agent, a target that is not a caching agent) and memory write
  errors.
- Coarse overflow together with stashing. Neither coarse check has
  WriteStash, so the WriteStash lookup of a coarse entry is not in ``make
  model``. It takes the same snoop set as a WritePartial. We ran the cut of
  ``model-protocol-stash`` with coarse overflow on and one group by hand,
  with the flags of ``make model`` and two threads. It stored 3,634,044
  states without an error, with every cover reached and liveness proved,
  and the verifier took 156 s at a load average of about 30, too close to
  the limit for ``make model``. At two pointers every coarse entry has
  every group set, so we also ran the same cut at one pointer with groups
  {0, 1} and {2}. It stored 14,628,122 states without an error, with every
  cover reached, a WriteStash lookup on a coarse entry with a clear group
  among them, and liveness proved. The verifier took 780 s with two
  threads (459 s of search) at a load average of about 30.
- The atomics of the caching agents and ReadOnce in both coarse checks, and
  WritePartial at one pointer. The I/O agent's atomics are in both checks
  and its WritePartial in ``model-protocol-coarse``, and an atomic from a
  caching agent takes the same snoop set as one from the I/O agent. With
  every feature but stashing on, the two-pointer check stored 3,128,772
  states in 363 s with one group and one thread (load average about 32),
  and 9,301,544 states in 473 s with groups {0, 1} and {2} and two threads.
  At one pointer it passed 7.5 million states in 522 s with one thread
  without finishing, and with the atomics of the caching agents and
  ReadOnce off it passed 4.46 million states in 196 s without finishing.
  With the I/O agent's atomics off as well, it stored 3,445,614 states in
  175 s.
- Group bits above the groups in use. The model's groups are all in use.
- Two entries at once. With one line in full, a counted entry and a coarse
  entry never exist side by side. The covers of a kind kept across a mode
  write show that an entry acts on its own kind.
- The mode write in port terms. The model has no cycles and reads the mode
  at the lookup of the overflowing add, so the window in which either kind
  is allowed does not exist here. The testbench's reference model checks
  that rule.
- Count saturation at ``NUM_CA``. The count of the model never passes the
  number of agents, and an add beyond it is an error.
- A target that sends a request of the line after its accept, which review
  finding ST-2 rules out. The agent model has one request per line, so the
  accepted state simply sends none. The fault copy below lets a target
  accept while its ReadShared already waits behind the stash, which puts
  the same request in the same place in the chain, and shows the data loss
  of that finding.

Decisions
~~~~~~~~~

Channels are unordered, with one slot per agent, line and message class. The
protocol does not rely on order: the lock is held until CompAck, so no snoop
can overtake a grant, and the Evict rule covers a snoop crossing an Evict's
Comp. An unordered channel covers every order the mesh can produce.

The following two are rules that the specification must state, because
without them data is lost:

- An agent with a WriteBack outstanding that gets SnpFwdShared sends its
  dirty data to the home as SnpRespData, besides forwarding it. The fix-up
  pass removes it from the entry, so its WriteBack is stale and the home takes
  no data from it. Without the SnpRespData the only dirty copy would leave
  the system when the new sharer evicts.
- An agent keeps its write-back buffer until the WriteBack's own response,
  even after a snoop has taken it to I. SnpFwdOnce leaves the entry owned by
  that agent, so its WriteBack then gets CompDBIDResp and must still send the
  line.

The remaining choices follow the architecture and do not change it:

- SnpFwdOnce leaves the owner in its state (E or M) and sends no data to the
  home.
- An owner in E answers SnpInvData without data, an owner in M with data.
- SnpInv to an agent in E or M, to an agent evicting from E whose Evict is
  still to be applied, and to an owner whose WriteBack is outstanding and
  whose buffer has not been snooped is treated as an unexpected message.
  None of them occurs. At one pointer a broadcast or coarse SnpInv does
  reach an agent evicting from E after its Evict was applied and an agent
  whose write-back buffer was already snooped (see Findings). The first
  holds the SnpInv until its Comp and answers I, the second answers I with
  the evicting flag set and no data, as the interface's snoop table says.
- An atomic's invalidation leaves out nobody in every mode, as the directory
  does. The model used to leave out the requester of an atomic, which holds
  no copy then, so only the number of snoops changed.
- The mode bit is read at the lookup of the add that overflows. Since the
  lookup is one step, a mode write before or after it covers every time at
  which D3 can read the bit.
- A coarse invalidation sends all its snoops in the lookup step, as every
  invalidation of the model does. The ascending order, the jump over clear
  groups and the turns with broadcast jobs belong to the snoop engine, and
  the unordered channels cover every order of arrival.
- The check that every holder of a coarse line lies in a set group runs in
  every state and counts an agent whose Evict is still to be applied, so a
  stale Evict that escaped a coarse snoop set shows before it can reach a
  later count.
- The tracker sends CompData or Comp only after every snoop response is in.
- A pointer-mode entry whose last pointer is removed frees itself, as a
  counted entry does at zero.
- Victim choice takes an invalid way first, else a way whose line is not
  locked. A resident line with atomics queued but no tracker can be
  victimized.
- The tracker's summary, its fix-up pass and its reply form one step. Evicts
  of other agents can still pass between the lookup and that step.
- An atomic gets DBIDResp with its tracker, also when it waits in the chain.
- An Evict of any agent, not only of the target, changes nothing on a
  stash-offered entry. Every other holder was invalidated at the lookup, so
  its Evict is stale too.
- SnpStash to an agent that holds the line (S, E, M, or M with its
  WriteBack not yet snooped) is treated as an unexpected message, as is a
  snoop to an agent that has accepted a stash and SnpStash to an agent that
  forwarded ahead of its Evict's Comp and still holds that snoop's answer.
  None of them occurs.
- The response that ends a request of the I/O agent, and an atomic's result to
  a caching agent, are taken in the step that sends them. The agent only goes
  idle on them and may issue again at any later step. DBIDResp stays in its
  channel until the I/O agent answers it, so a WritePartial's data can come
  late.

Pipeline model
--------------

Contents
~~~~~~~~

One set with two ways and three lines, so any two lines fill the set and the
third replaces one of them. An entry has one pointer slot, so the second
sharer turns it to counted or coarse mode with a count of 2. Two agents
(three in the coarse runs) issue ReadShared-type lookups and atomics through
two request trackers and Evicts through admission. Two victim trackers take
the replaced entries.

Every clock step moves every stage at once, from the registers of that cycle:

.. list-table::
   :header-rows: 1

   * - Stage
     - Modelled work
   * - D0
     - One op from a nondeterministic source: a bubble, a pending tracker's
       lookup, a home buffer replacement, or an Evict from an agent that holds
       a line. The RAM row is read at the end of D0 and shows the contents
       before the write made in the same cycle.
   * - D1
     - Row out. The busy-way mask is read from the tracker registers.
   * - D2
     - Patches the ways written two cycles before, one cycle before and by
       the op now in D4, in that order so that the youngest wins. Claims of
       the same writes are merged into the mask.
   * - D3
     - Patches the way written by the op now in D4, with its claim. Victim
       match against the live victims and the one being created in D4, tag
       compare, sharer add or remove, way choice, bounce, victim creation,
       and the replacement's decision.
   * - D4
     - RAM write, result to the tracker (lock with the way, or bounce), victim
       creation, Comp for an Evict.

A tracker is free, waiting in its line's chain, pending (its lookup still to
issue), in the pipeline, or locked with its way. Admission probes the CAM: a
request on a line that has a tracker or a live victim joins the chain's tail,
else it is pending. A bounce returns the tracker to pending, or to the chain
behind the victim on a victim match. A victim created on a line whose tracker
is still pending puts itself at the head of that chain. A victim completes
only after each of its sharers' Evicts has passed D4, because the sharer
holds its snoop response until the Evict's Comp. Trackers and victims
complete at any time, and completion wakes the next tracker in the chain.

Requests are ReadShared-type lookups or atomics. An atomic that hits a
pointer or counted entry makes it home owned and drops the sharers, and its
tracker completes only after their Evicts have passed D4, as a victim does.
An atomic miss allocates a home-owned entry. Either way the atomic must then
fill the home buffer, which holds one line here, and its tracker completes
with the fill once the buffer is free. An atomic that hits a home-owned entry
binds to the resident line. A ReadShared-type lookup that hits a home-owned
entry is a recall and writes a pointer entry. An Evict that finds a
home-owned entry writes nothing.

While a fill waits for the home buffer, the engine sends the resident line to
D0 as a replacement, one at a time and none while a line is still leaving. D3
takes the line out when its entry is home owned, its way is not busy, it
matches no victim and a victim tracker is usable: it writes the way invalid
without a claim, and D4 creates a victim that writes the line back. Otherwise
the replacement is refused, and the engine sends it again later. A ghost bit
per line records whether the line is in the home buffer.

A ghost copy of the directory (entry present, home owned, set of sharers)
advances at D3 in issue order. Checks:

- the row that every op sees in D3 equals the ghost for every line of the
  set, with no line in two ways, and a pointer entry names the one sharer and
  a counted entry counts the sharers,
- no line is locked by two trackers,
- a victim's line never matches a locked tracker's line,
- a locked line keeps its entry,
- no two live victims share a line,
- every Evict gets exactly one Comp: an outstanding Evict is always in a
  stage, and a Comp for an Evict that is not outstanding is an error,
- a home-owned entry is in the home buffer or belongs to an atomic whose fill
  is still to come, a line enters the home buffer only once, a recall or a
  binding atomic finds its line there, and a victim that writes a home buffer
  line back finds it there (no line is written back twice),
- a replacement finds a home-owned entry or is refused,
- every request and every Evict can always complete (Rumur liveness), and no
  deadlock.

Covers, each of which must be reached: a replacement that takes its line
out, one refused on a busy way, a lookup in D3 behind the replacement of its
line in D4, a miss in D3 behind a replacement in D4, a fill waiting for the
home buffer, and an atomic bound to a resident line.

Cache stashing
~~~~~~~~~~~~~~

The I/O agent sends one WriteStash at a time, with either agent as target,
and it shares the ``ONE_ATOMIC`` limit with the atomics. It takes a request
tracker and joins its line's chain like any request, and the target's own
state is left alone. Its lookup in D3 does this:

- on a pointer or counted entry, it drops the sharers and writes the
  stash-offered state, which names the target,
- on a miss, it takes a way as a read miss does, with a victim when the set
  is full,
- on a home-owned entry, it leaves the entry as it is and merges into the
  resident line, and no offer follows,
- it claims its way in every case, and never finds a stash-offered entry.

Once every dropped sharer's Evict has passed D4, the offer is answered. The
target accepts only when it has nothing of the line outstanding (a target
that held the line and was invalidated counts as having nothing), and it may
always decline. A failed merge read makes no offer but frees the entry as a
decline does, so for the directory it is a decline. The answer comes at any
cycle, and the tracker's confirm pass or free pass enters D0 in that cycle.
The pass runs from D0 to D4 like every op, with the same forwarding, finds
the stash-offered entry in D3, and makes the target the owner or frees the
entry. The owned entry is a one-pointer entry naming the target, as every
owned entry is in this model. The
tracker keeps its way locked until the pass's D4, where it completes. An
accepting target holds nothing and sends nothing on the line until then,
and holds the line afterwards.

An Evict acts in D3 on the entry as it stands. On a stash-offered entry it
gets its Comp and changes nothing. The target's Evict can enter D0 in any
cycle before, with or after the lookup, so every order of the two in the
stages is in the state space.

Added checks and covers:

- the row seen in D3 matches the ghost in the stash-offered state and its
  target too,
- a lookup never finds a stash-offered entry, a miss never victimizes one,
  and a stash-offered entry belongs to a WriteStash in the pipeline or
  locked,
- a pass finds its stash-offered entry, and its result reaches a tracker
  that is waiting for it,
- a locked line keeps its entry until the free pass, and an accepting
  target goes back to holding the line only after the confirm pass,
- the drain property includes the WriteStash and the accepting target,
- covers, each of which must be reached: the target's Evict in D3 one and
  two stages behind the lookup, and in D4 one stage ahead of it, a stash
  lookup that creates a victim, one on a home-owned entry, a target that
  declines with its own request outstanding, and a confirm pass and a free
  pass each in D4 with a lookup of another line in D3.

Coarse entries
~~~~~~~~~~~~~~

A coarse entry holds a count and a vector of two group bits. The coarse runs
have three agents, two in group 0 and one in group 1, which is the group
mapping of the minimum set (two agents to a group) cut to three agents. With
one pointer, an overflow of the two agents of group 0 leaves group 1 clear,
and an add from the third agent sets it, so a coarse entry with a clear group
is reachable. Agents stay a scalarset, and the map from agent to group is
set at the start and never changes, so only the two agents of group 0 are
interchangeable.

The sharer encoder in D3 follows the coarse rules of the architecture:

- An add to a full pointer entry overflows to the kind that the mode bit
  gives in that D3. A coarse overflow has count 2 and the group bits of the
  listed pointer and the new agent.
- An add to a coarse entry increments the count and sets the agent's group
  bit, whatever the bits already say. A counted entry only counts.
- A remove (an Evict that hits) decrements the count, leaves the groups
  alone and frees the entry at zero. An entry keeps its kind down to a count
  of 1.
- ReadUnique sets the owner. Its lookup drops every sharer of a pointer,
  counted or coarse entry and writes a pointer entry that names the
  requester, as every owned entry is in this model. A hit on a home-owned
  entry is a recall, and a miss allocates as a read does. Its tracker
  completes once every dropped sharer's Evict has passed D4, as an atomic's
  does, and the requester then holds the line.
- An atomic makes a coarse entry home owned and a WriteStash makes it stash
  offered, with the sharers dropped as for a counted entry.

The mode bit is not a state variable. It can change between any two cycles,
so the D3 of an add may read either value, and each clock step whose D3
holds a ReadShared-type lookup is taken once with each value. This gives the
runs of a bit written at any step and keeps the bit out of the state.
``COARSE_ONLY`` holds it at coarse.

The coarse fields are part of the entry, so the write of a coarse way is
forwarded by the same D2 and D3 patches as every other way write, and
nothing in the window changes. The ghost directory keeps the kind (pointer,
counted or coarse) and the group vector of each line as well, and advances
them at D3 in issue order from its own set of holders, with the mode value of
the same step.

Added checks and covers:

- the row seen in D3 has the ghost's kind, a counted or coarse entry counts
  the holders, a coarse entry has the ghost's group vector, and a pointer
  entry names the one holder,
- every holder of a coarse entry lies in a set group,
- every copy is covered: an agent that holds the line or has its Evict in
  flight is listed, or was dropped by a locked tracker or by the lookup in
  D4, or is a sharer of a live victim or the one being created, or has its
  Evict in D4,
- the directory lists only agents that hold the line or have a request of
  it,
- covers, each of which must be reached: a coarse entry with a clear group,
  counted and coarse entries side by side, an add to a counted and to a
  coarse entry, an add to a coarse entry from a non-holder whose group is
  set and from one whose group is clear, a ReadUnique, an atomic and a
  WriteStash on a coarse entry, an Evict in D3 behind a ReadUnique on a
  coarse entry in D4, an op in D1 and one in D3 behind coarse writes of two
  trackers in D4 and the cycle before, a lookup in D2 and in D3 of a coarse
  line whose last Evict frees it in D4, and a miss in D3 that takes the way
  of a coarse entry freed in D4.

The count of an entry is a range of 1 to the agent count, so a zero count
cannot be stored, and the model stops with an error if an add would pass the
agent count. Both group bits are used at three agents, so no group bit
above the used groups exists to check.

The two cases of the architecture are in ``model-pipeline-coarse``. Two
trackers finish on coarse lines of the set in consecutive cycles, and the op
behind them takes one write from each D2 patch, or one from D2 and one from
D3. An allocate races a free when a lookup of a coarse line is one or two
stages behind the Evict that frees its entry, and must miss and write a new
pointer entry.

Left out
~~~~~~~~

- Liveness at full size. The drain property is proved at two lines with
  two agents (``model-pipeline-live``), where no miss victimizes a line, and
  at three lines with one agent and no atomics (``model-pipeline-stash``).
  At three lines with two agents the search alone uses about half of the
  time limit on the loaded machine (see the results table). We also tried one victim tracker instead, which did
  not shrink the search (past 3.2 million states when we stopped it), and
  one request tracker or one agent, which leave replacement covers
  unreached.
- Two requests of one agent at a time, and two atomics at a time. In the
  ``make model`` run an agent has one request outstanding (``ONE_REQUEST``)
  and one atomic is outstanding in the slice (``ONE_ATOMIC``). An atomic's
  fill still meets the resident line that it must replace, and reads, Evicts,
  victims and other agents' requests run beside every atomic flow. With
  both limits off we ran the model by hand, without its covers and with the
  flags of ``make model``. Its search went through about 7.8 million
  states without an error, and we stopped its liveness pass after 20
  minutes, so that size has no liveness result. The fault copies below show
  what the limits hide.
- A replacement refused for lack of a victim tracker. It needs two live
  victims on lines other than the resident line and the filling one, which
  takes a fourth line in the set.
- Fix-up and removal passes, scrub, the init sweep and ECC replays. Only
  lookups, replacements and Evicts enter D0.
- Other sets. Every op is on the one set, so the set compare of the
  forwarding window is not exercised.
- PLRU. Victim choice takes an invalid way first, else the lowest-numbered
  way that is not busy.
- The reservation of a freed victim tracker for the oldest tracker bounced
  for lack of one, and the set reservation that is out of the build (review
  finding TR-1).
- The set queues. A lookup bounced for want of a way or a victim tracker
  replays freely here. The queues are in ``setq.m``.
- D0 priority. Sources are chosen freely, which covers the stated order.
- The hold between two replacements. Any number of cycles may pass.
- Owned entries and snoops. They are in the protocol model.
- Resident-line atomics that skip the directory. They never enter D0.
- Stashing at full size. ``model-pipeline`` has no stashing. At three lines
  ``model-pipeline-stash`` has one agent and no atomics, so there a
  WriteStash never meets another agent's sharer, a counted entry, a
  home-owned entry or a home buffer replacement. ``model-pipeline-live``
  has all of these with two agents, at two lines, where a stash miss never
  creates a victim. With two agents, three lines and the atomics on, the
  search passed 8.9 million states without an error and without finishing
  in 554 s at a load average of 90 to 113, when we stopped it, and with the
  atomics off it passed 7.3 million states in 510 s at a load average of 77
  to 104 without finishing.
- Two WriteStash at a time, and a WriteStash beside an atomic (the shared
  ``ONE_ATOMIC`` limit).
- The agents' side of the offer. The snoop, the answer, the CompData and
  the CompAck take no cycles here, and only their effect on the entry and
  on the target's state is modelled. The protocol model has the messages.
- The wait between the answer and the pass's issue, and between the pass's
  D4 and the end of the transaction (the CompAck of an accept, the memory
  write of a decline or a failed read). The answer comes at any cycle, so
  the pass still meets every op of the set in every stage. An earlier
  version of the model had both waits, and its search with two agents, three
  lines and atomics off took about as many states as the model without
  them (7.28 million in 485 s, unfinished), so they are not what makes that
  size too large.

- The mode bit changing at two lines. ``model-pipeline-coarse`` holds the
  bit at coarse (``COARSE_ONLY``), so counted and coarse entries never share
  the set there, and a mode change is checked at one line only, in
  ``model-pipeline-coarse-live``. With the bit free, ReadShared-type
  lookups and Evicts only, the search at two lines stored 3,974,655 states
  in 260 s with two threads at a load average of 35 to 44, which leaves no
  margin under the limit.
- ReadUnique, atomics and WriteStash beside coarse entries of another line.
  They are on coarse entries at one line only, where their writes are
  forwarded to ops of the same line, which is where a dropped sharer's Evict
  meets the new owner. With ReadUnique on, the mode held at coarse and two
  lines, the search stored 4,965,367 states in 266 s at the same load.
- A third line with coarse entries. At two lines both lines fit the set, so
  no coarse entry is victimized and no miss takes the way of a freed coarse
  entry in these runs (the last cover is true at once below three lines). At
  three lines with the atomics and stashing off, the search passed 8 million
  states in 300 s without finishing.
- Four agents in two groups of two. We did not run it, because three agents
  already fill most of the time limit.
- Snoops, and with them the snoop sets of coarse entries and the Upgrade
  that a coarse entry serves as ReadUnique. This model has neither Upgrade
  nor snoops.
- The saturation of the count. The count equals the number of holders, so
  it never reaches the agent count with a new sharer to add.

Decisions
~~~~~~~~~

- The mask read in D1 holds the claims of results that D4 delivered up to the
  cycle before. That is every op at least four ahead, so D2 and D3 must merge
  the claims of ops one to three ahead, which the window covers.
- A tracker op bounced on a victim match waits behind that victim in the
  chain instead of replaying at once. The architecture only says that it
  replays when the cause clears.
- An Evict that matches a victim or misses writes nothing. An Evict that hits
  writes its way but claims nothing.
- Admission allocates trackers outside the clock step, so an allocation can
  fall on any cycle.
- A replacement whose line is no longer home owned, for example because a
  recall has taken it, is refused like a held one.
- A pass claims its way in D4 as a lookup does. Its tracker holds the way
  already, so the claim only repeats what the tracker registers show.
- The model gains ReadUnique only to set the owner of a coarse entry. The
  release 1.1 runs have it off, and they store the same states as before
  with the kind, the group vector and the two new invariants added.
- A ReadUnique's tracker holds its line until every dropped sharer's Evict
  has passed D4. An Evict of a dropped sharer then finds the pointer entry
  of the new owner, which does not list it, and changes nothing.
- Each clock step chooses the mode that D3 reads, also for an add to a
  counted or coarse entry, so a rule that converts an entry on a mode
  change would be found (see Fault copies).

Set queue model
---------------

Contents
~~~~~~~~

``setq.m`` holds the directory pipeline of ``pipeline.m`` with the set queue
added and everything else cut away that does not decide who gets a way. It
has one set of two ways, five lines, three request trackers and two victim
trackers. Three request trackers are the fewest at which a lookup can wait
while both ways are held, and the fifth line lets two live victims leave a
lookup without a victim tracker.

An entry is a valid bit and a tag. Trackers are admitted on any line at any
time, as a ReadShared-type lookup (a miss allocates) or as a ReadOnce (a miss
takes no way and is never held back). A hit of either kind claims its way.
Trackers, victims and line chains behave as in ``pipeline.m``, and a victim
completes at any time.

The set queue follows the architecture:

- A lookup bounced with ``BNC_SET_BUSY`` or ``BNC_NO_VICTIM`` joins the queue
  in D4 behind its tail, unless its tracker waits there already.
- D1 asks whether another tracker heads the queue and whether the op's own
  tracker waits in it. D2 adds the joins of the ops in the window (the two
  results before and the one in D4), and D3 adds the join of the op in D4.
  D3 bounces a way-claiming lookup when another tracker heads the queue, or
  when the window holds a join and its own tracker waits in no queue.
- The head is the waiting tracker whose predecessor no longer waits, and an
  accepted lookup leaves the queue.
- Only the head replays, once it has become the head (joining as the head
  counts) or once a way or a victim tracker has freed since its last issue.

A tracker with a way locked releases it when it completes. The release
reaches the queue any number of steps later, and the tracker stays taken
until then, as the interface allows. A victim releases its victim tracker
and announces it in the step in which it completes.

Checks:

- the row that every op sees in D3 equals the ghost directory, with no line
  in two ways,
- a lookup that takes a way is the head of the queue, or the queue is empty
  (error "a lookup takes a way while the set queue waits" or "a lookup
  behind the head of the set queue takes a way"),
- no way is locked by two trackers, no line is locked by two trackers, and a
  locked way still holds its line,
- a victim's line never matches a locked tracker, and no two live victims
  share a line,
- the queue has at most one head, links only waiting trackers with one
  successor each, and every tracker held for a way waits in it,
- the queue can always empty and every request can always complete (Rumur
  liveness), and no deadlock.

Covers, each of which must be reached: two lookups in the queue, a hit held
behind the head, the head bounced for want of a victim tracker, the head
bounced on a full set, a lookup held only by a join in the window, a lookup
bounced for a head that left in the window and joining as the new head, a
release while the head's lookup is in flight, and a ReadOnce that leaves the
queue without a way.

Left out
~~~~~~~~

- The victim tracker reservation. In one set a lookup can be bounced for want
  of a victim tracker only as the queue head or when it finds the queue
  empty, because the queue holds every other way-claiming lookup first. The
  model checks this (error "a lookup behind the head waits for a victim
  tracker"), so the reservation would have no other taker. Home buffer
  replacements, which also wait for victim trackers, are not in this model.
- Other sets, and with them the set compare of the queue and the window.
- Agents, sharers, Evicts, atomics, home-owned entries and the home buffer.
  Evicts claim no way, and an atomic claims one as a ReadShared-type lookup
  does. Their pipeline rules are in ``pipeline.m``.
- The bound of ``NUM_TRK`` cycles on a release's announcement, and any
  announcement before the way is free. The model announces a way after it
  frees, with no bound, and a victim tracker in the step in which it frees.
- PLRU. Victim choice takes an invalid way first, else the lowest-numbered
  way that is not busy.

Decisions
~~~~~~~~~

- A release counts from the head's last issue, so a way that frees while the
  head's lookup is between D1 and D4 still replays it. The architecture now
  states this rule. Read as a release while the head waits, the rule hangs
  the set (see Findings).
- A tracker in the queue that a line chain wakes (after a victim of its own
  line) goes back to waiting in the queue and replays only as the head. If it
  replayed at once, a ReadOnce behind the head whose entry the victim had
  taken would miss, be accepted without a way, and leave the queue from the
  middle, and its successor would become a second head.
- A victim created on a line whose tracker waits in the queue puts itself at
  the head of that line's chain, as it does for a tracker that has still to
  look up.

Fault copies
------------

The sequences of the three pipeline findings of the design review are in the
state space: an Evict in D3 behind a replacing miss in D4, a victim created
on a line whose tracker has not looked up, and a miss two cycles behind a hit
whose claim it must see. To confirm that the models reach them and the atomic
cases, we removed one fix or rule at a time in a copy of a model and ran the
copy with one thread, without its liveness property and covers, because
Rumur proves liveness only after the full search. The copies were made from
the models as committed, at the sizes of the ``make model`` runs. The set
queue copies kept their liveness properties and covers, because each runs
in seconds, and two of them stop at a deadlock found by the search. The
full-size pipeline copies were made from the same model before its two
limits were added, which is the model with both limits off.

.. list-table::
   :header-rows: 1
   :widths: 10 36 30 12 12

   * - Model
     - Fix or rule removed
     - Check that failed
     - States to the error, ``make model`` size
     - States to the error, full size
   * - pipeline
     - D3 patches the op in D4
     - D3 sees a stale or corrupt row
     - 73
     - 141
   * - pipeline
     - an Evict on a victim match gets Comp (review finding DR-2)
     - every outstanding Evict is in the pipeline
     - 2,964
     - 9,012
   * - pipeline
     - D2 patches oldest first
     - D3 sees a stale or corrupt row
     - 13,821
     - 51,725
   * - pipeline
     - D3 matches the victim being created in D4 for lookups (DR-3)
     - victim line never matches a locked tracker
     - 20,252
     - 50,457
   * - pipeline
     - D2 merges the claim of the op in D4 (DR-4)
     - a locked line keeps its entry
     - 21,238
     - 30,009
   * - pipeline
     - a replacement is refused on a busy way
     - a locked line keeps its entry
     - no error in 3,487,179 states
     - 16,497
   * - pipeline
     - a replacement is refused when its line matches a victim
     - none
     - no error in 3,487,179 states
     - no error in 1.35 million states, stopped
   * - pipeline
     - a replacement is refused when its entry is no longer home owned
     - none
     - no error in 3,487,179 states
     - no error in 1.35 million states, stopped
   * - pipeline
     - D3 does not choose a way whose line matches a live victim
     - none
     - no error in 3,487,179 states
     - no error in 1.35 million states, stopped
   * - setq
     - D3 holds a lookup when another tracker heads the queue
     - a lookup takes a way while the set queue waits
     - 23,505
     -
   * - setq
     - D2 and D3 hold a lookup for a join in the window
     - a lookup takes a way while the set queue waits
     - 10,140
     -
   * - setq
     - D3 adds the join of the op in D4
     - a lookup takes a way while the set queue waits
     - 10,143
     -
   * - setq
     - D2 adds the joins of the window
     - a lookup takes a way while the set queue waits
     - 10,392
     -
   * - setq
     - a release counts from the head's last issue (only a release while
       the head waits replays it)
     - deadlock
     - 58,314
     -
   * - setq
     - a tracker that joins as the head replays at once
     - deadlock
     - 16,787
     -
   * - setq
     - a queued tracker woken by its line's chain waits in the queue again
     - set queue has at most one head
     - 392,204
     -
   * - protocol
     - an agent with an Evict outstanding holds its snoop response
     - unexpected snoop to an evicting agent
     - 60,684
     -
   * - protocol
     - the was-evicting fix-up pass
     - SnpInv to an agent with a WriteBack outstanding
     - 80,760
     -
   * - protocol
     - queued atomics drop back to lookups when a recall releases the line
       (TR-2)
     - atomics queue only on a resident line
     - 4,114
     -
   * - protocol
     - queued atomics drop back to lookups when a home-owned victim is created
     - atomics queue only on a resident line
     - 700
     -
   * - protocol
     - replacement only of a line with no tracker on it
     - recall without a resident home-owned line
     - 2,493
     -
   * - protocol
     - replacement only of a line with no atomic queued
     - none
     - no error in 1,526,077 states
     -
   * - protocol
     - admission counts a live victim as a tracker
     - none
     - no error in 1,525,927 states
     -
   * - protocol
     - an Evict on a stash-offered entry changes nothing (ST-1)
     - WriteStash without its stash-offered entry
     - 50,193
     -
   * - protocol
     - a target with a request of the line outstanding declines (ST-2)
     - memory read returns stale data
     - 17,327
     -
   * - protocol
     - a target with an Evict outstanding holds its SnpStash answer until
       the Comp
     - stash answer only after the target's Evict Comp
     - 22,298
     -
   * - protocol
     - a target that holds a SnpStash answer takes its Evict's Comp
     - deadlock
     - 69,210
     -
   * - protocol
     - an accepting target waits for its CompData before it holds M
     - no stashed line at the target before its CompData
     - 1,042
     -
   * - protocol
     - an add to a coarse entry increments the count also when the agent's
       group bit is set (CV-1)
     - directory exact on a quiet line
     - 87,574
     -
   * - protocol
     - a coarse victim leaves out nobody. The copy leaves out the requester
       of the miss that made it (CV-2)
     - directory exact on a quiet line
     - 61,805
     -
   * - protocol
     - a coarse invalidation snoops the set groups. The copy snoops only the
       agents in S
     - every holder of a coarse line lies in a set group
     - 240,376
     -
   * - protocol
     - a coarse add sets the agent's group bit
     - every holder of a coarse line lies in a set group
     - 58,685
     -
   * - protocol
     - an overflow to coarse sets the new sharer's group
     - every holder of a coarse line lies in a set group
     - 6,464
     -
   * - protocol
     - Upgrade on a coarse entry is served as ReadUnique. The copy answers
       it with Comp when the requester's group bit is set
     - unique request got an unexpected response
     - 961,785
     -
   * - protocol
     - a coarse victim expects as many answers as it sends snoops. The copy
       expects as many as a broadcast
     - every line drains (liveness)
     - 1,230,446, no error in the search
     -
   * - protocol
     - a mode write converts nothing. The copy turns a counted entry into a
       coarse one with no group set when the mode goes to 1
     - every holder of a coarse line lies in a set group
     - 2,066
     -
   * - pipeline
     - an Evict on a stash-offered entry changes nothing (ST-1)
     - a locked line keeps its entry
     - 575
     -

The full size of the pipeline model has ``ONE_REQUEST`` and ``ONE_ATOMIC``
false, and those copies were stopped after 1.35 million states. The protocol
model has one size. The stashing copies were made from the models of
release 1.1 at the sizes of ``model-protocol-stash`` and
``model-pipeline-stash``, and their traces are the first two stashing cases
under Directed tests. In the first, the Evict frees the entry, and the
home's own check stops the offer, where the RTL would go on to make the
target an owner with no entry.

The three copies of the held answer were made from the current model at the
size of ``model-protocol-stash``. The first lets the target decline at once,
as the model did before the hold. In its trace the target reads the line to
E and evicts it, the Evict is applied before the stash lookup finds no
entry, and the target declines the offer with the Comp still on its way.
The model before the hold already reached an accept held for the Comp,
because the Comp could also arrive before the answer, so the hold only
removes the early decline. With the ghost bit added, that model stores
1,826,116 states at the size of ``model-protocol-stash``, against 1,794,980
for the current one. The deadlock of the second copy needs every agent
waiting behind the stash, the I/O agent with an atomic included.

The coarse copies were made from the current model at the size of
``model-protocol-clear-group`` and run with one thread, with the drain
property and the covers kept. The traces of the first three are the coarse
cases under Directed tests. The first three were also made at the size of
``model-protocol-coarse``. There the first two failed the same check after
327,247 and 218,357 states. The third passed the search and failed the
drain property after 1,781,130 states, because with every holder evicting
its victim sends no snoop and a victim with no snoop never completes in the
model. The copy of a victim that expects a broadcast's answers shows the
drain property standing in for the deadlock check in the coarse checks:
the search ends without an error, and the liveness pass finds the victim
that waits for an answer from the agent of the clear group, which was never
snooped.

Some removals go unnoticed, and each has a reason that lies in the current
rules or in a cut of the models:

- The busy-way refusal of a replacement is needed only when an atomic is bound
  to the resident line while another atomic waits for its fill. With one
  atomic at a time the ``make model`` size never gets there, and the full size
  fails without it.
- With the replacement clearing the entry in D3 and creating the victim in D4
  of one op, D3 never finds an entry whose line has a live victim, so neither
  the victim match of the replacement nor the skip of such ways in the miss's
  way choice is needed in these runs. The home-owned check of the replacement
  was not needed either, and we have not traced why.
- In the protocol model, queued atomics drop back to lookups whenever their
  line leaves, so replacing a line with atomics queued loses nothing, and a
  home-owned victim writes back in the step that creates it, so admission
  never meets a live victim on a resident line. The engine's rule and the
  victim check at admission are therefore not shown to be needed by the
  model, although the RTL keeps both.

The coarse entries of the pipeline model have copies of their own. Each
copy changes one rule of the sharer encoder or of the window, and was made
from the model as committed, with the edits of ``model-pipeline-coarse`` and
``model-pipeline-coarse-live`` (the latter without its drain property), and
run with one thread and scalarset schedules on, so that the traces name
agents and lines the same way throughout. Every copy failed, and no run of
the committed model did. The traces are the coarse cases under Directed
tests. A dash marks a rule that the cut of that run does not reach.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Rule removed or changed
     - Check that failed
     - States to the error, ``model-pipeline-coarse``
     - States to the error, ``model-pipeline-coarse-live``
   * - D3 patches the group vector of a coarse way written by the op in D4
       (the copy clears it)
     - D3 sees a stale or corrupt row
     - 1,277
     - 1,853
   * - D2 patches the group vector of the way written two cycles before
       (the copy clears it)
     - D3 sees a stale or corrupt row
     - 6,195
     - 4,133
   * - a coarse remove decrements the count
     - D3 sees a stale or corrupt row
     - 3,768
     - 7,240
   * - a coarse remove leaves the groups alone (the copy clears the group of
       the evicting agent)
     - D3 sees a stale or corrupt row
     - 3,768
     - 7,240
   * - a coarse entry frees at zero (the copy keeps it at a count of 1)
     - D3 sees a stale or corrupt row
     - 48,941
     - 14,659
   * - an add to a coarse entry counts whatever the group bits say (the copy
       reads a set group bit as membership, review finding CV-1)
     - D3 sees a stale or corrupt row
     - 50,814
     - 15,842
   * - a coarse overflow sets the group of the listed pointer
     - D3 sees a stale or corrupt row
     - 1,358
     - 2,019
   * - the same rule, removed from the encoder and from the ghost directory
     - every holder of a coarse entry lies in a set group
     - 775
     - 1,368
   * - a mode change converts nothing (the copy turns a counted entry coarse
       on an add with the mode at coarse)
     - D3 sees a stale or corrupt row
     - \-
     - 14,170
   * - ReadUnique on a coarse entry sets the owner (the copy adds the
       requester and keeps the entry coarse)
     - D3 sees a stale or corrupt row
     - \-
     - 14,531
   * - ReadUnique drops the sharers of the entry
     - the directory covers every copy
     - \-
     - 1,302

What the models do not show
---------------------------

Rumur's liveness property says that every request can complete from every
state, not that it must. A request that can lose every race forever passes.
Review finding TR-3 (a replacement with no place in the victim trackers'
oldest-first order) is of that kind, so no model shows it. The set queue
model shows that a lookup bounced on a fully busy set is never passed by a
later lookup that takes a way of the set, and that the queue can always
empty. It does not show the bound of review finding TR-1 in cycles, and it
has one set only. Review finding TR-4
is a port timing rule, and TR-5 concerns the flush, which neither model
contains. TR-2 is in the protocol model, as the cover and the fault copy
above show. Of the stashing findings, ST-3 concerns the set queue, whose
model has no WriteStash, and ST-4 the reset, which no model contains.
Of the coarse findings, CV-1, CV-2 and CV-4 are in the protocol model, as
its covers and fault copies show. CV-3 concerns the mode write's timing at
the ports and CV-5 the snoop budget, and no model contains either.

Findings
--------

The far-atomic text of the architecture first left four cases open, and a
model run failed in each until a rule was added. The architecture has since
closed each case, and the models check the rule on the right. The last row
is the set queue's, whose rule the architecture has since taken in as
well.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Case
     - Run that failed without a rule
     - Rule in the architecture now
   * - An atomic that arrives on a resident line joins the engine queue when
       no other kind of request holds or waits on the line. It can then pass
       an atomic that arrived during the fill and still waits in the chain.
     - Protocol model with atomics from two caching agents and the admission
       rule of that text: "atomic overtakes an earlier atomic on its line"
       after 1,685 states
     - Atomics use the tracker chain as their queue, and an atomic joins a
       resident line's queue only when the line has no tracker or an atomic
       at the tail, so atomics execute in arrival order.
   * - A miss victimizes a home-owned line while atomics are queued on it.
     - Protocol model whose victim writes back at once: "atomics queue only
       on a resident line" after 1,021 states
     - Atomics still queued when the victim is created drop back to lookups
       and look the line up after the victim. Admission counts a live victim
       as a tracker, so an atomic that arrives meanwhile waits in the chain.
   * - The home buffer replaces a line that a request holds while it waits
       for the queued atomics (here a WritePartial waiting for its data).
     - Protocol model that ignores the tracker: "victim and tracker never
       share a line" after 1,016 states
     - The directory refuses a replacement whose way is busy, and the engine
       tries again later.
   * - The replacement's victim holds the line from the engine's choice until
       the clear pass removes the entry. Meanwhile a miss can pick that way
       and create a second victim of the line.
     - Pipeline model without a skip of live victims' ways in D3: "one live
       victim per line" after 18,225 states
     - The replacement clears the entry in D3 and creates the victim in D4 of
       the same op, so no miss can take the way in between, and D3 compares
       the line with the live victims and the one in D4.
   * - The head of a set queue replays "on a release in its set". A release
       can come while the head's lookup is between D1, where it read the
       busy ways, and D4, where it bounces for a full set. The head then
       waits for a release that has already happened, and the queue holds
       every later way-claiming lookup of the set behind it.
     - Set queue model in which only a release while the head waits replays
       it: deadlock after 58,314 states
     - A release counts from the head's last issue, so a way that frees
       while the head's replay is in the pipeline makes it replay again
       once that replay bounces.

No run found a counterexample against the stashing rules of the
architecture. The stashing fault copies show that both models reach the
cases of review findings ST-1 and ST-2 and fail without their rules. The
models decide the three points below. The architecture and the interface
have since stated the second one as well.

- A target with an Evict of the line outstanding holds its answer to
  SnpStash until the Evict's Comp and may accept after it, as the agent
  rules of the interface (rules 7 and 17 under Agent obligations) require.
  The protocol model checks that no Evict of the target is still pending
  when the offer goes out, so only the Comp can be on its way. The
  pipeline model has no agents' side, and in a copy run at the sizes of
  ``model-pipeline-live`` and ``model-pipeline-stash`` its answer never
  came while the target's Evict was in the pipeline. The caching agent
  models of the testbench follow the interface.
- An Evict from any agent, not only from the target, gets its Comp and
  changes nothing on a stash-offered entry.
- The confirm and free passes claim their way in D4 as a lookup does, so
  the forwarding window treats them like any tracker op.

No run found a counterexample against the coarse rules of the architecture.
The coarse fault copies show that the protocol model reaches the cases of
review findings CV-1 and CV-2, with the clear group of CV-4, and fails
without their rules. The one-pointer check found two snoops that the model
had declared impossible (see Decisions of the protocol model). Both come
from counted broadcast as much as from coarse mode, and a copy of
``model-protocol-clear-group`` with coarse mode off and the old agent rule
fails on each, so they have been possible at one pointer, the minimum
corner, since release 1.0. The interface's agent rules already answer both,
so neither changes the architecture:

- An agent evicting from E gets SnpInv after its Evict was applied. A reads
  X on a miss and gets E, then sends Evict, which frees the entry while its
  Comp is still on the way. B reads X on a miss and gets E, C's ReadShared
  is forwarded by B, and the entry overflows to a count of 2. A miss of
  another line then victimizes X, and the victim's SnpInv reaches A. The
  copy stopped with "unexpected snoop to an evicting agent" after 91,841
  states.
- An agent whose write-back buffer was snooped gets SnpInv. A reads X on a
  miss, gets E, stores and sends WriteBack, which waits behind B's
  ReadShared. B's ReadShared is forwarded from A's buffer, A answers with
  SnpRespData and the evicting flag, the entry overflows to a count of 2,
  and the fix-up pass removes A. A miss of another line then victimizes X,
  and the victim's SnpInv reaches A with its WriteBack still waiting. The
  copy stopped after 31,633 states.

Directed tests from the models
------------------------------

Before the atomics, no run produced a counterexample against the
architecture. The cases below pin down the two protocol rules above, replay
the shortest traces that the models found for the review findings when the
fix was removed, and turn each atomic finding and the chain of review finding
TR-2 into a test. Two cases come from the set queue model, the first from
its finding and the second from its decision on woken trackers. The next
two replay the traces of the stashing fault copies. The last five come from
coarse overflow at one pointer: the two snoops found there, and the traces
of the first three coarse fault copies. In those, A and B share a group and
C is in another group, as groups {0, 1} and {2} of the model, and the mode
is 1 before the first overflow.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - WriteBack crossing SnpFwdShared
     - Agent A holds line X in M with a stored value. A sends WriteBack of X
       and B sends ReadShared of X, and the ReadShared wins the line.
     - A forwards the line to B in S and sends SnpRespData with was-evicting
       set. The home writes the data to memory and removes A with a fix-up
       pass, so the entry lists B alone. A's WriteBack gets Comp and no
       DBIDResp. A later ReadOnce of X returns A's value from memory.
   * - WriteBack crossing SnpFwdOnce
     - Agent A holds line X in M. A sends WriteBack of X and the I/O agent
       sends ReadOnce of X, and the ReadOnce wins the line.
     - The I/O agent gets A's value. The entry still names A as owner, so
       A's WriteBack gets CompDBIDResp and A sends the line from its
       write-back buffer. Memory then holds A's value and the entry is free.
   * - Busy-way claim two ahead (DR-4, 2 ways)
     - Lines L1 and L0 are allocated into ways 0 and 1 and their trackers
       finish. A ReadShared hit on L1 issues at D0 in cycle n, a bubble
       follows, and a ReadShared miss on L2 issues in cycle n+2, while L0 is
       unlocked.
     - The miss sees way 0 busy through the claim of the op in D4, replaces
       way 1 (L0) and creates a victim on L0. L1's entry and lock are
       untouched.
   * - Lookup one cycle behind a replacing miss (DR-3, 2 ways)
     - L1 and L2 fill ways 0 and 1, L2 stays locked. A miss on L0 issues in
       cycle n and replaces way 0 (L1). L2's tracker finishes, and a new
       ReadShared of L1 issues in cycle n+1.
     - In cycle n+4 the L1 lookup sits in D3 while the miss on L0 is in D4,
       matches the victim being created and bounces. It looks up again only
       after the victim on L1 is done, and then misses.
   * - Evict behind a replacing miss (DR-2)
     - Agent A is the only sharer of L1. A miss on L2 replaces L1 and A's
       Evict of L1 issues one cycle later.
     - The Evict gets exactly one Comp and changes nothing. The victim's
       SnpInv to A is answered "I, not forwarded" after that Comp, and the
       victim completes.
   * - Atomic arriving behind a chained atomic
     - Line X has no entry. Agent A sends an atomic to X, and agent B sends
       one while A's fill is in progress. As soon as A has its old value, A
       sends a second atomic to X.
     - B's atomic executes before A's second one. B's old value is A's
       first result, and A's second old value is B's result.
   * - Victim of a home-owned line with an atomic queued
     - X is resident. An atomic to X is queued with its WriteData held back.
       Misses fill X's set until X's way is replaced.
     - The victim writes X back without that atomic's result. The atomic
       drops back to a lookup, looks X up after the victim, fills from
       memory and returns the value written back. A later ReadOnce of X
       returns its result.
   * - Home buffer replacement while a request holds the line
     - X is resident and a WritePartial to X holds it with its data held
       back. Atomics to new lines fill every home buffer slot, so X is the
       least recently used line.
     - X stays resident until the WritePartial has merged. Another line is
       replaced instead, and a later ReadOnce of X shows the merged bytes.
   * - Replacement racing a miss in the same set
     - X is resident with no atomic queued, and every other way of X's set
       is held. An atomic to a new line needs a home buffer slot, so X is
       chosen, while a miss in X's set issues in the same cycles.
     - X is written back once, no snoop or write is repeated, the miss waits
       for a way, and a later read of X returns its latest value.
   * - Recall behind queued atomics
     - X is resident with two atomics queued, the second with its WriteData
       held back. A ReadShared of X arrives.
     - Both atomics execute first and return consecutive old values. The
       ReadShared then gets CompData E with both results in it, and memory
       holds the same line.
   * - Atomic queued behind a chained atomic and a recall (TR-2)
     - X is resident with no atomic queued. Agent A sends ReadShared of X
       and, while its copy and release has not yet run, agent B and then
       agent C send an atomic to X.
     - B waits in the chain and C joins the queue behind it. A gets CompData
       E, and C drops back to a lookup. B recalls X from A with SnpInvData
       and fills the home buffer again, then C looks X up and binds to the
       new home buffer line. B's old value is A's line, and C's old value is
       B's result.
   * - Release while the set queue head is in flight
     - Trackers hold every way of set S (ReadUnique requests whose CompAck
       is held back). A ReadShared miss on a new line X of S bounces for a
       full set and joins the empty queue, so it replays at once. Every
       held CompAck is sent so that every way of S frees after the replay's
       D1 and before its D4.
     - The replay bounces, the head replays again for the releases since
       its issue, allocates a way and completes. A later ReadShared miss in
       S completes too. Covered by ``top_set_head_release_window``.
   * - ReadOnce in a set queue whose entry a victim takes
     - Trackers hold both ways of set S, with lines L3 and L2. ReadShared
       misses on L1 and then on L0 join the queue, and a ReadOnce of L3 (a
       hit) joins behind them. Both holders complete, the L1 miss replays
       and replaces L3, and the victim of L3 ends before the L0 miss is
       accepted. A ReadOnce of L1 then joins behind the ReadOnce of L3.
     - The ReadOnce of L3 waits for the victim and then stays in the queue.
       The L0 miss takes the next way, then the ReadOnce of L3 looks up (a
       miss that takes no way), and then the ReadOnce of L1. Ways of S are
       taken in queue order. Covered by
       ``top_set_queue_readonce_victim``.
   * - Stale Evict of the target right behind the stash lookup (ST-1)
     - Agent A reads line X on a miss, gets E and completes. The I/O agent
       sends a partial WriteStash of X with target A. The stash lookup
       issues at D0 in cycle n and A's Evict of X in cycle n+1.
     - In cycle n+4 the Evict sees the stash-offered entry in D3, patched
       from the lookup in D4, gets exactly one Comp and changes nothing. A
       answers the SnpInvData "I, not forwarded" after that Comp, the
       tracker reads memory and merges the writer's bytes, the writer gets
       Comp and A gets SnpStash. After an accept A holds M with the merged
       line and the entry names A as owner, so a ReadShared of X from B is
       forwarded by A. After a decline the entry is free and memory holds
       the merged line. With the rule removed, the Evict frees the entry
       and the tracker holds a line with no entry, so an accepting A would
       hold M unseen by the directory. ``top_stash_evict_race`` sends the
       target's Evict of an E copy from 4 cycles before to 10 cycles after
       the WriteStash, and ``dir_stash_evict`` requires an Evict to reach D3
       at each distance of one to four cycles behind its lookup.
   * - Target accepting with its own ReadShared waiting (ST-2)
     - Line X has no entry. The I/O agent sends a partial WriteStash of X
       with target A, and A then sends ReadShared of X, which waits behind
       the stash.
     - A declines the SnpStash. The free pass frees the entry and memory
       takes the merged line. A's ReadShared then misses, reads memory and
       gets CompData E with the writer's bytes. With the rule removed, A
       accepts and installs the line in M, and its ReadShared then finds A
       as owner and is answered from memory, which still holds the old
       line. ``top_stash_target_request`` sends the target's ReadShared,
       ReadUnique or Upgrade 1 to 4 cycles behind the WriteStash and
       requires a decline.
   * - SnpInv to an agent evicting from E (one pointer)
     - A and B share a group. A reads X on a miss, gets E and sends Evict
       of X, and the testbench holds back the delivery of its Comp. B reads
       X on a miss and gets E, then C reads X, which B forwards, and the
       entry overflows. Misses fill X's set until X is victimized.
     - In either mode the victim sends SnpInv to A. A holds it until the
       Comp of its Evict and answers I, not forwarded, and the victim
       completes. B and C lose their copies, and a later read of X returns
       the latest data from memory. Covered by
       ``top_coarse_evicting_e_victim``.
   * - SnpInv to an agent whose write-back buffer was snooped (one pointer)
     - A reads X on a miss, gets E and stores. With every tracker taken, A
       sends WriteBack of X and gets RetryAck. B's ReadShared of X is then
       accepted. Misses fill X's set until X is victimized while A still
       waits for its CreditGrant.
     - A forwards the line to B and sends SnpRespData with was-evicting set,
       the data goes to memory and the fix-up pass leaves a count of 1. In
       either mode the victim sends SnpInv to A, which answers I with the
       evicting flag set and no data. A's resent WriteBack then finds no
       entry and gets Comp, and no data is taken. Covered by
       ``top_coarse_writeback_snooped_victim``.
   * - Add to a coarse entry whose group bit is set (CV-1)
     - A reads X on a miss and gets E. C reads X, which A forwards, and the
       entry overflows to coarse with A's and C's groups and a count of 2. B
       then reads X.
     - B's add makes the count 3 although its group bit is already set. A
       and C then evict, and a ReadUnique of X from C snoops A and B, so B
       loses its copy. With the rule removed the count stays at 2, the two
       Evicts free the entry, and C's ReadUnique misses and gets E while B
       still reads the old line. Covered by ``top_coarse_nonmember_read``.
   * - Coarse victim of a line that the miss's requester holds (CV-2)
     - A reads X on a miss and gets E. B reads X, which A forwards, and the
       entry overflows to coarse with one group set and C's group clear. A
       then misses on line Y of X's set, and X is victimized.
     - The victim snoops A and B and not C. Both answer and drop the line,
       and X leaves the directory with no copy left. With the rule removed
       the victim leaves out A, and A still holds X in S after X has left
       the directory, so a later ReadUnique of X from C gets E from memory
       beside A's copy. Covered by ``top_coarse_victim_sharer``.
   * - Clean Evict crossing a coarse Upgrade
     - A reads X on a miss and gets E. C reads X, which A forwards, and the
       entry overflows to coarse with both groups set. A sends Upgrade and B
       sends ReadShared of X, which wait. C gets its data and sends Evict
       of X, and the Upgrade is looked up before the Evict is applied.
     - The Upgrade is served as ReadUnique and snoops B and C. B, which
       holds nothing, answers I. C holds its SnpInv until its Evict's Comp.
       The Evict finds A as owner and changes nothing, and C then answers
       I. A gets CompData. B's ReadShared is forwarded by A and overflows
       to coarse with A's group alone and a count of 2. With the snoop set
       taken from the agents in S, C is not snooped, and its Evict can reach
       the new entry and leave a count of 1 with two holders. Covered by
       ``top_coarse_evict_cross_upgrade``.

The coarse cases below replay the traces of the pipeline model's coarse
fault copies. Agents A and B share a group and agent C is in another, as
agents 0, 1 and 4 are at the minimum set, where an entry has one pointer.
Cycle n is the D0 of the first op named.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - Evict one cycle behind a coarse overflow
     - ``OVERFLOW_MODE`` is 1 and A alone holds line L. B's ReadShared of L
       issues at D0 in cycle n and A's Evict of L in cycle n+1.
     - The ReadShared makes L coarse in D3 in cycle n+3 with count 2 and
       the group of A and B. The Evict takes that way from the D3 patch in
       cycle n+4 and writes count 1 with the group still set, so a later
       ReadUnique of L from C snoops B. With the group vector lost in the
       patch, the entry keeps a count of 1 with no group set while B holds
       the line.
   * - Evict in the cycle of a coarse overflow's write
     - As above, with A's Evict at D0 in cycle n+4, while the ReadShared is
       in D4.
     - The Evict's row misses that write, and D2 patches it in as the write
       two cycles before in cycle n+6. The Evict writes count 1 with the
       group of A and B set.
   * - Last Evict of a coarse line racing an allocate
     - L is coarse with count 2, held by A and B. A's Evict of L issues at
       D0 in cycle n, B's in cycle n+1 and C's ReadShared of L in cycle n+2.
     - In D3 the Evicts decide count 1 in cycle n+3 and the free in cycle
       n+4, the second taking the first from the D3 patch. The ReadShared
       takes the free way from the D3 patch in cycle n+5, misses, reads
       memory and allocates a pointer entry that names C. With the free
       lost, the ReadShared hits a coarse entry that no agent holds.
   * - Add from a non-holder whose group is set (review finding CV-1)
     - ``OVERFLOW_MODE`` is 1 and A alone holds L. C's ReadShared of L
       overflows it to coarse, count 2 with both groups set. B's ReadShared
       of L issues at D0 in cycle n and A's Evict in cycle n+1.
     - B's add writes count 3 although B's group is already set, and A's
       Evict writes count 2, which equals the holders B and C.
   * - Dropped sharer's Evict behind a ReadUnique on a coarse entry
     - L is coarse with count 2 and the group of A and B, held by both. C's
       ReadUnique of L issues at D0 in cycle n and B's Evict of L in cycle
       n+1.
     - The ReadUnique writes a pointer entry naming C in cycle n+3 and
       invalidates A and B. B's Evict sees that entry from the D3 patch in
       cycle n+4, changes nothing and gets Comp, and B then answers its
       snoop. C gets its data once both answers are in.
   * - Add to a counted entry after a mode change
     - ``OVERFLOW_MODE`` is 0 and A alone holds L. B's ReadShared of L
       overflows it to counted with count 2. The mode is then written to 1,
       and C's ReadShared of L issues at D0 in cycle n and A's Evict in
       cycle n+1.
     - C's add keeps the counted entry and writes count 3, and the Evict
       writes count 2. A later ReadUnique of L snoops every caching agent
       but its requester, as a counted entry requires.
