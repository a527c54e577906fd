=================================
Manukau-HN top-level verification
=================================

The top-level testbench drives ``mkh_home`` through its own ports only. It
surrounds the slice with the fabric that the interface specification
describes: a credited mesh, caching agents, I/O agents, an AXI4 memory and an
APB master. Every expected value comes from a transaction-level reference
model in C, reached over DPI. The testbench and the model are written from
the document "Manukau-HN interface" and never look inside the RTL.

Environment
===========

The testbench top is ``tb_home`` (``dv/tb/tb_home.sv``). It takes the seven
size parameters of the slice as its own parameters, so a parameter set is
chosen with ``-G`` on the simulator command line. One cycle loop runs on the
rising edge. It samples the outputs of the slice, delivers flits to the agent
models, lets the agents act and then drives the inputs with nonblocking
assignments. Tests run in one initial block and act on falling edges.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Job
   * - Mesh model
     - Credit counters for the three input channels, initial and returned
       credits for the three output channels, a delivery queue per agent and
       channel with random delays that keeps the order of one channel from one
       source to one destination, credit holds of random length, idle gaps on
       the input channels, and the owner-to-requester path for forwarded
       CompData. A test can give the snoop channel a credit depth of its own
       at reset and return each credit a set number of cycles after its flit
       is delivered.
   * - Caching agents
     - ``NUM_CA`` models, each with its own MESI state and data per line.
       They issue loads, stores, ReadShared, ReadUnique, Upgrade, Evict,
       WriteBack and atomics, answer snoops by the table of the
       specification, hold a snoop answer behind an outstanding Evict, answer
       from the write-back buffer, resend after CreditGrant, and send
       CompAck. An atomic is sent only from I, after the agent's own Evict or
       WriteBack of the line has completed. A test can hold the snoop answers
       for one line in the agent's queue until it releases them. A test can
       also give every agent room for a few lines of the traffic pool
       (``agent_cache_lines``, no limit by default). A full agent then sends
       the Evict or WriteBack of an idle line just ahead of a new read, and
       a full stash target declines.
   * - I/O agents
     - ``NUM_IO`` models issuing ReadOnce, WritePartial with random or full
       byte enables, and atomics, and WriteData after DBIDResp with a chosen
       delay. Both
       kinds of agent can hold beat 1 of a WriteData a chosen number of cycles
       behind beat 0.
   * - Memory model
     - ``tb_axi_mem``. Fixed or random read latency (40 cycles by default),
       random ready, R gaps, interleaved R beats of different IDs, short or
       long B delays, EXOKAY, and SLVERR or DECERR on chosen lines. A test
       can fix which beats of a failing read fail and give beat 1 the other
       error code. It can also hold new reads and then send their beats in a
       scripted order, one beat or one idle cycle per entry, and answer the
       next reads of a line with scripted responses whatever its error flags.
   * - APB driver
     - Setup and access phases with the wait-state check. Register offsets,
       reset values and fields come from ``sw/mkh_home_regs.h`` through
       ``dv/tb/tb_regs.svh``, which ``dv/tb/regs_to_sv.py`` writes and which
       is committed with it.
   * - Reference model
     - ``dv/model/mkh_ref.c``. The memory image, every committed version of a
       line, the state of every agent per line, partial writes in flight,
       memory errors per line, whether the last atomic left the line home
       owned, the directory outcome a request must have, the directory
       entries that the ports still allow for each line, the writes of
       ``OVERFLOW_MODE``, and the atomic operations.
   * - Checkers
     - Port assertions, the agent-side protocol checks, the snoop-set check
       of every invalidation, the grant order mirror, the completion bounds
       and the watchdogs. Among the bound checkers of ``dv/sva``,
       ``mkh_trk_release_sva``, ``mkh_trk_snoop_sva`` and
       ``mkh_victim_eng_sva`` assert that no request or victim tracker
       releases its line or frees while the snoop engine still counts
       answers for it or a snoop of its lookup or job is unanswered.
   * - Cover points
     - Covergroups with plain crosses (``dv/tb/tb_cover.svh``).

Data checks
-----------

The model keeps the newest committed value of each line. A store by an agent
in E or M commits at once. A WritePartial commits somewhere between its
request and its Comp, so until a read shows it, it is held as pending. The
checks are:

- CompData to a caching agent must equal the newest value, with some subset
  of the pending partial writes applied in the order described below. A
  subset that matches is committed then.
- CompData for a ReadOnce may equal any version committed since its request,
  with some subset of the pending partial writes applied over it in that
  order.
- A load from a copy in S, E or M must equal the newest value.
- At the end of a test every line that no agent holds in M must equal the
  model in memory. Lines written with a memory write error are left out,
  because the specification leaves their contents undefined.

Partial writes (WritePartial and WriteStash) of one line are applied in the
order in which the home took their requests. The testbench dates each write
by the cycle of its request flit on the request port, and a retried request
by its resend, because the RetryAck means the first flit took no tracker.
Every byte therefore holds the last write taken that covers it, and a write
taken ahead of one the model has already committed stays overwritten where
the two overlap. The order applies to reads, ReadOnce data, stash fills, the
old values of atomics and the final memory image, in every test. The
interface leaves no order of two such writes free.

Two partial writes that overlap still stay pending after their Comps, because
the Comp of the one taken first can still be on its way. The first read that
follows shows which of them are done. A write whose Comp came before a read
was issued must be shown by that read, unless a write shown by the same read
covers all its bytes and was taken after it.

The order was checked once by hand with a testbench memory that lands two
overlapping partial writes of a line in reverse when they reach it within 40
cycles. ``top_random`` and ``top_random_contention`` (default set, seed 1)
then fail on a line where both writes were pending together, a case that a
model taking the writes in either order lets through.

Far atomics
-----------

The agents send the operand beat as the specification lays it out: ``beat``
is addr[5], the operand sits at byte offset addr[4:0], the CAS compare value
at addr[4:0] XOR *n*, and ``be`` covers exactly those bytes. Every other byte
carries random data, because the home must take the operand by position.

Each result beat is checked for a single beat on ``beat`` = addr[5], state I,
the ``htxn`` of the DBIDResp, ``be`` on the *n* bytes at addr[4:0], zero in
every other byte, and a DBIDResp and operand ahead of it. A failed fill may
answer with ``STS_DATA_ERR`` before any DBIDResp, because the specification
does not say whether one is sent first.

The old value is checked against the serialized order. An atomic takes its
place in its line's order when its DBIDResp is on the response port, ordered
by the cycle in which its accepted request flit was on the request port. An
atomic that is ahead of another one on the line has its DBIDResp on the port
before the other's result, so the order is known when a result arrives.
Before a result or a line read of the line is checked, the model performs
every atomic accepted ahead of it whose own result has not arrived yet, and
that result must later equal the value computed then.

WritePartials are ordered the same way by their DBIDResp. One that was
accepted ahead of an atomic is committed before the atomic is performed,
whether or not its Comp has arrived. A pending partial write that an old
value shows is committed before that atomic, and one whose Comp was on the
port before the atomic was issued must be shown. A WritePartial is dated by
the cycle its Comp was on the port, because the Comps of one line leave in
serialization order but can reach different agents in another order.

The model keeps a line home owned from a successful atomic until a
ReadShared, ReadUnique or Upgrade takes it. While it does, a ReadUnique or
Upgrade may be granted M by the home. Home-buffer replacement and directory
victimization are not visible at the ports, so the mark only relaxes that
check. At the end of every test each line that the model still holds as home
owned is recalled with a ReadShared, which checks its data and writes it to
memory. The fabric then drains, so the write has landed when memory is
compared.

The order check was itself checked once by hand: with the atomics of a line
kept in reverse order, ``top_amo_same_word`` fails, and without the early
execution of atomics ahead of a result, ``top_amo_random`` fails.

Random traffic sends no atomic to a line with memory read errors. A failed
fill does not perform its atomic, but the model may already have performed
it early for a later result on the line. Fill errors are tested directed.

Inside the job unit, bound checkers follow the fill order and the job table.

- ``mkh_fill_queue_order_sva`` keeps the cycle in which each fill request
  reached the unit's input. ``a_fill_order`` fails when a fill starts while
  a fill that arrived earlier, or in the same cycle at a lower tracker
  index, still waits.
- ``mkh_fill_queue_sva`` checks the unit's group stamps: every waiting fill
  holds the stamp of an open group, only the head group can be empty and
  only while a started fill holds back every other, and only the oldest
  fill is picked.
- ``mkh_amo_job_sva`` sets ``copy_pass_seen`` when a fill job ends
  (``drain_fill``) while a copy or merge of another line waits in a valid
  table entry whose beats are not yet requested. The flag is cleared only at
  reset, so a test can read
  ``dut.u_amo.u_job.u_mkh_amo_job_sva.copy_pass_seen`` at its end. The
  cover point ``c_copy_passed`` counts the same event.

Directory outcomes
------------------

For the directed flows the model predicts the snoops, the reply and the
granted state from the holders it tracks and from the entry mode. An entry
overflows once more agents are listed than ``NUM_PTRS`` (a SnpFwdShared lists
the old owner and the requester, also when the owner evicts or declines), and
returns to pointer mode with a single owner or no holder. The snoop count of
an invalidation of an overflowed entry is that of its set groups when the
entry set of Snoop sets below holds only coarse entries, and that of every
caching agent otherwise.

Snoop sets
----------

Every invalidation in every top-level test is checked for its exact snoop
set (``dv/tb/tb_coarse_check.svh`` with the directory entries of the
reference model). The model follows the entry of each line as the set of
entries that the ports still allow: none, pointer S with its list, counted S
with its count, coarse S with its count and set groups, owner, home owned
and stash offered. Each lookup keeps the entries that explain what the ports
showed and then applies the request to them. The expected snoops are those
that "Manukau-HN interface" (section Overflow modes) gives:

- a pointer entry snoops its listed agents, a counted entry every caching
  agent, and a coarse entry every caching agent of its set groups, each
  less the agent that the request leaves out,
- an owner entry gets one SnpInvData to its owner,
- the snoops of a counted or coarse entry leave in ascending agent order.

A test fails when no allowed entry explains an invalidation, when the
snoops of an overflowed entry are out of order, and when snoops of a
tracker are claimed by no request and no victim.

The checker sees only the ports. It gathers the SnpInv and SnpInvData of one
``htxn`` for one line into a job, which ends at the reply of its request, at
another job of the line or at the tracker's next line. A job is tied to its
request by the forward snoop that names the request, the DBIDResp that names
the tracker, the reply, or an AR whose ID is the tracker. A job of one of the
two highest trackers that no reply claims is a victim. The lookup of a
request falls after its request flit and after the lookup of the line before
it, and before its first answer at the ports (a forward snoop, an AR of the
line or a reply). The error reply of a failed atomic fill may leave while
snoops of its lookup are still to go, so it ties the job to the atomic
without ending it. A WritePartial or WriteStash that sent no snoop, and a
WriteBack answered with Comp, may have its Comp leave after the next lookup
of its line, so that next lookup is bounded by the write's request instead.
The reply prunes the entries as well. A ReadShared granted E from memory
found no entry, one granted S from memory found a shared entry, an Upgrade
answered with Comp was listed in a pointer entry and one answered with
CompData was not, and a WriteBack given CompDBIDResp was still the owner.
The stash answer and the fix-up after a SnpFwdShared answered from the
write-back buffer are applied as passes.

Because a reply has left once its tracker queued it, the reply of another
request of the line ends a job only when a victim tracker, a DBIDResp or a
failed fill's error reply claims the job. A job that nothing claims belongs
to a request that cannot have completed, since a ReadUnique or Upgrade
completes only after its reply and a write or atomic only after its
DBIDResp. That job comes after the request that replied and stays open.

An Evict acts on the entry somewhere between its request flit and its Comp.
An Evict whose Comp left before a lookup's window has acted before the
lookup. One that was sent before the window closes and has not completed
may have acted on either side, so the set of entries splits into both
cases. The model splits on at most ten such Evicts per lookup and keeps at
most 256 entries per line, and the summary of each test prints how often
either limit cut a set short.

A write of ``OVERFLOW_MODE`` is judged against each overflowing add alone,
as the interface specification lays down. A write whose ``PREADY`` cycle
came before the add's request flit has taken effect, one whose setup cycle
came after the add's first answer has not, and any other write may or may
not have. When both modes are possible, the entry made by the overflow is
kept as either kind, with its count and set groups. Its first invalidation
may then snoop every caching agent or the agents of the set groups, and the
invalidation rewrites the entry, so the choice ends there.

An uncorrectable ECC error makes an entry read as invalid, which the ports
do not show. The check therefore switches itself off for the rest of the
test at the first request flit sent while ``ERR_INJECT`` holds an armed
double-bit error, and prints the cycle. An armed single-bit error leaves it
on. ``+dir_check_off`` switches the check off for a whole run.

At the end of every test the checker prints the lookups checked and failed,
the invalidations served by each entry kind and by either kind, the lookups
that left several entries allowed, the overflows to counted, coarse and
either kind, the mode writes, the coarse invalidations with one and with
several set groups, and the overflowed entries that Evicts freed.

Protocol checks
---------------

Every message an agent receives is checked against its state. Examples of
faults that end a test: a forward snoop to an agent that holds the line in S,
or in I without a released copy, SnpInv to an owner, Comp without data for an
Upgrade whose copy was lost, CompDBIDResp to a WriteBack that was snooped
away, Comp to a WriteBack whose agent is still the owner, a second snoop
while one waits behind an Evict, a CompData with the wrong granted state,
status or beat count, a DBIDResp, Comp or CompData with no request waiting,
a response whose class differs from its request, a granted request that gets
RetryAck outside a flush, and a CreditGrant with no retried request of its
class.

The model checks single writer or multiple readers on every state change of
every agent, which is every cycle in which the answer can change. A copy
whose Evict is outstanding is left out of that count, because the agent may
no longer read or write it and the home may grant the line before the Comp
arrives.

Port checks
-----------

- While ``rst`` is high, from the second reset cycle on, every valid and
  credit output, ``RREADY``, ``BREADY``, ``PREADY``, ``PSLVERR`` and ``irq``
  are low. The first cycle of a reset is not checked, because the outputs
  are registered.
- Control outputs and the flits of valid outputs are never unknown out of
  reset.
- Response and data credits come in cycles 0 to 7 after reset, request
  credits no earlier than cycle ``NUM_SETS`` and the first by cycle
  ``NUM_SETS+8``. No channel returns more than 8 credits ahead of its flits.
  Cycle 0 is the cycle that starts at the first rising edge that samples
  ``rst`` low.
- The home sends on an output channel only with a credit.
- AXI: burst length, size and type, line alignment, the slice bits, one open
  transaction per ID across reads and writes, at most ``MAX_RD`` reads, no
  access to a line while its write waits for B, WLAST on beat 1 only, and
  valid and payload held until ready.
- AXI R stalls: ``RREADY`` may be low while ``RVALID`` is high only in a
  cycle in which a data flit from the mesh writes the data buffer. The
  checker ``tb_rready_check`` (``dv/tb/tb_rready_check.sv``) is bound to the
  ports of ``mkh_home`` and so runs in every top-level test but the netlist
  runs, which leave out the bound checkers. It charges each stall cycle to
  one data flit, oldest first, and a flit can pay for one stall cycle from
  the cycle after it is on ``s_dat`` until two cycles after its credit
  returns, because the interface gives no latency from the input buffer to
  the data buffer. A stall cycle with no flit to pay for it fails the test.
