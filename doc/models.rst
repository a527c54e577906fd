Protocol and pipeline models
============================

We model-check the coherence protocol and the directory pipeline with Rumur
before their RTL is written. There are two Murphi models, both in ``model/``:

- ``protocol.m`` holds the messages. Every agent is a state machine, the home
  is the directory plus one tracker per line, and a message that a state does
  not expect stops the run with an error.
- ``pipeline.m`` holds the directory pipeline cycle by cycle, with the RAM
  row, stages D0 to D4, the forwarding window, busy-way claims, the tracker
  CAM, the victim trackers, home-owned entries and the clear pass.

Both models pass at the sizes below, but the pipeline model takes longer
than the five minutes that ``make model`` allows, so ``make model-pipeline``
fails on its time limit. Before the far atomics were added,
neither found a counterexample against the architecture. With the atomics,
the models showed four gaps in the atomic text of the architecture, which are
listed under Findings with the rule that closes each. Where the architecture
was silent we had to choose, and those choices are listed per model. The
choices marked as rules must go into the specification.

Running the models
------------------

``make model`` runs both. It is not part of CI. Each model is translated to C,
compiled and run, and a run that reports an error, a failed liveness property,
a deadlock or that passes five minutes fails::

   mkdir -p build/model
   rumur --output build/model/protocol.c model/protocol.m
   cc -O2 -mcx16 -o build/model/protocol build/model/protocol.c -lpthread
   timeout 300 build/model/protocol
   rumur --output build/model/pipeline.c model/pipeline.m
   cc -O2 -mcx16 -o build/model/pipeline build/model/pipeline.c -lpthread
   timeout 300 build/model/pipeline

Rumur comes from the Debian package ``rumur``. The verifier uses every core
of the machine. Deadlock detection is Rumur's default (a state whose every
enabled rule leads back to itself is a deadlock). Both models use scalarsets,
so the counts below are after symmetry reduction.

.. list-table:: Results on the 8-core build machine
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time
     - Result
   * - protocol
     - 3 caching agents, 1 I/O agent sending atomics, 2 pointers, 1 way, 1 home buffer slot, 1 full line and a second line that takes and frees the way and the slot
     - 288,638
     - 1,332,396
     - 79 s
     - no error, liveness proved
   * - pipeline
     - 2 ways, 3 lines in the set, 2 agents, 1 pointer, 2 request and 2 victim trackers, home-owned entries and clear passes
     - 6,453,920
     - 24,757,044
     - 739 s
     - no error, liveness proved

The times were taken while other jobs shared the machine (load average
60 to 110 on 8 cores), and they vary with that load by a factor of ten. The
pipeline run was started by hand without the time limit. Before the atomics
were added, the protocol model had 2,466,532 states and the pipeline model
2,868,759, and both ran within about three minutes on an idle machine.

Protocol model
--------------

Contents
~~~~~~~~

Each caching agent keeps its own MESI state per line and the transient states
of its one outstanding request: ReadShared, ReadUnique, Upgrade (with the copy
still held or already lost to a SnpInv), Evict from S or E, Evict after an
early forward, and WriteBack before and after its buffer has been snooped. A
store moves E to M silently. The I/O agent issues ReadOnce and WritePartial.

The home applies each request as one atomic pass through the directory, which
writes the final entry at once as D4 does, and starts the snoops and memory
read. The tracker then collects snoop responses, replies, waits for CompAck on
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
pointers, a third sharer turns the entry to counted mode.

Line data has two lanes of one bit. Caching agents store into the high lane
and the I/O agent writes the low lane, so a partial write always has to be
merged with the rest of the line. A ghost copy holds the latest value of each
line.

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
- a counted entry is never at zero,
- every line can always drain to no tracker, no victim and no queued request
  (Rumur liveness), and no deadlock.

Sending a second message into an occupied slot is an error too, which makes
the one-request-per-line rule and the one-snoop-per-line rule checked
assumptions instead of silent ones.

The I/O agent sends atomics. Admission, DBIDResp and the operand are one
step. An atomic joins the engine queue of a resident line at once when no
tracker holds the line and nothing waits in its chain. Otherwise it waits in
the chain and looks up like any other request. A lookup that finds the line
home owned puts the atomic into the engine queue and releases the line. Any
other lookup makes the entry home owned, sends SnpInv to the sharers or
SnpInvData to the owner, claims the home buffer slot and fills it with the
owner's data, or with memory when the owner sent none. That tracker holds
the line until its own atomic has executed. The engine executes the head of
the queue on the home buffer line, flips the high lane and returns the old
value.

A ReadShared, ReadUnique or Upgrade that finds the line home owned holds the
line and waits until no atomic is queued. The ReadShared then writes the line
to memory and gets CompData E, and ReadUnique and Upgrade get CompData M. A
line leaves the home buffer in one of three ways:

- recall by one of these requests,
- replacement, when the second line needs the slot. The engine takes a
  resident line with no atomic queued and no tracker on it, a clear pass
  removes the entry, and a victim holds the line until the write-back,
- directory victimization by a miss of the second line. The victim writes
  the line back once no atomic is queued on it.

