========================
Manukau-HN design review
========================

The plan was reviewed before design work against the requirements. The
review worked concrete cases through it and recomputed its budgets. Findings DR-1 to DR-11 come from that review.
A second review of the revised plan found SR-1 to SR-5. A third review, of
the far-atomic engine, the RAS unit's scrub and flush, and a reservation for
fully busy sets, found TR-1 to TR-7 from the documents alone. BR-1 to BR-4
come from comparing stated bounds with the figures that their tests measure. Every fix
below is part of "Manukau-HN interface" and "Manukau-HN architecture". Every
test named in the first table passes in ``make test`` at the default,
minimum and maximum parameter sets, unless its row names fewer sets. The
reviews of cache stashing and of the coarse-vector overflow mode have
tables of their own at the end.

JU-1 was found in the RTL of the far-atomic job unit, against the rule that
no one-request-at-a-time state machine sits where throughput is specified.

AR-1 and AR-2 were found by reading the far-atomic engine's RTL. A directed
test confirmed each one on the earlier design before it was fixed.

SQ-1 came from a test whose expectation the design did not meet, and which
the specification did not settle.

FO-1 was found by a cover of the fill queue proof, and FV-1 by a mutant that
no test could catch.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - 64 agents send AMOADD to a line already in the home buffer. Each one
       waits for its predecessor's lock and then a full directory pass, so an
       AMO completes about every 6 cycles instead of every 2.
     - high
     - Admission probes the resident-line CAM. An atomic on a resident line
       with no other kind of request on it gets its tracker and DBIDResp at
       once and joins the engine's queue without a directory pass. Other
       requests take the lock and wait for the engine to drain the line.
     - ``top_amo_throughput`` (PERF ``amo_rate``, default set only),
       ``top_amo_recall``
   * - DR-2
     - A miss replaces line X (pointer S {A}) while A's Evict of X is in D3.
       The Evict matches the new victim and is bounced, but has no tracker to
       replay it. A holds its snoop answer until the Comp, so the victim never
       finishes, and with both victim trackers caught every replacing miss
       bounces for ever.
     - high
     - An Evict is never bounced or dropped. On a victim match or a miss it
       gets Comp and changes nothing. ECC correction happens in D2 on the
       way through, so no Evict ever waits for it.
     - ``top_evict_behind_replacing_miss``, and the assertion
       ``a_evict_comp`` of the directory checker (every Evict issued at D0
       gives exactly one Comp)
   * - DR-3
     - B's ReadShared of X has a tracker but waits for D0. A miss on Y in the
       same set sees no claim on X and victimizes it while C holds X dirty.
       B's lookup then misses, reads stale memory before the victim's
       write-back, and grants E while C still holds M.
     - high
     - D3 compares every tracker op's line with the live victims and the one
       being created, and bounces a match. A victim created on a line whose
       tracker has not looked up goes to the head of that line's chain.
     - ``dir_dr3_victim_pending``, the pipeline model of ``make model``
   * - DR-4
     - With 4 ways and ways 1 and 3 locked, op A hits way 0, op B hits way 2,
       and miss C on the same set follows one cycle behind B. C's busy mask
       lacks A's claim, so C victimizes the line in way 0 while A's tracker
       holds it, and that entry disappears.
     - high
     - Busy-way claims are forwarded from the same window as the rows.
     - ``dir_dr4_busy_way``, and the assertion ``a_victim_not_busy`` of the
       directory checker (a victim's way is never held by an active
       tracker)
   * - DR-5
     - A's ReadUnique finds no entry and is granted E without an entry. B's
       ReadShared then also finds none and is granted E, so two agents can
       write.
     - high
     - Such a miss allocates with the requester as owner, with the same way
       choice, victim and error handling as a ReadShared miss.
     - ``top_ru_then_rs_new_line``
   * - DR-6
     - I/O agent D writes bytes 0 to 7 of X, which A holds in E. A answers
       "I, not forwarded", the tracker fetches the line, and the memory data
       overwrites D's bytes in the buffer, so the write is lost.
     - high
     - Every write into a tracker's line other than the requester's own data
       is masked by the requester-byte mask. A WritePartial with a clean owner
       fetches nothing and writes with strobes.
     - ``top_partial_write_owner``: clean owner, dirty owner, and
       an owner whose Evict crosses the snoop, in both data orders
   * - DR-7
     - At 256 caching agents a victim needs 255 SnpInv while pointer-list jobs
       offer about 4 snoops per cycle to a channel of one. With list jobs
       always first the broadcast never advances and its line stays locked.
     - high
     - The list queue and the broadcast group alternate when both wait, and
       the interface states the bound on a broadcast's duration.
     - ``top_broadcast_starvation``, at the max corner against the
       stated bound
   * - DR-8
     - Tracker 7 finishes a WriteBack once its data has drained, is given to
       another write and reuses AWID 7. A SLVERR B for the first write is
       then charged to the second line.
     - medium
     - A tracker, and so its AXI ID, is freed only after its last AXI
       response. The line lock may still be released once the memory port
       holds the write in order.
     - ``top_axi_b_delay_errors``
   * - DR-9
     - D3 held the forward mux, 16 tag compares, hit select, sharer encoding,
       action decode and the new row, about 28 gate levels or 3.1 to 3.9 ns,
       and the forward snoop already left exactly at cycle 6.
     - high
     - D0's arbiter drives the RAM read address directly, which frees a
       stage. D1 is data out and syndromes, D2 correction, single-way
       patching, tag compare and membership, D3 way select, encoder, decode
       and new row, D4 encode and write.
     - ``make synth`` (met on the release 1.1 RTL with a worst slack of
       +95.3 ps, on a path in the snoop engine, with none of the 20 worst
       endpoints in the directory pipeline. On release 1.0 it met by
       +59.0 ps, with none of them there either), ``top_latency``,
       ``dir_same_set_back_to_back``, ``dir_alloc_free_race``
   * - DR-10
     - A whole-row forward, lane extract, 64-bit add, select and merge in one
       cycle take about 2.75 ns, and sending the old value through the data
       buffer uses a full write and read port per cycle at the target rate.
     - medium
     - Register the operand lane after the buffer read, write only that lane,
       forward only between consecutive ops on the same word, and send the
       old value straight to the data-out queue.
     - ``top_amo_throughput`` (default set only), ``top_amo_same_word``,
       ``make synth-unit UNIT=mkh_amo`` (met, worst slack +234.9 ps, on RTL
       before release 1.0, with no later run recorded) and ``make synth-unit
       UNIT=mkh_amo_exec`` (met, worst slack +782.0 ps on the release 1.1
       RTL, whose commit lane chains its block carries after a register)
   * - DR-11
     - At 512 sets the tag is 29 bits, so an entry is 60 data and 8 check
       bits, a row 1,103 bits, and the directory needs 18 macro columns, not
       17.
     - medium
     - The entry width formula is in the interface, the RAM wrapper derives
       its columns from it, and the floorplan places every bank and column
       that the wrapper builds.
     - ``top_ecc_inject``, which takes the code word width from the entry
       layout of the interface and checks each syndrome against it (at 64
       and 4,096 sets, not at the 512 of the case), ``dir_ecc`` (at the
       RTL's own widths), ``make pnr``
   * - SR-1
     - An agent sends an atomic to a line it still holds: in counted mode it
       is excluded from the broadcast and keeps a stale S copy, or it owns the
       line in M and its copy goes stale after the home executes.
     - high
     - Settled by an agent obligation. A caching agent completes the Evict or
       WriteBack of its own copy before it sends an atomic to that line.
     - The rule 10 check in the agents' atomic issue (every test with
       atomics), ``top_amo_own_copy``
   * - SR-2
     - The atomic operand sat in the requester bytes of the fill line, so the
       fill kept the operand and lost the old memory value.
     - high
     - Each tracker has a separate operand row in the atomic engine, and the
       data buffer drops an atomic's WriteData, so its requester-byte mask
       stays empty and the fill writes the whole line.
     - ``top_amo_miss_flows``, ``top_amo_random`` and the random tests
       ``top_random``, ``top_random_backpressure``, ``top_random_contention``,
       ``top_random_errors``, ``top_random_overflow``
   * - SR-3
     - Evict completions had no reserved space. Under long response
       backpressure the directory produced an Evict's Comp with nowhere to
       put it, and the Comp was lost.
     - high
     - Admission issues an Evict only after reserving a place in the Evict
       completion queue, released when the Comp leaves.
     - ``top_evict_comp_backpressure``
   * - SR-4
     - A memory error on an Upgrade served as a ReadUnique (counted mode)
       removed the requester from the entry, but the requester kept its old
       S copy untracked.
     - high
     - Settled by the rule that a requester receiving CompData with an error
       status drops any copy it held and still sends CompAck.
     - ``top_upgrade_read_error``
   * - SR-5
     - A request bounced for lack of a victim tracker could lose each freed
       victim tracker to a newer miss, every time.
     - medium
     - Each freed victim tracker is reserved for the oldest tracker bounced
       on it, and a reservation taken in a cycle already binds the op in D3
       that cycle. The same race on a fully busy set is closed by the set
       queues of TR-1.
     - ``top_victim_reservation``
   * - TR-1
     - A reservation of the freed way of a fully busy set for its oldest
       bounced miss, beside the victim-tracker reservation: both victim
       trackers get reserved for misses that the set reservation keeps
       bouncing, and the set's holder then never gets a victim tracker.
     - high
     - A lookup that would claim a way and is bounced for want of a way or a
       victim tracker joins a queue of its set, a chain through the trackers,
       and D3 bounces every way-claiming lookup of another tracker on a set
       whose queue has a head. The victim-tracker reservation is unchanged.
       It ends at its holder's next lookup result whatever that is, so a miss
       that a set queue bounces gives its victim tracker back within one pass,
       and a queue's head gets one in oldest-first order. The reservation that
       was taken out hung ``top_mem_line_order`` for another reason. It
       bounced every lookup on the reserved set, and a holder could leave the
       reservation without taking a way (a WriteBack, ReadOnce or
       WritePartial that misses). In the hung run no way of the set was held,
       and every waiting tracker had been bounced for the reservation, so no
       release was left to wake them. A lookup that claims no way is now never
       held back. The completion bound includes the wait ``Q`` in a set's
       queue.
     - ``top_busy_set_bound`` (ways in acceptance order, each within its
       place in the queue; fails on the build without the queues at the
       three sets), ``top_victim_reservation``,
       ``top_mem_line_order``, the set queue checker
       (``a_set_no_overtake``, ``a_set_accept_head``, one head and one tail
       per set)
   * - TR-2
     - An atomic queued behind an atomic that itself waits behind a recall
       stays bound to the home-buffer line that the recall frees, and later
       runs on whatever line reuses the slot.
     - high
     - The release at the end of a recall drops every atomic still queued on
       the line back to a lookup, and the interface says so.
     - ``top_amo_recall_queued`` (recall behind queued atomics) and
       ``top_amo_recall_chain``, the exact chain of the case: atomics
       chained behind a ReadShared or ReadUnique recall, with or without an
       atomic queued ahead of it, one or two of them queued behind the
       first, the released home buffer line filled by new lines while they
       wait, operands early and late
   * - TR-3
     - A home-buffer replacement has no place in the victim trackers'
       oldest-first order, so under a steady stream of replacing misses an
       atomic that needs a line can wait without bound.
     - medium
     - A replacement refused for want of a victim tracker takes one place in
       the victim trackers' queue, and its reservation ends with its next
       result or when no fill needs a line. Waiting fills queue in the
       order their data arrived, and a line that frees goes to the head. A
       started fill no longer counts as waiting, which also stops the
       needless replacement that taking the last free line used to send. The
       completion bound includes the fill's wait ``A``.
     - ``top_amo_replace_order`` (fails on the build without the fix at the
       three sets, by the atomics' latency and by their order), the fill
       queue checker, ``a_eop_one_place`` and ``a_eop_one_resv``
   * - TR-4
     - The engine's copies into the data buffer held ``RREADY`` low in
       cycles that the interface's stall list does not allow.
     - low
     - Memory read data now takes the data buffer's write port ahead of the
       engine's copies.
     - The port check ``tb_rready_check``, bound to the top in every
       top-level test and run with the far-atomic and random tests at the
       three sets. It also found ``RREADY`` held low for an atomic's operand
       beat alone, which the data buffer no longer does, and
       ``top_amo_rready_operand`` aims at that case. In
       ``top_err_count_saturate`` and ``top_err_count_clear`` (minimum set
       only) it found
       ``RREADY`` low with no data flit at all, where the memory port held an
       R beat in error back so that a B error could take the log. An R error
       now always takes the log first and the B waits, and both tests pass.
   * - TR-5
     - A request that meets a flush has no stated completion bound, because
       the flush's length is not stated and its drain waits for granted
       requests that no agent assumption bounds.
     - medium
     - Admission now retries every request that reaches it during a flush,
       granted ones included, and a granted one gives its reservation back,
       so the drain waits only for trackers. "Manukau-HN interface" states the
       flush length ``F`` and the completion bound of a request that meets a
       flush.
     - ``top_flush_bound``, which keeps a CreditGrant unused through the
       flush and measures the flush and the requests sent during it against
       the stated bounds. Run on the earlier design at the minimum set, whose
       flush waits for that grant, it fails by the testbench's cycle
       watchdog.
   * - TR-6
     - The injection text said every later op reads the flipped code word,
       which is false when an op in the forwarding window writes the same
       way again.
     - low
     - "Manukau-HN registers" now says that the injection lasts until the
       way is written again, with no event.
     - ``top_ecc_window_overwrite``, whose ReadShared rewrites the faulty
       way 0 to 11 cycles behind the Evict that freed it, and which requires
       the fault to be reported by that ReadShared or by nothing
   * - TR-7
     - The interface promised the head of the set-reservation queue the next
       way that frees, while the architecture bound the reservation one
       cycle late.
     - low
     - A tracker's place in its set's queue binds from the D4 cycle of its
       first bounce. D2 and D3 add the joins of the ops in the forwarding
       window that the D1 query did not see, so no later op takes a way that
       frees. The interface promises the ways in the order of first waiting.

       The first form of ``a_set_no_overtake`` fired under Verilator in six
       tests at the default set, while the RTL kept the order. It read the
       head flag three cycles back with ``$past`` inside a generate loop, and
       Verilator gave every tracker's check the history of tracker 0. The
       checker now keeps the queues and the join cycles from the lookup
       results, and a claim on the set of a waiting tracker must come from a
       tracker of the same queue that joined earlier.
     - ``top_busy_set_bound``, ``top_mem_line_order``,
       ``top_victim_reservation``, ``a_set_no_overtake`` and
       ``a_set_wait_model`` in both simulators
   * - JU-1
     - Many atomics miss on distinct lines while a recall's copy waits for
       the atomics in flight on its line. The job unit ran one job at a time,
       so the waiting copy held every fill behind it, and each fill waited
       for the whole job ahead of it.
     - medium
     - The job unit is a pipeline of pick, line and lookup stages and a
       four-entry job table. A copy or merge waits in its entry, and jobs of
       other lines pass it. A line's jobs stay in order, because a job waits
       in the lookup stage while the table holds a job of its line. A fill
       can take a line every third cycle.
     - ``mkh_amo_job_sva`` in the atomic tests (``top_amo_*``) and the random
       tests, and ``top_amo_miss_stream``, which prints the fill rate as
       information and has no limit on it.
       ``top_amo_copy_behind_queue`` sends fills past a recalled line with a
       long queue, but it passes on the serial job unit as well, because a
       recall asks for its copy only once it heads the line's queue.
       ``top_amo_copy_pass`` holds a copy or merge in its entry while a
       fill of another line completes, and requires the job checker's flag
       ``copy_pass_seen`` at its end.
   * - BR-1
     - The stated flush bound was about 7,000 times the measured flush at
       the minimum set (13.6 million cycles against 1,958), because every
       step was charged a whole transaction ``X`` and every way of every set
       a victim. A walk that went back to set 0 after each rewind, or a
       replacement hold four times as long, stayed far inside it.
     - medium
     - "Manukau-HN interface" now bounds each step after the drain by chains
       over the work that the flush finds, with the design's own step times
       (``Pf``, ``Ve``, ``Vh``). The drain keeps the completion bound and
       must end within ``P`` + 8 of the last answer.
     - ``top_flush_bound``, which checks each step against its chain. Both
       faults fail it at the minimum set.
   * - BR-2
     - The set queue's only stated bound was the wait ``Q``, over 10^7
       cycles at the minimum set, so a queue that passed its misses at a
       fraction of its rate met it.
     - medium
     - "Manukau-HN interface" states the queue's rate under a stream to one
       set, from its order, its ways and the two victim trackers.
     - ``top_busy_set_bound``, which fails when lookups reach the directory
       in one cycle of eight.
   * - BR-3
     - The fill queue's only stated bound was the wait ``A``, and its test
       used a limit of its own.
     - medium
     - "Manukau-HN interface" states the fill queue's rate under a stream of
       misses that keeps the victim trackers busy.
     - ``top_amo_replace_order``, which fails when a replacement takes no
       place in the victim trackers' queue.
   * - BR-4
     - The only stated completion bound was the loaded one, over 10^7 cycles
       at the minimum set, and no test held a request to a close bound, so
       a slower read or snoop path met it.
     - medium
     - "Manukau-HN interface" states the completion of a request alone in
       the slice as the longer of its memory and snoop paths. The loaded
       bound is unchanged and stays in the README's known issues.
     - ``top_completion_bound``, which fails when the memory port loads AR
       in one cycle of eight.
   * - AR-1
     - The home buffer is full and a WritePartial holds the entry of its
       least recently used line with its data late. Every replacement for a
       waiting fill names that line, D3 refuses it with ``BNC_SET_BUSY``, and
       after the hold the engine names it again, because it is still the
       least recently used candidate. The fills wait for the WritePartial
       (227 refusals in 3,000 cycles), and requests that kept the entry held
       one after another would keep them waiting without bound. A recall by
       ReadShared or a directory victim of the line showed no such wait,
       because the line leaves the home buffer soon after.
     - high
     - The replacement result now gives the engine its bounce reason. A line
       refused for its entry is passed over until a replacement is taken or
       every other candidate has been refused. The marks are dropped when a
       replacement is taken, so a line whose hold has ended is not kept in
       the buffer, and a hold that lasts costs at most one refusal for each
       replacement taken.
     - ``top_amo_replace_pass``, which fails at the three sets on the
       earlier design, and ``a_refused_passed_over`` of the slot refusal checker
   * - AR-2
     - Two atomics whose fills failed are picked within three cycles of each
       other while results of earlier atomics leave the pipeline in every
       cycle. The first error reply waits in its register for a cycle
       without a result, the second one overwrites it, and the first
       tracker never gets its reply and never frees.
     - high
     - No error pick is made while an error reply is in the issue stage or
       waits. The reply leaves at the latest in the result slot that its own
       pick left empty, so an error atomic is held back by at most four
       cycles and atomics that issue are not held back at all.
     - ``top_amo_error_pair``, which fails at the three sets on the earlier
       design with ``a_err_kept`` of the issue checker firing and the first
       error atomic never completing, and ``a_err_kept`` and ``a_err_wait``
   * - SQ-1
     - ReadUniques hold every way of a set, and misses on L1 and L0 wait in
       its queue. Only the holder of L3 completes, L1 replaces L3, and once
       L1 has completed L0 replaces L1 while a ReadOnce of L1 waits behind
       it. The test expected L0 to wait for the other holders and took the
       ReadOnce's memory read for L1's. The interface did not say when a way
       is held, nor whether a request waiting for its lookup holds its line.
     - low
     - No change to the design. "Manukau-HN interface" now states that a
       way is held from the lookup that takes it until that transaction
       completes, and that a tracker holds its line from its accepted
       lookup. The test checks that L0 reads memory after L1 completes, that
       no held line is snooped, and counts the first read of each line.
     - ``top_set_queue_readonce_victim``, the set queue checker
   * - FO-1
     - The home buffer is full and fills wait for a line. Fill A's data
       arrives in one cycle and fill B's in the next, with B on a lower
       tracker. The job unit joined waiting fills to its queue one per
       cycle in round-robin order, so B could be queued ahead of A, against
       the interface's promise of data-arrival order.
     - medium
     - Fills are stamped by arrival cycle and served in stamp order, the
       fills of one cycle from the lowest tracker up. The interface now
       defines the ready cycle at the ports, including R beats held behind
       data flits, and the checker ``mkh_fill_ready_sva`` holds every fill
       request to four cycles after it.
     - ``top_amo_fill_order`` (fails on the earlier design at the three
       sets), ``a_fill_order`` of the fill order checker and of
       ``fill_queue.sby``
   * - FV-1
     - Admission's RetryAck carries all ones in ``htxn``. The interface gave
       the field no meaning there, so no test could fail, and the same held
       for ``htxn`` of other Comps, the state and data of CompData after a
       read error and W bytes under a low strobe.
     - low
     - Every field without meaning in a message from the home is zero, and
       the trackers and the data buffer now drive zero where they did not.
     - the field-value checks of the monitors in every test, ``top_retry_qos``
       (kills M67)

Cache stashing
==============

Findings ST-1 to ST-4 come from the review of the stashing plan of
release 1.1, made from the requirements, the plan and the release 1.0
specification alone, with cases worked through them. Their fixes are in
the sections Cache stashing, Agent obligations, Where requests meet and
Bounds of "Manukau-HN interface" and in the stashing section of "Manukau-HN
architecture".

Every test named below passes in ``make test`` at the default, minimum and
maximum parameter sets, and the models named pass in ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ST-1
     - The stale-Evict check was made at admission, but the Evict acts in
       D3. Line L is pointer S {T, X}. W's WriteStash to T is in D1 when T's
       Evict of L passes admission, which sees no stash on L and issues a
       plain Evict. The lookup writes owner T in D4, the Evict frees that
       entry in D3 a cycle later, and T accepts after its Evict's Comp. T
       then holds M with no entry while memory keeps the old line, and a
       later ReadUnique from Y misses, reads the old data and gets E, so two
       agents can write L. An Evict that waits for a completion place does
       the same.
     - high
     - The lookup writes the entry in a new state, stash offered to T, and
       the Evict is decided in D3 on the entry as it stands. An Evict that
       finds the entry stash offered gets Comp and changes nothing. The
       accept's pass turns the entry into owner T, and the decline's pass
       frees it.
     - ``top_stash_evict_race`` (T's Evict reaches D3 in each of the cycles
       just after the lookup), and the pipeline model's stash cut in ``make
       model``, with the Evict interleaved with the lookup in every order
   * - ST-2
     - T accepts, and its core loads L before the CompData arrives. T is in
       I with nothing outstanding, so it sends ReadShared, which waits
       behind the stash. T installs W's data in M and sends CompAck, and its
       ReadShared then finds owner T, is served from memory with the old
       data, and T installs that, so W's write is lost.
     - medium
     - From its accept until its CompAck the stash counts as the target's
       outstanding request of the line, and the target sends no request of
       the line in between (agent rules 1 and 18).
     - The protocol model's stash run in ``make model``, in which the
       target's request waits behind the stash and the target declines (a
       copy of the model that lets it accept loses W's write), the caching
       agent model's check that no request of the line leaves between an
       accept and its CompAck, and ``top_stash_target_request``
   * - ST-3
     - A partial WriteStash miss on line A and then a ReadShared miss on
       line B wait in the queue of a full set, A first. Both take ways in
       order, but B's read leaves from D3 while A's waits for its data, so
       the AR of B comes first, against the rule that queued misses read
       memory in acceptance order.
     - low
     - The interface now says that a WriteStash miss takes its way in queue
       order but reads memory only once its data and invalidation answers
       are in, and that a WriteStash with every byte enabled never reads.
     - ``top_stash_set_queue``
   * - ST-4
     - The planned reset test sent a WriteStash in the first cycle after
       reset, which no agent may do, because request credits return only
       after the directory init sweep.
     - low
     - The test sends its WriteStash on the first request credit after the
       sweep, and drives the response and data inputs in the first cycles
       after reset as the other reset tests do.
     - ``top_stash_reset`` at the default, minimum and maximum sets

Coarse-vector overflow
======================

Findings CV-1 to CV-5 come from the review of the coarse-vector plan of
release 1.2. One reviewer who had no part in the plan read the requirements
and the plan, and worked cases through it against the release 1.1
specification. The fixes are in the sections Directory outcomes, Overflow
modes, Bounds and Directory entry of "Manukau-HN interface", in the section
Features of "Manukau-HN registers", and in the sections Sharer encoder and
Snoop engine of "Manukau-HN architecture".

Each row names the tests and runs that cover its fix. All of them passed
on the release RTL: the tests and proofs in the ``.ci/run`` of commit
``ef5740d`` and the models in ``make model`` (see "Manukau-HN top-level
verification", section Sign-off).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CV-1
     - At the default size, pointer S {0, 4, 8, 12} overflows on agent 16
       to coarse S with count 5 and groups 0 to 4. Agent 1, in I, sends
       ReadShared. If the bit of group 0 counted as listing agent 1, the
       add would change nothing and the count would stay 5 with six
       holders. Five Evicts would then free the entry while agent 1 holds
       S, and agent 2's ReadUnique would miss and write while agent 1 still
       reads the old data.
     - high
     - A coarse entry has no membership, as counted S has none. An add
       always increments the count and sets the agent's group bit, a remove
       always decrements, and no rule that asks whether an agent is listed
       reads a group bit. An Upgrade on a coarse entry is served as a
       ReadUnique.
     - The sharer encoder proof of the coarse ops in ``make formal``, and
       ``top_coarse_nonmember_read`` (a non-holder in a set group reads,
       the first sharers evict, and a third agent writes)
   * - CV-2
     - The plan had every coarse invalidation leave out the requester.
       Agent 4 holds coarse line X and misses on line Y of the same full
       set, and X becomes a victim. Leaving out agent 4 (the miss's
       requester, or agent 0 from a zero requester field) ends the victim
       with agent 4 still in S and no entry for X, so agent 9's ReadUnique
       gets E from memory and writes.
     - high
     - A coarse job leaves out exactly whom the counted broadcast of the
       same request leaves out. Only a caching agent's own ReadUnique or
       Upgrade leaves out its requester. Atomic, victim, flush,
       WritePartial and WriteStash jobs leave out nobody.
     - The scoreboard's exact snoop-set check (every caching agent in a set
       group but the one left out, and no other), and
       ``top_coarse_victim_sharer`` at the default, minimum and maximum
       sets, with the atomic fill job checked by the directory proof
   * - CV-3
     - With the mode at 0, agent 16's ReadShared that will overflow line L
       waits in L's chain behind a memory read, and the mode is written to
       1. The add then makes L coarse. A model that orders the add at
       acceptance expects counted S and fails on the next invalidation's 20
       snoops, and the cycle in which the home applies the add is not
       visible at the ports.
     - medium
     - The interface states the effect of a mode write in port terms. A
       request presented after the write's ``PREADY`` cycle sees the new
       mode, an overflowing add whose request had an answer at the ports
       before the write's setup cycle saw the old one, and the kind of every
       other overflowing add is free. The reference model accepts either
       snoop set for an entry that such an add overflowed until the entry
       is next invalidated or freed.
     - The random tests with the mode toggling (``top_random_mode_toggle``),
       and ``top_coarse_mode_chain`` (an overflowing add held in its line's
       chain across a mode write)
   * - CV-4
     - At three caching agents and two pointers an overflow needs all three
       agents, and at four agents with groups {0, 1} and {2, 3} any three
       agents span both groups. Every reachable coarse entry then snoops
       what a broadcast snoops, and the new risk, an agent in a clear group
       that is not snooped while its own traffic crosses the invalidation,
       is never checked.
     - medium
     - The protocol model also runs coarse mode at one pointer with groups
       {0, 1} and {2}, and the directory proof gains a task at one pointer
       with groups {0, 1} and {2, 3}, each with a cover of a coarse entry
       with a clear group.
     - ``make model-protocol-clear-group`` (the protocol model at one
       pointer with groups {0, 1} and {2}), ``make model-pipeline-coarse``
       and ``make model-pipeline-coarse-live`` (the pipeline model with
       three agents in two groups), and ``make formal-dir-one`` (the
       directory proof task at one pointer with groups {0, 1} and {2, 3}),
       each with its cover of a coarse entry with a clear group
   * - CV-5
     - Pointer S {0, 4, 8, 12} overflows on agent 16 to groups 0 to 4. Four
       Evicts and three ReadShareds from agents 1 to 3 leave every holder in
       group 0, yet agent 40's ReadUnique snoops 20 agents, not 4.
     - low
     - The budget counts the groups set since the last overflow, not the
       groups of the present holders, because group bits are cleared only
       when an invalidation or a free rewrites the entry. At the default
       size an invalidation of a coarse entry with *k* set groups sends at
       most 4 *k* snoops instead of 63.
     - The information figure of ``make coarse-info``, with the snoops and
       cycles per invalidation of an overflowed entry in each mode, for a
       fresh entry and for a churned one