- An atomic's operand beat goes to its operand row, not to the data buffer,
  so it cannot pay for a stall. The checker tells operand beats apart at the
  ports (WriteData to the ``htxn`` of an atomic's DBIDResp). The first runs
  of the checker found R held for operand beats alone, since fixed in the
  data buffer, and ``top_amo_rready_operand`` makes operand beats meet R
  beats on purpose. As a check of the check, a copy of the top wrapped so
  that it stalls R one cycle in 64 (a deliberate test bug, built outside
  the repository) fails ``top_random`` at the default set with 77 stall
  cycles that no flit pays for.
- The far-atomic and random lines of ``dv/regress.list`` (84 runs with
  ``dv/regress.sh``) were run with the checker after the data buffer fix,
  and again after the later engine and tracker changes. In the second run
  it saw 899, 154 and 321 stall cycles at the default, minimum and maximum
  sets, each paid for by a data flit, and 611, 295 and 976 operand beats
  that met a valid R beat. In both runs only the three listed known
  failures of ``top_amo_replace_race`` failed.
- The other top-level lines of the list at the minimum and maximum sets
  (100 runs, about half of them before the flush changes of the RAS unit
  were taken in) passed with the checker, with 95 and 440 stall cycles. At
  the default set the top-level lines that were not known issues ran with
  it under Verilator in the coverage steps below, before the flush
  changes.
- The checker failed ``top_err_count_saturate`` at the three sets, and
  ``top_err_count_clear`` at the minimum set. In their phase of failing
  reads and writes against a 4-cycle memory, ``RREADY`` was low for one
  cycle on beat 0 of many reads with no data flit in, where the memory port
  held an R beat in error back so that a B error could take the error log.
  An R error now always takes the log first and the B waits with
  ``BREADY`` low. Both tests pass, and in ``make test`` on that RTL every
  error test of the list passed at the three sets (38 lines).
- APB: at most one wait state on every access. ``top_apb_protocol`` requires
  exactly one, and ``PSLVERR`` never high before ``PREADY``.
- Field values. A field with no meaning in a message that the home sends
  must be zero, and the monitors check this on every flit of every test:
  ``fwd_id`` and ``fwd_txn`` of SnpInv and SnpInvData, ``htxn`` and
  ``state`` of every Comp but one that grants an Upgrade, ``state`` and
  ``status`` of DBIDResp, CompDBIDResp, RetryAck and CreditGrant, ``txn`` of
  CreditGrant, and ``state`` and ``data`` of CompData with
  ``STS_DATA_ERR`` (``be`` on the *n* operand bytes for an atomic). The
  request of a response or CompData is found on the port by its target and
  ``txn``. The memory model checks that W bytes under a low strobe are
  zero, and the APB driver that a write or an access with ``PSLVERR``
  returns zero read data. Fields that other checks already cover (``qos``,
  the granted state, the AXI length, size and burst) keep their checks.
- When the checks came in they failed 39 of the 97 top-level lines at the
  default set, 21 of 37 lines chosen at the minimum set and 11 of 20 chosen
  at the maximum set, on three faults: the Comp of a WritePartial or of a
  stale WriteBack carried a tracker index in ``htxn``, line CompData with
  ``STS_DATA_ERR`` carried state E and non-zero data, and W beats of partial
  writes carried non-zero bytes under a low strobe. The trackers and the
  data buffer now drive zero there, and every line of ``dv/regress.list``
  runs with the checks.

Grant order
-----------

A mirror counts pending retries per agent and class from the RetryAcks on the
response port and checks every CreditGrant: the class chosen by the
``QOS_LOW_WEIGHT`` rule, and round robin within the class. The mirror works
in port order, which can lag the admission decision, so two tolerances apply:

- Any of the last four RetryAcks ahead of a grant may not have been counted
  when the grant was decided.
- Two grants decided in one cycle may leave in either order, so the second
  candidate in round-robin order is accepted as well.
- The count of high grants since the last low grant may be off by one
  against ``QOS_LOW_WEIGHT``, for the same reason.

The first grant of each class after reset may go to any agent with a pending
retry. The mirror uses the ``LOW_WEIGHT`` that a test last wrote over APB, and
its count of high grants carries over a write, as the hardware's does.

Set queue checker
-----------------

The checker ``mkh_set_queue_sva`` is bound to ``mkh_trk`` and, unlike the
rest of the testbench, reads the trackers' own state. It keeps a model of
the set queues built from the lookup results alone. A lookup bounced for any
cause but a victim match joins its tracker, unless the tracker waits
already, and an accepted lookup takes it out. For each waiter the model
keeps the cycle and set of its join, the number of waiters of that set that
joined before it (ahead) and after it (behind), and the lookups accepted
from its queue since its join. The counts change only on joins and
acceptances, so the checker costs one pass over the trackers per cycle.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_set_wait_model``
     - The trackers' wait bits equal the model.
   * - ``a_set_wait_busy``
     - A waiting tracker is busy.
   * - ``a_set_same_set``
     - A waiter's line lies in the set of the queue it joined.
   * - ``a_set_head_oldest``
     - A tracker heads its queue exactly when it waits with no waiter ahead.
   * - ``a_set_link_ahead``
     - A waiter with waiters ahead links to the one that joined just before
       it in its set.
   * - ``a_set_tail_youngest``
     - A waiter's successor bit is set exactly when a waiter of its set
       joined after it.
   * - ``a_set_served``
     - Ahead plus the acceptances since the join equals ahead at the join,
       which is at most NUM_TRK - 3.
   * - ``a_set_accept_head``
     - Only the head of a queue has its lookup accepted.
   * - ``a_set_claim_head``
     - A lookup accepted with a way on a set with waiters comes from the head
       of that set's queue.
   * - ``a_set_no_overtake``
     - A claim on the set of a waiter comes from an older waiter of the same
       queue.
   * - ``a_set_one_head``, ``a_set_one_tail``, ``a_set_one_join``,
       ``a_set_join_bounce``, ``a_set_join_behind_waiter``
     - The busy-way query sees one head, a join sees one tail, one tracker
       joins per cycle, only a bounced lookup joins, and a linked join
       follows a waiter.

Every property of the set queue proof (see "Manukau-HN formal proofs", Set
queues) is one of these assertions, in the same order from
``a_set_wait_model`` to ``a_set_claim_head``, with ``a_set_one_join``. The
checker uses no ``$past``, because the generate loop would see the first
tracker's history under Verilator. The checker passed ``top_busy_set_bound``,
``top_set_head_release_window``, ``top_set_queue_readonce_victim`` and
``top_victim_reservation`` at the three sets, seed 1, and the lines of
``top_random``, ``top_random_contention``, ``top_random_overflow``,
``top_reset_mid_traffic``, ``top_amo_random``, ``top_amo_victim_queued`` and
``top_evict_behind_replacing_miss`` at the default and minimum sets. In
``top_busy_set_bound`` at the default set, 317 lookups joined a queue that
already held two waiters or more (``c_set_three_waiters``), which we counted
by turning that cover point into a failing assertion on a copy. On copies of ``rtl/``
with ``bw_held`` tied to 0, ``top_busy_set_bound`` fails at the minimum set
on ``a_set_claim_head`` and ``a_set_no_overtake``. With ``set_head`` blind to
a predecessor that has just left, the same test fails only on
``a_set_head_oldest``, although its own checks pass.

Register block monitors
-----------------------

Three monitors in ``dv/tb/tb_tests_ras.svh`` give the expected log and count
values from the ports alone:

- Memory errors. Every R beat or B with SLVERR or DECERR, taken with its ID
  and the address of its AR or AW. A read counts once, with the response of
  its first failing beat.
- Refusals. Every Comp with ``STS_REQ_ERR``, with the source, txn and address
  of its request and the code that the check order of the interface
  specification gives.
- Flush. Every request but an Evict, granted or not, sent from two cycles
  after the ``START`` write until ``irq`` rises for ``FLUSH_DONE`` must get
  RetryAck (or Comp with ``STS_REQ_ERR``), and no CreditGrant may leave from
  64 cycles after ``START`` until then. Any request open during the flush
  has the flush bound ``F`` added to its completion bound, and an Evict 8
  cycles.

These checks allow for the pipeline between a port and the register block:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Tolerance
     - Cycles
     - Reason
   * - Memory error log
     - 4
     - Reads are seen at R and writes at B, so two errors this close may
       reach the log in either order.
   * - Requests before ``DONE``
     - 32
     - A request sent this shortly before ``DONE`` may wait in the request
       buffer and be admitted after it.
   * - Grants after ``START``
     - 64
     - A grant decided before ``START`` may still wait for a response credit.
   * - Idle scrub op
     - 64
     - With the slice idle, scrub must move at least one set per
       ``INTERVAL`` times 256 cycles plus this much, less one set, and at
       most one set per ``INTERVAL`` times 256 cycles, plus two sets because
       an op can follow ``ENABLE`` at once.

The overflow mode monitor, beside the snoop-set check, takes every APB
write of ``FEATURE_CTRL`` without ``PSLVERR`` and keeps ``OVERFLOW_MODE`` as
last written, with the setup cycle and the ``PREADY`` cycle of the write, for
the rule of Snoop sets above. A reset sets it back to 0. Inside the RAS
unit, the bound checker ``mkh_ras_sva`` asserts that the mode register
resets to its reset value, takes bit 1 of a ``FEATURE_CTRL`` write in the
next cycle, holds otherwise, and reads back in ``FEATURE_CTRL``. The
register tests expect the group fields of ``PARAM0`` and write
``OVERFLOW_MODE`` under traffic, which is the one field of ``FEATURE_CTRL``
they may change there.

Expected ECC syndromes are computed from the entry layout and the extended
Hamming code of the interface specification (``ENTRY_W`` and ``ECC_W`` from
the parameters), not taken from the RTL.

Bounds and watchdogs
--------------------

Every open request is compared every 1,024 cycles against the completion
bound of the specification, computed from its formulas with the testbench's
own assumptions (``Ts``, ``Ta``, ``Tm``, ``Tr``, ``Tw``, ``Tc`` and ``Ti``
follow from the mesh and memory settings of the test). Evicts are held to the
Evict bound. A global watchdog fails a test that runs past its cycle limit or
in which no request completes for 100,000 cycles while some are open.

The table gives the worst measured figure beside each stated bound, from
``top_flush_bound``, ``top_busy_set_bound``, ``top_amo_replace_order`` and
``top_completion_bound`` at seed 1, run through ``dv/regress.sh`` with
``JOBS=3`` as ``make test`` runs them. The flush rows are cycles of each step against its chain, and the
queue rows the last read or completion against its rate, each taken at the
work found and the agent and memory times seen (see the tests). The
completion row compares the longest miss with the completion bound at the
test's assumptions.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Bound
     - Default
     - Minimum
     - Maximum
   * - Flush drain, after the last answer
     - 7 of 144
     - 7 of 48
     - 7 of 272
   * - Flush home buffer
     - 634 of 944
     - 632 of 950
     - 632 of 929
   * - Flush walk
     - 6,266 of 7,638
     - 1,189 of 1,837
     - 8,526 of 12,156
   * - Flush finish
     - 3 of 8
     - 29 of 668
     - 3 of 664
   * - Whole flush, against ``F`` at the stated worst case
     - 7,404 of 1.8e9
     - 2,175 of 4.5e6
     - 9,492 of 4.1e10
   * - Set queue rate, last read after the first holder is done
     - 3,335 of 4,152
     - 1,513 of 1,628
     - 3,450 of 4,306
   * - Fill queue rate, last atomic from its send
     - 5,282 of 6,333
     - 1,777 of 2,923
     - 4,774 of 6,211
   * - Lone request, last CompData beat, closest case
     - 82 of 85
     - 60 of 62
     - 273 of 276
   * - Miss behind a held set, against the completion bound
     - 2,854 of 1.5e11
     - 1,795 of 9.6e7
     - 2,882 of 8.5e12

The design's own latencies in these bounds (the flush's 10, 8, 16, 8 and 12
cycles, the set queue's 4, 8, 10, 10, 4 and 12, the fill queue's 4 and 24, and
the lone request's 8, 8, 8 and 12) were set from the stage counts of the
pipelines involved and checked against the measured figures at the three
sets, and where the two differed the measured latency plus a margin of two
to five cycles was taken. They were not derived stage by stage from the RTL,
so a retimed design that adds a stage to one of these paths can fail the
tests without breaking a requirement, and the constant must then be
reviewed with the change.

We checked that these bounds can be broken with faults applied to copies of
``rtl/`` in the build folder, never to the product. Each ran once, at seed
1, against the test named.

.. list-table::
   :header-rows: 1
   :widths: 40 18 42

   * - Fault
     - Test, set
     - Result
   * - The flush walk rewinds to set 0 instead of the set that asked again
       (``walk_set_reg <= rres_set`` made ``{SET_W{1'b0}}`` in
       ``mkh_ras_seq.v``)
     - ``top_flush_bound``, minimum
     - Fails: walk 1,935 cycles against 1,746, and the finish after it
   * - Same
     - ``top_flush_bound``, default
     - Fails: walk 80,042 cycles against 7,473
   * - The far-atomic engine's replacement hold is 31 cycles instead of 7
       (``HOLD_W`` 3 made 5 in ``mkh_amo.v``)
     - ``top_flush_bound``, minimum
     - Fails: home buffer 1,184 cycles against 939
   * - The same hold is 15 cycles (``HOLD_W`` 4)
     - ``top_flush_bound``, minimum
     - Passes: home buffer 683 cycles against 918
   * - The set queue's order removed (``bw_held`` tied to 0 in
       ``mkh_trk.v``)
     - ``top_busy_set_bound``, minimum
     - Fails: a miss took a way ahead of an older waiting miss
   * - Lookups and replays offered to the directory in one cycle of eight
       (``req_lo`` of ``u_top`` gated by a free-running counter in
       ``mkh_trk.v``)
     - ``top_busy_set_bound``, default and minimum
     - Fails: 3 and 2 misses read memory later than the queue's rate
   * - Way releases announced in one cycle of eight (``m_ready`` of
       ``u_rel`` gated the same way)
     - ``top_busy_set_bound``, minimum
     - Passes, with the same timing: replays here do not wait for the
       announcement
   * - The fill order removed (``fill_allowed`` without the ``oldest``
       term in ``mkh_amo_job.v``)
     - ``top_amo_replace_order``, default and minimum
     - Fails: atomics complete out of fill order, ``a_fill_order`` and the
       group stamp assertions fire, and at the default set two atomics miss
       the rate (5,350 cycles against 4,315 and 3,385 against 2,647)
   * - A replacement refused for want of a victim tracker takes no place in
       the trackers' queue (``eop_push`` tied to 0 in ``mkh_trk.v``)
     - ``top_amo_replace_order``, default and minimum
     - Fails: the atomics wait for the end of the stream (63,562 cycles)
   * - Replacement hold of 63 cycles (``HOLD_W`` 6 in ``mkh_amo.v``)
     - ``top_amo_replace_order``, default
     - Passes: 5,380 cycles against 6,356
   * - The memory port loads AR in one cycle of eight (``rd_room`` gated
       by a free-running counter in ``mkh_mem_port.v``)
     - ``top_completion_bound``, default and minimum
     - Fails: four lone requests each, up to 63 cycles against 59
   * - Lookups and replays offered in one cycle of eight, as above
     - ``top_completion_bound``, default
     - Passes: a lone request takes no replay

The flush, set queue and fill queue bounds are thus within 1.2 to 2 times
the measurements, and the lone request bound within a few cycles, so a
slowdown smaller than that margin can pass, as the 15-cycle hold and the
63-cycle hold show. Neither the whole-flush check against ``F`` at the
stated worst case nor the completion bound would have caught any of the
faults. The completion bound under load and the waits ``Q`` and ``A`` are
still built from the whole-transaction term ``X``, which charges every
tracker a serial memory access, and no fault has been run against them.

Tests
=====

Every test ends with ``TEST <name> PASSED`` or ``TEST <name> FAILED (<n>
errors)``, and a failed test ends with ``$fatal``. A test is selected with
``+test=NAME``. ``+max_errors=N`` (50 by default) stops a test earlier or
later, ``+watch=LINE`` prints the life of one line address in hex, and
``+show_admission`` prints every RetryAck and CreditGrant.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_smoke``
     - One request of each kind on one line, APB, then light random traffic
   * - ``top_flows``
     - Each request kind against each entry state (none, pointer S, counted
       S, owner E, owner M). The model predicts the snoop type and count, the
       reply and the final state.
   * - ``top_fwd_not_forwarded``
     - ReadShared, ReadUnique and ReadOnce whose owner evicts while the
       forward snoop is on its way, with the owner declining (memory
       fallback) and forwarding
   * - ``top_evict_order``
     - An owner's Evict sent 1 to 4 cycles after a ReadShared of its line.
       The ReadShared left the input buffer first, so it must be forwarded.
   * - ``top_evict_cross_snoop``
     - Evict crossing a forward snoop and a SnpInv, with the snoop first and
       with the Comp first, then a follow-up request that checks the entry
   * - ``top_evicting_fixup``
     - WriteBack crossing SnpFwdShared, then a ReadUnique that must snoop only
       the new sharer
   * - ``top_fixup_single_pointer``
     - The fix-up of ``top_evicting_fixup`` in six variants, three times each.
       A later ReadUnique must invalidate the new sharer exactly once. If the
       new sharer evicts first, the ReadUnique must get E from memory with no
       snoop. A second sharer whose ReadShared reaches the home before the old
       owner's answer must be invalidated exactly once as well, also when one
       of the two sharers evicts first. Every snoop must be SnpInv. With one
       pointer the entry is counted, so the invalidation is a broadcast.
   * - ``top_writeback_cross_snoop``
     - WriteBack crossing SnpFwdShared, SnpFwdUnique, SnpFwdOnce and
       SnpInvData, with the reply each must get
   * - ``top_upgrade_lost_copy``
     - Upgrade invalidated by ReadUnique, Upgrade and WritePartial before it
       is served
   * - ``top_partial_write_owner``
     - WritePartial against a clean owner, a dirty owner and an owner whose
       Evict crosses, each with the write data first and the owner's answer
       first, full and partial masks
   * - ``top_mem_same_line``
     - Dirty forward write, ReadOnce, WritePartial and ReadShared on one line
       back to back, with long B delays
   * - ``top_mem_line_order``
     - ``NUM_WAYS+4`` lines of one set made dirty, written back, written
       partially, read again and replaced by misses in bursts on four lines,
       then 40,000 cycles of random traffic on them. Read latency is random
       from 1 to 160 cycles and B comes 60 to 500 cycles after the last W
       beat. The test counts reads (ReadShared, ReadUnique, Upgrade,
       ReadOnce) that enter the home while a write of their line waits for B,
       and writes (WriteBack, WritePartial) that enter while a read or write of
       their line is open. It needs at least 40 of each and at least 10 dirty
       answers to victim snoops.
   * - ``top_partial_dbid_order``
     - Partial writes whose DBIDResps leave out of request order. ReadOnce
       misses whose memory reads are held fill every request tracker, and the
       response credits are held once Evicts have spent those the home has.
       Each request then takes the one tracker that a released read frees.
       Filler writes of other lines take the four places of the response path
       that keep arrival order, and the writes of the case follow on trackers
       below and above the fillers' in an index order that no round-robin
       rotation gives back, each followed by a ReadShared or ReadOnce of its
       line. Cases: one I/O agent writing four lines with WritePartial and
       WriteStash, four I/O agents writing one line (all WritePartial, then
       all WriteStash), and two lines with two writers each, one agent
       writing both. The masks of one line overlap pairwise in some bytes and
       not in others, and every WriteStash is declined. A case fails unless
       some DBIDResp left behind that of a later write, of its own line where
       the line has several writers. Every read must return the writes ahead
       of it in request order, the Comps of a line must leave in that order,
       and memory must end with all of them. The one-line cases need four
       I/O agents and the two-line case three, so at the minimum set only the
       first case runs.
   * - ``top_retry_qos``
     - Three times ``NUM_TRK`` requests in both classes against a 300-cycle
       memory, checked by the grant mirror
   * - ``top_addr_outside``
     - Every request kind outside the slice gets Comp ``STS_REQ_ERR`` with no
       memory or snoop traffic
   * - ``top_bad_opcode``
     - I/O opcodes from caching agents, caching opcodes from I/O agents, and
       opcodes 10 to 15 from both
   * - ``top_atomic_error``
     - AtomicAlu with amo_op 9 to 15 or amo_size 128 bits or code 3,
       AtomicCas with code 3, and misaligned addresses of every size, from
       both kinds of agent, refused with ``STS_REQ_ERR`` and no memory or
       snoop traffic. The well-formed atomic of each size and kind is
       performed.
   * - ``top_axi_read_errors``
     - SLVERR and DECERR on ReadShared, ReadUnique and ReadOnce, a repeat,
       then a request once the error is gone that checks the removal pass
   * - ``top_axi_write_errors``
     - SLVERR and DECERR on WriteBack, dirty forward data and WritePartial
   * - ``top_evict_behind_replacing_miss``
     - A replacing miss in a full set followed, 0 to 9 cycles later, by
       Evicts of every line of the set
   * - ``top_ru_then_rs_new_line``
     - ReadUnique then ReadShared of a new line 0 to 11 cycles apart. The
       ReadShared must be forwarded.
   * - ``top_broadcast_starvation``
     - Counted entries victimized under heavy pointer invalidation traffic.
       Each broadcast must send its snoops within ``2 J Nb Tc + 1``.
   * - ``top_axi_b_delay_errors``
     - B delays of 100 to 800 cycles with write errors on eight lines under
       random traffic
   * - ``top_evict_comp_backpressure``
     - Four times ``ECOMP_DEPTH`` Evicts while response credits are held
   * - ``top_upgrade_read_error``
     - An Upgrade that lost its copy to a WritePartial meets a read error,
       then a ReadUnique checks the removal pass
   * - ``top_victim_reservation``
     - A stream of misses into one full set, every miss within the
       completion bound
   * - ``top_write_beat_gap``
     - Two WriteBacks and up to two WritePartials (full and partial masks,
       some against a dirty owner) in flight at once, each with beat 1 held
       60 to 200 cycles behind beat 0, eight rounds. Meanwhile other agents
       send WriteData and SnpRespData (forwarding and SnpInvData answers).
       Every gap must last at least 50 cycles at the port and hold at least
       two data flits of other agents, and both beats of both opcodes must be
       seen inside gaps. Each line is then read by another agent and its
       memory compared with the model.
   * - ``top_fifth_sharer_broadcast``
     - ``NUM_PTRS+1`` sharers put a line in counted mode, then a ReadUnique
       from outside (or an Upgrade from a sharer) broadcasts SnpInv whose
       answers are held up to 300 cycles. ReadShareds follow from the first
       snoop on, halfway through the snoops, and after the last one while
       answers are missing, the last from a sharer already invalidated. The
       requester stores once it has the line. Every caching agent but the
       requester must get exactly one SnpInv, the first reader must be
       forwarded by the requester and every reader must get the stored data
       without further snoops. A final ReadUnique must snoop exactly the
       holders when they fit in the pointers, else every other caching agent.
       Four cases: ``NUM_PTRS-1`` (at least 2) and ``NUM_PTRS+1`` readers,
       each after a ReadUnique and after an Upgrade.
   * - ``top_busy_set_bound``
     - Every way of one set is held by a ReadShared whose forward is answered
       up to 800 cycles late, then 20 ``NUM_WAYS`` misses to new lines of the
       set follow, one every two cycles. The misses must read memory in the
       order of their accepted request flits, the *n*-th within
       (*n* + 1) ``R`` + ``P`` of its flit, and every miss must complete
       within the completion bound, which includes the wait ``Q`` in a set's
       queue. The reads must also keep the set queue's rate of "Manukau-HN
       interface" (section Bounds), computed from each holder's release,
       each miss's request arrival and, for each miss and each victim, the
       AR wait, read, CompAck and snoop answer times seen for its own line. Each miss is paired with the
       victim whose first snoop has the same rank, and the counts must
       match.
   * - ``top_completion_bound``
     - Six rounds of five requests, each alone on a quiet fabric with the
       memory's default latency: a ReadShared miss, a ReadOnce miss, a
       ReadUnique miss, a ReadUnique on a pointer list of 2 to
       ``NUM_PTRS`` sharers (not run at the minimum set, whose one pointer
       cannot hold two sharers) and a ReadUnique on a counted entry. In
       every other round the sharers answer 60 cycles late, so the snoops
       take longer than the read. The last CompData beat must leave within
       the lone-request bound of "Manukau-HN interface" (section Bounds),
       with the AR wait, read and snoop answer times seen for the line and
       the cycles without a snoop credit.

Far-atomic tests
----------------

Every old value in these tests is checked against the model as described in
Far atomics above, and every line ends with the memory comparison.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_amo_ops``
     - Every AtomicAlu operation at 32 and 64 bits on random lanes of both
       beats. The old value is first set by SWAP, and MIN, MAX, MINU and MAXU
       run on every pair of 0, 1, the largest positive, the most negative and
       all ones. ADD wraps at both sizes. AtomicCas at 32, 64 and 128 bits
       succeeds and fails in turn, the failing compare differing in one random
       bit.
   * - ``top_amo_miss_flows``
     - Each row of the atomic fill table (no entry, pointer S, counted S,
       clean owner, dirty owner, home owned) from a caching agent and from an
       I/O agent. The model predicts the snoop type and count. A ReadShared
       then must recall the line with CompData E and no snoop. With one
       pointer the pointer S row cannot be built and is skipped.
   * - ``top_amo_own_copy``
     - A caching agent that holds the line in S (pointer and counted entry),
       E or M gives it up and then sends an atomic. A ReadUnique then must
       recall the line with CompData M.
   * - ``top_amo_recall``
     - A queue of atomics from different agents with a ReadShared,
       ReadUnique, ReadOnce or WritePartial in the middle, sent in one burst
       or one or two cycles apart. ReadShared gets E and ReadUnique M from
       the home without a snoop, and the atomics behind them take the line
       back with one SnpInvData. ReadOnce sends no snoop.
   * - ``top_amo_replace``
     - Three passes of atomics over 40 lines, some with a second atomic
       queued, so the 32-line home buffer keeps replacing. At least 24
       memory writes are needed. Then every way of one set is made home owned
       and misses in that set victimize them.
   * - ``top_amo_replace_order``
     - Every home buffer line is resident, and misses to eight full sets,
       whose owners answer 300 cycles late, keep both victim trackers busy
       with misses waiting. Six atomics (three at 16 trackers) on new lines
       then need replacements, with random memory read latency. Atomic *i*
       must complete within (*i* + 1) times (8 + 2) (300 + 300) + 3,000
       cycles, far ahead of the stream's end, and the atomics must complete
       in the order of their fills' last read beats. In that order, each
       atomic must also complete within the fill queue's rate of
       "Manukau-HN interface" (section Bounds), with ``Ns`` = 8 and ``Vs``
       the longest victim life computed from the snoop answers, ready waits
       and B delays seen for each victim's own line.
   * - ``top_amo_errors``
     - Fill read errors with no entry, a pointer S entry and a clean owner.
       The atomic must end with ``STS_DATA_ERR`` and no change, and a
       ReadUnique then must find no entry. Write errors on a recall write and
       on a home-buffer replacement.
   * - ``top_amo_reset``
     - Three resets in random traffic with many atomics, each followed by an
       atomic sent with the first request credit
   * - ``top_amo_victim_broadcast``
     - A counted line is allocated first in a fresh set and every other way
       after it, so the replacement bits name it as the next victim. A miss
       in the set and an atomic on the counted line are then sent 0 to 3
       cycles apart in either order, 16 rounds. Exactly one broadcast of
       ``NUM_CA`` SnpInv must reach the line, from a victim tracker or from
       the atomic's tracker, and at least one round must have the victim
       ahead of the atomic.
   * - ``top_amo_dirty_owner``
     - Atomics of every kind and size to a line another agent holds in M,
       alone and with the owner's WriteBack sent 0 to 3 cycles later. One
       SnpInvData must be sent, the fill must not read memory, and a crossing
       WriteBack gets Comp.
   * - ``top_amo_same_word``
     - 16 atomics of mixed operations and sizes on one 16-byte block at
       once, on one word or on neighbouring words, 20 rounds. In the last 10
       rounds CompData reaches the agents up to 40 cycles late, so results
       arrive out of order.
   * - ``top_amo_chained``
     - A's atomic fills a new line from a 200-cycle memory, B's atomic
       follows, and A sends a second atomic as soon as its first result is
       back. B must return A's first value and A's second atomic B's, 4
       rounds.
   * - ``top_amo_victim_queued``
     - An atomic on a home-owned line waits 300 to 500 cycles for its
       operand while misses fill the line's set, then a second wave of misses
       replaces the line with an atomic sent among it. A ReadOnce then reads
       the line.
   * - ``top_amo_replace_held``
     - A WritePartial holds a home-owned line with its data 800 cycles late
       while atomics to 33 new lines turn the home buffer over. A ReadOnce
       then must show the merged bytes.
   * - ``top_amo_replace_race``
     - The least recently used home-buffer line has every other way of its
       set held by a late snoop answer. An atomic to a new line forces its
       replacement while a miss in its set is sent 0 to 2 cycles later. The
       line must be written to memory exactly once, 3 rounds.
   * - ``top_amo_replace_once``
     - What the interface promises in the race of ``top_amo_replace_race``.
       A sacrificial line is filled first, then the line, then new lines one
       at a time until the sacrificial line is written back, so the line is
       next to be replaced whether or not a spare line is kept free. Every
       other way of its set is held by a late snoop answer, an atomic to a
       new line forces the replacement, and a miss in the set follows the
       new line's fill read by 36 to 66 cycles, 16 rounds. The line may be
       written to memory at most once in the race, and exactly once up to
       the end of a ReadShared that then reads it (E from the home, no
       snoop). The atomic and the miss must complete with ``STS_OK``.
   * - ``top_amo_replace_leaving``
     - As ``top_amo_replace_once``, but the line that the miss takes is the
       second least recently used, and the miss follows the new line's fill
       read by 28 to 44 cycles, one cycle apart, 17 rounds. The taken line
       must be written to memory exactly once, the oldest line at most once,
       and the atomic and the miss must complete with ``STS_OK``. The
       rounds around the start of the replacement are checked by
       ``a_replace_not_leaving`` and ``a_replace_waits_leaving`` of the
       atomic checker, because a replacement that starts in the cycle after
       the victim differs at the ports from one started before it only by
       that cycle.
   * - ``top_amo_recall_queued``
     - Two atomics queued on a home-owned line, the second with its operand
       200 to 350 cycles late, then a ReadShared. The ReadShared must end
       after both atomics with CompData E from the home, 4 rounds.
   * - ``top_amo_recall_chain``
     - Review row TR-2. The home buffer is full and the line was filled
       last. An atomic waits on the resident line, a ReadShared or
       ReadUnique recalls it, and two or three atomics follow, so all but
       the first of them are queued behind an atomic while the line is
       still resident. After the recall's CompData, atomics to two new lines
       fill the home buffer again while the atomics behind the recall wait
       400 cycles for the requester's SnpInvData answer. Operands are all on
       time, the first one late, those behind the recall late, or all late.
       Four more rounds have no atomic ahead of the recall, the directed
       case of the protocol model, with the operands behind early or late,
       12 rounds in all. The atomics behind the recall must have left
       before the first result (before the recall's CompData when none is
       ahead), the new lines must be filled before the last of them
       completes, the recall must get E or M from the home with no snoop,
       exactly one SnpInvData must take the line back, and ReadOnce of the
       line and of both new lines must match the model.
   * - ``top_amo_rready_operand``
     - Atomics on four resident lines and read misses to new lines, one of
       each offered every two cycles for 4,000 cycles with memory always
       ready. At least 50 operand beats must meet a valid R beat, and no
       stall cycle of R may have only an operand beat to pay for it.
   * - ``top_amo_issue_tie``
     - An atomic is picked on tracker 0. Then a queued atomic on its line
       takes tracker 0 again and an atomic on a new line fills on tracker 1,
       with the queued atomic's operand 0 to 159 cycles late, one round per
       delay. One round has both ready for issue in the same cycle, where the
       round-robin assertion of the atomic checker requires tracker 1 to go
       first. Both result orders must occur in the sweep.
   * - ``top_amo_copy_behind_queue``
     - A line gets a queue of 12 atomics (7 at the minimum set) whose
       operands come late, then a ReadShared, ReadUnique or ReadOnce of a
       third agent, then atomics to four new lines. In rounds 0 to 3 the
       line is resident and the operands arrive 40 cycles after DBIDResp and
       25 cycles apart, in rounds 4 to 7 the line is still dirty at its owner
       when the queue is sent, and in rounds 8 to 11 it is resident and every
       operand is 300 cycles late. In rounds 12 to 15 ``NUM_WAYS`` + 2
       ReadUnique misses in the line's set take the place of the recall, the
       queue is shortened to fit the trackers, and the line must be written
       to memory by a victim. Each new line's result must be on the port
       after its fill read and before the queued line's last result, and the
       recall must end after the queue with E, M or I from the home.
       The interface states no order between a fill and a copy for another
       line. The check is what a job unit that serves several lines at once
       must show, and a unit whose copy held the fills behind the queue would
       fail it. In a copy of the test with the new lines' operands held 400
       cycles, the check failed as expected.
   * - ``top_amo_apb_gates``
     - A short run for the netlist that checks only at the ports. APB reads
       of ``ID``, ``PARAM0``, ``PARAM1``, ``STATUS``, ``SCRUB_STATUS`` and the
       empty logs and counts. An ADD that fills from memory, a SWAP hit from
       an I/O agent, a 128-bit CAS that succeeds and one that fails, a MAXU
       that fills from a dirty owner's data and a MIN behind two sharers,
       each with the snoops the model predicts. A fill with SLVERR must end
       in ``STS_DATA_ERR`` and a misaligned atomic in ``STS_REQ_ERR``, and the
       memory and request logs, their counts and ``IRQ_STATUS`` must show
       them and clear. Scrub with ``INTERVAL`` 0 must move ``SCRUB_STATUS``
       within 200 idle cycles and log no ECC event, a ReadShared recalls the
       resident line, and ``QOS`` is written and read back. It runs at the
       three sets and at the layout set, in about 1,500 cycles there.
   * - ``top_amo_replace_pass``
     - Review row AR-1. The home buffer is full and its least recently used
       line has no atomic queued. Its entry is then held by a WritePartial
       with its data 3,000 cycles late (2 rounds), by a ReadShared that
       recalls it, or by misses in its set that victimize it, while atomics
       on new lines (six, three at 16 trackers) wait for lines. The recall
       and the misses follow the atomics by 28 to 50 cycles, 12 rounds
       each, so that some rounds have the line refused. Every waiting atomic
       must complete with ``STS_OK`` within the completion bound, and behind
       the WritePartial before it completes. While the entry is held the
       line may be named for replacement at most once more than the
       replacements that the directory takes. Each of the three holds must
       have the line refused in at least one round.
   * - ``top_amo_error_pair``
     - Review row AR-2. A resident line has an atomic whose operand is 300
       cycles late and up to 12 atomics queued behind it, which then issue
       one per cycle. Two atomics on new lines whose fill reads end in
       SLVERR and DECERR get their operands at offsets of -4 to the queue
       length and 0 to 3 cycles apart, one round each. Both must end with
       ``STS_DATA_ERR``, and at least 3 rounds must have both error atomics
       ready within three cycles while a result leaves in every cycle from
       two cycles before to three after. The issue checker asserts that a
       waiting error reply is never replaced.
   * - ``top_amo_fill_error_snoops``
     - The mesh holds one snoop credit and returns it 6 or 12 cycles after
       each snoop, so the invalidations of an atomic's lookup leave one at a
       time. The atomic's fill read ends in SLVERR or DECERR after 2 or 40
       cycles, and a ReadShared from a caching agent that holds nothing
       follows it by 1 to 4 cycles and waits in the line's chain. Three
       phases of four rounds run on new lines: a counted entry of
       ``NUM_PTRS`` + 2 sharers with the atomic from an I/O agent, the same
       with the atomic from a caching agent, and an AtomicCas on a pointer
       list of 2 to ``NUM_PTRS`` sharers whose snoops reach them 40 cycles
       late. The highest caching agent with no other part in the round is
       always a sharer. At one pointer the third phase has a single reader,
       which owns the line in E. The lookup must snoop every caching agent
       of a counted entry, or exactly the listed sharers, once each. The
       ReadShared's AR and CompData must follow the last answer to those
       snoops, every sharer must be snooped before that CompData, and the
       ReadShared must get E from the home with no snoop. The atomic must end
       with ``STS_DATA_ERR`` and zero data, each request must read the line
       once, and memory must keep the old line. Every phase but the
       single-reader one must have a round whose failing R beat came before
       the last snoop answer.
   * - ``top_amo_error_reply_slot``
     - An atomic whose fill read ends in SLVERR or DECERR beside an atomic
       that fills another line, with ARREADY always high and every operand
       sent as soon as its DBIDResp arrives. In the first phase one tracker
       serves only the failing atomics from reset on, so it never binds a
       home buffer line, and the failing atomic follows the fill by 1 to 12
       cycles. In the second phase an atomic fills a line L1, two more run on
       it and a ReadUnique recalls it. An atomic on a new line L3 then fills,
       and one on a new line L2, whose read fails, follows it by 0 to 16
       cycles, with read latencies of 2 and 2, 9 and 9, 12 and 4, and 4 and 10
       cycles for L3 and L2 (68 rounds). Only one line is resident at a time,
       so all fills take the same home buffer line. The DBIDResp ``htxn``
       values must show the failing atomic on a tracker that has served no
       other request (first phase) or that ran an atomic on L1 (second phase)
       in at least three quarters of the rounds, and those rounds must put
       the error reply at every distance from 12 to 3 cycles ahead of the
       fill's result. At 7 cycles it stands in the issue stage in the cycle of
       the fill's first home buffer write. The failing atomic must get one
       CompData beat with ``STS_DATA_ERR``, state I, ``be`` on its operand
       bytes and zero data, and must read its line once and write nothing.
       Every other atomic must return the old value of the model, and later
       hits and the fills of the failed lines must complete, with
       ``a_write_idle`` and the far-atomic engine's other checkers on.
   * - ``top_amo_fill_order``
     - The home buffer is full, and four atomics on new lines have their
       fill data arrive one or two cycles apart, ordered by their trackers
       (highest first, lowest first or shuffled), with the fills placed
       below, among or above the other trackers in use. In half the rounds
       a ReadUnique first frees one line, which the first ready fill takes.
       Eight rounds take one fill's data from a dirty owner's SnpRespData
       one or two places among the memory reads, and eight holdup rounds
       release a WritePartial's data in cycles 1 to 8 of the R beat script,
       so that its WriteData reaches the home beside the R beats. In eight
       shared rounds one fill's line is first read shared by two caching
       agents, and their SnpResp is held and released at eight successive
       cycles around the last R beats of the other fills. The sweep starts
       at cycle 3 of the R beat script with two answers, and earlier by one
       cycle for each further answer (every caching agent answers at the
       minimum set, where the entry is counted). Where the
       trackers allow it (not at the minimum set), every other resident line
       has an atomic bound to it with its operand held. The test releases
       one of them for the first line, and another only when no fill result
       and no memory write has shown for 200 cycles, because the line of a
       finished fill is replaced for the next fill by itself.

       Each fill's ready cycle is computed from the port events as the
       interface defines it. R beats count in order, each in the first cycle
       from its handshake on that is later than the previous beat's and has
       no data flit other than an atomic's WriteData at the home (atomic
       WriteData is told apart by the DBIDResp that the tracker last sent).
       The ready cycle is the later of the last snoop answer of the fill's
       tracker and the counted last R beat of its line's read. The results
       must leave in ready order, same-cycle fills by ``htxn``. Every round
       also checks the order's precondition and fails if it is not met.
       Taking the AW of each victim write of a home buffer line as the
       earliest point at which that line can free, the line that the *k*-th
       fill takes must free after the result of the (*k* - 1)-th. At least
       one round must have a later ready fill on a lower tracker within two
       cycles, at least one R beat of a holdup round must be counted later
       than its handshake, and at least one pair of fills must be ready in
       one cycle. The test prints these counts. A data flit in a cycle keeps
       an R beat from counting there, so only a SnpResp without data can
       make two fills ready in one cycle.
   * - ``top_amo_copy_pass``
     - Review row JU-1. A resident line has a queue of atomics (8, and 6 at
       the minimum set) whose operands are released together, so they issue
       one per cycle. In 8 rounds a ReadShared, ReadUnique, ReadOnce or
       WritePartial waits behind the queue. In 48 rounds the line's set is
       filled after the queue's lookup, so the replacement bits name the
       line, and a ReadShared miss in the set victimizes it 0 to 15 cycles
       after the operands' release. Four atomics on new lines have their
       fill reads held and sent from 8 cycles before to 3 cycles after the
       recall or the miss. Each fill's result must follow its read. The
       recall must end after the queue and send no snoop, a ReadShared,
       ReadUnique or ReadOnce with E, M or I from the home and a
       WritePartial with Comp, after which a ReadOnce reads the merged line
       back. At least one miss must write the line to memory. Outside
       netlist runs the job unit's checker flag ``copy_pass_seen`` (a fill
       of another line completed while a copy or merge waited in its entry)
       must be set at the end. The test names the flag through the macro
       ``AMO_COPY_PASS_SEEN`` and does not compile against a checker
       without it. The flag is set when a fill of another line
       completes, its data moved into the home buffer, while a copy,
       copy-and-release or merge sits in a valid job table entry whose beats
       have not been requested. A
       probe of the job checker's inputs, built outside the repository, saw
       no copy or merge wait for a line with atomics still in flight. A
       victim's copy and release reached the job table 2 cycles after its
       line's last busy cycle at the earliest, and a recall's copy 9 cycles
       after, so the table's wait for a busy line is a guard that these
       tests do not reach.
   * - ``top_amo_random``
     - 24 lines in 6 sets, every request kind with 30 % atomics, 10,000
       cycles, then 10,000 more under the backpressure of
       ``top_random_backpressure`` (mesh credits stay at their reset depth)