Added checks:

- no caching agent holds a copy while the line is in the home buffer,
- the home buffer line holds the latest value, and a fill from memory reads
  the latest value,
- a home-owned entry has its home buffer line, and a home buffer line has
  its entry or a victim,
- atomics queue only on a resident line,
- every line drains to an empty engine queue as well.

Left out
~~~~~~~~

- Atomics from the caching agents, and more than one atomic queued on a
  line. With atomics from every agent the run passed 11 million states in
  five minutes without finishing, so only the I/O agent sends them. The order
  of two atomics is checked by a separate run (see Findings).
- ReadOnce and WritePartial of the I/O agent (``READ_ONCE`` and
  ``WRITE_PARTIAL`` are false), in the ``make model`` run. With both set to
  true, the model has 5,346,220 states (25,866,760 rules fired) and took 34
  minutes on two threads of the shared machine, with no error and liveness
  proved. That run covers ReadOnce and WritePartial against a home-owned
  line, including the merge into the home buffer line.
- The window between the engine's choice of a line to replace and its clear
  pass. They are one step here, and the window is in the pipeline model.
- Fill read errors, and flush.
- Protocol retry and credit grants. Admission always finds a tracker.
- Memory errors and the removal pass after a failed read.
- ECC, scrub, flush and init.
- The second line in full. With both lines in full the run reached 27
  million states in five minutes without finishing, so the second line only
  takes the way
  (replacing an unlocked entry of the first line exactly as a real miss does)
  and frees it again. Its own victims and trackers touch nothing that the
  first line sees.
- Arrival order in the wait chains. A queued request may look up in any
  order once the line is free, which covers every chain order.
- The I/O agent's full-line write (a WritePartial with every byte enabled).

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
- SnpInv to an agent in E, M or with a WriteBack outstanding is treated as
  an unexpected message. It never occurs.
- The tracker sends CompData or Comp only after every snoop response is in.
- A pointer-mode entry whose last pointer is removed frees itself, as a
  counted entry does at zero.
- Victim choice takes an invalid way first, else a way whose line is not
  locked.
- The tracker's summary, its fix-up pass and its reply form one step. Evicts
  of other agents can still pass between the lookup and that step.
- An atomic gets DBIDResp with its tracker, also when it has to wait in the
  chain, so the operand waits in the tracker's operand row.
- A fill claims its home buffer slot at lookup, and its tracker holds the
  line until its own atomic has executed.
- Victim choice skips a line held by a tracker. A resident line with atomics
  queued but no tracker can be victimized, and its victim then waits for
  them.

Pipeline model
--------------

Contents
~~~~~~~~

One set with two ways and three lines, so any two lines fill the set and the
third replaces one of them. An entry has one pointer slot, so the second
sharer turns it to counted mode with a count of 2. Two agents issue
ReadShared-type lookups through two request trackers and Evicts through
admission. Two victim trackers take the replaced entries.

Every clock step moves every stage at once, from the registers of that cycle:

.. list-table::
   :header-rows: 1

   * - Stage
     - Modelled work
   * - D0
     - One op from a nondeterministic source: a bubble, a pending tracker's
       lookup, or an Evict from an agent that holds a line. The RAM row is
       read at the end of D0 and shows the contents before the write made in
       the same cycle.
   * - D1
     - Row out. The busy-way mask is read from the tracker registers.
   * - D2
     - Patches the ways written two cycles before, one cycle before and by
       the op now in D4, in that order so that the youngest wins. Claims of
       the same writes are merged into the mask.
   * - D3
     - Patches the way written by the op now in D4, with its claim. Victim
       match against the live victims and the one being created in D4, tag
       compare, sharer add or remove, way choice, bounce, victim creation.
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
An atomic miss allocates a home-owned entry. A ReadShared-type lookup that
hits a home-owned entry is a recall and writes a pointer entry. An Evict that
finds a home-owned entry writes nothing.

The engine may choose a resident line for replacement when a victim tracker
is usable and no request tracker is on the line. The victim tracker enters
the CAM at once, so later requests queue behind it, and it issues a clear
pass through D0. In D3 the clear pass must find the home-owned entry, and it
writes the way invalid without a claim. The victim completes after its clear
pass. A ghost bit per line records whether the line is in the home buffer.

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
- a home-owned entry is in the home buffer, a line enters the home buffer
  only once, and a victim that writes a home buffer line back finds it there
  (no line is written back twice),
- a clear pass finds the home-owned entry it was issued for,
- every request and every Evict can always complete (Rumur liveness), and no
  deadlock.

The sequences of the three pipeline findings of the design review are in the
state space: an Evict in D3 behind a replacing miss in D4, a victim created
on a line whose tracker has not looked up, and a miss two cycles behind a hit
whose claim it must see. To confirm that the model reaches them, we removed
each fix in a copy of the model. Every copy failed:

.. list-table::
   :header-rows: 1

   * - Fix removed
     - Check that failed
     - States to the error
   * - D2 merges the claim of the op in D4 (review finding DR-4)
     - a locked line keeps its entry
     - 18,727
   * - D3 matches the victim being created in D4 for lookups (DR-3)
     - victim line never matches a locked tracker
     - 20,978
   * - an Evict on a victim match gets Comp (DR-2)
     - every outstanding Evict is in the pipeline
     - 1,731
   * - D2 patches oldest first
     - D3 sees a stale or corrupt row
     - 1,207
   * - D3 patches the op in D4
     - D3 sees a stale or corrupt row
     - 45
   * - D3 skips ways whose line has a live victim
     - one live victim per line
     - 18,225
   * - the engine's choice checks the victim being created in D4
     - one live victim per line
     - 18,232
   * - the engine's choice excludes lines with a tracker in the pipeline
       (only locked lines excluded)
     - victim line never matches a locked tracker
     - 113

These copies run without the liveness property, because Rumur proves
liveness only after the full search. The same was done to the protocol
model. Answering SnpInv while an Evict is
outstanding, instead of holding the response, failed after 11,971 states.
Leaving out the was-evicting fix-up pass failed after 4,470 states, where the
stale pointer sent SnpInv to an agent whose WriteBack was outstanding. For the
atomics, each copy below removes one rule from the protocol model, with
ReadOnce and WritePartial on:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Check that failed
     - States to the error
   * - a recall waits until no atomic is queued
     - atomics queue only on a resident line
     - 1,023
   * - a directory victim of a home-owned line waits until no atomic is queued
     - atomics queue only on a resident line
     - 1,021
   * - replacement only of a line with no tracker on it
     - victim and tracker never share a line
     - 1,016
   * - victim choice skips the line of a pending replacement (choice and clear
       pass as separate steps)
     - victim created on a line with a live victim
     - 313

Left out
~~~~~~~~

- Fix-up and removal passes, scrub, the init sweep and ECC replays. Only
  lookups, clear passes and Evicts enter D0.
- Other sets. Every op is on the one set, so the set compare of the
  forwarding window is not exercised.
- PLRU. Victim choice takes an invalid way first, else the lowest-numbered
  way that is not busy.
- The reservation of a freed victim tracker for the oldest tracker bounced
  for lack of one.
- D0 priority. Sources are chosen freely, which covers the stated order.
- Owned entries and snoops. They are in the protocol model.
- More than one atomic at a time, a second resident line, and Evicts while
  a line is resident. An atomic is admitted only while no other request
  tracker is busy and no other line is resident, and Evicts wait while a line
  is resident. With atomics admitted freely the run passed 5 million states
  in nine minutes without finishing, and with the first two limits alone it
  passed 6 million in seven minutes. Reads still run beside the resident
  line, its replacement and its clear pass.
- Resident-line atomics that skip the directory. They never enter D0.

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
- The victim tracker of a home buffer replacement is taken at the engine's
  choice, before the clear pass, and the entry stays in the directory until
  that pass. D3 therefore skips, as a replacement way, any way whose line
  matches a live victim, and the engine does not choose a line that matches
  the victim being created in D4.

Findings
--------

The far-atomic text of the architecture leaves four cases open, and a model
run fails in each unless the rule on the right is added. We modelled these
rules, and they must go into the specification.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Case
     - Run that fails without the rule
     - Rule
   * - An atomic that arrives on a resident line joins the engine queue when
       no other kind of request holds or waits on the line. It can then pass
       an atomic that arrived during the fill and still waits in the chain.
     - Protocol model with atomics from two caching agents and the
       architecture's admission rule: "atomic overtakes an earlier atomic on
       its line" after 1,685 states
     - An atomic joins the engine queue at admission only when no tracker
       holds the line and no request of any kind waits in its chain.
   * - A miss victimizes a home-owned line while atomics are queued on it.
     - Protocol model whose victim writes back at once: "atomics queue only
       on a resident line" after 1,021 states
     - The victim writes the line back only once no atomic is queued on it.
       Admission checks the victim CAM ahead of the resident-line CAM, so an
       atomic that arrives meanwhile waits in the chain.
   * - The home buffer replaces a line that a request holds while it waits
       for the queued atomics (here a WritePartial waiting for its data).
     - Protocol model that ignores the tracker: "victim and tracker never
       share a line" after 1,016 states
     - A line is replaced only when no atomic is queued on it and no tracker
       is on it, including a lookup still in the pipeline.
   * - The replacement's victim holds the line from the engine's choice until
       the clear pass removes the entry. Meanwhile a miss can pick that way
       and create a second victim of the line.
     - Pipeline model without the D3 skip: "one live victim per line" after
       18,225 states, and with the skip but an engine choice that ignores
       the victim in D4, after 18,232 states
     - D3 does not choose a way whose line matches a live victim, and the
       engine does not choose a line that matches the victim being created
       in D4.

Directed tests from the models
------------------------------

Before the atomics, no run produced a counterexample against the
architecture. The cases below pin down the two protocol rules above, replay
the shortest traces that the models found for the review findings when the
fix was removed, and turn each atomic finding into a test. The testbench must
check each outcome.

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
     - The queued atomic executes and returns the correct old value. The
       write-back that follows carries its result, and a later ReadOnce of X
       returns it. An atomic that arrives after the miss waits and then fills
       from memory.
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
