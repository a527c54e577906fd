Protocol and pipeline models
============================

We model-check the coherence protocol and the directory pipeline with Rumur
before their RTL is written. There are two Murphi models, both in ``model/``:

- ``protocol.m`` holds the messages. Every agent is a state machine, the home
  is the directory plus one tracker per line, and a message that a state does
  not expect stops the run with an error.
- ``pipeline.m`` holds the directory pipeline cycle by cycle, with the RAM
  row, stages D0 to D4, the forwarding window, busy-way claims, the tracker
  CAM and the victim trackers.

Both models pass at the sizes below. Neither found a counterexample against
the architecture as it stands. Where the architecture was silent we had to
choose, and those choices are listed per model. The two protocol choices
marked as rules must go into the specification.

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
     - 3 caching agents, 1 I/O agent, 2 pointers, 1 way, 1 full line and a second line that takes and frees the way
     - 2,466,532
     - 11,882,232
     - 73 s
     - no error, liveness proved
   * - pipeline
     - 2 ways, 3 lines in the set, 2 agents, 1 pointer, 2 request and 2 victim trackers
     - 2,868,759
     - 11,478,847
     - 186 s
     - no error, liveness proved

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

Left out
~~~~~~~~

- Atomics (AtomicAlu, AtomicCas) and the home buffer, because their engine is
  not built. Admission answers them with an error and no state change.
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

A ghost copy of the directory (entry present, set of sharers) advances at D3
in issue order. Checks:

- the row that every op sees in D3 equals the ghost for every line of the
  set, with no line in two ways, and a pointer entry names the one sharer and
  a counted entry counts the sharers,
- no line is locked by two trackers,
- a victim's line never matches a locked tracker's line,
- a locked line keeps its entry,
- no two live victims share a line,
- every Evict gets exactly one Comp: an outstanding Evict is always in a
  stage, and a Comp for an Evict that is not outstanding is an error,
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

These copies run without the liveness property, because Rumur proves
liveness only after the full search. The same was done to the protocol
model. Answering SnpInv while an Evict is
outstanding, instead of holding the response, failed after 11,971 states.
Leaving out the was-evicting fix-up pass failed after 4,470 states, where the
stale pointer sent SnpInv to an agent whose WriteBack was outstanding.

Left out
~~~~~~~~

- Fix-up and clear passes, scrub, the init sweep and ECC replays. Only
  lookups and Evicts enter D0.
- Other sets. Every op is on the one set, so the set compare of the
  forwarding window is not exercised.
- PLRU. Victim choice takes an invalid way first, else the lowest-numbered
  way that is not busy.
- The reservation of a freed victim tracker for the oldest tracker bounced
  for lack of one.
- D0 priority. Sources are chosen freely, which covers the stated order.
- Owned and home-owned entries, and snoops. They are in the protocol model.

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

Directed tests from the models
------------------------------

No run produced a counterexample against the architecture, so no new failing
case comes from the models. The cases below pin down the two protocol rules
above and replay the shortest traces that the models found for the review
findings when the fix was removed. The testbench must check each outcome.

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