Corner tests
------------

These tests reach states that the first coverage run left unvisited.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_evict_comp_first_forward``
     - ReadUnique and ReadOnce whose owner evicts, with the forward snoop
       held until the Evict's Comp has arrived. Agents forward whenever they
       may, so the owner must answer I without data, and the requester must
       get CompData from the home (E for ReadUnique, I for ReadOnce). A
       ReadShared then checks the entry against the model.
   * - ``top_counted_evict_to_zero``
     - Four lines taken to counted mode by ``NUM_PTRS+1`` or ``NUM_PTRS+2``
       sharers, then evicted one sharer at a time in random order. The model's
       holder count is checked after each Comp, and a final ReadShared must
       find the entry freed (E from memory, no snoop).
   * - ``top_writeback_retried``
     - Two rounds of four dirty owners whose WriteBacks are sent behind
       ``3*NUM_TRK`` reads against a 300-cycle memory. At least one WriteBack
       must be retried, every WriteBack must get CompDBIDResp, and each line
       is then read back from memory by another agent.
   * - ``top_writeback_snoop_inv``
     - A dirty owner's WriteBack is kept in the mesh. A ReadShared is
       forwarded from the write-back buffer (the fix-up removes the owner),
       ``NUM_PTRS+1`` more readers make the entry counted, and a ReadUnique
       broadcasts SnpInv, which reaches the owner while its WriteBack is
       outstanding. The WriteBack is let go one cycle after the ReadUnique,
       once the owner has answered, or after the ReadUnique completes, 6
       rounds. The owner must get exactly one snoop after the forward, the
       WriteBack must get Comp, the line must be written to memory once (the
       forward's SnpRespData) and not from the write-back buffer, the
       ReadUnique must get E from memory after SnpInv to every other caching
       agent, every earlier holder must end in I, and a later reader must be
       forwarded the new owner's store.
   * - ``top_set_head_release_window``
     - Release while the set queue head is in flight. ReadUniques from
       ``NUM_WAYS`` agents take every way of a fresh set and keep their
       CompAcks in the mesh. A ReadShared miss on a new line of the set
       follows, and the CompAcks are let go *d* cycles after its request
       flit, one round for each *d* from 0 to 30 + ``NUM_WAYS``. They leave
       one per cycle on the response channel. The ReadShared must read
       memory only after the first CompAck, get CompData E from the home and
       complete within ``R`` + ``X`` of the release, and a later ReadShared
       miss in the set must complete with the model's outcome. A round that
       never completes stops the test. The releases span ``NUM_WAYS``
       cycles, 4 at the minimum set and 16 at the others. At 16 ways no
       round frees every way inside the replay's pass, so a release always
       follows the replay's result there, and only the minimum set can show
       a head that misses the releases made during its replay.
   * - ``top_set_queue_readonce_victim``
     - ReadOnce in a set queue whose entry a victim takes. ReadUniques hold
       every way of a fresh set with their CompAcks kept, the first on L3.
       ReadShared misses on L1 and, 20 cycles later, on L0 follow, then a
       ReadOnce of L3. L3's CompAck is let go 0 to 15 cycles after the
       ReadOnce's request flit (16 rounds), so L1 can only replace L3. Once
       L1 completes, a ReadOnce of L1 is sent, and the other CompAcks are
       let go 300 cycles later. No held line may be snooped before then.
       L1 must read memory after L3's CompAck is let go, and L0 after L1
       has completed, because L1 holds the only way that frees. L0 may
       complete while the other ways are held, by replacing L1, and the
       ReadOnce of L1 then misses. The first read of each line counts. Both
       ReadOnces must get CompData I with the model's data, and a later
       miss in the set and a ReadShared of L3 must give the model's
       outcome.

Random tests
------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Mix
   * - ``top_random``
     - 64 lines in 16 sets, every request kind, 20,000 cycles
   * - ``top_random_contention``
     - ``NUM_WAYS+3`` lines in 2 sets, so replacement and chains are constant
   * - ``top_random_overflow``
     - 6 lines shared by many agents, so entries overflow to counted mode
       and return to pointer mode
   * - ``top_random_errors``
     - Read and write errors of both kinds on four of 40 lines
   * - ``top_random_backpressure``
     - Long mesh delays, credit holds, two mesh credits per channel, slow
       answers and write data, random memory latency and ready, R gaps and B
       delays up to 300 cycles
   * - ``top_agent_capacity``
     - 32 lines in 8 sets, eight caching agents with room for three lines
       each, one I/O request in four a WriteStash, 20,000 cycles. The run
       fails if an agent ever holds more than three lines, or if it saw no
       Evict, no WriteBack or no stash decline for want of room
   * - ``top_random_coarse``
     - The traffic of ``top_random`` with ``OVERFLOW_MODE`` set to 1 first
   * - ``top_random_overflow_coarse``
     - The traffic of ``top_random_overflow`` with ``OVERFLOW_MODE`` set to
       1 first. The run fails if no entry overflowed to coarse S.
   * - ``top_random_mode_toggle``
     - The traffic of ``top_random_overflow`` for 30,000 cycles, with a
       write of ``OVERFLOW_MODE`` every 20 to 1,200 cycles that flips the bit
       three times in four and writes it again otherwise, so that some
       writes fall while overflowing adds wait in their chains. The run
       fails unless entries overflowed to both kinds.

Atomics take part in every random test above. One atomic in eight is
malformed and must be refused.

Reset tests
-----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_reset_only``
     - Credit timing after reset, no traffic without requests, APB, and a
       second reset
   * - ``top_reset_mid_traffic``
     - Three resets in random traffic. The whole testbench is reset with the
       slice, and the model takes the memory contents as its new values.
   * - ``top_reset_first_cycle``
     - An APB access whose setup phase is cycle 0, and a request sent with
       the first request credit
   * - ``top_random_init``
     - Random traffic after a start from a random two-state initial value of
       every register of the slice

RAS and configuration tests
---------------------------

These tests drive the register block over APB and check every log, count and
interrupt bit against the monitors above. Up to ``top_irq``, error injection
is always armed while the slice is quiet, and the corrupted code word is
written by an Evict of one of two sharers, so the entry has one write and the
next op on its set finds it. The later ECC tests are described below the
table.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_regs``
     - Every register of the map from the header's names. Reset values, and
       for each access type: ones, zero and each single bit written to RW
       registers, writes to RO registers, ones to W1C and WC registers, a
       write without ``START`` to ``FLUSH_CTRL``. Then a flush of an empty
       directory with ``DONE``, ``FLUSH_DONE`` and their clears, and
       ``ENABLE`` moving ``SCRUB_STATUS``. Reserved bits must read zero
       throughout.
   * - ``top_apb``
     - 200 accesses at random addresses idle and 200 under traffic, checked
       against a shadow of the register block. Unmapped offsets must give
       ``PSLVERR`` and read data zero. Writes under traffic start no action.
   * - ``top_apb_protocol``
     - A read and a write at every unmapped word offset, with random address
       bits [1:0], then every register unchanged. Address bits [1:0] ignored
       on mapped registers. An access held through reset never gets
       ``PREADY`` and is lost. A write and a read with the setup phase in
       cycle 0, ``INIT_DONE`` low during the sweep and high after it.
       Exactly one wait state on every access.
   * - ``top_axi_err_log``
     - SLVERR and DECERR on ReadShared, ReadUnique and ReadOnce with beat 0,
       beat 1 or both failing, and with the two beats failing with different
       codes. SLVERR and DECERR on WriteBack, dirty forward data and
       WritePartial. Log, address and counts after each, ``AXI_RD_ERR`` or
       ``AXI_WR_ERR`` alone in ``IRQ_STATUS``, clears of the log and of the
       count apart, writes to the address registers, and EXOKAY counting as
       success.
   * - ``top_req_err_log``
     - Refusals of codes 0 to 2: opcodes a kind may not send, opcodes 10 to 15,
       every kind outside the slice, misaligned atomics. Combined faults
       check the order (opcode before address before atomic). Log, address,
       count, clears and ``REQ_ERR``.
   * - ``top_err_logs_random``
     - Three rounds of random traffic with read and write errors of both
       codes on five of 40 lines, refused atomics and opcodes. After each
       round the logs and counts must match the monitors, and the second
       round clears them.
   * - ``top_err_count_saturate``
     - 65,575 refusals, then 65,575 failed reads and as many failed writes
       from I/O agents. Counts must stop at 0xFFFF while the
       logs keep the last error. With ``+count_preload`` the three counts
       are first written to 0xFEFF from the testbench and must read so, and
       the test then drives 296 events of each kind.
   * - ``top_ecc_inject``
     - Twelve single and double faults, in entry bits, Hamming check bits
       and the overall parity bit, into ways 0 to 3 of new sets. A single
       fault must leave the flows unchanged (the model predicts the snoops
       of the next ReadUnique). A double fault must make the line behave as
       one with no entry (memory CompData, E, no snoop). Counts, both logs
       with set, way and syndrome, ``ECC_FIRST_LOG`` and its clear,
       ``ECC_CE`` or ``ECC_UE``, ``irq`` with the reset enables, a bit
       position past the code word, and an injection armed in cycle 0 that
       the sweep must not take.
   * - ``top_scrub``
     - Eight injected faults (two double) in sets that random traffic does
       not use. One scrub pass under traffic with ``INTERVAL`` 0 must report
       each fault once, with the last and first events in scrub order in the
       logs. A second pass and later requests must report nothing, single
       faults keep their sharer and double faults lose the entry. Disabled,
       scrub must not move, and it resumes at ``NEXT_SET`` at the rate that
       ``INTERVAL`` 1 and 3 give.
   * - ``top_flush``
     - Three flushes under random traffic on 128 lines. During the flush,
       traffic uses half of them. Afterwards no agent may hold a line of the
       other half that no retried request reached, memory must equal the
       model, and a ReadUnique or ReadOnce of each such line must be served
       from memory with no snoop. Also ``START`` while ``BUSY``, no second
       flush, scrub paused during the second flush, and traffic after each
       flush.
   * - ``top_flush_bound``
     - The test fills the home buffer with atomics and leaves 48 dirty
       owners, 16 pointer lists of 1 to ``NUM_PTRS`` sharers and 4 counted
       entries. A burst of high-class reads against a 300-cycle memory fills
       the trackers, and one agent keeps the CreditGrants of its retried
       reads unused. ``START`` comes while the trackers are busy and two of
       those grants are held. Eight new reads and one held grant's resend
       during the flush must get RetryAck. Every line cached at ``START``
       must be snooped in the walk and no other, and the engine must write
       back exactly the 32 home buffer lines. The test reads the flush
       sequencer's state only to split the measured length into drain, home
       buffer, walk and finish, and checks each against the chains of the
       flush bound of "Manukau-HN interface" (section Bounds). The chains
       take the work that the flush found (``H``, ``E``, *n_k*, *s_k*, dirty
       lines, ``Ne``) and, for each victim, the snoop answer, ready waits
       and B delay seen at the ports for its own line, each of which is
       within the stated assumption. Entries are put in walk order by their
       victims' first snoops. The snoop send term takes two cycles per snoop
       plus the walk cycles in which the home held no snoop credit. The whole
       flush must also end within ``F`` at the stated worst case, the other
       held grant's resend after ``DONE`` must be accepted, and memory must
       equal the model afterwards. Each request sent during the flush must
       complete within ``F`` + ``Gh`` + (``C`` + 1) (``X`` + ``Y`` + ``P``)
       of its send, with *j* its place at its last RetryAck.
   * - ``top_reset_mid_flush``
     - Three resets 5 to ``NUM_SETS`` cycles after ``START`` under traffic,
       every register at its reset value afterwards, traffic, and a whole
       flush at the end
   * - ``top_reset_mid_scrub``
     - Three resets in a scrub pass under traffic. Every register at its
       reset value, scrub still after traffic, and scrub from set 0 when
       enabled again.
   * - ``top_qos_weights``
     - ``LOW_WEIGHT`` 0, 1, 2, 7, 15 and 4 under retry traffic of both
       classes, checked by the grant mirror. Then ReadOnce bursts of one
       class with ``HIGH_RESERVE`` at ``NUM_TRK-3``, at half the read limit
       and 0. Low-class reads open at once must reach exactly ``NUM_TRK-2``
       less ``HIGH_RESERVE`` (or ``MAX_RD``), and high-class reads must go
       past it.
   * - ``top_irq``
     - Each of the six sources with every enable off, the other enables on,
       its own enable on, ones written to the other status bits, and its
       status bit cleared. ``irq`` from a failed write with the reset
       enables.
   * - ``top_ecc_count_saturate``
     - ReadShared and Evict loops on 32 lines, each in a set of its own,
       with ``ERR_INJECT`` written again after every APB write (single and
       double faults in turn) and scrub at ``INTERVAL`` 0, until both ECC
       counts are within 128 of 0xFFFF. The counts must never fall or exceed
       the injections of their kind, ``IRQ_STATUS`` must hold no cause but
       ``ECC_CE`` and ``ECC_UE``, and ``irq`` must be high while it holds
       one. Then one fault at a time in a freed way, found by a ReadOnce.
       Each event must add exactly one, saturating, overwrite only the log
       of its kind and leave ``ECC_FIRST_LOG`` at the first event since its
       clear. The correctable count goes to 0xFFFF first and then the
       uncorrectable one, each for three events past 0xFFFF, with the status
       bit and ``irq`` checked against the enables past saturation. A write
       then clears both counts and keeps every log, and ``ECC_FIRST_LOG``
       keeps an uncorrectable first event through a correctable one. With
       ``+count_preload`` both counts are first written to 0xFB7F from the
       testbench and must read so, and the bulk phase then takes about 1,040
       injections of each kind instead of 65,400.
   * - ``top_ecc_two_errors``
     - Two lines hold ways 0 and 1 of a set, and their Evicts go out back to
       back or two cycles apart. The first Evict's write takes one armed
       fault, and a second ``ERR_INJECT`` write is swept over 16 cycles
       around it, in four combinations: single and single, double and
       double, single in way 0 with double in way 1, single in way 1 with
       double in way 0. The log of each trial shows where the second fault
       went, which depends on timing alone, so every combination must give
       the same pattern over the sweep and put both faults in one row at
       least once. The next op on that row must then report exactly one event
       (the lowest way with an uncorrectable error, else the lowest with a
       correctable one), count it once in its kind, leave the other kind's
       log unchanged and rewrite both ways, so a second ReadOnce in its
       forwarding window and a third one later report nothing.
   * - ``top_clear_same_cycle``
     - A refusal, a failed read, a failed write, a correctable and an
       uncorrectable directory error and the end of a flush, each fired at a
       fixed cycle in a quiet slice, with one APB access started at each of
       19 offsets around the event. Reads and clears are swept on the log,
       the count, ``ECC_FIRST_LOG`` and the ``IRQ_STATUS`` bit of each
       source. A clear must leave the event or zero and never the value from
       before, a log must keep or clear its address with it, and ``irq`` must
       rise for every event. Each register must keep the event at the offset
       of its clear in the event's cycle (see below).
   * - ``top_ecc_window_overwrite``
     - An Evict frees way 0 with a single fault injected, and another
       agent's ReadShared of the same line follows 0 to 11 cycles later and
       allocates way 0 again, two rounds. The fault must be reported by the
       ReadShared or by nothing, never by a later read of the row. At least
       one ReadShared must fall in the Evict's forwarding window, and none
       may fall in it once one with a shorter gap has reported the fault. A
       ReadUnique then checks the entry against the model.
   * - ``top_ecc_log_clears``
     - ``DOUBLE`` with ``BIT_B``, then with ``BIT_A``, past the code word
       must count as a correctable error at the other position. Each ECC log
       and ``ECC_COUNT`` is then cleared alone by a write of zero, and the
       other three must keep their values. ``ECC_FIRST_LOG`` must take the
       next event after its clear. Last, two scrub passes run over a fault
       with a double injection armed. The first must report the fault, the
       second nothing, and ``ARM`` must stay set through both, because the
       rewrite of a way in error takes no injection.
   * - ``top_err_count_clear``
     - ``top_err_count_saturate``, then a write to each saturated count,
       which must read zero with its log kept, and one more refusal, failed
       read and failed write, each counted once. It runs at the minimum set
       only.

``top_flush`` issues atomics as well when it runs with ``+amo``. Only the
part without ``+amo`` is in the regression list, so ``make test`` does not
flush under random atomic traffic. The write-back of home-owned lines by a
flush is checked by ``top_flush_bound``.

The tests from ``top_ecc_count_saturate`` to ``top_ecc_log_clears`` mostly
corrupt a way that an Evict frees, so the faulty code word is an invalid
entry and even an uncorrectable error loses no coherence. The event is raised
by the next op that reads the row, usually a ReadOnce of a line without an
entry. In the bulk phase of ``top_ecc_count_saturate`` faults also land in
the entries of the loops, and each loop line is held by its own agent alone,
so a lost entry costs nothing there either.

Count saturation. The five counts of the RAS unit are instances of one
saturating count (``mkh_sat_count``) of 16 bits. In ``make test``
``top_err_count_saturate`` and ``top_ecc_count_saturate`` drive every count
from zero past 0xFFFF through the ports at the three sets, which took 15 s
to 107 s of wall time a line in the simulator (one at a time, load average
about 8). In the Verilator coverage build ``top_ecc_count_saturate`` took
883 s in one run and was stopped at the limit of 1,200 s in ``.ci/run``,
where ``top_err_count_saturate`` finished close to that limit. The build
runs at ``-O0``. The error test sends some 197,000 requests, and the ECC
test runs at least 390,000 cycles, because every ECC event takes an APB
write of ``ERR_INJECT`` of three cycles. ``dv/coverage_run.sh`` therefore
passes ``+count_preload``, with which the tests write the counts
they drive (``count_reg`` of each instance) to a value close to 0xFFFF from
the testbench before their events start. The RAS unit's assertions are
killed for the one cycle of that write, in which no event is in flight,
because the count's checker would see the count move without an event. From
there on the run is the same: the last events before saturation and those
past it still come through the ports, each count must read the preloaded
value first and then exactly what the monitors counted, and the ECC test
still walks each count to 0xFFFF one event at a time. What the preload
skips is counting from zero, which the count's own unit bench checks
(``dv/unit/sat_count``, line ``sat sat_count default 1``). It drives a
16-bit count every cycle from reset to 300 events past 0xFFFF, then with
random gaps for three times 0xFFFF cycles and 400,000 more with rare
clears, puts a clear in the cycle of the event that saturates and of one
past saturation, and resets in mid-count and at saturation. A reference
count is compared with the count at every cycle, and the count's checker is
bound. The bench has no parameter of the slice, so it runs at the default
set only. Three faults planted in a copy of the count (no saturation, a
clear that drops the event of its cycle, a step of two) each failed it.
With the count's saturation removed in a copy of the RTL,
``top_err_count_saturate`` with ``+count_preload`` failed in the simulator
on its own count check as well as on the count's checker.

Clears that meet an event. Only ``IRQ_STATUS`` can be watched every cycle
from the ports, through ``irq``. ``top_clear_same_cycle`` takes the offset
whose clear of ``IRQ_STATUS`` would make ``irq`` fall in the cycle in which
it rises for the event, and that clear must keep the event. For a log or a
count it measures two things: the first offset at which a read shows the
event and the last at which a clear keeps it. We take the read and write
timing of the register block as the same for every register, so the
distance between these two offsets must equal the one measured on
``IRQ_STATUS``. A register whose clear won over an event in the same cycle
would show a distance one smaller. The equal timing is an assumption of the
testbench, not a statement of the specification, and the sweep has not been
run against a register block with a planted fault.

Cache stashing tests
--------------------

These tests run each WriteStash with its own port probes and compare what
the ports show with the outcome that "Manukau-HN interface" (section Cache
stashing) gives for the entry. The model predicts the invalidations as for a
WritePartial, and the written line is the writer's bytes over the model's
newest value of the line. One shared check of a WriteStash, used by every
test but ``top_stash_disable``, which has its own, covers:

- the offer: one SnpStash to the named target with the writer's ``htxn``
  and ``fwd_id`` and ``fwd_txn`` zero, sent after the last invalidation
  answer and the last WriteData beat, or none where the table gives none,
- the writer's Comp, which must also follow those answers and beats, and in
  the cases with a 40-cycle SnpStash answer must leave before the answer,
- after an accept, two CompData beats to the target with state M, status
  OK, every byte enabled, the ``txn`` of its accept and the written line,
  then its CompAck and no request of the line from the target in between,
- memory reads of the line (one for a partial write whose line must come
  from memory, none otherwise) and memory writes (none after an accept, one
  full-line write of the written line after a decline, memory unchanged
  where nothing was written),
- the number and types of snoops on the line, where the case fixes them.

Most cases then read the line from another agent, and both the model and
the test compare the data with the written line.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_stash_entry_kinds``
     - Accept and decline, with a full and a partial mask, on every entry
       kind: none, pointer S without and with the target, counted S (the
       target among the sharers for the full masks), a clean and a dirty
       owner, the target as clean and as dirty owner, and a home-owned line.
       At the minimum set the two pointer S kinds are counted, because one
       pointer cannot hold two sharers. The dirty owners give owner data,
       the other kinds memory data. Each kind runs with the writer's data
       ahead of the invalidation answers (snoops 60 cycles late) and behind
       them (data ``60+2*NUM_CA`` cycles after the DBIDResp), and the test
       checks from the ports that the order was the one intended. Six
       chains follow, each of up to four WriteStashes to one line from
       different I/O agents sent back to back with targets that accept half
       the offers (one WriteStash at the minimum set, which has one I/O
       agent). Each must be offered once, memory must be written once per
       decline, and a reader must see the writes merged in send order.
   * - ``top_stash_read_error``
     - SLVERR and DECERR on the merge read, with no entry, pointer S with
       the target, counted S and the target as clean owner. No SnpStash,
       one partial write with ``WSTRB`` equal to the writer's byte enables,
       Comp OK, the read error in ``AXI_ERR_LOG``, ``AXI_ERR_COUNT`` and
       ``IRQ_STATUS``, and memory holding the writer's bytes over the old
       line.
   * - ``top_stash_evict_race``
     - The target's Evict of an S copy (pointer S with one other sharer,
       which also evicts in every other case) and of an E copy, sent 4
       cycles before to 10 cycles after the WriteStash's request flit, so
       that it reaches the directory on either side of the lookup. Snoops
       reach the agents 20 cycles late, so the copy is still held when the
       Evict leaves. The target accepts, and a later ReadUnique from another
       agent must be forwarded by the target with the written line.
   * - ``top_stash_target_writeback``
     - The target owns the line dirty and sends a WriteBack 1 to 8 cycles
       after the WriteStash, with snoops 30 cycles late so that the
       SnpInvData finds the WriteBack outstanding. The target must decline,
       the WriteBack must get Comp with no data taken, and memory must hold
       the writer's bytes over the target's data.
   * - ``top_stash_target_request``
     - A ReadShared, ReadUnique or Upgrade of the target 1 to 4 cycles
       behind the WriteStash. The target declines, and its request ends
       after the memory write with the written line in E. Then four accepts
       whose CompData reaches the target 60 cycles late. The test waits for
       the CompAck before the target loads, checks that the target's model
       holds the stash as outstanding in between, and the target's
       WriteBack afterwards must get CompDBIDResp.
   * - ``top_stash_set_queue``
     - Every way of a set held by a ReadUnique whose CompAck waits. Queued
       behind it: a ReadShared miss A, a partial WriteStash miss S whose
       data comes 1,400 cycles after its DBIDResp, a ReadShared miss B and
       a full-line WriteStash miss F. Four holders are let go 300 cycles
       apart, and A and B hold their CompAcks, so each release frees one
       way. A must read between the first and second release, B only after
       the third, S only after its last data beat, and F never. The other
       held ways must not be snooped. Three rounds.
   * - ``top_stash_disable``
     - 180 WriteStashes to new lines beside random traffic, one every 10 to
       30 cycles, with ``STASH_EN`` cleared after 60 and set again after
       120. A WriteStash sent 16 cycles or more after the clear and done
       before the set must be served as a WritePartial (no SnpStash, no
       read, one partial write), and one done before the clear or sent 16
       cycles or more after the set must be offered and accepted. One near
       a write may take either outcome whole. ``FEATURE_CTRL`` reads back
       each value. Then 17 trials in a quiet slice put the WriteStash flit
       about 6 cycles before to 10 cycles after the cycle in which the
       write that clears ``STASH_EN`` completes. Each outcome must be whole,
       and the outcomes must switch once, from offered to WritePartial.
       The slice switches between the flits 2 and 1 cycles before that
       cycle.
   * - ``top_stash_errors``
     - WriteStash from caching agents, to the first and last I/O agent, to
       targets up to the largest value of the field, outside the slice
       (code 3 before code 0 in the check order, code 0 for a good source
       and target), and with ``STASH_EN`` clear. Each gets Comp
       ``STS_REQ_ERR`` with no snoop and no memory access, and
       ``REQ_ERR_LOG``, its address and ``REQ_ERR_COUNT`` must match the
       request. A good WriteStash follows and leaves the count alone.
   * - ``top_stash_home_owned``
     - Six rounds of three atomics, a WriteStash and three more atomics on
       a home-owned line. No SnpStash, no snoop and no memory access, every
       atomic result checked by the model, and a ReadOnce that sees the
       written bytes. The atomics use beat 0 and the WriteStash beat 1 in
       four rounds, and the last two write any bytes of the line.
   * - ``top_stash_broadcast``
     - A counted line with ``NUM_PTRS+1`` sharers, stashed with SnpInv
       answers 300 cycles late, while a reader arrives: a new agent, a
       sharer already invalidated, or the target. Accept and decline for
       each, and the target as reader always declines. Every caching agent
       must get one SnpInv, the reader must get the written line, forwarded
       by the target in S after an accept and from memory in E otherwise,
       and a later ReadUnique must snoop exactly the holders the model
       gives.
   * - ``top_stash_reset``
     - Four rounds of eight WriteStashes on lines of several entry kinds,
       with late data and late answers, and a reset 10 to 200 cycles after
       the last. ``STASH_EN`` is cleared before the odd rounds and must read
       1 after the reset. The same lines are then stashed again from
       memory as it stands. Two more resets each send a WriteStash with the
       first request credit, with an APB access whose setup phase is cycle
       0: a read of ``FEATURE_CTRL`` and an accepted stash, then a write
       that clears ``STASH_EN`` and a WriteStash served as a WritePartial.
   * - ``top_stash_stream``
     - Eight unloaded full-line WriteStashes to new lines, then a stream of
       full-line WriteStashes to ``NUM_SETS*NUM_WAYS/2`` new lines (at most
       2,000) from every I/O agent in turn, one per cycle while the request
       queue holds fewer than four. Every one must be accepted, and the
       stream must neither read nor write memory. The test prints the figures
       below as ``PERF_INFO``.
   * - ``top_stash_victim_turn``
     - Written for mutant M99 (see Mutants). Each round fills one set with
       shared lines and sends a ReadShared miss there, which replaces a
       line, and a full-line WriteStash to a shared line of another set,
       from 16 cycles before to 4 cycles after the miss. The second of the
       two passes has the target among the sharers. A second miss in the
       full set ends each round with a victim job. Then another agent
       writes every line that went through the full set, and every copy
       still held elsewhere is loaded, so a lost victim SnpInv leaves a
       stale copy or a line that never completes.

Every test runs at the three parameter sets, except ``top_stash_victim_turn``,
which runs at the default and minimum sets.

The directory unit bench has two stash tests, run at the three sets.
``dir_stash`` makes a stash lookup on every entry kind, closes it with a
confirm or a free pass and checks the reply, the snoop job and the entry
after each step. It also covers a stash miss that replaces a line, a stash
on a set with every way held (``BNC_SET_BUSY``), one with no victim tracker
(``BNC_NO_VICTIM``), one on a live victim's line (``BNC_VICTIM_MATCH``),
and an offer lost to an uncorrectable ECC error, whose pass writes nothing.
``dir_stash_evict`` sends the target's Evict right behind the stash lookup
and right ahead of it, and a pass right behind its lookup, at gaps of 0 to
5 cycles. An Evict must reach D3 at each distance of 1 to 4 cycles behind
its lookup, get its Comp and leave the offered entry unchanged.

``top_stash_stream`` prints two figures, which have no target in the
specification:

- ``stash_to_target_data``, the mean over the eight unloaded WriteStashes of
  the cycles from the WriteStash flit to the target's first CompData beat on
  the home's ports, with the writer's data and the target's answer sent at
  once,
- ``stash_rate``, accepted stashes per cycle from the first WriteStash flit
  of the stream to its last CompAck.

With seed 1, ``top_stash_stream`` measured these in the regression that
``make test`` runs:

.. list-table::
   :header-rows: 1

   * - Figure
     - default
     - min
     - max
   * - ``stash_to_target_data`` (cycles)
     - 25
     - 25
     - 25
   * - ``stash_rate`` (per cycle)
     - 0.423
     - 0.248
     - 0.481

At the minimum set the one I/O agent keeps at most 16 WriteStashes open and
the slice has 14 request trackers. We have not measured which of the two
limits the rate there.

The stash cover points are ``cg_stash_offer``, the entry kind at the lookup
(none, pointer S without and with the target, counted, clean owner, dirty
owner, the target as owner) crossed with accepted or declined, the decline
by choice, with a request of the line outstanding or for want of room, and
the mask crossed with accepted or declined, and ``cg_stash_fallback``, the
reason a WriteStash was served without an offer (merge read error,
``STASH_EN`` clear, home-owned line) and its mask. We have not measured how many of their bins
these tests reach.

Coarse-vector overflow tests
----------------------------

These tests build overflowed entries from the ports and check each
invalidation against the group rule of "Manukau-HN interface" (section
Overflow modes). The test computes ``G`` and ``GROUP_SHIFT`` from the sizes
by the rule of the specification, checks them against the group fields of
``PARAM0``, and checks that ``FEATURE_CTRL`` reads its reset value. An entry
is built by readers in turn: the first gets E, the second is forwarded by it,
and every later one gets S from memory with no snoop. The ``NUM_PTRS+1``
readers of an overflow are packed into as few groups as the size allows,
from a random group or one the test names. Each request runs alone on its
line, and the line counts as settled once it has seen no snoop for 64
cycles, so every snoop of the line in that time is the request's own. A
snoop set must hold every expected agent exactly once and nobody else, in
ascending agent order for group and broadcast jobs. After an invalidation
the test checks that the former holders hold no copy, and most cases then
show the new entry with a read: one forwarded by the new owner, or E from
memory with no snoop for a free line. The snoop-set check of the
environment runs under every test as well.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Cases
   * - ``top_coarse_overflow``
     - In each mode, an overflow and one more reader, then a ReadUnique from
       a non-holder of a set group, which must snoop every caching agent in
       mode 0 and the agents of the set groups in mode 1, less the
       requester, and leave the requester as owner. An overflow in the
       highest groups, invalidated from outside them. An overflow with
       group 0 set, whose bit sits next to the count, taken down by Evicts
       to one holder, a reader that must get S from memory with no snoop,
       and the last two Evicts, after which the line must be free.
   * - ``top_coarse_invalidate``
     - Every invalidating request on a coarse entry: ReadUnique from a
       non-holder of a set group and of a clear group, Upgrade from a holder
       (E with memory data, the holder left out), WritePartial (nobody left
       out, the line free afterwards), WriteStash to a holder (accepted,
       partial mask), to a non-holder of a set group (declined, partial
       mask) and to an agent of a clear group (accepted and declined, full
       mask), and an AtomicAlu from a caching agent of a set group and an
       AtomicCas from an I/O agent, which leave nobody out. A WriteStash is
       checked by the shared check of Cache stashing tests, and its snoops
       must be the SnpInv of the set groups and the one SnpStash.
   * - ``top_coarse_nonmember_read``
     - Review finding CV-1 in four rounds. A non-holder of a set group
       (rounds 0 and 2) or of a clear group (rounds 1 and 3) reads the
       coarse line and must get S from memory with no snoop. The first
       holders then evict, so the reader holds the line alone, and a
       ReadUnique or WritePartial must snoop the set groups, the reader's
       group included, and take the reader's copy.
   * - ``top_coarse_victim_sharer``
     - Review finding CV-2 in three rounds. The coarse line, with group 0
       set, takes way 0 of an empty set and every other way is allocated
       after it, so the replacement bits name it. A holder then misses in
       that set with ReadShared, ReadUnique or AtomicAlu. The coarse line
       must be the one replaced. It must be back-invalidated by one victim
       tracker with SnpInv to every agent of its set groups, the missing
       holder included, and a later ReadUnique must get E with no snoop.
   * - ``top_coarse_mode_chain``
     - Review finding CV-3, from mode 0 to 1 and from 1 to 0. An overflowing
       ReadShared waits in its line's chain behind a read that memory holds
       for 600 cycles, and the mode is written while it waits. A second
       line's overflowing ReadShared is queued in the write's ``PREADY``
       cycle and must be on the request port in the next cycle. A line that
       overflowed before the write must keep the old kind and the second
       line must take the new one. The held line must be invalidated as the
       old kind if its add had an answer at the ports before the write's
       setup cycle, and as either kind otherwise, and the test prints which
       kind matched.
   * - ``top_coarse_fifth_sharer``
     - Two ReadUniques from a non-holder of a set group and an Upgrade from
       a holder, each on a coarse entry with SnpInv answers 300 cycles
       late. Readers arrive during the invalidation: an
       agent of a clear group after the first snoop, a holder once its copy
       is invalidated, and a non-holder of a set group once every snoop has
       left. The first reader must be sent no later than the last snoop and
       every reader before the invalidation ends. The readers must get S,
       the first by a forward, and a last ReadUnique must snoop the new
       owner and the readers, by their groups when they overflow.
   * - ``top_coarse_evict_cross``
     - A clean Evict of a holder crossing a coarse ReadUnique, in three
       orders: the snoop reaches the holder while its Evict is outstanding,
       the Evict's Comp comes first, or the Evict is sent two cycles ahead
       of the ReadUnique. The requester is in a set group for three rounds
       and in a clear group for three. The holder must be snooped in every
       order, because a remove leaves the group bits alone, and the Evict
       must get its Comp.
   * - ``top_coarse_victim_amo``
     - An atomic on a coarse line while a miss victimizes it. In two rounds
       the victim's answers are 200 cycles late and the atomic is sent after
       the first victim snoop, so it must end after the victim's last snoop.
       In four more the miss and the atomic are sent 0 or 1 cycle apart in
       either order. The line must be invalidated by a single tracker (the
       victim tracker in the first two rounds) with SnpInv to every agent
       of the set groups, the atomic must get its result, and a later read
       must get E with no snoop.
   * - ``top_coarse_stash``
     - Six WriteStashes to coarse entries, three accepted and three
       declined, to a holder, a non-holder of a set group and an agent of a
       clear group, with partial and full masks. The shared stash check
       applies, the SnpInv must reach the set groups and exactly one
       SnpStash must go to the target.
   * - ``top_coarse_flush_scrub``
     - A counted entry, three coarse entries and a pointer or owner entry. A
       single-bit error is written into a group bit of one coarse entry by
       the Evict of a holder, and one scrub pass must correct it and count
       it. A ReadUnique of another coarse entry after the scrub must snoop
       its set groups. The flush must then send SnpInv to every agent of
       the set groups of each coarse entry, to every caching agent of the
       counted one and to the listed agents, and SnpInvData to each owner,
       and leave every line free.
   * - ``top_coarse_ecc``
     - Five rounds on a coarse entry in way 0 of an empty set, written by a
       holder's Evict with an error injection armed: single flips in a set
       group bit, a clear group bit and a count bit, and double flips. A
       single flip must be corrected, and the next ReadUnique must snoop the
       set groups. A double flip must make the entry invalid, and the next
       ReadUnique must get E with no snoop. The ECC counts and the CE or UE
       log must match each round. The snoop-set check is off from the first
       double flip.
   * - ``top_coarse_mode_toggle_directed``
     - A counted entry and two coarse entries made in the two modes, with
       adds in both modes between four mode writes, beside random traffic on
       other sets. Each entry must keep its kind through the writes. The
       invalidated coarse line must overflow as counted in mode 0, and the
       other coarse line, freed by Evicts, must overflow again in mode 1
       with the groups of its new readers only.
   * - ``top_coarse_reset``
     - A coarse ReadUnique with answers 200 cycles late and a WritePartial
       to another coarse line in flight under traffic when reset comes. The
       first request after reset (a ReadUnique of the line that was coarse,
       or a WritePartial of the other) is sent on the first request credit
       and must leave within ``NUM_SETS+9`` cycles and snoop nobody. In the first round ``OVERFLOW_MODE`` is set to 1 by a write
       whose setup phase is cycle 0, in the second ``FEATURE_CTRL`` read in
       cycle 0 must give its reset value. The next overflow must take mode 1
       or mode 0 accordingly.
   * - ``top_coarse_snoop_cost``
     - ReadUniques from agent ``NUM_CA-1`` on fresh entries, whose
       ``NUM_PTRS+1`` holders sit one per group from group 0 up, and on
       churned ones, which keep agent 0, lose the other holders and gain
       readers of group 0, four of each in each mode. The snoop set is
       checked, and the snoops must leave one per cycle, so clear groups
       cost no cycle. The test prints a table of the mean snoops, the
       agents of the holders' groups, the snoop cycles and the cycles from
       the ReadUnique to its data, and the snoops and cycles again as
       ``PERF_INFO`` lines without a target.
   * - ``top_coarse_evicting_e_victim``
     - A protocol model case (see "Protocol and pipeline models", Directed
       tests). A reads X to E and sends Evict, with every Comp held for
       4000 cycles. B's read must miss and snoop nobody, C's read is
       forwarded by B and overflows the entry (at the default and maximum
       sets more readers make the overflow), and X is then victimized. The
       victim's snoop set must be exact, A's SnpInv must reach it before its
       Comp, and every holder must end in I, with a later read getting E
       from memory. Both modes.
   * - ``top_coarse_writeback_snooped_victim``
     - A protocol model case. A stores, every tracker is taken by a burst of
       reads against a slow memory, and A's WriteBack gets RetryAck while A
       holds its CreditGrant. B's read must be forwarded from A's write-back
       buffer, readers then overflow the entry, and X is victimized while A
       still holds the grant. The victim must snoop A among the exact set,
       A's resent WriteBack must get Comp with no DBIDResp, memory must
       match the model and a later read must get E. Both modes.
   * - ``top_coarse_evict_cross_upgrade``
     - A protocol model case. A's Upgrade and B's read wait behind C's read,
       whose data and Comps are delayed, and C sends Evict 0, 1 or 2 cycles
       after its CompAck. The Upgrade must get data after an exact SnpInv
       set, B must be forwarded by A and C's Evict must get Comp. After A
       evicts, a ReadUnique from C must snoop the expected set. Both modes.

Every test runs at the three parameter sets.

The directory unit bench has four coarse tests, run at the three sets. Its
model holds coarse entries and takes the overflow mode input of each op in
its D3 cycle. Each op's snoop job (opcode, mode, list or set groups and
exclusion), memory read, result, victim and ECC report are compared with the
model, and after a drain every way of a set in the RAM must hold the model's
entry. ``dir_random`` draws the mode
of each op at random and issues flush ops.

- ``dir_coarse_ops`` makes an overflow, adds a reader of a set group that
  holds nothing (a new sharer, granted S), changes the mode under the entry
  with no conversion, and runs ReadUnique (back to an owner entry),
  Upgrade (served with data), WritePartial, atomic and WriteStash (nobody
  left out) and ReadOnce (no snoop, no change). Evicts and removals count
  down with the groups kept, and the entry frees at zero. Adds from agents
  already counted, which the top level never sends, saturate the count at
  ``NUM_CA`` with every group set. A counted entry stays counted in mode 1,
  a set full of coarse lines gives a coarse victim, a single error in the
  group field is corrected and a double error loses the entry.
- ``dir_coarse_same_set`` finishes ops on two coarse lines of one set in
  consecutive cycles, 0 to 5 cycles apart: interleaved overflows, adds and
  removes back to back, an add and a remove on one line followed by an
  invalidation, and 16 random ops with a random mode each.
- ``dir_coarse_alloc_free_race`` puts the Evict that frees a coarse entry 0
  to 5 cycles ahead of a new reader, which must get E, puts a reader ahead
  of the last Evict, and puts a WritePartial that frees a coarse entry
  right ahead of an allocating ReadUnique, which must send no snoop.
- ``dir_coarse_flush`` runs four flush walks over sets of coarse and owned
  lines with some ways held by trackers. A held way makes the walk ask
  again and is flushed once the tracker lets go, and every other way must be
  left invalid. The bench feeds the directory's victims to the victim
  engine, and every back-invalidation job must match the model's victim
  (the owner, the pointers, every caching agent or the agents of the set
  groups, nobody left out).

The snoop engine unit bench (``dv/unit/snoop``) drives ``mkh_snoop_eng``
alone, with its checker bound. The driver sends list, broadcast and coarse
jobs from D3 and from the trackers, stash offers, random answers with and
without data, and credit stalls. A coarse job's list field carries random
bits above its group vector, which the engine must ignore. The monitor keeps
each job's expected snoops: the valid slots of a list, caching agents 0 to
``NUM_CA-1`` for a broadcast, and the caching agents of the set groups for a
coarse job, each less the excluded agent, the last two in ascending order.
It checks every snoop's target, opcode, line and forward fields, the
answers owed, the done and the answer summary, and the bound of a job of the
broadcast group (two channel cycles per snoop in each round of the group,
plus one round to start). The random tests issue 100 to 1,500 jobs, enough
for some tens of thousands of snoops at each set, and each must reach the
cases named below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Jobs and required cases
   * - ``snoop_list``
     - 2,000 list jobs. A list job with a listed agent left out, and a stash
       offer.
   * - ``snoop_broadcast``
     - Broadcasts and list jobs. A broadcast with an exclusion.
   * - ``snoop_coarse``
     - Coarse and list jobs. Coarse jobs from both inputs, an exclusion in a
       set group, in a clear group and of an I/O agent, a job without
       exclusion, a snoop of agent ``NUM_CA-1`` and a jump over a clear
       group below a set one.
   * - ``snoop_coarse_edges``
     - One coarse job at a time: every single set group with every exclusion
       in and around it, each job from D3 followed by a single snoop passed
       through on the same tracker, then the first and last groups together,
       every group, and an empty vector, from both inputs, then 200 random
       coarse jobs. The cases of ``snoop_coarse``, a job without snoops and
       a pass after a coarse job.
   * - ``snoop_mixed``
     - All three kinds. A coarse snoop next to a broadcast snoop, a cycle
       with both issuing, and a stalled snoop.
   * - ``snoop_backpressure``
     - All three kinds with the channel ready half the time, stalls of up to
       ``4*NUM_CA`` cycles and answers up to 60 cycles late. The cases of
       ``snoop_mixed``.
   * - ``snoop_group_turns``
     - Broadcast and coarse streams with list jobs beside, so that every job
       of the broadcast group waits its longest. The cases of
       ``snoop_mixed``.

Every snoop test runs at the three sets with seed 1, ``snoop_mixed`` also
with seed 2 at the default set and ``snoop_group_turns`` with seed 2 at the
maximum set.

The coarse cover points are listed under Cover points.

Performance tests
-----------------

Each prints ``PERF <name> <value> target <op> <value> PASS|FAIL``. A missed
target fails the test.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Figure
     - Target
     - Test and setup
   * - ``read_miss_to_arvalid``
     - at most 8
     - ``top_latency``, unloaded ReadShared of a new line
   * - ``dirty_read_to_fwd_snoop``
     - at most 6
     - ``top_latency``, unloaded ReadShared of a line another agent holds in
       M
   * - ``dir_accept``
     - at least 0.9
     - ``top_dir_accept``, 20,000 cycles of Upgrades on pointer S lines with
       one other sharer and Evicts of the upgraded lines, one request offered
       per cycle. Accepted requests are flits sent less RetryAcks.
   * - ``axi_r_busy``
     - at least 90 %
     - ``top_axi_r_busy``, ReadShared and ReadOnce of random new lines
       against a 40-cycle memory, R beats over 10,000 cycles after 2,000
       cycles of warm-up
   * - ``amo_rate``
     - at least 0.5
     - ``top_amo_throughput``, agents 0 to 63 each keeping one 64-bit ADD in
       flight on one resident line, results per cycle over 5,000 cycles
       after 500 cycles of warm-up. It runs at the default set only.

``top_amo_miss_stream`` measures figures that have no target. Agents 0 to 63
(every agent at the minimum set) each keep one atomic in flight, each to a
line that the slice has not seen, against the 40-cycle memory with the memory
always ready. Once the home buffer is full, every fill replaces a line. After
1,000 cycles of warm-up the test prints ``PERF_INFO`` lines with the results
per cycle over 5,000 cycles, each result being one fill, and the mean and
worst latency from the request flit to the result on the home's port of the
atomics first sent in that window. Every result is checked against the
model, every result must follow the last R beat of its line's fill read, and
the stream must read memory once per atomic. It runs at the three sets.

The two throughput targets are stated for the default sizes. At the minimum
corner the directory holds 256 entries and ``MAX_RD`` is 14, which cannot
carry 0.45 lines per cycle against 40 cycles of latency, so there the tests
run the same traffic and print ``PERF_INFO`` with the figure instead. The
latency targets apply at every parameter set.

Parameter sets
==============

Every test runs at the three sets below, apart from the few that Runs names.
The default set is the one the targets are stated for. The minimum set
reaches pointer overflow with one pointer, replacement with four ways and 64
sets, retries with 14 request trackers and the ``MAX_RD`` limit. The maximum
set runs 256 caching agents, so broadcasts are long, and 128 trackers.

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

The coarse groups follow from these sizes by the rule of "Manukau-HN
interface" (section Directory entry):

.. list-table::
   :header-rows: 1

   * - Set
     - ``G``
     - ``GROUP_SHIFT``
     - Agents per group
     - Holders at an overflow
     - Set groups after an overflow
   * - default
     - 16
     - 2
     - 4
     - 5
     - 2 to 5
   * - min
     - 2
     - 2
     - 4
     - 2
     - 1 or 2
   * - max
     - 32
     - 3
     - 8
     - 9
     - 2 to 9

Group bits are cleared only when an entry is rewritten, so a coarse entry
with a single set group arises only at the minimum set. There the two
holders of an overflow can share a group, and only there does an owner
entry overflow on a ReadShared that its owner forwards. ``NUM_CA`` is a
power of two at every set, so every group is full and in use, and no set
has group bits at or above ``GROUPS_USED`` or a last group with fewer
agents than ``GROUP_SIZE``. A count of a counted or coarse entry cannot
saturate in the top-level tests, because an add comes only from an agent
that holds no copy, so it never exceeds ``NUM_CA``.

Cover points
============

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Covergroup
     - Points and crosses
   * - ``cg_request``
     - Request kind, how it was answered (memory CompData, forwarded
       CompData, Comp, CompDBIDResp, DBIDResp then Comp, ``STS_REQ_ERR``,
       ``STS_DATA_ERR``), retried, class and snoops sent, crossed kind by
       answer, retry, class and snoops
   * - ``cg_snoop``
     - Snoop type by the agent's view (I, S, E, M, Evict outstanding,
       WriteBack outstanding, Upgrade outstanding)
   * - ``cg_evict_cross``
     - Snoop held behind an Evict or arriving after its Comp, by forwarded
   * - ``cg_directory``
     - Request kind by pointer or counted mode and holders at completion
   * - ``cg_retry``
     - RetryAck and resend under CreditGrant by class
   * - ``cg_axi``
     - R and B responses by OKAY, EXOKAY, SLVERR and DECERR, and reads open
       up to ``MAX_RD``
   * - ``cg_credit``
     - Each output channel flowing and starved of credits
   * - ``cg_atomic``
     - Operation, size, kind of agent and result status, crossed operation
       by size and by kind of agent
   * - ``cg_invalidation``
     - The request of each invalidation that the snoop-set check explained
       (ReadUnique, Upgrade, WritePartial, WriteStash, atomic, victim)
       crossed with the entry kind that served it (pointer, counted, coarse,
       owner)
   * - ``cg_coarse_entry``
     - Set groups of a coarse or either-kind entry at its invalidation (one,
       several), and whether it was of either kind
   * - ``cg_overflow``
     - Overflows by the kind made (counted, coarse, either)
   * - ``cg_overflow_free``
     - Overflowed entries that Evicts freed, counted (either-kind entries
       included) and coarse

Cross bins that the protocol cannot produce are excluded in
``dv/coverage_exclusions.tsv``, each with its reason. They are:

- answers that a request kind never gets (a read answered without data, an
  Evict answered other than by Comp, a WriteBack or WritePartial given data,
  an Upgrade given a write reply),
- forwards and SnpInvData to an agent in S or with an Upgrade outstanding,
  and SnpInv to an agent in E or M,
- an Evict that completed before the snoop and still forwarded,
- ReadUnique, Upgrade and WritePartial sampled in counted mode at their
  completion,
- Evicts retried.

The exclusions of atomic bins and of logic that waited for the far-atomic
engine were removed when the engine came into the build. The coverage run
of release 1.0 (see Sign-off) counted the bins of ``cg_atomic`` with the
others.
The stash covergroups ``cg_stash_offer`` and ``cg_stash_fallback`` are
described under Cache stashing tests.

The four coarse covergroups are sampled by the snoop-set check, so they
count only what it explained, and they do not count while it is off. Release
1.2 added no exclusion. Some of their bins cannot be hit in every run:

- A ReadUnique or an Upgrade on an owner entry gets a forward or no snoop,
  never an invalidation of the owner, so ``read_unique_x_owner`` and
  ``upgrade_x_owner`` of ``cg_invalidation`` are not reached.
- The bin ``one`` of the set groups arises only at the minimum set (see
  Parameter sets), and ``dv/coverage_run.sh`` runs the default set only.
- Either-kind entries arise only near a mode write, which
  ``top_coarse_mode_chain`` and ``top_random_mode_toggle`` make.

We have not measured how many of the coarse bins the tests reach.

Running
=======

With the simulator of the flow (see ``tools/``), one test is::

    <simulator> -f dv/tb/tb.f dv/model/mkh_ref.c --top tb_home --seed 1 +test=top_smoke

with ``-GNAME=VALUE`` for each parameter of a corner. Line and branch
coverage and the cover points are measured with Verilator 5.052, which builds
the same files with ``--binary --timing --assert --coverage-user``.

Runs
====

``make test`` runs every line of ``dv/regress.list``. Every top-level test
and every directory and far-atomic exec unit test runs at the default,
minimum and maximum parameter sets with seed 1, with these exceptions:
``amo_smoke``, ``top_amo_throughput`` and the saturating count unit bench
run at the default set only, ``top_err_count_clear`` at the minimum set
only, and ``top_stash_victim_turn`` at the default and minimum sets.
``top_amo_apb_gates`` also runs at the layout set. A few random tests run
again with other seeds, among them seed 2 of ``dir_random`` at the default
and minimum sets and seed 6 of ``top_amo_random`` at the default set. Seed 3
of ``top_random_backpressure`` first showed that the model counted an
evicting copy as a reader, and it stays in the list. Lines marked ``known``
are listed known issues, which are reported but do not fail the run. The
results of the last full run, and the performance figures with their
targets, are in the README.

Seed 6 of ``top_amo_random`` first showed a stale write of an owner's dirty
line after an atomic fill, now fixed (the owner's data stays in the home
buffer). The five tests from the protocol models (``top_amo_chained`` to
``top_amo_recall_queued``) were written from the models' counterexamples.

Seed 2 of ``top_random_errors`` is the one in which an R error is logged
while a B error waits, so the log takes turns. ``top_evict_comp_first_forward``,
``top_counted_evict_to_zero``, ``top_writeback_retried`` and that seed were
run alone in the simulator at their sets on the RTL with the RAS unit and
the far-atomic engine, and passed.

The two throughput tests also run at the minimum set, where they print their
figure as information only (``PERF_INFO``). We read the performance targets
as figures of the default configuration. With 16 trackers, 14 reads in
flight and 256 directory entries the minimum set does not reach them, and the
README lists that as a known issue.

With the job unit's fill order by arrival groups, the 84 ``top_amo_`` lines
that ``dv/regress.list`` then held (default, minimum and maximum sets, and
the one line of the layout set) ran in the simulator through
``dv/regress.sh``, three at a time, and all pass. No unit bench instantiates
the job unit. The fill order checkers and the job unit checker pass
Verilator's lint with ``--timing`` and ``--assert`` but have not run in a
Verilator build, and whether the top-level tests reach their cover points
was not measured.

The arrival groups add no cycle to a fill that finds a free line. At the
default set with seed 1, ``top_amo_miss_stream`` gave 0.050 fills per cycle
and a mean latency of 1,278 cycles on both units, with a worst latency of
1,318 cycles against 1,298 on the unit before. ``top_amo_throughput`` (0.969)
and ``top_amo_replace_order`` gave the same figures on both.

Verilator builds the same testbench (see Coverage). The RAS tests pass Verilator's lint with ``--timing`` and
``--assert``. In a Verilator build at the default set, ten of the 14 RAS tests
ran and pass. ``top_regs``, ``top_flush``, ``top_reset_mid_flush`` and
``top_irq`` ran there only against an earlier RAS unit, whose directory and
admission checkers stopped them, and have not run in Verilator since those
checkers were corrected. ``top_amo_issue_tie`` and the round-robin
assertion of the atomic checker pass the same lint. In a Verilator build at
the default set, ``top_amo_issue_tie`` and ``top_amo_random`` ran with the
assertion and pass.

The RAS log and count tests (``top_ecc_count_saturate`` to
``top_err_count_clear``) build in Verilator without errors. Their
default-set lines ran in a Verilator coverage build and pass.
``top_ecc_count_saturate`` took 883 s of wall time (623 s of CPU time) there
on a loaded machine, and in a later ``.ci/run`` it was stopped by the limit
of 1,200 s per run, which is why the coverage runs now preload the counts
(see Count saturation above). ``top_err_count_clear`` runs at the minimum
set only and has not run in Verilator.

Run time
========

CI aims at half an hour for all its steps. In the last ``.ci/run`` before
the changes below, on a clean machine of 8 cores, the test step took about
29 minutes, the mutants 12, the coverage build 8 and the coverage runs 20,
70.5 minutes in all, and the coverage runs failed because
``top_ecc_count_saturate`` was stopped at the limit of 1,200 s per run.
We aim at no run taking more than half its limit (600 s) under the load of
CI. The limit of a run counts processor time, with four times as much
wall time as a second bound (``dv/run_limited.sh``), because on the shared
machine a run's wall time depends mostly on what else runs there. A run
stopped by the processor limit ends with status 152, one stopped by the
wall limit with status 124.

``dv/regress.sh`` and ``dv/coverage_run.sh`` write the wall, user and
system seconds of every run beside its result (``<line>.time``), and print
the ten longest runs at the end of their step, with the runs at a time, the
limit and the load average at the start and end of the step. A run over
half its limit of processor time is marked in that table. The mark does not
fail the step.

Longest runs
------------

The tables come from a ``.ci/run`` made before release 1.0, on a clean
checkout of 8 cores, where the test step ran 8 lines at a time beside the
coverage build and the proofs (load average 2 at its start and 31 at its
end) and the coverage runs ran 8 at a time (load average 12 at their start
and 8 at their end). No run came within half of its 1,200 s limit. The
longest runs of release 1.1 are not recorded here.

.. list-table:: Test step
   :header-rows: 1
   :widths: 50 25 25

   * - Line, seed 1
     - Wall (s)
     - CPU (s)
   * - ``top_ecc_count_saturate`` max
     - 505.1
     - 270.8
   * - ``top_err_count_saturate`` max
     - 490.8
     - 359.6
   * - ``top_dir_accept`` max
     - 201.1
     - 111.8
   * - ``top_qos_weights`` max
     - 184.2
     - 122.9
   * - ``top_amo_replace_order`` max
     - 178.1
     - 81.3
   * - ``top_amo_replace_pass`` max
     - 166.8
     - 147.2
   * - ``top_clear_same_cycle`` max
     - 165.0
     - 131.7
   * - ``top_amo_replace_leaving`` max
     - 163.9
     - 126.5
   * - ``top_amo_replace_once`` max
     - 147.3
     - 114.3
   * - ``top_mem_line_order`` max
     - 139.7
     - 142.5

.. list-table:: Coverage runs
   :header-rows: 1
   :widths: 50 25 25

   * - Line, seed 1
     - Wall (s)
     - CPU (s)
   * - ``top_clear_same_cycle``
     - 235.0
     - 190.9
   * - ``top_dir_accept``
     - 139.6
     - 114.6
   * - ``top_amo_replace_leaving``
     - 129.8
     - 106.2
   * - ``top_amo_replace_pass``
     - 126.0
     - 102.7
   * - ``top_amo_replace_once``
     - 124.0
     - 101.2
   * - ``top_qos_weights``
     - 105.3
     - 85.8
   * - ``top_amo_replace_order``
     - 93.0
     - 78.3
   * - ``top_ecc_two_errors``
     - 85.9
     - 69.1
   * - ``top_set_head_release_window``
     - 81.1
     - 62.4
   * - ``top_mem_line_order``
     - 79.5
     - 67.7

Before the preload, ``top_ecc_count_saturate`` had taken 883 s (623 s of
CPU time) in the coverage build. The saturating count unit bench takes
about 1 s.

Count saturation tests
----------------------

The two count saturation tests run about as many cycles at the maximum set
as at the default set, because both sets have 4,096 directory sets and
every count has 16 bits. We counted the cycles of each phase once, at seed
1, with a copy of the tests that printed them:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Phase
     - Default set
     - Maximum set
   * - ``top_err_count_saturate``: reset, init sweep and 65,575 refusals
     - 69,696
     - 69,696
   * - ``top_err_count_saturate``: 65,575 failed reads and as many failed
       writes
     - 288,965
     - 265,537
   * - ``top_ecc_count_saturate``: reset, init sweep and set-up
     - 4,111
     - 4,111
   * - ``top_ecc_count_saturate``: 130,848 bulk injections
     - 429,446
     - 429,446
   * - ``top_ecc_count_saturate``: scrub passes, events one at a time to
       saturation and the checks after them
     - 35,057
     - 35,057

The refusals come at one request a cycle, which is the request channel's
rate, and every ECC event needs an APB write of ``ERR_INJECT`` of its own
(3.3 cycles an injection with the count reads). Neither test spends
noticeable time in the init sweep or in setting up the larger set:
``top_reset_only`` at the maximum set takes 17 to 47 s of CPU time, its
build included. A cycle at
the maximum set costs about twice the CPU time of one at the default set
(196 s against 100 to 128 s for the error test, on one thread, at a load
average of 37 to 50). The 748 s of wall time in the last ``.ci/run`` were
therefore mostly spent waiting, on the simulator's threads and on the other
work of the machine (see Cuts).

The failed reads and writes are issued at about 0.45 requests a cycle,
because the loop tries one I/O agent per cycle. A loop that tries several,
with the refusals sent between them, could bring the error test down
toward the request channel's bound of about 197,000 cycles, some 45 %
fewer. We have not made this change.

Cuts
----

Nothing was dropped: every line of ``dv/regress.list``, every parameter
set, every mutant row and every check still runs. The following changes
save time.

- Every simulation of the test step, the mutants and ``tb_formal`` runs on
  one simulator thread (``SIM_THREADS``). By default the simulator starts
  one thread per core, and a run then waits on its slowest thread, which on
  a full machine is often not running. ``top_err_count_saturate`` at the
  maximum set took 424 s of wall time and 201 s of CPU time with the
  default threads and 233 s and 196 s with one, side by side at a load
  average of 37 to 50. In the ``.ci/run`` before the change it took 748 s.
  On a machine where other work runs simulations of 8 threads each, a run
  of one thread gets a smaller share of the cores, because the scheduler
  shares them by thread. In the runs of Measured time below, the test
  step's runs got a fifth to a third of a core each and the other
  simulations about one core each.
- Every simulation also runs with one build thread (``SIM_THREADS``). The
  simulator compiles the design on its build threads while the run goes
  on, by default one per core, and a build thread can take as much
  processor time as the simulation thread. At the maximum set that
  compilation costs more than most tests. With one build thread a short
  run ends before its compilation does, and a long one runs slower code
  for longer. The table gives processor seconds of the same commit, run
  side by side or one after the other at the same load. With no build
  thread at all ``top_dir_accept`` took 105 s, and with two 103 s.

  .. list-table::
     :header-rows: 1
     :widths: 50 25 25

     * - Line, seed 1
       - Default (s)
       - One build thread (s)
     * - ``top_flows`` max
       - 41.8
       - 15.6
     * - ``top_dir_accept`` max
       - 99.1 and 148.4
       - 52.5 to 58.3
     * - ``top_random`` max
       - 128.7
       - 53.3
     * - ``top_err_count_saturate`` max
       - 131.0
       - 184.7
     * - ``top_flows`` min
       - 3.2
       - 3.1

  The two count saturation tests at the maximum set are therefore the only
  lines we know of that take longer with one build thread.
- The testbench keeps the keys of its open requests (``open_reqs``) beside
  the request table, which holds every request ever issued under its
  agent and transaction number. The bound check every 1,024 cycles, the
  count of open requests and the search for an open atomic at each
  WriteStash walk those keys alone. ``top_random`` at the maximum set took
  46.7 s instead of 55.8 s, side by side with one build thread each, and
  printed the same log.
- The directory's cover job is split into three tasks, and ``make formal``
  runs them beside the directory's induction (see "Manukau-HN formal
  proofs", Directory pipeline). The single job had been stopped at its
  limit of 1,800 s.

- ``make ci`` starts the coverage build beside the test step
  (``coverage-start``) and waits for it before the coverage runs
  (``coverage-wait``). The build is the same command as in ``make
  coverage``, with a quarter of the cores as compile jobs
  (``COV_BESIDE_JOBS``), because eight simulations at the maximum set take
  some 12 GB beside it. The test tasks no longer form one coroutine, so the
  build compiles at ``-O1`` and its coverage runs take a third of their
  former processor time (see Coverage).
- A mutant row runs its tests one at a time and stops at its first kill.
  The stash rows name up to 14 tests each, most of which used to run after
  the first had killed the row. The mutant step took 4 min 22 s in the
  ``.ci/run`` of ``4753361``, against 15 minutes in the ``.ci/run`` of
  ``8048600``, which had other work beside it (load average 35 to 60).
- The bound checkers of ``dv/sva`` take 40 to 45 % of the simulation time
  of a run at the maximum set (``top_random_init``, seed 1, 24.6 to 26.3 s
  without them against 42.9 to 48.6 s with them, in the same rounds). The
  cost does not follow the checkers' work: rewriting the costliest-looking
  checks to act only on lookup and load cycles made no measurable
  difference, and neither did removing every check of the tracker checker
  while keeping its bind. No cheaper form that keeps every check was found.

  We looked again with one build thread, taking checker files out of a copy
  of ``dv/tb/tb.f`` for ``top_dir_accept`` at the maximum set (the atomic
  job checker stays, because a test reads one of its signals). Nearly all
  of the cost is the FIFO checker, which is bound to each of the 21 FIFOs
  of the maximum set. Runs side by side are paired in the table.

  .. list-table::
     :header-rows: 1
     :widths: 70 30

     * - Checkers, ``top_dir_accept`` max, one build thread
       - Processor time (s)
     * - All
       - 52.5 to 58.3
     * - None
       - 38.0
     * - All but the tracker checker
       - 53.7
     * - All but the other atomic, fill queue and fill ready checkers
       - 59.2
     * - All but the FIFO, RAM, count and response turn checkers
       - 38.3
     * - All but the mesh port checker (beside the row above)
       - 65.1
     * - All but the directory, sharer, snoop, RAS, admission, data buffer,
         memory port and set queue checkers
       - 55.6
     * - All but the FIFO checker
       - 40.8
     * - All but the RAM checker (beside the row above)
       - 65.4
     * - FIFO checker bound with an empty body
       - 40.3
     * - FIFO checker as one clocked block of immediate checks (beside the
         row above)
       - 63.3

  A FIFO checker reduced to its count checks, with or without its data
  ports, or reporting through ``$error`` instead of assertions, took 54 to
  67 s at the same loads. One form without parameters for all 21 FIFOs,
  with data ports of 1,024 bits and the depth as an input, took 62.5 s
  beside 63.8 s for the checker as it is. The cost thus comes with any
  clocked work in the 21 FIFO checkers and not with the form of their
  checks, so the checkers were left as they are.
- The mesh model once visited only agents with flits in flight instead of
  all 272 agents of the maximum set, which saved some 2 % of a maximum-set
  run. Merged with the coverage build's out-of-line helpers, it made nine
  Verilator coverage runs lose the first request of their test, while every
  simulator run passed, so it was taken out. The cause was not found.
- ``make mutants`` runs its rows ``JOBS`` at a time instead of one after
  the other. Each row still has its own copy of ``rtl/`` and ``dv/``. The
  mutated sources of the three proofs are written once before the rows
  start, because the rows would otherwise write the same files at once.
- The equivalence proofs of surviving rows run after all the rows'
  simulations, several at a time. In a run with each proof inside its row,
  beside the other rows' simulations on a machine already at a load average
  of about 90, the proof of M21 reached its limit of 900 s.
- Sharing a compiled testbench or the simulator's cache among the mutants of
  one set was looked at and not done. The simulator compiles and elaborates
  the whole testbench in under 2 s (1.7 s with ``--lint-only`` at the
  default and minimum sets), and the folder named as its cache stayed empty
  in our runs, so there is no saved work to share. A row's time is its
  test's simulation. The cache stays empty because the testbench calls the
  reference model through DPI. A small design with one DPI import was not
  cached, and the same design without it was, as the directory unit bench
  is. Every top-level run therefore compiles the design anew on its build
  threads (see one build thread above).
- The coverage runs of the two count saturation tests preload the counts
  (see Count saturation). ``make test`` still counts from zero.
- ``dv/regress.sh`` starts the longest lines first, by the wall times of the
  last run in its folder, or the maximum set's lines first where it has none.
  ``dv/coverage_run.sh`` orders its runs by the wall time of the same line
  in the last ``make test``. A long line started last would otherwise run
  alone at the end of the step.
- No line at a second seed was dropped. The unit lines at a second seed take
  under 3 s each. Of the top-level ones, seed 2 of ``top_random_errors``,
  seed 3 of ``top_random_backpressure`` and seed 6 of ``top_amo_random`` have
  the reasons given in Runs. Seed 2 of ``top_random`` and of
  ``top_random_contention`` at the minimum set take 4 to 6 s each. No
  measurement shows that they add nothing, and together they cost under a
  minute of one core.
- No coverage run was dropped. Each repeats a ``make test`` line at the
  default set, which is how coverage is measured. How much each run adds to
  the merged coverage has not been measured, which would need the data of
  every run.

Measured time
-------------

``.ci/run`` prints the wall time of ``make ci``, its processor time (user
and system, of every process that make started, the coverage build and
the proofs that run in the background included) and the number of cores.
The test step prints the processor time of its runs.

The ``.ci/run`` of ``1336b96`` on a clean checkout of 8 cores, with an
empty home folder, passed all 526 steps in 83 minutes 54 seconds of ``make
ci`` and took 552 minutes of user and 25 of system time (one-minute load
average 1.2 to 61.7). The test step took about 74 minutes and 494
processor-minutes: 343 for the 124 lines of the maximum set, 120 for the
default set and 31 for the minimum set. The longest runs were the count
saturation tests (423 and 509 s of processor time), ``top_dir_accept`` and
``top_mem_line_order`` (about 470 and 510 s) and the random tests (340 to
410 s each), all at the maximum set. The coverage runs took 45
processor-minutes, and the proofs ran up to 1,844 s of wall time each
beside the tests. On 2 cores that work cannot end within the two hours of
CI.

One build thread per simulation and the keys of open requests (see Cuts)
were measured line by line, each line of ``1336b96`` with the default
build threads side by side with the same line with both cuts, at a
one-minute load average of 25 to 45. The figures are processor seconds.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Line, seed 1
     - Before (s)
     - After (s)
   * - ``top_dir_accept`` max
     - 118.1
     - 61.1
   * - ``top_mem_line_order`` max
     - 142.2
     - 75.5
   * - ``top_qos_weights`` max
     - 128.0
     - 80.6
   * - ``top_amo_replace_pass`` max
     - 109.2
     - 66.5
   * - ``top_amo_random`` max
     - 112.7
     - 53.0
   * - ``top_random_init`` max
     - 57.0
     - 20.6
   * - ``top_ecc_count_saturate`` max
     - 191.8
     - 212.6
   * - ``top_err_count_saturate`` max
     - 259.3
     - 186.3
   * - ``top_random`` default
     - 33.7
     - 24.2
   * - ``top_stash_stream`` default
     - 29.9
     - 13.3
   * - ``top_random_backpressure`` default
     - 29.2
     - 18.5
   * - ``top_flows`` default
     - 12.8
     - 6.9
   * - ``top_err_count_saturate`` default
     - 80.6
     - 79.9
   * - ``top_random`` min
     - 11.0
     - 7.6
   * - ``top_reset_mid_traffic`` min
     - 6.6
     - 6.6
   * - ``top_smoke`` min
     - 3.2
     - 3.7

Every pair printed the same log. The processor time of a run with the
default build threads depends on the load: ``top_err_count_saturate`` at
the maximum set took 131.0 s in an earlier pair, against 184.7 s with one
build thread, while one build thread gave 184.7 and 186.3 s in the two
pairs. The lines of the maximum set other than the count saturation tests
took half their former processor time (418 s against 838 s), the two
count saturation tests 0.9 to 1.2 times it, the default set 0.6 of it
without its count saturation tests (which we take as unchanged) and the
minimum set 0.9. Taken over the figures of ``1336b96``, the test step
would take about 280 to 285 processor-minutes instead of 494, and ``make
ci`` about 365 instead of 577 (63 %), since the coverage runs, the coverage
build and the proofs do not change. This is an extrapolation from the
lines above, and the ``.ci/run`` of the release commit gives the measured
figure. It is short of half, and 365 processor-minutes would take about
three hours on 2 cores.

To fit 2 cores, a run must stay near 200 processor-minutes. Of the work
that remains, the maximum set's lines are the one part large enough to
make the difference alone:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Part of ``make ci``
     - ``1336b96`` (min)
     - With the cuts (min, estimated)
   * - Maximum-set lines other than the count saturation tests (122)
     - 328
     - 163
   * - Count saturation tests at the maximum set (2)
     - 15.5
     - 14 to 19
   * - Default-set lines (136)
     - 120
     - 76
   * - Minimum-set lines (130)
     - 31
     - 27
   * - Coverage runs
     - 45
     - 45
   * - Coverage build, proofs, mutants, lint and elaboration
     - 38
     - 38 or less

Without the lines of the maximum set, a run would take about 185 to 190
processor-minutes, which 2 cores can take within the limit only with
nothing else on the machine. No line has been moved out of ``make ci``.

The ``.ci/run`` of the release 1.1 commit ``46f7f0a`` on a clean checkout
of 8 cores, with nothing else on the machine, passed all 526 steps in 30
minutes 11 seconds of ``make ci`` (one-minute load average 5 to 51). The
test step took about 22 minutes after 74 s of lint, the mutant step 4
minutes 48 seconds, and the coverage runs and report the last 2 minutes, while the
proofs and the coverage build ran beside the test step and ended within
it. The longest test run was ``top_err_count_saturate`` at the maximum
set, 371 s of wall time and 285 s of processor time, under a quarter of
its limit. The run before it, of commit ``4753361``, which differed only in
the mesh model taken out above, took 45 minutes 52 seconds under the same
conditions (test step 32 minutes) and failed nine coverage runs, which is
why that mesh model was taken out. The run after it, of ``fd9669e``, whose
changes since ``46f7f0a`` are documents only, also passed all 526 steps, in
30 minutes 56 seconds (load average 5 to 52).

The ``.ci/run`` of the release 1.0 commit took 57 minutes 36 seconds of wall
time and 364 minutes of CPU time on a clean checkout of 8 cores, and all
455 steps passed. The layout and its equivalence check ran beside it for
its first 50 minutes, so the tests shared the cores with them (load average
48 to 58 when read). The longest test run, ``top_err_count_saturate``
at the maximum set, took 660 s of its 1,200 s limit. An earlier run on the RTL before the release changes, with nothing
beside it, took 27 minutes 17 seconds.

The ``.ci/run`` of the commit before the cuts of one simulator thread, the
split directory cover job and processor-time limits took 65 minutes 24
seconds on a clean checkout of 8 cores, at a load average of 40 to 53. 454
steps passed, and the directory's cover job was stopped at its limit of
1,800 s. The test step took about 48 minutes, and its longest runs were
``top_err_count_saturate`` and ``top_ecc_count_saturate`` at the maximum
set (748 and 729 s of wall time).

Two earlier ``.ci/run`` on clean checkouts with the first of these cuts
gave no time. The machine was shared with other work, at a one-minute load average
of 33 to 126 in the first run and 74 to 155 in the second
(``build/load.txt``), while CI itself keeps about 8 to 24 processes
runnable. The first run, of commit ``f9ecbee``, was stopped after 33
minutes, once the directory's induction and the fill order's bounded job
had been stopped at the wall limit of 1,800 s then in force, with about
40 s of processor time each. By then 39 of the 350 test lines had run and
passed, and the three directory cover jobs had passed. In the second run,
of commit ``6d0ed13``, the test step was ended by a signal from outside the
run after about 53 minutes, when 53 of the 350 test lines had run and
passed. The runs already started went on, and 74 lines had passed and none
had failed after 80 minutes, when 17 of the 20 formal steps had passed with
none failed. At that rate the test step alone would take several hours.

Coverage
========

``make coverage`` builds the testbench with Verilator 5.052 (line, branch
and covergroup coverage), runs the top-level lines of ``dv/regress.list`` at
the default set, except listed known issues, merges the results and reads
them with ``dv/coverage.py``. The minimum and maximum sets and the directory
unit tests are not part of it. Every run must pass as it does in the
simulator, except a line marked ``known-coverage``, whose failure under
Verilator is a listed known issue. The line still runs and must pass in
``make test``. No line is marked so now. Every checker runs in both
simulators. Verilator 5.052 gives every iteration of a generate loop the
``$past`` and ``|=>`` history of the first iteration's own nets (those
declared inside the loop), so the checkers apply these only to signals
declared outside the loop. The step fails when line or branch coverage of ``rtl/`` is under
90 %, when a cover bin was never hit and is not excluded, or when an
exclusion matches nothing. Unreached lines, branches and bins are listed in
``merged.dat.missed.txt`` of the run's folder. Each ``make coverage``
writes a folder of its own under ``build/coverage/`` (date, time and the
process number of make, or ``COV_DIR``), and ``build/coverage/latest``
points to the last one started. The step stops with a failure if its folder
holds a marker of a run whose make is still alive.

The first ``make coverage`` run on the RTL with the RAS unit and the
far-atomic engine (in ``.ci/run``, every default-set top-level test passing
under Verilator) measured the first row below. The coverage of release 1.0,
measured later, is in Sign-off. The second row comes from the
steps of ``make coverage`` run one by one (the same Verilator build, then
``dv/coverage_run.sh`` and ``dv/coverage.py``), after the data buffer fix
for operand beats and with the tests of ``dv/tb/tb_tests_amo2.svh``. Of its
79 runs, 78 passed. ``top_err_count_saturate`` stopped at the first error of
the ``RREADY`` check and left no coverage data. It passes since the memory
port change above and runs in ``make coverage`` again.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Lines
     - Branches
     - Cover bins hit
   * - ``make coverage``
     - 2108 of 2110 (99.9 %)
     - 1042 of 1044 (99.8 %)
     - 250 of 251
   * - steps of ``make coverage``, 78 runs
     - 2106 of 2110 (99.8 %)
     - 1042 of 1044 (99.8 %)
     - 251 of 251

Release 1.1 first failed to build for coverage. Verilator inlines every
task into its caller, so all tests and helpers became one coroutine of
127 MB of C++, which no split option divides and whose compile reached
11.6 GB at ``-O0``. The kernel killed it twice on the shared machine. The
test dispatchers and the most called helpers (``fail``, ``end_test``,
``issue``, the APB tasks, the wait tasks) are now marked
``no_inline_task``, so each suite's tests form a coroutine of their own.
The C++ shrank from 199 MB to 89 MB, the build compiles at ``-O1`` with its
largest compiler job at 1.9 GB, and the 114 default-set runs take 1,245 s
of processor time instead of 3,821 s. Every one of the 2,453 coverage
points had the same count in the two builds over all 114 runs. The tasks
that are no longer inlined read module variables, so ``dv/coverage.vlt``
waives Verilator's IMPURE warning for the testbench. Its manual warns that
this may change results, which the comparison above rules out for the
present tests only.

``make coverage`` of release 1.1 (measured in the ``.ci/run`` of the
release commit, see Sign-off) reaches every stash line and branch
(``mkh_trk_stash`` 37 of 37 lines and 20 of 20 branches, and the stash
decisions of ``mkh_dir_resolve``) and every bin, the stash bins of
``cg_stash_offer`` and ``cg_stash_fallback`` included. The three lines and
three branches not reached cannot be reached at the default set:

- ``mkh_dir_resolve``, the fall-through of the request decode after
  ``req_atomic``, since every lookup carries one of the decoded opcodes.
- ``mkh_trk_oarb``, the padding of the arbiter tree for a request count
  that is not a power of two, which the default set's counts are not.
- ``mkh_ras_seq``, the default arm of the flush sequencer's state decode.

``dv/coverage_run.sh`` passes the ``random-state`` flag of
``top_random_init`` on as ``+verilator+rand+reset+2``, so that Verilator
draws the start values from the line's seed (``+verilator+seed``). It draws
every four-state variable without an initial value, those of the testbench
included, where the simulator draws those of ``mkh_home`` alone. Against a
start from zeros, the run reached 260 of its 2,455 coverage points a
different number of times, and it passes.

Line and branch coverage is counted on ``rtl/`` only (``dv/coverage.vlt``).
The bin not hit in the first run is a SnpInv to an agent with a WriteBack
outstanding (``inv_x_write_back``). It needs the WriteBack to leave the
input buffer after a forward from its write-back buffer, ``NUM_PTRS+1``
more readers and a broadcast ReadUnique, which ``top_writeback_snoop_inv``
arranges. That test alone hit the bin six times (once a round), and it is
no longer marked ``known`` in the exclusions file.

Mutants
=======

``dv/mutants/table.tsv`` holds 136 deliberate one-line faults. The first 30
were drawn once by ``dv/mutants/draw.py`` with shuf from the RTL lines on
which one of its operators applies, half from control lines, and 106 more
were added for the units that joined later and for the lines that release
1.1 changed, each set committed before any run:

- four for the RAS unit (M31 to M34, in proportion to its 101 of 779
  candidate lines),
- six for the far-atomic exec (M35 to M40),
- eight for the rest of the far-atomic engine (M41 to M48),
- one for the shared saturating count of the RAS unit (M49, see below),
- five for the far-atomic ALU (M50 to M54, seed word ``amo-alu``),
- three for the far-atomic ALU after its rewrite (M55 to M57, seed word
  ``amo-alu-lane``),
- four for the pipelined job unit of the far-atomic engine (M58 to M61, seed
  word ``amo-job-pipeline``, two control and two data lines),
- two each for admission, the data buffer, the mesh port, the sharer encoder
  and the tracker output stage (M62 to M71, seed words ``unit-share-<unit>``),
- four for the top of the far-atomic engine and two each for the find-first,
  its tree, the pseudo-LRU, the RAM wrapper, the round-robin arbiter, its
  prefix OR, the SECDED encoder and the SECDED corrector (M72 to M91, seed
  words ``unit-rest-<unit>``), the last units that had no rows,
- two each for the memory port and the RAS unit (M92 to M95, seed words
  ``gone-line-<unit>``), whose rows M05 and M32 had lost their lines,
- twenty over the lines that release 1.1 added or rewrote (M96 to M115,
  seed word ``release-1.1-changed``, see Release 1.1 below),
- twenty over the lines that release 1.2 added or rewrote (M116 to M135,
  seed word ``release-1.2-changed``, see Release 1.2 below),
- one written by hand for the mend of the far-atomic issue stage (M136,
  see Release 1.2 below).

Before the ALU draws the script skipped every declaration line. It now also
takes a net declared with its assignment (``wire x = ...``) and mutates only
the part after the ``=``. The first ALU draw asked for six rows, half from
control lines, but the ALU had only two control lines, so it gave five, none
of them on a declaration line. The ALU then moved from a 16-bit chunked add
and compare to an add and subtract on the lane in place, and the lines of
M50 to M54 went with it. They are listed in ``dv/mutants/gone.tsv``. The
rewritten ALU has ten candidate lines and no control line, so the second
draw, again asked for six rows, gave three, all on declaration lines.

The draws of M72 to M95 ran one unit at a time. The find-first has no
control line and the SECDED corrector has no data line, so each of them was
asked for four rows and gave two. The SECDED syndrome unit and the top of
the home node have no line on which an operator applies, so they have no
rows. The prefix OR, which the arbiter and the tracker output stages share,
joined ``dv/mutants/units.txt`` for this draw.

Rows follow their lines when other changes move them. A row whose line is
gone, or whose mutant does not build, stays in the table and is named with
its reason in ``dv/mutants/gone.tsv``, which the script reports as gone, not
as a kill.
Each row names the test or tests that run it, and ``make mutants`` applies
every row to a copy of the RTL and runs them, ``JOBS`` rows at a time (all
cores by default), each in its own copy and with its tests one after the
other. The first test that fails after it began kills the row, and the
row's later tests are not run. A failing assertion counts as a failing
test. The ALU rows run
``amo_ops`` and ``amo_random`` of the exec unit testbench and
``top_amo_ops`` and ``top_amo_random``, all at the minimum set.

The last full run of ``make mutants``, the rows of ``mkh_mem_port.v`` and
the proofs of M21 and M29 run again after the memory port and op arbiter
changes that followed it, and the rows of ``mkh_amo_slots.v`` run again
after the replacement change, gave these results for the 57 rows:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Result
     - Rows
     - Which
   * - Killed
     - 45
     - all rows not named below
   * - Proved equivalent
     - 3
     - M18, M21 and M29 (``dv/mutants/proved.tsv``)
   * - Waived
     - 2
     - M13 and M25, with their reasons in ``dv/mutants/waived.tsv``
   * - Open
     - 0
     - none of these 57 rows
   * - Line gone
     - 7
     - M05, M32 and M50 to M54 (``dv/mutants/gone.tsv``)

M58 to M71 came after that run. They ran through ``dv/mutants/run.sh`` on a
table holding only these rows, with the same tests, proofs and lists as
``make mutants``. The testbench file list of those runs left out two
checkers, ``mkh_amo_slots_sva.sv`` and ``mkh_fill_queue_order_sva.sv``,
which were written for the earlier job unit and fail on the current one.
The results were:

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Row
     - Unit
     - Result
   * - M58, M59
     - ``mkh_amo_job.v``
     - killed by ``top_amo_miss_flows`` (minimum set)
   * - M60
     - ``mkh_amo_job.v``
     - proved equivalent (``amo_job_base.sby`` and ``amo_read_return.sby``,
       see "Manukau-HN formal proofs", Equivalent mutants)
   * - M61
     - ``mkh_amo_job.v``
     - killed by ``top_amo_copy_behind_queue`` (minimum set)
   * - M62 to M66
     - ``mkh_admit.v``, ``mkh_dbuf.v``, ``mkh_mesh_port.v``
     - killed by ``top_random`` (minimum set)
   * - M67
     - ``mkh_mesh_port.v``
     - killed by ``top_retry_qos`` (minimum set), after the field-value
       checks came in
   * - M68, M69
     - ``mkh_sharer_enc.v``
     - killed by ``dir_random`` (minimum set)
   * - M70
     - ``mkh_trk_oarb.v``
     - killed by ``top_random`` (minimum set)
   * - M71
     - ``mkh_trk_oarb.v``
     - proved equivalent (``oarb_one_class.sby``, see "Manukau-HN formal
       proofs", Equivalent mutants)

Four of them survived their first tests. We handled them as follows:

- M61 makes every lookup that advances bind its tracker to a line, and every
  bind-kind job with a hit bind whether or not it advances. Of the 35
  far-atomic, flow and random tests at the minimum set, 12 kill it and 23,
  ``top_amo_miss_flows`` and ``top_random`` among them, do not. In
  ``top_amo_copy_behind_queue`` it returns wrong atomic results and fails a
  job unit assertion, and its row now names that test.
- M71 sets the high-class index of a one-class output stage. Every
  one-class instance ties its high requests to zero, so the index is never
  read, and a miter proves the stage equal to the original at its ports.
- M60 resets the beat pick's round-robin base to the last entry. It survived
  all 35 of those tests. The first table entry after a reset is always a
  fill, which is ready at once, so the first pick sees one request and the
  base cannot matter. ``formal/mutants/amo_job_base.sby`` proves this with
  two assumptions, and each is proved of the unit that drives it. Its
  ``slots`` task shows that the line table reports no hit before its first
  fill, and ``formal/mutants/amo_read_return.sby`` shows that the home
  buffer (``mkh_amo_exec``) and the data buffer (``mkh_dbuf``) return no
  read data before their first accepted read. Without the second
  assumption pdr returns a counterexample with unrequested read data. The
  row is listed in ``dv/mutants/proved.tsv``, so ``make mutants`` runs these
  four jobs when the mutant survives its test and counts the row as proved
  only if all of them pass.
- M67 sets the ``htxn`` field of admission responses to all ones. The
  interface gave that field no meaning in RetryAck, CreditGrant and request
  errors, so no test written from it could check the value, and the ports
  differ, so no equivalence proof exists. It was open until the interface
  made every field without meaning in a message from the home zero and the
  monitors checked it (see Port checks). Run alone through
  ``dv/mutants/run.sh``, it is now killed by ``top_retry_qos`` at the
  minimum set, whose RetryAcks and CreditGrants carry ``htxn`` 15, and its
  row names that test. ``top_random`` also checks the field, but it failed
  on the RTL of that time, which did not yet drive zero in every such
  field, so the row was moved to a test that passed there.

M72 to M95 ran through ``dv/mutants/run.sh`` on a table holding only these
rows, three rows at a time, with the same tests, proofs and lists as
``make mutants``. The results were:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Row
     - Unit
     - Result
   * - M72, M73, M75
     - ``mkh_amo.v``
     - killed by ``top_amo_replace`` (minimum set)
   * - M74
     - ``mkh_amo.v``
     - killed by ``top_amo_ops`` (minimum set)
   * - M76, M77
     - ``mkh_find_first.v``
     - killed by ``top_random`` (minimum set)
   * - M78
     - ``mkh_find_first_tree.v``
     - does not build, listed in ``dv/mutants/gone.tsv``
   * - M79
     - ``mkh_find_first_tree.v``
     - killed by ``top_random`` (minimum set)
   * - M80
     - ``mkh_plru.v``
     - does not build, listed in ``dv/mutants/gone.tsv``
   * - M81
     - ``mkh_plru.v``
     - proved equivalent (``plru_start.sby``)
   * - M82
     - ``mkh_ram_1r1w.v``
     - killed by ``top_random`` (minimum set)
   * - M83
     - ``mkh_ram_1r1w.v``
     - proved equivalent (``ram_pad.sby``)
   * - M84
     - ``mkh_rr_arb.v``
     - killed by ``top_random`` (minimum set) with the response turn checker
   * - M85
     - ``mkh_rr_arb.v``
     - proved equivalent (``arb_reset.sby``)
   * - M86, M87
     - ``mkh_rr_arb_below.v``
     - killed by ``top_random`` (minimum set)
   * - M88 to M91
     - ``mkh_secded_enc.v``, ``mkh_secded_cor.v``
     - killed by ``dir_ecc`` (minimum set)
   * - M92, M93
     - ``mkh_mem_port.v``
     - killed by ``top_random`` (minimum set)
   * - M94, M95
     - ``mkh_ras.v``
     - killed by ``top_regs`` (minimum set)

Five of them survived their first tests, and two did not build:

- M74 leaves CAS out of the engine's test for an atomic allocation, so a CAS
  never writes its request fields and reads those of an earlier request.
  ``top_amo_replace`` sends no CAS. ``top_amo_ops`` and ``top_amo_random``
  at the minimum set both kill it with wrong CAS results and the cycle
  watchdog, and the row now names ``top_amo_ops``. The engine top's line in
  ``dv/mutants/tests.map`` names both tests for later draws.
- M84 moves the arbiter's pointer in every cycle with a request, not only
  when the grant is taken. The data buffer, the memory port and the snoop
  turn drive ``advance`` with the OR of the requests, where this changes
  nothing. The mesh port's response output drives it with the credit, so
  during a credit stall the pointer walks on, and one source can be served
  twice while another waits. The interface requires that output to
  alternate round robin among admission, Evict completions and trackers, and
  nothing checked it. ``dv/sva/mkh_rsp_turn_sva.sv`` now asserts that no
  source is served twice while another waits (``a_rsp_round_robin``). On
  M84 it fails in ``top_random`` and ``top_random_backpressure`` at the
  minimum set. On the RTL, every top-level line of ``dv/regress.list`` at the
  minimum and default sets passed with it (through ``dv/regress.sh``), and
  so did 69 of the 94 lines at the maximum set. The other 25 maximum-set
  lines, mostly RAS, flush, scrub and bound tests, have not run with it.
- M81 resets the victim walk's way to all ones before the walk. The walk
  writes every bit of the way, so the value is never seen. A miter of the
  unit proves all outputs equal at 2, 4, 8 and 16 ways.
- M83 writes ones to the pad bits of the last register file column, above
  ``WIDTH``. Their mask bits are clear, so the register files keep them, and
  the read path drops them. The miter keeps the register files as black
  boxes and proves that both copies drive every register file pin alike,
  apart from write data under a clear mask bit. It runs at every padded
  geometry of the three sets and the layout set: the data buffer at the
  minimum set (32 by 256), the directory (64 by 195, 4096 by 1039, 4096 by
  1759 and 512 by 1103) and the snoop job RAM (64 by 88 and 128 by 134). The
  proof rests on the write mask of the register files as the models in
  ``dv/macros`` implement it.
- M85 resets the arbiter's pointer to no requester instead of all of them.
  Either pointer picks the lowest request and moves to the same place when
  the grant is taken, so the two arbiters cannot be told apart. A miter
  proves grant and index equal from the cycle after the first reset for 2,
  3, 4 and 16 requesters.
- M78 and M80 invert generate conditions, and the copies do not elaborate
  (a level-0 reference in the find-first tree and a zero-width part-select
  in the pseudo-LRU update). They are listed in ``dv/mutants/gone.tsv``.

As a check of each check, every new miter failed on a copy with a real
change (the first way bit of the walk cleared, one write data bit
inverted, M84's fault in the arbiter). Those copies are not kept.

Release 1.1
-----------

Release 1.1 added cache stashing (the tracker's stash unit
``mkh_trk_stash.v`` and changes to the tracker, its entries, admission, the
mesh port, the snoop engine, the directory pipeline and the RAS unit) and
rebuilt the far-atomic ALU around 8-bit blocks whose carries the commit
stage chains. ``draw.py --changed e690194`` keeps only the candidate lines
on the added side of ``git diff -U0 -w`` from the release 1.0 commit, so a
line whose white space alone changed is not drawn. The draw also skips a
line whose text is already a row of the table, so a row that moved is not
drawn twice. Of the 129 changed candidate lines (50 control, 79 data), 125
were free (48 and 77), and the draw took ten of each with the seed word ``release-1.1-changed`` (M96
to M115). The rows were committed before any of them ran. For this draw
``dv/mutants/tests.map`` sends the stash units (the tracker, its entries,
its stash unit, the snoop engine, admission and the mesh port) to the
twelve stash tests and ``top_random``, the directory pipeline units to
``dir_stash``, ``dir_stash_evict``, ``dir_random`` and three stash tests,
and the far-atomic exec to its unit tests and the two top-level ALU tests,
all at the minimum set. The tracker's stash unit joined
``dv/mutants/units.txt``.

Before the run, the old rows were checked against the new RTL:

- M55's whole-lane compare went with the block ALU and is listed in
  ``dv/mutants/gone.tsv``. The compare lives on as a per-block test of the
  masked difference against zero, which has no row.
- The texts of M08, M13 and M33 occur twice in their files, so their rows
  name their new line numbers. Each was matched to its line of release 1.0
  by the lines around it.
- No other row lost its line. Every other moved row was found by its
  unique text.

``make mutants BUILD=build-closure JOBS=3`` ran over all 115 rows on commit
``40747fe`` (the release 1.1 RTL of the stash branches). The new test and
the row changes below were committed while it ran and reached only rows
that do not use them. It ran at a load average
of 90 to 140 from the other work on the machine. It took 65 minutes and
reported 91 rows killed, 8 proved equivalent (the proofs of M18, M21, M29,
M60, M71, M81, M83 and M85 all passed again), 2 waived, 10 gone and 4
survived, with no row left without a result. The four survivors were
handled as follows:

- M84 (the round-robin arbiter moving its pointer on any request) survived
  ``top_random`` at the minimum set, which had killed it in release 1.0.
  The random mix now includes WriteStash, so the run differs, and why it no
  longer reaches a credit stall with the pointer walking was not looked at.
  ``top_random_backpressure`` at the minimum set kills it with
  ``a_rsp_round_robin`` and passes on the RTL, and the row now names both
  tests.
- M99 lets a victim snoop job leave the tracker whenever the snoop engine is
  ready, so when a victim job and a stash offer wait in the same cycle and
  the offer has the turn, the victim job is lost. Its sharers are never
  invalidated and the victim holds its line for good. None of its 13 tests
  failed on it. ``top_stash_victim_turn``
  (``dv/tb/tb_tests_stash_mut.svh``) fills a set with shared lines and sends
  a miss there and a full-line WriteStash to another set at offsets of -16
  to 4 cycles, ending each round with a second victim so that the next
  meeting gives the offer the turn. It then writes every line that went
  through the full set from another agent and loads every copy left. On
  M99 the write to the victim's line never completes and the stale copy
  fails its load. The test passes on the RTL at the minimum and default
  sets. It was not run at the maximum set, so it has no line there. A
  monitor in a scratch copy of the testbench (not kept) saw the two jobs
  meet with the offer's turn once in the run at the minimum set, so the
  kill rests on a single meeting and can be lost to a timing change. The
  testbench cannot see the meeting at the ports, so nothing checks that it
  still happens.
- M103 sets the CompData state field of the two victim slots of the
  tracker's CompData output stage. The tracker ties those slots' requests
  to zero and reads the field nowhere else.
  ``formal/mutants/cd_idle.sby`` proves the stage's grants, held bits and
  valid equal, and its index and data equal while valid, for any payload
  in the idle slots, at the widths of the three sets. The data buffer
  queues the request only while valid. As a check of the check, the miter
  fails at the minimum set when the idle slots may request. The row is
  listed in ``dv/mutants/proved.tsv``.
- M113 makes the snoop engine treat the first victim tracker's job as a
  request tracker's, which also writes it to that tracker's row of the
  request-job RAM. Victim jobs issue from their own registers and request
  trackers read only their own rows, so the row is never read.
  ``formal/mutants/snoop_vic_job.sby`` proves the snoop engine's outputs
  equal to the mutant's by induction at the miter size of "Manukau-HN formal
  proofs" (Equivalent mutants). At the default set yices gave no result in
  330 s, and the task now runs with bitwuzla, which closes it in about 2
  minutes of processor time. The miter fails, as it must, when the issue stage takes the first
  victim tracker for a request tracker. The row moved from
  ``dv/mutants/open.tsv`` to ``dv/mutants/proved.tsv``.

M84, M99 and M103 then ran again with their present tests and proof
through ``dv/mutants/run.sh`` on a table holding only these rows, on the
same RTL with the new test (commit ``5d5071d``). M84 and M99 were killed
and M103 was proved equivalent. So the table stood at 93 rows killed, 9
proved equivalent, 2 waived, 10 gone and 1 open (M113). ``make mutants``
reports an open row as a known issue from ``dv/mutants/open.tsv`` and does
not fail on it. The reasons of the two waivers (M13 and M25) were not
checked again against the stash changes. The stash branches merged after
these runs changed the far-atomic job unit (``mkh_amo_job.v``) only. The
whole table, M58 to M61 on the changed unit included, then ran in ``make
mutants`` in the ``.ci/run`` of ``8048600`` with the same counts (see
Sign-off).

M113 then ran alone through ``dv/mutants/run.sh`` with its proof, from a
table holding only that row. All 13 of its tests passed on the mutant at the
minimum set, and both proof tasks passed (224 s for ``min``, 195 s for
``read_fault``), so the row came out proved equivalent. The row now also
runs its default-set task and a fault task at that size. ``make mutants``
over the whole table then gave 93 rows killed, 10 proved equivalent, 2
waived, 10 gone and none open, in the ``.ci/run`` of the release commit
(see Sign-off).

Release 1.2
-----------

Release 1.2 added the coarse-vector overflow mode (coarse entries in the
directory pipeline and the sharer encoder, and coarse jobs in the snoop
engine). The draw with the seed word ``release-1.2-changed`` took ten
control and ten data lines from the lines that the release added or
rewrote, and the rows were committed before any of them ran. Seventeen fell
in the snoop engine, two in the sharer encoder and one in the directory
resolve stage. For this draw ``dv/mutants/tests.map`` sends the snoop
engine to the four coarse tests of the snoop unit bench, ``top_random_coarse``,
the twelve stash tests and ``top_random``, and the directory units to the
coarse tests of the directory unit bench ahead of their earlier tests, all
at the minimum set.

The rows ran through ``dv/mutants/run.sh`` on a table holding only M116 to
M135, two rows at a time, with the same lists and proofs as ``make
mutants``, on a testbench that already held the coarse random and
directed tests. The results were:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Row
     - Unit
     - Result
   * - M116
     - ``mkh_dir_resolve.v``
     - killed by ``dir_coarse_ops`` (minimum set)
   * - M118, M126
     - ``mkh_sharer_enc.v``
     - killed by ``dir_coarse_ops`` (minimum set)
   * - M117, M120, M123, M125, M127 to M131, M134, M135
     - ``mkh_snoop_eng.v``
     - killed by ``snoop_coarse`` (minimum set)
   * - M119, M121, M122, M124
     - ``mkh_snoop_eng.v``
     - killed by ``snoop_mixed`` (minimum set)
   * - M132, M133
     - ``mkh_snoop_eng.v``
     - proved equivalent (``snoop_idle.sby``)

Every control row was killed by the first coarse test of its unit bench, or
by ``snoop_mixed`` for the broadcast start and jump lines, which only a
broadcast with an excluded agent reaches. Eight data rows were killed the
same way. Two data rows survived all 18 of their tests:

- M132 resets the issue stage's new-snoop flag to one. In the first cycle
  after a reset a coarse snoop may then count into the tracker named by the
  unreset issue registers. Every tracker is idle in that cycle, and an idle
  tracker's ack count is not read and is loaded again when its next job
  starts.
- M133 resets a tracker's coarse flag to one. The flag is read only
  together with the busy flag, which reset clears, and every job start loads
  both.

Neither fault reaches a port, so no test can kill them.
``formal/mutants/snoop_idle.sby`` proves the snoop engine's outputs equal
to each mutant's by 2-step induction at the miter size and the default set.
Its invariants hold every register and RAM row equal, except the new-snoop
flag in the cycle after a reset and a tracker's ack count and coarse flag
while the tracker is idle. As a check of the check, its ``count_fault``
task fails on M129's fault, a coarse job that starts with a full ack count.
Both rows are listed in ``dv/mutants/proved.tsv`` with these jobs, and a
second run of ``dv/mutants/run.sh`` on a table of M132 and M133 alone
passed all 18 tests of each row and then all three proof tasks of each, so
both came out proved equivalent. Each default-set task took about three
minutes. So the twenty rows stand at 18 killed and 2 proved equivalent, with
no new waiver and no row gone.


The whole table then ran in ``make mutants`` in the ``.ci/run`` of
``ef5740d``, where five rows failed: M33's line had moved with the new
overflow mode register, the proofs of M21 and M29 no longer built because
their directory harness (``formal/mutants/dir_env.sv``) lacked the overflow
mode input and the two-bit job mode, and M84 and M89 survived their
minimum-set tests. The minimum set's stream of ``top_random_backpressure``
changed, and its entry grew by two bits, so the faults of the arbiter's
pointer (M84) and of the SECDED encoder's coverage table (M89) no longer
showed there. Why was not looked at. Run one row at a time against more
tests, M84 is killed by ``top_random_backpressure`` at the default set and
M89 by ``dir_ecc`` at the maximum set, and the rows now name those tests
after their earlier ones. With M33 on its new line and the harness tied to
counted overflow, ``make mutants`` on a clean checkout of ``65a1693``
gave 111 killed, 12 proved equivalent, 2 waived and 10 gone, none open.

M136 came with the mend of the far-atomic issue stage, whose error reply
of a failed fill marked busy the home buffer line that its tracker had last
bound. It puts the old condition back on line 225 of ``mkh_amo_issue.v``
(``stage_valid_reg`` in place of ``stage_issue``) and names
``top_amo_error_reply_slot`` at the minimum and default sets. Run alone
through ``dv/mutants/run.sh``, it was killed by the minimum-set run, in
which ``a_write_idle`` failed eleven times.

Results
-------

The table now stands as below, from the ``make mutants`` run of release
1.1, the runs of M84, M99, M103 and M113 that followed it, and the run of
M116 to M135 and of M136 (see Release 1.2).
``mkh_secded_syn.v`` and ``mkh_home.v`` have no candidate line and no
rows.

.. list-table:: Rows by unit
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Unit
     - Rows
     - Killed
     - Proved
     - Waived
     - Open
     - Gone
   * - ``mkh_admit.v``
     - 3
     - 3
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_amo.v``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_amo_alu.v``
     - 8
     - 2
     - 0
     - 0
     - 0
     - 6
   * - ``mkh_amo_exec.v``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_amo_flow.v``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_amo_issue.v``
     - 5
     - 5
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_amo_job.v``
     - 4
     - 3
     - 1
     - 0
     - 0
     - 0
   * - ``mkh_amo_slots.v``
     - 3
     - 3
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_dbuf.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_dir.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_dir_commit.v``
     - 2
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``mkh_dir_match.v``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_dir_resolve.v``
     - 3
     - 3
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_fifo.v``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_find_first.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_find_first_tree.v``
     - 2
     - 1
     - 0
     - 0
     - 0
     - 1
   * - ``mkh_mem_port.v``
     - 8
     - 7
     - 0
     - 0
     - 0
     - 1
   * - ``mkh_mesh_port.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_plru.v``
     - 2
     - 0
     - 1
     - 0
     - 0
     - 1
   * - ``mkh_ram_1r1w.v``
     - 2
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``mkh_ras.v``
     - 5
     - 4
     - 0
     - 0
     - 0
     - 1
   * - ``mkh_ras_seq.v``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_rr_arb.v``
     - 2
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``mkh_rr_arb_below.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_sat_count.v``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_secded_cor.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_secded_enc.v``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_sharer_enc.v``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_snoop_eng.v``
     - 24
     - 20
     - 3
     - 1
     - 0
     - 0
   * - ``mkh_trk.v``
     - 3
     - 2
     - 1
     - 0
     - 0
     - 0
   * - ``mkh_trk_entry.v``
     - 14
     - 12
     - 2
     - 0
     - 0
     - 0
   * - ``mkh_trk_oarb.v``
     - 2
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``mkh_trk_stash.v``
     - 6
     - 6
     - 0
     - 0
     - 0
     - 0
   * - ``mkh_victim_eng.v``
     - 3
     - 2
     - 1
     - 0
     - 0
     - 0
   * - All units
     - 136
     - 112
     - 12
     - 2
     - 0
     - 10

.. list-table:: Rows by class
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Class
     - Rows
     - Killed
     - Proved
     - Waived
     - Open
     - Gone
   * - Control
     - 67
     - 59
     - 1
     - 1
     - 0
     - 6
   * - Data
     - 69
     - 53
     - 11
     - 1
     - 0
     - 4

The rows M72 to M95 ran twice through ``dv/mutants/run.sh`` on a table of
these rows only. The first run, three rows at a time and before M74 and M84
had their present tests, took 82 s of wall time, with 0.3 to 30.5 s of
simulation per row (208 s together). The second run, one row at a time on a
machine at a load average of about 80, settled every row as in the tables
above in 908 s. Its simulations took 660 s of wall time and 243 s of CPU
time, and the proofs of M81, M83 and M85 took 15, 68 and 11 s, each row's
tasks one after the other. The whole table ran again in ``make mutants``
for release 1.1 (see Release 1.1).

Notes on single rows:

- M21 and M29 are proved equivalent again. Their entry miter had stopped
  closing because its environment did not know that an atomic's second pass
  is a clear, so pdr could send a clear result to an entry with no pass in
  flight (see "Manukau-HN formal proofs", Equivalent mutants).
- M46 leaves the round-robin start of the atomic issue pick on the last
  winner instead of one past it. The winner does not request in the next
  cycle, because its tracker marks the atomic issued at the grant. It
  requests again only after it has been freed and allocated to a new atomic,
  and if that happens at a pick where another tracker also requests, the
  mutant picks it first. So no equivalence proof can exist. The swapped
  atomics are on different lines, whose order the interface leaves free, and
  the scoreboard accepts both orders. The atomic checker therefore asserts
  the round-robin rule of the architecture (``a_issue_round_robin`` in
  ``dv/sva/mkh_amo_sva.sv``: the tracker picked last is passed over while
  another tracker requests), and ``top_amo_issue_tie`` arranges the case. On
  M46 the assertion fails in that test at the minimum and default sets.
  Before that test was written, ``top_amo_random`` at the minimum set
  reached the case once with seed 1, which depends on the exact timing of
  the run.
- M51, before its line went, let the ALU's carry loop write one bit past its
  carry vector, which has no effect. It survived its four tests and was
  proved equivalent by a single-step miter of the ALU, which left with the
  line.
- M47 never marks a home buffer line as leaving. It was killed by
  ``top_amo_replace`` until the engine change after which the issue pick
  reads only the registered leaving lines, and then survived 18 runs of the
  far-atomic, flush and random tests at the three sets. An assertion that a
  new replacement never names a line that a home-owned victim is taking out
  then failed on the design too, in ``top_amo_replace_once``. The cause was
  in the design. The leaving mark and the replacement candidate are both
  registered, so a replacement could start in the victim's D4 cycle or the
  cycle after it. It named the leaving line, which D3 bounced with
  ``BNC_SET_BUSY``, or, when the victim's line was not the least recently
  used, it sent a second line to memory for a fill that the leaving line
  would have served. The engine now starts no replacement in those two
  cycles. The atomic checker follows the leaving lines from the victims
  and asserts that a new replacement names none of them
  (``a_replace_not_leaving``) and that one started for a fill finds none
  (``a_replace_waits_leaving``). M47's row runs ``top_amo_replace_leaving``
  at the minimum set, in which both assertions fail on it. Without the
  engine change the second assertion fails in that test at the three sets.
- M01 sets every tracker's reservation-ready bit. Since the set queues
  landed it survives ``top_victim_reservation``, and its row now names
  ``top_busy_set_bound``, in which the tracker checker's wait-queue
  assertions fail on it at the minimum set.
- M05's line went when the memory port stopped holding an R beat back for
  the error log, and M05 is listed in ``dv/mutants/gone.tsv``.
- M08's line now occurs twice in ``mkh_trk_entry.v``, so the row names its
  new line number (the sticky-event block) instead of relying on a unique
  text.
- M26 had been killed by ``top_axi_b_delay_errors`` before the memory port
  changes of the RAS unit and the timing work. Its row now names
  ``top_mem_line_order``, which kills it.
- The RAS unit's five error counts became instances of one module
  (``mkh_sat_count.v``). M32's line went with them, so M32 is listed in
  ``dv/mutants/gone.tsv``, and M49 carries its fault (the clearing write
  setting the upper count bits) to the module's clearing line, which every
  count uses.

Earlier survivors were given tests that kill them: ``top_victim_reservation``,
``top_random_errors``, ``top_axi_b_delay_errors``, ``top_write_beat_gap`` and
``top_mem_line_order``. M31 survived ``top_regs``, which raises no ECC event,
and its row now names ``top_ecc_inject``, which kills it.

Netlist runs
============

The netlist of ``make synth-pnr`` (32 trackers, 512 sets, 30 reads) runs in
the simulator with the ASAP7 cell models, the macro models of ``dv/macros``
and no timing. ``dv/tb/tb_gates.f`` defines ``GATE_LEVEL``, so that the
testbench instantiates the netlist without parameters, and leaves out the
bound checkers, whose modules the netlist does not contain. Every register
of the netlist starts unknown.

- ``make gates-pnr`` runs ``top_flows``, ``top_amo_apb_gates`` and
  ``top_stash_entry_kinds``, which carries every stash outcome through the
  netlist.
- ``make gates-pnr-reset`` runs ``top_reset_only``. Its port assertions
  require every control output (valids, credits, AXI valids and readies,
  ``PREADY``, ``PSLVERR`` and ``irq``) to be known and inactive from the
  second cycle of reset, and known after it.
- ``make equiv-pnr`` proves the routed netlist of ``make pnr`` equal to the
  RTL at the same parameters. The register files are compared at their pins.
  Registers are matched by function from reset rather than by name, because
  synthesis removes constant and unread registers.

All three passed on release 1.0 and on release 1.1 (see Sign-off). The
gate-level runs also passed with ``GATES_NETLIST`` naming the routed
netlist (``6_final.v``), with the clock tree and buffers of the layout, on
both releases. As a
check of the check, a copy of the netlist with one input of the gate that
drives ``m_axi_arvalid`` tied to x fails ``top_reset_only`` ("a control
output is unknown"). No unreset register was planted.

``top_amo_apb_gates`` reads no internal signal, so that the far-atomic
engine and the RAS unit run on the netlist too.

Sign-off
========

A release is signed off on one commit, with every check below run on that
commit from a clean build folder. A result is read from the output of the
make target in its row. A check that did not run, or whose output does not
give its figure, counts as failed, and a target is never changed to fit a
result. ``make ci`` runs the checks up to the mutants. The models, synthesis,
layout, equivalence and gate-level runs are outside CI and must be started
by hand on the release commit. No known issue of a release may be a data
corruption or a hang.

The results below are those of release 1.2 with a failed atomic fill
holding its line until its snoops are answered and its error reply marking
no home buffer line busy: every step of ``make ci`` from the ``.ci/run`` of
commit ``ae44f9f`` on a clean checkout, the models from ``make model`` on
the same model files, and synthesis, layout, equivalence and the
gate-level runs on the same RTL (the RTL of ``119fa87``), the gate-level
runs with the testbench of ``ae44f9f``. The earlier results of release 1.2 are in the history of this
file at commit ``410c79f``, those of release 1.1 at commit ``1336b96``, and
those of release 1.0 at commit ``05a0868``.

The two latency targets are checked at the three sets. The acceptance and
R busy targets are checked at the default and maximum sets and printed as
information at the minimum set (see Runs), and the atomic throughput test
runs at the default set only.

.. list-table::
   :header-rows: 1
   :widths: 22 22 34 22

   * - Check
     - Make target
     - Target
     - Result
   * - Lint, Verilator ``-Wall`` and slang at the three sets
     - ``make lint``
     - Both tools pass, every waiver with its reason
     - passed at the three sets
   * - Unit and top-level tests at the three sets
     - ``make test``
     - Every line of ``dv/regress.list`` passes, apart from lines marked
       ``known``, which must be listed known issues
     - 492 of 494 lines passed, and the two lines marked ``known``
       (``top_ecc_inject`` at the minimum set, seeds 2 and 5) failed, as
       listed in the README's known issues
   * - Read-miss flit to ARVALID
     - ``make test`` (``top_latency``)
     - At most 8 cycles
     - 6 cycles at each set
   * - Dirty read to its forward snoop
     - ``make test`` (``top_latency``)
     - At most 6 cycles
     - 6 cycles at each set
   * - Directory acceptance, hit-only clean Evicts and Upgrades
     - ``make test`` (``top_dir_accept``)
     - At least 0.9 requests per cycle over 20,000 cycles
     - 1.000 at the default set and 1.000 at the maximum set (0.292 at the minimum set, information)
   * - AXI R busy, random read misses against a 40-cycle memory
     - ``make test`` (``top_axi_r_busy``)
     - At least 90 % of cycles
     - 100 % at the default set and 100 % at the maximum set (24.6 % at the minimum set, information)
   * - Atomic throughput, 64 agents sending AMOADD to one resident line
     - ``make test`` (``top_amo_throughput``, default set)
     - At least one atomic every 2 cycles
     - 0.969 atomics per cycle
   * - Elaboration at the three sets
     - ``make elab``
     - No unintended latch, combinational loop, undriven or multiply
       driven net
     - passed
   * - Line and branch coverage of ``rtl/``
     - ``make coverage``
     - At least 90 % of lines and 90 % of branches, every exclusion with
       its reason
     - lines 2,478 of 2,480 (99.9 %), branches 1,276 of 1,279 (99.8 %),
       136 runs at the default set
   * - Cover points
     - ``make coverage``
     - Every bin hit that is not excluded
     - all 328 bins hit, three coarse bins excluded with their reasons
   * - Formal proofs and their SVA bench in the simulator
     - ``make formal``
     - Every proof, cover and bench run passes within ``FORMAL_TIMEOUT``
       (processor time),
       and each bounded proof has its depth stated in "Formal proofs"
     - all 28 steps passed, the fill order proof bounded at depth 16
   * - Mutants of ``dv/mutants/table.tsv``
     - ``make mutants``
     - Every row killed or proved equivalent, at most two waived with
       their reasons, none open
     - 136 rows: 113 killed, 12 proved equivalent, 1 waived, 10 gone,
       none open
   * - Murphi models
     - ``make model``
     - Every model passes within five minutes
     - passed, ten checks each within the limit, four threads at a load
       average of 13 to 15 beside simulations, with raised priority
       (protocol 66 s, with stashing 69 s, with coarse overflow 57 s, at
       one pointer with a clear group 48 s, pipeline 110 s, liveness 17 s,
       with stashing 1 s, with coarse entries 55 s and its liveness 2 s, set
       queue 31 s, verifier time)
   * - Full-size synthesis, 2.5 ns clock, slow corner
     - ``make synth``
     - No negative setup slack, every timing exception with its reason
     - met, worst setup slack +76.6 ps, no failing endpoint, no timing
       exception
   * - Layout at the pnr set, routing
     - ``make pnr``
     - Every net routed, no router violation
     - every net routed, 0 router violations
   * - Layout at the pnr set, slow corner (``WC``)
     - ``make pnr``
     - No negative setup or hold slack at the same clock, with minimum and
       maximum delays on every port
     - setup +190.3 ps, hold +43.7 ps
   * - Layout at the pnr set, fast corner (``BC``)
     - ``make pnr``
     - No negative setup or hold slack at the same clock
     - setup +701.9 ps, hold +16.2 ps, after the timing repair on
       extracted parasitics that follows detailed routing
   * - Equivalence of the routed netlist with the RTL
     - ``make equiv-pnr``
     - Proved equal (exit code 0)
     - proved equal (156 s)
   * - Gate-level test of the synthesized netlist at the pnr set
     - ``make gates-pnr``
     - ``top_flows``, ``top_amo_apb_gates``, ``top_stash_entry_kinds`` and
       ``top_coarse_invalidate`` pass
     - all four passed
   * - Gate-level reset from unknown state
     - ``make gates-pnr-reset``
     - Every control output known when the slice leaves reset, from
       unknown register values
     - passed
   * - CI time
     - ``.ci/run``
     - At most half an hour for all steps
     - not met: 51 minutes 44 seconds on 8 cores beside other
       simulations, 228 minutes of processor time

Not covered yet
===============

- The order of an atomic against the memory write of a recall is not
  checked at the memory port. Memory is compared only once the fabric has
  drained.
- Flushing home-owned lines is checked only by ``top_flush_bound``, which
  compares memory with the model after the flush. A one-off probe of the
  engine (not part of the testbench) counted 5 resident lines at its flush
  step at the default set and 4 at the minimum set, seed 1. No test
  asserts that lines are resident at that step.
- Rows with faults in more than two ways, or in ways above 1.
- A refused request with ``granted`` set, which must release its reserved
  tracker, and a request from a source at or above ``NUM_CA+NUM_IO``. The
  testbench agents never send either.
- ``PASSES`` wrapping at 2^16, and scrub held back by a fully loaded
  directory, which the register map allows.
- The mesh model's choice of the next agent to send is not checked. In a
  scratch copy whose sender search skipped the agents below its drawn start,
  ``top_smoke`` and ``top_random`` still passed at the minimum set, so a
  bias of that kind in the stimulus would go unnoticed.
- The directory proof issues no flush op and leaves out the victim engine,
  so that the coarse jobs of victims and flushes leave nobody out is
  checked in simulation only.
- The snoop engine's walk of a coarse job (agent order, clear groups
  skipped, the ack count) is not proved, and rests on the snoop engine unit
  bench and its checker.
- The proofs take the overflow mode that an op sees in D3, and no model
  contains the mode write, so the timing of a mode write at the ports
  (review finding CV-3) is checked only by ``top_coarse_mode_chain`` and
  ``top_random_mode_toggle``.
- The snoop budget of coarse invalidations (review finding CV-5) is in no
  model, and ``top_coarse_snoop_cost`` prints its figures without a
  target.
- The saturation of a count at ``NUM_CA`` cannot be reached with legal
  agents and is driven only by ``dir_coarse_ops``.
- A ``NUM_CA`` that is not a power of two, with a last group partly in use
  and group bits above ``GROUPS_USED``, is not run at any set. The snoop
  engine unit bench at 45 and 48 caching agents was run by hand only and is
  not in ``dv/regress.list``.
- The directory proof runs only at sizes where every group is used, and not
  with groups of 4 or 8 agents as at the three sets.
- A coarse entry with one set group is reached only at the minimum set,
  which the coverage run leaves out.
- The snoop sets after an uncorrectable directory error are not checked,
  because the snoop-set check switches itself off once a double-bit error
  is armed.
