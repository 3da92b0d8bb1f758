Design review
=============

The plan was reviewed before design work by reading it against the
requirements and working concrete cases through it: operations meeting on the
same state, full queues, errors and resets in mid-operation, and the timing
budget. Each finding below was shown with a failing case. The plan was fixed
before the RTL was written, and the fix is part of the specification.

A second reading of the plan later found the cases R-1 to R-6. Later changes
of the architecture (loads passing stores with the registered pick, and the new
fair share) were read the same way by a reviewer who had no part in them, who
worked concrete cases through the changed specification. Those findings are
A-1 to A-8. A second such reading covered the strict-mode slot alignment and
snoop replay, with the findings A-9 to A-16. A third reading covered the fair
share with its count of clean write-backs, the registered store-set prediction,
the atomics unit and split accesses, with the findings B-1 to B-11. B-1 is
fixed in the specification, B-2, B-5, B-7 and the atomics part of B-11 in the
specification and the RTL, B-4, B-6, B-8 and B-10 in the RTL, and B-9 in
the specification and the RTL. A fourth
reading covered the fixes of those findings together with the strict-mode
invalidation port and cache rules, the one-write split store and the
re-timed release and fill paths, with the findings C-1 to C-14. A fifth
reading covered the head-load hold, with the findings D-1 to D-9. A sixth
reading covered the per-thread strict-mode atomics and the reservation rule
that keeps reservations over flushes, with the findings E-1 to E-6. A seventh
reading covered the split SQ forwarding search, the SSIT-hit pick and the PC
folds, with the finding G-1. An eighth reading covered the fair share with its
quiet count and hold budget, with the findings F-1 to F-7. A ninth reading
covered the strict-mode line claim of atomics, with the findings H-1 to H-5.
A tenth reading covered the SQ compare from registered entry addresses, with
the findings K-1 to K-4.
An eleventh reading covered the kept half of a crossing head load, the
store-data row for split loads and the strict-mode bound of the head load,
with the findings J-1 to J-8.
A twelfth reading covered the issue unit's own mode register, the
shared-mode head-load retry ahead of every other load with its debt, and the
cache's busy rules, with the findings L-1 to L-5.
A thirteenth reading covered the restart of the head-load hold on a busy
second half and its assertions, with the findings M-1 to M-9.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Thread 0 runs ``amoadd.d`` on a word holding 7 with operand 1, then a
       load of the same word. The load forwards the AMO's operand or reads 7
       past it, where 8 is right. A failed SC's data forwards the same way.
     - high
     - AMO and SC are never forwarding sources. A load whose youngest older
       overlapping op is one of them waits until it completes.
     - Model run ``make model`` (protocol model). RTL: ``dr1_atomic_forward``
       (loads behind AMOs, failed and successful SCs of the same bytes wait for
       the completion and read memory, checked at every commit of every test),
       ``atomic_amo``, which both pass.
   * - DR-2
     - A store completes at S2 and the ROB commits it together with a younger
       stale load one cycle before the S3 violation request arrives. For snoops,
       a load committed in the notice cycle is named by a later request.
     - high
     - A store completes no earlier than the cycle after its S3 search. The ROB
       acts on requests from the next cycle and ignores requests for committed
       ops. A load committed in the notice cycle or the next keeps its value.
     - Model run ``make model`` (pipeline model, store completion and the
       commit window). RTL: ``dr2_store_commit`` (a store and a younger stale
       load committed at the earliest cycles, the store's completion checked
       against its S3 at the ports, as in every test of loads passing
       stores), ``dr2_snoop_commit`` (a load committed in the notice cycle or
       the next is never named).
   * - DR-3
     - With a 16-entry replay queue, caps of 8 and the cap checked at P0 but
       entries taken at P3, a thread picks loads unseen by the cap and the queue
       overflows. With both caps full the oldest load has nowhere to wait, and a
       store waiting for that load's value deadlocks its thread.
     - high
     - Wait state lives in every LQ entry, so no load lacks a place. The cap
       counts waiting plus in-flight loads. The oldest pending load of each
       thread is always eligible.
     - ``dr3_cap_oldest``, issue unit testbench (cap and oldest-pending
       checks).
   * - DR-4
     - Thread 0 streams sequential misses with a 12 to 16-cycle fill. Woken
       loads are the oldest, so age order gives thread 0 a pipe slot or more
       every cycle and thread 1 falls to 50 to 75 % of its solo rate.
     - high
     - In shared mode a thread with loads waiting on misses gets at most one
       load-pipe pick every other cycle while the other thread has ready loads.
       That rule was later replaced, because it held a loads-only stream to
       0.75 of its solo rate. The thread on misses now goes behind the other
       thread's loads, with one owed pick after 7 cycles without one.
     - ``fairness`` measurement (fill latency 1 and 80, sequential and strided
       misses, both thread roles). See the README for the result.
   * - DR-5
     - Two loads on one line miss in one cycle. Each pipe allocates its own
       MSHR and two requests leave on a one-wide port. A dropped request hangs
       its load, and a second fill can overwrite a line the CSB has written.
     - high
     - Misses of one cycle are compared with each other and with the table, so
       a line takes one entry. Requests leave one per cycle from pending bits.
       A request for a present line leaves it unchanged.
     - ``dr5_miss_merge``, ``miss_same_line``.
   * - DR-6
     - Thread 1 is idle and thread 0 borrows the whole pool. With frees
       returning to the reserve first, thread 0 never gives the pool back. With
       all-or-nothing two-lane dispatch a thread at 15 of 16 loads is refused.
     - high
     - Count-based accounting returns frees to the pool above the reserve.
       Per-thread, per-queue "can take one" and "can take two" credits.
     - ``dr6_pool_return``, ``pool_borrow``, ``reserve``, alloc assertions
       on exclusivity and the reserve. Allocation queue proof properties
       ``p_take_free``, ``p_take_distinct`` and ``p_reserve_one`` (8 entries),
       also checked in every allocation queue of every top-level run.
   * - DR-7
     - Thread 0's AMO reads line X, thread 1's CSB write to X is granted next,
       then the AMO writes and thread 1's store is lost. An SC whose line is
       invalidated after its check writes and reports success.
     - high
     - The atomic's write follows its read with priority. The invalidation
       ready and the other thread's writes to the line are held through the
       window. A clearing event restarts an AMO and fails an SC.
     - Model run ``make model`` (protocol model). RTL: ``atomic_lost_update``
       (thread 1 stores to the word of thread 0's AMOs), ``atomic_lrsc`` (an SC
       after an invalidation, an eviction or thread 1's write fails). The
       window is checked at every atomic write of every test. Both pass.
   * - DR-8
     - Thread 0's store at SQ 9 waits for data. A flush frees SQ 9 and thread 1
       takes it. Thread 0's late data arrives and is written into thread 1's
       store, which leaks across tenants.
     - high
     - Allocation tags with a generation bit. Late operands carry the tag and
       the thread, and a stale one is dropped and counted. See also R-4.
     - ``dr8_interrupt_sweep``, ``operand_flush``, ``flush_sweep``.
   * - DR-9
     - In strict mode thread 0 trains an SSIT entry that aliases thread 1's,
       and thread 1's completion trace changes.
     - high
     - In strict mode the SSIT is split by thread, set IDs are per thread, and
       the clear interval restarts with the mode.
     - ``dr9_strict_alias`` (thread 0 trains PCs that alias thread 1's while
       thread 1's strict-mode trace is compared), ``strict_trace`` (every run
       starts from a cleared predictor, thread 0 trains beside thread 1),
       store-set unit testbench (strict halves and per-thread IDs).
   * - DR-10
     - In strict mode three thread 0 TLB misses finish together and a shared
       wake-up port spreads them into thread 1's slot.
     - high
     - One wake-up port per thread with a mask of walk tags. Miss requests leave
       only in the owner's slot.
     - ``strict_trace`` (TLB misses on both threads, fixed latencies).
   * - DR-11
     - With an operand arriving at dispatch in t and picked in t+1, the hash,
       SSIT read, tag check, LFST read, bypass and ready write exceed a cycle.
     - medium
     - The SSIT result is registered at dispatch. The store-set check moves to
       dispatch (see R-1), so P0 reads one stored tag.
     - ``latency`` (four cycles for loads that miss the SSIT). ``make synth``
       and ``make timing`` on the build with the predictor: the prediction of
       the cycle after dispatch, from the SQ's release vector through the
       LFST into the LQ entry, misses by 591 to 603 ps (README, Timing).
   * - R-1
     - Loop ``L: p = p->next; S: store to [p]`` with L and S in one store set.
       The LFST is read in P0 and names S(i+1), which is younger than L(i+1)
       and waits for L(i+1)'s value. L waits on S, S on L, and the thread hangs.
     - high
     - The LFST is read at dispatch in program order, including older stores
       of the same dispatch group, and the store's tag is kept in the load's
       entry. P0 checks only whether that store has resolved.
     - Model run ``make model`` (pipeline model, pointer chase),
       ``r1_pointer_chase`` (the thread progresses and its violations fall
       after training, with the predictor on and off), store-set unit
       testbench (in-group ordering).
   * - R-2
     - An AMO completes in cycle n and atomic-busy ends. An interrupt in n+1
       flushes the uncommitted AMO after its write, and the AMO runs twice. An
       SC run twice reports failure although its store is visible.
     - high
     - Atomic-busy lasts until the block receives the atomic's commit, and the
       ROB commits a completed atomic before taking an interrupt.
     - Model run ``make model`` (protocol model). RTL: ``r2_atomic_interrupt``
       (an interrupt in every cycle from an AMO's, SC's or LR's completion to
       its commit, and before the completion), which passes.
   * - R-3
     - Thread 0's AMO reads X in cycle c while thread 1's CSB writes X in c.
       The read sees the old value, the window starts only in c+1, and the
       AMO's write overwrites thread 1's store.
     - high
     - The window starts in the cycle of the atomic's cache read, so the other
       thread's writes to the line are held from the read through the write.
     - Model run ``make model`` (protocol model). RTL: ``r3_atomic_read_cycle``
       (thread 1's line write moved across the AMO's cache read), which
       passes.
   * - R-4
     - A flushed load waits for a base from a 30-cycle divide. Its LQ entry is
       allocated twice in the meantime, so the one-bit generation matches again
       and the stale base reaches a load of the other thread.
     - high
     - The core presents no operand of a killed op later than 32 cycles after
       the flush, and the block keeps a killed entry that lacks an operand out of
       allocation for those 32 cycles.
     - ``r4_generation_reuse``, LQ and SQ unit testbenches (drain hold).
   * - R-5
     - Two cores contend for line X with steady latencies. Each loses the line
       to the other's ownership request in the cycle after its fill, before its
       retried access, and no AMO or CSB write ever completes.
     - high
     - From the cycle of the fill that a CSB head or atomic waits on, the
       invalidation ready is held low until the waiter has tried its access
       once, for at most 4 cycles after the fill.
     - ``r5_ownership_hold``, ``write_miss``, model run ``make model``. The
       atomic part: ``r5_atomic_ownership`` (each AMO needs one ownership fill
       and reads within 4 cycles of it), which passes.
   * - R-6
     - Thread 0's quota is set to 16 and it takes every MSHR. Thread 1's first
       miss waits for its own thread to free an entry, which never happens.
     - high
     - A load that found no MSHR within quota wakes on any fill done. The quota
       register is clamped to 15, so the other thread can always get an entry.
     - ``r6_quota_full``, model run ``make model``.
   * - A-1
     - Thread 0's CSB is full of lines waiting on ownership, so a committed
       store Y stays in the SQ while the ROB commits 130 more ops. A younger
       load L forwards from Y, then an older store R to the same bytes
       resolves. By the wrapped ROB-ID compare Y looks younger than R, no
       request is raised and L keeps Y's data.
     - high
     - A forward from a committed SQ store is marked like a CSB forward, which
       is older than every uncommitted store, so only a source that was live at
       the load's search is compared by ROB ID.
     - SQ unit testbench (the committed flag of the forwarding source). No
       top-level test holds a committed store in the SQ across a ROB-ID wrap
       yet.
   * - A-2
     - Thread 0 streams ``lbu`` misses (one miss in 64 loads). Held back, it
       outlasts the 128-cycle hold, is released with an old backlog and takes
       both pipes for about 20 cycles, so thread 1's loads-only stream keeps
       about 0.85 of its solo rate.
     - medium
     - Fixed first by a hold and a count of 64 clean write-backs, and now by
       the miss score of A-8, which a stream missing once in 64 or 32 loads
       keeps near its top. A load counts at its P3 outcome, so the first load
       of each new line shows its miss before the loads behind it count.
     - ``fairness`` runs 1 to 5 (``fairness_loads_only_byte_misses`` and
       ``fairness_loads_only_halfword_misses``), issue unit testbench.
   * - A-3
     - Both threads' loads all fall on bank 0. The thread on misses can never
       use pipe 1, so its owed pick every 8 cycles takes pipe 0 from the other
       thread, which keeps 7/8 of its solo rate.
     - medium
     - The owed pick comes after 15 idle cycles (one in 16), which leaves the
       other thread at least 0.9375 of its rate on one pipe.
     - ``fairness`` runs 1 to 5 (``fairness_same_bank_strided_misses``),
       issue unit testbench (streams on one bank).
   * - A-4
     - The held-back thread borrows the whole LQ pool and the other thread
       keeps its 16 reserved entries, too few for two loads per cycle once
       the ROB commits two cycles late.
     - medium
     - While exactly one thread is on misses, its LQ pool borrowing is
       capped at half the pool, so it holds at most 32 entries.
     - ``fairness`` run 5 (commit 2 cycles after write-back) and the LQ
       check of every fairness run. Assertions ``CappedPoolOne`` and
       ``CappedPoolTwo`` in the random run of the allocation harness.
   * - A-5
     - A load is picked in the cycle its thread is flushed, its entry is freed
       and allocated again, and the registered pick mark moves the new entry
       to in flight without a pick, so its thread hangs.
     - medium
     - No change. Allocation takes priority over the mark, and a freed or
       killed entry ignores it. The entry's release is registered, so it
       cannot be allocated in the cycle after the pick.
     - LQ assertion ``a_alloc_unmarked`` (allocation never meets a mark),
       ``flush_sweep``, ``random`` flush profiles.
   * - A-6
     - An AMO with a late base and a younger load of the same word: the load
       passes the unresolved AMO and reads the value from before it.
     - low
     - Fixed. An AMO or SC resolves its address on the store-address pipe,
       and its S3 runs the same violation search as a store's. An LR makes
       no search.
     - ``a6_amo_late_base`` run 1 (amoadd, amoswap and SC each named in the
       cycle after their S3, 12 requests, none behind an LR). ``random`` 14
       and 15 mix atomics with loads of their words.
   * - A-7
     - A load whose PC folds onto a trained SSIT entry of its thread takes
       five cycles from its operand to its value, even when no store is
       named, so the four-cycle load-to-use is lost for such loads.
     - low
     - Fixed with B-9. Such a load is picked as usual, and P3 turns its
       outcome into a store-set wait only while the named store's address is
       unresolved.
     - ``latency`` run 2 and ``ssit_load_to_use`` run 1 (4 cycles with no
       store named and with the named store resolved).
   * - A-8
     - The other thread misses once in 128 cycles, so both threads count as
       on misses and plain age order hands the pipes to the held-back
       thread's older backlog.
     - low
     - Fixed. A thread is on misses by its rate. A miss cycle adds 128 to a
       score of 0 to 256, a clean first-time write-back takes 1 away, and the
       thread is on misses above 128, so one miss in 128 loads or fewer never
       puts it on misses.
     - ``fair_rare_misses`` runs 1 and 2 (thread 1 misses once in 256 loads
       beside thread 0's sequential misses, is never on misses and keeps 0.970
       and 0.999 of its solo rate at fill latencies 1 and 80), issue unit
       testbench.
   * - A-9
     - Strict mode. Thread 1 has its 8 MSHRs in use and a load waits for one
       within quota. A fill done of thread 0 wakes it, it takes pipe 0 ahead
       of a younger hit on the same bank, and thread 1's trace moves with
       thread 0's fills.
     - high
     - Fixed. In strict mode the wait ends only on a fill done of an MSHR of
       the load's own thread. The miss table tells the LQ which thread's waits
       a fill ends, from the owner of the filled entry. Shared mode keeps the
       wake-up on any fill done (R-6).
     - ``strict_mshr_wake`` (thread 1's ninth miss waits for an MSHR while
       thread 0's fills fall, and thread 1's trace must match its run
       alone).
   * - A-10
     - Strict mode. Thread 0's CSB ownership hold or an eviction notice of
       thread 0's ways delays an L2 invalidation of thread 1's line on the
       shared invalidation port, so a load of thread 1 commits instead of
       being replayed.
     - medium
     - Fixed. The CSB holds the ready only for a notice of the held head's
       line. In strict mode the cache presents a notice only in slots of the
       thread whose ways hold its line and withdraws it at the end of the
       slot, so neither partition's notices wait behind the other's.
     - ``strict_invalidation`` (thread 1's notices, writebacks, completions
       and commits alone and beside thread 0's ownership holds and
       evictions must fall in the same cycles). CSB proof property
       ``p_ready_other_line``.
   * - A-11
     - Strict mode. A line filled into thread 0's ways is hit by thread 1,
       and lines warmed in shared mode are evicted by the other thread's
       fills after the switch, so hits and misses depend on the other thread.
     - medium
     - Fixed in the specification of the cache. In strict mode a read or
       write looks up only the ways of its request's thread, a fill goes into
       the ways of its miss request's thread, and when strict mode takes
       effect every line outside the ways of the thread whose miss brought it
       in is dropped. The testbench's cache follows these rules.
     - ``strict_switch_lines`` (thread 0 warms a page that thread 1 maps in
       shared mode, and thread 1's misses and trace after the switch must be
       those of its run alone).
   * - A-12
     - Strict mode. A miss request of thread 0 refused by the L2 keeps being
       chosen oldest first, so a younger pending entry of thread 1 waits on
       thread 0's backpressure. A cache that answers ready one cycle after
       valid never accepts a request withdrawn at the end of its slot.
     - medium
     - Fixed. The miss table picks the oldest pending entry among the cycle
       owner's entries only, which the RTL already did, and the interface now
       states that in strict mode ``miss_ready_i`` answers the owner's request
       of its cycle and does not depend on the other thread.
     - ``strict_miss_request`` (the L2 refuses every request in thread 0's
       slots while thread 1 runs, and thread 1's trace must match its run
       alone). Assertion ``a_miss_slot`` in the miss table.
   * - A-13
     - Strict mode, once atomics exist: the rule that one thread's atomic does
       not start inside the other's read-write window, and the window's hold
       of the invalidation ready for every line, couple the threads.
     - medium
     - Fixed for threads that keep to their own lines. The window holds the
       ready only for a notice on its own line, and in strict mode each
       thread has its own atomic sequencer on fixed slots of an eight-slot
       frame (finding B-3). A line that both threads use still couples them,
       and the line claim keeps that coupling from livelocking (finding
       E-1).
     - Atomics unit testbench, strict phase: each held pick exactly one
       cycle after the thread's start slot whenever the thread may start,
       whatever the other thread does. ``strict_trace`` with atomics on both
       threads (``+atomic_kind +mix_atomic=250``, seed 112, outside the list):
       no difference in the three runs whose thread 1 program starts at the
       same frame slot as alone. Notices were not part of that run.
   * - A-14
     - A load committed in c-1 and still held in c, when a notice arrives in
       c, is marked and named in c+1 instead of a younger marked load, which
       the ROB ignores, so the younger load keeps a stale value (CoRR).
     - high
     - No change. A committed entry is no longer valid in the cycle after its
       commit, only its release is registered, so it is never marked. The
       rule is stated in the snoop-replay notes.
     - ``snoop_commit_before`` (a load committed in c-1 with a younger load
       of its line written back behind a head that waits, and the notice in
       c, and the request in c+1 must name the younger load),
       ``a14_commit_notice`` (A alone commits in c-1 and the notice is taken
       in c with M at the head, and the request of c+1 must name B).
   * - A-15
     - An ALU op is the ROB head in c and commits in c, a load right behind it
       reads a noticed line in c. The interface exempts only the head of c,
       the pipes compare with the head of the cycle of the compare, and a
       test written from one fails against the other.
     - low
     - Fixed in the interface. The exempt op is the one that ``rob_head_i``
       names in the notice cycle c, before the commits of c, at every stage
       of the load and whatever the head's kind. The pipes, the LQ and the
       snoop monitor already compare with that value.
     - ``snoop_head_cycle`` (an ALU op is the head up to c and commits in c,
       and the load behind it, swept from P0 to written back at c, must be
       cancelled or named).
   * - A-16
     - The head load misses, and a stream of notices for its line lands
       between each fill done and its read again, so it never reads.
     - low
     - Fixed in the specification and the RTL. A head load that waits on a
       fill holds notices of its line from the fill done until the cycle
       after its retry reaches P3 without a busy answer, at most 32 cycles.
       The retry writes back 4 cycles after the fill in shared mode when
       picked at once and 5 in strict mode. In shared mode a retry picked
       more than 29 cycles after the fill is not covered (older loads of the
       other thread and the fair share can delay it). A head load that
       crosses a line and misses on both lines is held only from the fill of
       the MSHR it waits on, so notices during its wait for the other fill
       can still make it miss again.
     - ``snoop_head_fill`` (a notice 1 to 7 cycles after every fill of the
       head load's line, both modes and threads, writeback exactly 4 or 5
       cycles after the fill). Assertion ``a_head_retry_in_time`` in the LQ
       (strict mode). ``snoop_storm`` shows progress within 150 cycles per
       commit under a notice after every writeback.
   * - B-1
     - An atomic reads a line that is present but not writable and sends an
       ownership request. The interface says an ownership fill leaves the line
       writable, and also that a request for a present line leaves it as it
       is, so a cache that follows the second rule makes the atomic retry
       forever with ``atomic_busy_o`` high.
     - high
     - Fixed in the specification. An ownership request always leaves the
       line writable. A read request for a present line leaves it as it is.
     - ``b1_atomic_readable`` (every AMO, and every SC after an LR, finds its
       line present but not writable and must make one ownership request, no
       read request, and complete within the fill latency plus a fixed
       bound).
   * - B-2
     - An LR has no read-write window end, and a set and a clear of the
       reservation in one cycle have no stated priority. An invalidation
       accepted in the cycle after the LR's read, or the other thread's write
       granted in its read cycle, can be lost, so a later SC succeeds.
     - high
     - Fixed. The window of an LR or a failed SC runs from its read through
       the next cycle, and a clear wins over a set, matched against the line
       being set.
     - Atomics unit testbench: window and invalidation hold checked exactly
       in every cycle, a directed notice in the cycle after an LR's window,
       and random notices there checked against the reservation model.
       ``b2_lr_window`` (a notice one to three cycles after the LR's read, and
       thread 1's line write moved across the read, with the SC's result
       checked).
   * - B-3
     - Strict mode. The two threads' atomics are serialized and the window
       holds the invalidation ready for every line, so thread 0's atomics move
       thread 1's atomic starts and notices (as A-13).
     - medium
     - Fixed. The ready is held only for a notice on the window's line. In
       strict mode each thread has its own sequencer. Thread t reads in slot
       t of an eight-slot frame, writes in slot 4 or 7 and completes in its
       own slots, so the threads never meet at a port. A read of a line in the
       other thread's window is made again, which couples the threads only
       through a line that both use.
     - Atomics unit testbench seeds 1 to 16: start, read, write and
       completion slots, the window output and the hold checked exactly in
       every cycle, with both sequencers busy at once and reads of a line in
       the other thread's window. Top-level ``strict_*``, ``snoop_*`` and
       atomics runs pass. ``strict_trace`` with atomics on both threads: see
       A-13.
   * - B-4
     - Shared mode. The atomic's held pick cycle takes both pipes from the
       other thread, and an ownership-miss AMO stream with 1-cycle fills holds
       two cycles in 17, which leaves a loads-only partner about 0.88 of
       solo, under the fairness target.
     - medium
     - Fixed. The held cycle stops pipe 0 only, pipe 1 picks no load on the
       atomic's bank, and the cycle counts as a pick of the atomic's thread.
     - ``fair_atomics`` runs 1 and 2 (thread 1's loads-only stream keeps 0.941
       and 0.990 of its solo rate at fill latencies 1 and 80), issue unit
       testbench.
   * - B-5
     - Every flush of a thread clears its reservation, so a violation replay
       of a load younger than an SC makes the SC fail where the
       instruction-set simulator succeeds, and a loop can fail every time.
     - high
     - Fixed. No flush clears the reservation. A first fix cleared it when
       the next cycle's ROB head showed no older op left, which a replay or
       mispredict right behind a committed LR also shows, so an SC still
       failed in ``atomic_replay`` 1 and ``iss_replay`` 2 (``lrsc``).
     - ``atomic_replay`` 1, ``iss_replay`` 2 (``lrsc``),
       ``b5_flush_keeps_reservation``, ``b5_flush_clears_reservation``
       (interrupt rounds now expect success), ``atomic_lrsc``. Atomics unit
       testbench: directed trap, replay with an older op left and interrupt
       in the LR's commit cycle, and random flushes with and without an
       older op left, each SC checked against the reservation model.
   * - B-6
     - A split load whose first half misses in the TLB (and would fault) and
       whose second half faults is written back at once with the second
       half's fault, where the first half's fault must be reported.
     - medium
     - Fixed. Load pipe 0 merges the first half's fault, the first half's
       TLB miss, the second half's fault and the second half's TLB miss, in
       that order.
     - ``split_fault_order`` runs 1 and 2 (every pairing of normal, page
       fault and access fault on each half, each held by the TLB or missing
       from it) fail before the fix and pass after it.
   * - B-7
     - Two harts run LR/SC loops on one line with an invalidation latency
       shorter than the LR-to-SC distance, each LR taking the line from the
       other before its SC, so neither makes progress.
     - medium
     - Fixed. After an LR hit the ready is held low for a notice on the
       reserved line until the thread's next atomic reads, the reservation is
       cleared or 32 cycles pass, and the specification states the bound as
       the LR/SC forward-progress rule.
     - Atomics unit testbench: the hold checked exactly in every cycle, an SC
       right behind its LR succeeding under a notice in every cycle, and a
       notice taken exactly at the bound. Assertions ``a_lrsc_hold_counts``
       and ``a_lrsc_hold_bound``. ``mp_litmus`` run 137 (LR/SC counter) does
       not force the timing.
   * - B-8
     - The half-pool cap leaves the partner 32 LQ entries, which carries 2
       loads per cycle only while the ROB commits within about 9 cycles of
       writeback, and it applies while the partner is idle too.
     - medium
     - Fixed. The thread on misses takes no LQ pool entry while the other
       thread holds an LQ entry, and borrows as usual while it holds none.
     - ``fairness`` runs 1, 5, 6 and 7 (commit delays 1, 2, 8 and 16 cycles,
       the loads-only stream at 0.969 to 0.974 of solo), ``fair_lq_share``
       runs 1 and 2 (48 entries alone, at most 16 beside the partner).
   * - B-9
     - A load whose PC hits the SSIT is written back in t+6 with no store to
       wait for, where the requirements give four cycles for a hit.
     - medium
     - Fixed. Such loads are picked as usual. P2 reads the entry's store-set
       wait flop, and P3 turns the outcome into a store-set wait when it was
       set, so only a load whose named store resolves in its P2 or later
       waits.
     - LQ unit testbench, seeds 1 to 3 (directed cases of the prediction
       with the entry ready from the allocation, and the wait flop in every
       cycle). ``ssit_load_to_use`` run 1 and ``latency`` run 2 (no store
       named and a resolved store named, 4 cycles each, and an unresolved
       store named, whose load returns the store's value with no violation).
   * - B-10
     - An owed pick of a crossing load takes both pipes, so the thread not on
       misses loses two picks in 16 cycles, more than the guarantee.
     - low
     - Fixed. An owed crossing pick sets a debt that skips the next owed
       pick.
     - ``fair_split`` runs 1 and 2 (thread 1 keeps 0.969 of its solo rate,
       the thread on misses its guaranteed picks), issue unit testbench.
   * - B-11
     - The texts disagree on when a load behind an AMO or SC wakes
       (completion or commit), when ``atomic_busy_o`` falls (the commit cycle
       or the next), and how long the hold after an atomic's fill lasts, and
       the fair-share hold and count leave "since then", MSHR waits and split
       loads open.
     - low
     - Fixed for the atomics, as the RTL behaves. The specification gives
       once that a load behind an AMO or SC wakes in the cycle after its
       commit, that ``atomic_busy_o`` falls in the cycle after the commit, and
       that an atomic's fill hold lasts until its retried read, past 4 cycles
       when the other thread's atomic holds the unit. The fair-share wording
       is not fixed.
     - Reading of both texts against the RTL (``blsu_lq_wake``, ``blsu_sq``,
       ``blsu_atomic``). The atomics unit testbench checks
       ``atomic_busy_o`` and the fill hold in every cycle.
   * - C-1
     - Strict mode. Thread 0's atomic window or fill hold keeps the
       invalidation ready low for every line, so a notice of a line in thread
       1's ways is accepted two slots later than without thread 0, and a load
       of thread 1 hits where it would have missed.
     - high
     - Fixed. The window, the fill hold and the LR/SC hold each hold back only
       notices of their own line. The serialization of both threads' atomics
       in one sequencer remains (B-3).
     - The atomics unit testbench checks ``inval_hold_o`` against its model in
       every cycle, per line. ``strict_trace`` run 2.
   * - C-2
     - A thread's LR reserves line X and commits. A mode switch drops X from
       the cache without a notice, another hart writes X, and the SC misses,
       gets ownership and succeeds.
     - high
     - Fixed. A mode switch clears both threads' reservations in the cycle the
       new mode takes effect.
     - Atomics unit testbench, directed case before its strict phase (an SC
       after the switch must fail). A copy without the clear fails it.
   * - C-3
     - The design notes say the fill-join flag compares the filled entry's
       owner, so a CSB write miss of thread 1 that joins thread 0's entry in
       its fill cycle in shared mode would wait for a fill that has come.
     - high
     - No change of the RTL, which compares the owner only in strict mode and
       gates the compare with the entry's valid bit. The design notes now say
       so.
     - ``c3_csb_fill_join`` run 1, which sweeps the fill done across the
       CSB's request and shows at the ports that the join in the fill cycle
       is reached (offset 4 of 10, both threads as the writer), with the
       retry one cycle after the fill. Assertion ``a_fill_join_answer`` in the
       miss table compares the flag with a grant of the filled entry in every
       run.
   * - C-4
     - Shared mode. Thread 1's loads all fall on the bank of thread 0's
       atomics. In a held cycle pipe 0 picks nothing and pipe 1 may not take
       the bank, and an ownership-miss AMO stream holds 2 cycles in 17, which
       leaves thread 1 about 0.88 of solo.
     - high
     - Fixed. In shared mode an atomic whose bank has a ready load of the
       other thread starts only on a full hold budget (up to 32, 16 per held
       cycle), which allows one held cycle in 16 on average. The start with
       the fill it waits on and starts in its fill hold or LR/SC hold are not
       held back.
     - ``fair_atomics_bank`` runs 1 and 2 (0.943 and 0.981 of solo), issue
       unit testbench (the arm signal against its model).
   * - C-5
     - The miss score adds 128 for every cycle with a miss outcome, so the
       loads that join a line's miss count again, and a sequential partner
       with one absent line in 16 stays on misses for good.
     - medium
     - Fixed. A wait on an MSHR adds 128 once per thread and fill, except a
       wait on the line the thread counted last (a load that read in the fill
       cycle misses there again), and every first-time outcome takes 1 away. The
       pick count of ``fair_split`` run 2 (0.995) was a window phase of the
       crossing pairs, not a lost pick. The interface now counts the second
       pick of an owed crossing pick for the period after it.
     - ``fair_seq_partner`` runs 1 and 2 (never on misses, 0.976 and 0.985
       of solo), ``fair_split`` runs 1 and 2, issue unit testbench.
   * - C-6
     - The LQ cap keys on the partner holding an entry, so the thread on
       misses takes the whole pool in a 16-cycle gap of the partner and
       keeps it for 32 fill latencies, and an almost idle partner squeezes
       it to 16 entries.
     - medium
     - Fixed. The thread on misses borrows only while more than 16 pool
       entries are free, which stops it at 32 beside an idle partner.
     - ``fair_lq_gaps`` run 1 (fill latency 100, partner idle for 16 cycles
       every 400 loads, 0.984 of solo) and ``fair_lq_share`` runs 1 and 2
       (32 entries alone), the allocation queue's proof (``make formal``).
   * - C-7
     - The fairness budget leaves out the reads that the fills of the
       thread on misses make busy, and no text says which banks a fill may
       make busy.
     - medium
     - Fixed. In shared mode a fill never makes a read busy (interface, Cache
       read), so the fills of the thread on misses cost the partner no read.
       In strict mode a fill may make a read busy only in its own cycle and on
       the banks it writes.
     - ``fair_fill_busy`` runs 1 and 2 (the testbench's cache answers busy for
       every write and strict-mode fill on a read's bank, and must spare the
       shared-mode reads of fill cycles), the cache model's check of the busy
       rules in every run.
   * - C-8
     - The guarantee of the thread on misses disagrees with the count rule
       when the other thread's held cycle falls on the owed cycle and when
       a plain pick follows an owed crossing pick.
     - low
     - Specified. The interface gives the count, the debt bit and the
       bounds of 16 and 32 cycles. The RTL already followed the rule.
     - Reading of the interface against the issue unit. Issue unit
       testbench: its model keeps the debt bit and the held cycle and checks
       every pick, and the run must see an owed crossing pick and a held
       cycle on an owed cycle.
   * - C-9
     - The texts disagree on whether a wait for a free MSHR counts as
       waiting on a miss.
     - low
     - Specified and built with C-5. It keeps a thread on misses, and adds to
       the score only when the load's replay gets an MSHR.
     - ``c9_mshr_wait_score`` run 1 (15 waits for an MSHR within quota in
       the window, the thread never on misses, 1.002 of its solo rate beside
       a miss stream). LQ unit testbench: a wait for a free MSHR raises
       ``miss_waiting_o`` as a miss wait does, which keeps the thread on
       misses.
   * - C-10
     - The design notes do not say which cycle's ROB head exempts a load
       cancelled in P2 or the strict hold stage. A compare made in P3 would
       keep a load that the interface cancels.
     - low
     - Fixed in the design notes. Every cancelling stage and the LQ's mark use
       ``rob_head_i`` of the notice cycle, as the RTL does. The interface's row
       of ``rob_head_valid_i`` now matches that of ``rob_head_i``.
     - ``snoop_head_cycle``, ``snoop_stages``.
   * - C-11
     - The design notes let an atomic's fill hold cover every line, the
       interface only its line.
     - low
     - Fixed with C-1. Both texts give one line.
     - The atomics unit testbench checks ``inval_hold_o`` against its model
       in every cycle, so the fill hold covers only a notice of the atomic's
       line.
   * - C-12
     - "A hold never delays the other thread's notices" is false when the
       other thread's fill moves the held line into its own ways during the
       hold.
     - low
     - Fixed in the wording. The interface states it only while the lines stay
       in their threads' ways.
     - Reading of the interface. ``strict_invalidation`` checks the rule with
       every line in its thread's ways (thread 1's taken notices beside
       thread 0's ownership holds and evictions must fall in the same cycles
       as in its run alone).
   * - C-13
     - ``inval_ready_o`` now depends on the line on ``inval_i``. A cache that
       forms ``inval_valid_i`` or the line from ready of the same cycle makes a
       loop.
     - medium
     - Fixed in the interface. The cache must present the notice without
       looking at ready of the same cycle.
     - ``make elab`` finds no loop in the block. The testbench's cache model
       was not read for this rule.
   * - C-14
     - The texts do not say whether the CSB entry holding a first half can be
       granted in the cycle the second half merges, which would take two
       writes.
     - low
     - Fixed in the design notes. The keep ends with the register update of
       the second half's transfer, so the entry is never granted in that cycle.
     - ``split_store_one_write``. Assertion ``a_open_not_granted`` in the CSB.
   * - D-1
     - A head load crosses from line A to line B, both absent. Its retry after
       the fill of A hits on A and waits on B, the hold ends, and a notice of A
       lands before the fill of B. The next retry misses on A, and the L2 can
       repeat the pattern with the lines swapped.
     - high
     - Fixed in the specification and the RTL. Pipe 0 keeps, per thread, the
       word of the head's half that has its value while the other half waits,
       and the next pass takes it in place of that half's answers, so only the
       other half reads. A longer hold could not fix it, because the second
       fill has no bound. The bound is the first retry after the fill of the
       second line, with at most one held retry that misses.
     - ``review_head_crossing`` run 1 (A filled first, then B present at the
       first pass and removed before the fill of A), whose first round failed
       on the RTL without the kept word. Assertions ``a_head_retry_bound`` in
       the LQ and ``a_keep_is_head`` in the load pipe.
   * - D-2
     - The P3 answer that puts the head into its wait is a result of the held
       entry. With the fill in the next cycle, an end rule that counts it
       would start and end the hold in one cycle.
     - high
     - Fixed in the specification. The retry is the first pick after the
       fill, and a start wins over an end in one cycle. The RTL already let a
       start win. It now also ends the hold only on the result of a pass
       picked after the start (the picked bit).
     - ``snoop_head_join`` (the head joins a younger load's MSHR with its miss
       answer swept up to the fill cycle, a notice in the cycle after the
       fill). It was not run on the RTL before the picked bit.
   * - D-3
     - In shared mode the head's retry can be picked after the 32 cycles of
       the hold (an owed pick delayed by the debt bit, or older loads of the
       other thread when both threads are on misses), and the L2 can repeat
       the notice each time.
     - high
     - Fixed. In shared mode the held head goes ahead of every other load on
       both pipes until its retry is picked, from a registered copy of the
       LQ's mask. The retry is picked by f+2 (f+3 beside the other thread's
       head retry) plus the atomics unit's held pick cycles, and the
       interface gives that bound. A head retry of the thread on misses that
       takes pipe 0 from the other thread before its owed pick adds to the
       thread's debt, now a count of up to 3 owed picks taken ahead, and
       leaves the pick count running, so the partner's loss stays one pick in
       16 cycles.
     - ``snoop_head_shared`` (a notice swept over the whole hold after each
       head fill, beside a miss stream of the other thread with both threads
       on misses and beside its hit stream with the head's thread yielding,
       writeback by f+6). Assertions ``HeadRetryOnPipeZero`` and
       ``HeadRetryWaitsOneCycle``. Issue unit testbench: its model applies the
       mask and the debt bit, with a directed case of a head retry standing
       for the owed pick. The ``fair_`` and ``fairness`` runs.
   * - D-4
     - Strict mode. The other thread fills the head's line one cycle after the
       head's fill. The line moves to the other thread's ways without a
       notice, and the head's retry misses in its own ways.
     - medium
     - Fixed in the specification by narrowing. The coupling is the one that
       strict mode leaves between threads that share a line, and holding the
       other thread's miss requests for the line would let this thread's loads
       delay the other thread. The strict-mode bound counts from the head's
       last fill that no fill of the other thread for the line follows before
       the retry's read, and each such fill answers a miss of the other thread
       on the line. The CSB's ownership hold has the same limit.
     - ``review_head_shared_line`` run 1 (both threads' head loads miss on one
       line and the L2 fills them in consecutive cycles, so one head's retry
       misses). Each head must write back 5 cycles after its last fill and
       miss at most twice. The LQ assertion ``a_head_retry_bound`` leaves out
       a retry after such a fill.
   * - D-5
     - A fill in the read cycle of every retry makes it busy, so the head
       never reads and the hold restarts with each busy answer.
     - medium
     - Fixed in the interface. The cache answers at most two reads in a row
       of one thread to one word busy, so a head load reads at its third
       retry at the latest.
     - The testbench's cache keeps the rule and checks its own answers
       against it in every run, with random busy answers in the random
       profiles. No directed run answers a head load's retries busy twice.
   * - D-6
     - The head's miss answer falls in the cycle of the fill done of the MSHR
       it joins, so the hold starts one cycle later, and a notice of the line
       in the fill cycle is not held.
     - low
     - Fixed in the specification and the RTL. A notice of the line of a
       fill done is held in the fill cycle, from the miss table's filled line.
     - ``d6_fill_notice`` run 1 (12 rounds, each notice presented in the fill
       cycle and taken 3 cycles after the retry's read) and
       ``snoop_head_join``, which reaches the head's answer in the fill cycle.
   * - D-7
     - The interface and the design gave the length of the hold one cycle
       apart.
     - low
     - Fixed in the specification. Ready is low from f through the cycle after
       the retry's P3, and through f+32 at the latest. In strict mode that is
       f to f+6.
     - ``snoop_head_fill`` (a notice due in f+6 of strict mode is taken in f+8,
       the next slot after the hold). Assertion ``a_head_retry_in_time``.
   * - D-8
     - A flush kills the head in the cycle before its fill done or in that
       cycle, and a hold starts for the killed load.
     - low
     - Fixed in the specification. The record and the start from a P3 result
       already leave out a load killed in their cycle. A flush in the fill
       cycle ends the hold in the next cycle, since the entry is no longer
       live. A mode change needs an empty block, so no hold is open then.
     - ``d8_head_flush`` run 1 (8 rounds on both threads, the notice taken in
       f+1 after a kill in f-1 and in f+2 after a kill in f). The ``flush``
       and ``strict`` random runs pass.
   * - D-9
     - ``inval_ready_o`` depends on ``fill_valid_i`` and ``fill_mshr_i`` in the
       same cycle, and the cache's rules did not forbid deriving the fill from
       ready.
     - low
     - Fixed in the specification. The cache must not derive ``fill_valid_i``
       or ``fill_mshr_i`` from ``inval_ready_o`` of the same cycle.
     - The testbench's cache decides its fill before it samples ready.
   * - E-1
     - Strict mode. AMO streams of both threads on one line livelock. Each
       thread's ownership fill moves the line out of the other thread's ways
       inside that thread's window, so every write is answered not writable
       and the reads that follow miss or meet the other window.
     - high
     - Fixed in the specification and the RTL. In strict mode an atomic
       claims its line from its first read that is not made again for the
       other thread, hit or miss, through its ownership waits to its write
       answered done, or to the completion of an LR or a failed SC. The claim
       lasts at most 32 cycles (four frames) and an op claims once. While it
       stands the miss table presents no miss request of the other thread
       for the line, and a read of the other thread's atomic on the line is
       made again like one in a window. Two earlier versions were withdrawn.
       One held only the other thread's atomic reads and hung the atomics
       unit testbench's strict phase. The other held the other thread's
       atomic ownership request from the read to the write answer and ended
       with a read answered busy or miss. In a top-level run of both
       threads' AMO streams, with ownership fills four cycles after the
       request, no read ever hit: a thread's fill landed in slot 6, its
       retried read waited 10 cycles for slot 0 of the frame after next, and
       the other thread's read miss in slot 1 moved the line back in slot 7.
       The first run with the present claim also failed, because a read made
       again opened a window. Thread 0's refused read in slot 0 then kept
       thread 1, which held the claim, from its retried read in slot 1, and
       neither thread read until the claim's bound. A read made again now
       opens no window.
     - ``review_amo_streams`` run 1 (24 AMOs per thread on one line, each
       within 74 cycles of its turn, 48 ownership fills and no write answered
       not writable), which passes. Atomics unit testbench at every seed of
       the unit list, which checks the claim in every cycle against its own
       model. Assertions ``a_claim_bound`` and ``a_claims_apart`` in the
       atomics unit, ``a_claim_kept_back`` and ``a_claim_hold_bound`` in the
       miss table, and ``p_claim_kept_back`` of the miss table's bounded
       proof.
   * - E-2
     - Strict mode. An AMO that releases a lock never completes while the
       other thread spins on the lock word with loads, whose read fills move
       the line away before each write. This predates the per-thread
       sequencers.
     - high
     - Fixed with E-1. While the swap's claim stands, the read misses of the
       spinning loads wait in the miss table, so their fills no longer move
       the lock line before the swap's write.
     - ``review_lock_release`` run 1 (the swap within 74 cycles of its
       dispatch, the loads reading the old value and then only the new one),
       which passes.
   * - E-3
     - An SC can read several times, and the text named one read for its
       outcome and did not say when the SC's own clear takes effect.
     - low
     - Fixed in the interface. Every read of the SC checks the reservation,
       a hit clears it, and an SC whose write is refused fails on its next
       read.
     - Atomics unit testbench: each SC outcome against the reservation
       model, with busy answers, misses and refused writes.
   * - E-4
     - The atomics verification notes predated the per-thread sequencers.
     - medium
     - Fixed in part. The design notes describe the strict-mode checks of
       the unit testbench, and the verification notes list the runs on the
       new RTL. The shared-line cases of E-1 and E-2 are reached by
       ``review_amo_streams`` and ``review_lock_release``.
     - Verification notes, SC outcomes and per-thread strict atomics.
   * - E-5
     - The interface's table of meeting requests has no rows for the
       meetings of the two threads' atomics on one line.
     - low
     - Fixed in the interface. The table has rows for both threads' atomic
       reads of one line in one frame, an atomic's window beside the other
       thread's miss request or fill for its line, and a write answered done
       beside the other thread's reservation.
     - Reading of the interface.
   * - E-6
     - Slot 0 of the eight-slot frame was defined in three ways.
     - low
     - Fixed in the interface. Slot 0 is the first cycle in which
       ``slot_o.strict`` is high, which the RTL's frame count follows.
     - Atomics unit testbench, which numbers the slots from the first strict
       cycle and checks the read, write and completion slots.
   * - G-1
     - A split load's second half waits on the data of store Y, and Y's data
       arrives in the load's P3. Only pipe 1's SQ select reports the arrival,
       and the handover from pipe 1 to pipe 0 carries the half's outcome, word,
       address and forwarding source but not its wake bits, so the entry
       waits for data that has already arrived until Y leaves the SQ.
     - low
     - No change needed. The handover already carries pipe 1's wake as seen
       (``wake_seen`` of the half, set from the SQ's data arrival and free of
       the source), and pipe 0 takes it with that half's reason and tag, so
       the entry is ready at once. The interface now gives the timing.
     - ``split_data_wake`` (the data delay swept so that the source's data
       is written in the second half's P3, with commit held so that the store
       never leaves the SQ). The load must be written back 4 cycles after
       the arrival, and is. On a copy of the RTL whose merge drops pipe 1's
       wake, the run fails at the first round that reaches the case, with
       the load never written back.
   * - F-1
     - Thread 1 is idle and thread 0 streams loads to new lines. The quiet
       count, loaded on each of thread 0's fills, keeps it to one pick in 16
       cycles for good (about 0.06 loads per cycle where 0.27 is possible).
     - high
     - Fixed. The count now starts only on a busy answer to the other
       thread's read, which an idle partner never gets, and the quiet masks
       also need a ready load of the other thread in the cycle before. A
       partner that goes idle after a busy answer therefore no longer holds
       the stream back for the rest of the count.
     - ``f1_idle_partner`` run 1 (1.005 of the solo rate in idle spans that
       open within 127 cycles of a busy answer, 9 of 10 spans), and the issue
       unit testbench, whose model applies the masks with the ready bit and
       checks every pick.
   * - F-2
     - A store miss stream of thread 0 (never on misses) or a strided load
       stream on misses fills about once in 8 or 16 cycles, and with a cache
       that makes every read of a fill cycle busy a one-bank partner keeps
       about 0.875 of its solo rate.
     - high
     - Fixed in the interface. In shared mode a fill never makes a read busy,
       so neither stream costs the partner a read. The quiet count still
       follows busy answers for writes, so it stays.
     - The testbench's cache keeps the rule and checks its own answers
       against it in every run. ``fair_fill_busy`` runs 1 and 2 count the
       spared reads of fill cycles. No run measures the store stream or the
       strided stream beside a one-bank partner.
   * - F-3
     - Thread 1 runs AMOs about every 10 cycles on a bank where thread 0 has
       no ready load, and has ready loads on the bank of thread 0's AMO. The
       shared hold budget never refills, so thread 0's AMO never arms and
       thread 0 stops.
     - high
     - Fixed. Each thread has its own hold budget, paid only by its own held
       cycles, so a contested atomic arms at most 32 cycles after its
       thread's last held cycle and the start's alternation then takes it
       within one access. The start still alternates among armed threads.
     - Issue unit testbench, directed case of thread 1 holding every 10
       cycles while thread 0 must stay armed (it fails on the shared
       budget), and assertion ``OtherHoldKeepsBudget``. ``fair_atomics_both``
       run 1 gives 187 AMOs of thread 0 in 3,000 cycles with the fix and
       without it, so it does not reach the case. ``f3_atomic_budget`` run 1
       reaches it (119 AMOs of thread 0 start beside a ready load of thread 1
       with a shared budget below full, held cycles at least 18 cycles apart
       and none later than a full budget of their own).
   * - F-4
     - An LR spin loop of thread 0 starts every LR inside the LR/SC hold of
       the LR before, so every start skips the budget, and a partner on the
       lock's bank keeps about 0.875 of its solo rate.
     - high
     - Fixed. Only an SC in its thread's LR/SC hold skips the budget, and an
       LR is gated like an AMO. An exempt held cycle still cannot take the
       budget below 0, so an SC whose LR armed without a contest goes unpaid,
       at most one held cycle per LR/SC pair.
     - ``fair_lr_spin`` run 1 (0.945 of solo, 167 held cycles in 3,000).
       Without the fix it fails with 375 held cycles and 375 LRs, one in 8
       cycles. The atomics unit testbench ties the arm signal high and does
       not reach the gate.
   * - F-5
     - Thread 1 misses on two new lines per 256 loads. A second miss between
       a line's miss and its fill replaces the last counted line, so a load
       that reads in the fill cycle counts its re-miss again and thread 1 goes
       on misses at one new miss in 128 loads.
     - medium
     - None. The fix keeps the line filled in the cycle before in the miss
       table and marks a load allocation on it as a re-miss, which changes
       the miss table's port to the issue unit. It was not made in this
       change.
     - No run. Known issue ``fair-remiss-two-lines``.
   * - F-6
     - Thread 1 runs a 17-cycle AMO loop on a bank without loads of thread
       0. Its held cycle falls on thread 0's owed cycle and then stays locked
       to it, so thread 0 picks once in 17 cycles, below one per whole
       period of 16.
     - low
     - None. Letting the owed pick go on pipe 1 in the held cycle needs an
       exception in the pipe 1 quiet mask, and stating one pick in 17 cycles
       changes the guarantee. Neither was made.
     - No run. Known issue ``fair-owed-phase-lock``.
   * - F-7
     - The texts did not say whether the quiet mask follows the yield bit or
       the thread's own miss state. Under the second reading both threads on
       misses are held to owed picks, which are not defined then.
     - low
     - Fixed in the specification. Both texts say the mask follows the yield
       bit, as the RTL already did.
     - Assertion ``OneYieldingThread``, and the issue unit testbench's model,
       which applies the masks through the yield bit.
   * - H-1
     - Thread 1 spins with loads on a lock word in its ways while thread 0
       releases the lock with an amoswap, and the L2 takes 20 cycles for
       thread 0's ownership request or refuses it for 9 slots. The claim
       counted every cycle from the first read, so it ran out after the
       fill and before the write, thread 1's held request went out, its
       fill moved the line away and every later write of the swap was
       refused. Own busy answers, quota waits and notices also used up the
       claim.
     - high
     - Fixed in the specification and the RTL. The count stops while the
       op's granted ownership request waits for its fill, during the fill
       hold through the retried read, and from an own busy answer through
       the next read, and a first read answered busy withdraws the claim.
       The other thread's wait is stated as 32 counted cycles per op plus
       these waits. A wait for an MSHR under quota still uses up the claim,
       because stopping the count there could make two claims on two lines
       wait on each other. Reserving an atomic's MSHR was not made in this
       change (known issue ``atomic-claim-quota-wait``).
     - ``claim_lock_release`` run 1, with thread 0's requests refused for
       about 18 cycles each, which fails on the RTL before the fix, and
       assertions ``a_claim_paused``,
       ``a_claim_through_wait`` and the miss table's
       ``a_claim_hold_bound`` on counted cycles. The atomics unit
       testbench checks the claim and its paused count in every cycle.
   * - H-2
     - Thread 0's AMO has used up its claim (H-1) while thread 1 runs an
       AMO stream on the same line. Each of thread 1's AMOs reads first and
       claims after thread 0's miss, so thread 0's AMO never completes.
     - high
     - Fixed with H-1. The claim now stands through the ownership waits,
       so thread 1's reads of the line are made again until thread 0's AMO
       completes.
     - ``claim_amo_streams`` run 1, both threads' AMO streams with thread
       0's requests refused for about 18 cycles each. It passes on the RTL
       before the fix as well, so it does not reach the starving case, and
       no run reproduces it.
   * - H-3
     - Both threads run LR/SC counter loops on one line. Thread 0's LR and
       SC claim the line in turn, and the gap between thread 1's LR and its
       SC is never covered, so thread 0's SC clears thread 1's reservation
       on every pass and thread 1's SC never succeeds while thread 0 loops.
     - medium
     - None. The fix keeps an LR's claim that hits until the thread's SC
       completes or the LR/SC hold ends, within the budget. It was not made
       in this change. Thread 0 succeeds, so the constrained LR/SC rule of
       the RISC-V specification holds.
     - No run. Known issue ``atomic-lrsc-both-loops``.
   * - H-4
     - The interface bounded the CSB's ownership hold at 4 cycles after the
       fill, while the design restarts it behind the other thread's atomic
       window. A window opened in slot 1 holds the retried write to the next
       slot 0, 6 cycles after the fill.
     - medium
     - Fixed in the specification. Both texts give the hold as at most 4
       cycles after the fill or after the window on the line closes,
       whichever is later, at most 11 cycles after the fill in strict mode.
       The RTL was not changed.
     - No new run. The ownership sequence's assertions ``a_hold_bound`` and
       ``a_hold_retry_in_time`` count from the fill or the last restart.
   * - H-5
     - The two texts gave different lists of the reads that start a claim,
       the table row on reads of both threads in one frame missed two cases,
       and the claim was said to leave the other thread's misses to other
       lines alone although its held entry keeps an MSHR.
     - low
     - Fixed in the specification. Both texts start the claim on a read
       that hits or misses and withdraw it on a busy answer, the table row
       names the op that has claimed already and the claim of the frame
       before, and the miss port and Atomics say that the held entry keeps
       its MSHR under the quota.
     - No run of its own, wording only.
   * - K-1
     - The SQ counts are said to count an entry from allocation through its
       release cycle and to be loaded from the valid and newly allocated
       entries. After the last SQ op of a thread is released in cycle r the
       count is still 1 in r+1, so quiet and a pending mode change come one
       cycle after the thread's queues are empty, and a killed entry in the
       operand drain hold may leave the count while the interface counts it
       in the occupancy.
     - medium
     - Not resolved. The registered count gives the same value in every
       cycle as the count of valid or released entries before the change,
       and the one-cycle lag is the earlier rule. Whether the SQ's valid
       entries include those in the drain hold, as the interface's occupancy
       does, was not worked through for this row.
     - SQ unit testbench, which checks the counts against its model in every
       cycle. Known issue ``sq-count-rule``.
   * - K-2
     - The cover of a forward from a store whose address is written in the
       probe cycle was dropped, and no top-level run is shown to reach the new
       per-pipe compare of the S2 address (a store and a load of its word
       dispatched in one group, both picked in the next cycle).
     - medium
     - Checked in the SQ unit testbench instead. It counts such forwards
       (``SeenForwardJustWritten``, at least 10 per run) and compares every
       forwarding answer with its model. A copy of the RTL whose written entry
       keeps its registered first-half result fails 1,485 checks.
     - SQ unit testbench, seeds 1 and 2 (489 and 461 such forwards). No
       top-level cover.
   * - K-3
     - The text gives the written entry's select as the S2 index and the
       first-pass bit. Without the S2 valid bit an idle store-address pipe
       whose S2 index register still names entry e would replace e's match
       with a compare against whatever the TLB port carries.
     - low
     - Not a fault of the RTL, whose write vector is the S2 valid bit, the
       index decode and the entry's live bit. The design notes now name the
       valid bit.
     - SQ unit testbench, whose store-address pipe is idle in most cycles.
   * - K-4
     - The text does not say whether the covers bit is formed after the S2
       compare replaces the registered match, nor how a store that does not
       cross a word keeps its second half from matching with the previous
       allocation's address.
     - low
     - Not a fault of the RTL. The covers bit is taken after the replacement,
       and the second-half match is gated by the entry's split bit, which a
       store that does not cross a word never sets. The design notes now say
       both.
     - SQ unit testbench, which compares every forwarding answer with its
       model.
   * - J-1
     - Thread 0's ALU op at the ROB head commits in cycle c while the crossing
       load right behind it reads line A (hit) and B (miss), and a notice of A
       is accepted in c. The load is the head only from its P3 cycle, so its
       first half carries a snoop cancel. The merge takes the second half's
       wait, the word of A from before the notice was kept, and the load later
       wrote back the old bytes of A.
     - medium
     - Fixed in the RTL and the specification. No word is kept from a pass in
       which either half carries a snoop cancel (the P2 or hold-stage cancel
       flop or the P3 compare), so that load reads both halves again.
     - No directed run times a notice to that cycle. The ``review_head_*``,
       ``split_*``, ``snoop_*`` and ``strict_*`` runs and random runs 1 to 18
       pass with the fix.
   * - J-2
     - The store-data row said that data for the source of either half makes
       a split load ready at once and written back in d+4. When the other half
       waits on a miss the load waits on that miss first, and when the other
       half misses on the next pass it is not written back in d+4. The row gave
       no strict-mode cycle, and the design's hand-over list left out pipe 1's
       wake-seen bit.
     - medium
     - Fixed in the specification. The single-load row gives d+4 (strict mode
       d+6). A second row for split loads applies only when the load waits on
       that half, and gives the writeback cycle only when the other half does
       not wait. The hand-over list names the wake-seen bit, which the RTL
       already passed in ``load_half_t``.
     - ``split_data_wake``, which passes.
   * - J-3
     - In strict mode thread 1 fills the head load's line in f+1 or f+3 after
       each of thread 0's fills, and a notice or its own eviction then lets it
       miss again. The rounds can repeat, and the strict-mode bound counted from
       the last fill gave no number of cycles.
     - medium
     - None in the RTL. Holding the other thread's miss requests for the line
       would make its timing depend on this thread. The specification now says
       that such a head load has no cycle bound in strict mode.
     - No run. Known issue ``head-progress-strict-shared-line``.
       ``review_head_shared_line`` covers the case without outside notices.
   * - J-4
     - Strict mode. Thread 0's crossing head load keeps A and waits on B, and
       thread 1's fill has moved A to its ways. From thread 0's fill of B the
       hold refused notices of A in thread 1's slots, so thread 1's timing
       depended on thread 0's fills.
     - medium
     - Fixed in the RTL and the specification. In strict mode the hold applies
       only in slots of the head's thread, and the line of a kept half is not
       held.
     - LQ unit testbench, directed head-load hold case (a notice in the other
       thread's slot and a notice of the kept half's line are not held). It
       fails on a copy of the RTL without the slot gate.
   * - J-5
     - The interface said that later passes read only the other half, and the
       design kept the kept half translated. A kept half whose page is lost
       makes the load wait on the walk, and a fault found then is reported.
     - medium
     - Fixed in the specification to match the RTL. The kept half is still
       translated and reads the cache, its fault or TLB miss is taken in the
       merge order, its cache answer is not used and it makes no miss request.
     - Assertion ``a_keep_no_miss_request``. No run loses the kept half's
       page.
   * - J-6
     - The kept word is keyed by LQ index and ROB ID only. If a flush in the
       P3 cycle that writes the word did not stop the write, a later crossing
       head load with the same index and ROB ID would take the stale word.
     - low
     - The RTL already qualified the write with the P3 kill, so the kill wins.
       The specification now says so and why no generation bit is needed.
     - Assertion ``a_keep_is_head`` in every run. No directed run flushes the
       load in that cycle.
   * - J-7
     - Fills in the order B then A with a notice of B in between. The bound
       read "the first retry after the fill of its second line", which does
       not hold, and the hold's read was stated as a fact in shared mode.
     - low
     - Fixed in the specification. Both paragraphs say "the fill of the line
       it waits on last", the read within the hold is a condition, and the
       design states the property of ``a_head_retry_bound`` once.
     - ``review_head_crossing``, which passes.
   * - J-8
     - Core 1 writes A's bytes, fences and writes B's bytes. The crossing head
       load keeps old A and reads new B. The interface treated a load as one
       access.
     - low
     - Fixed in the specification. Load values and ordering says that the two
       halves of a split load are separate accesses, each performed at its own
       read, as RVWMO allows for misaligned accesses.
     - No run.
   * - L-1
     - The busy rules let a line write make any read busy, and nothing holds the
       other thread's writes back. Thread 0's memset beside thread 1's all-hit
       loads, with a cache that refuses every read on a written bank, costs
       thread 1 two reads in 16 cycles (0.875 of its solo rate), and stores
       that hit at stride 64 cost it far more.
     - high
     - Fixed in the interface. In shared mode a line write makes busy only reads
       of the thread that wrote it, and the partner's guarantee lists those
       reads. The testbench's cache follows the rule and fails a shared-mode
       busy answer without a write of the read's thread on its bank whenever
       its random busy answers are off.
     - ``fair_store_memset`` runs 1 and 2 and ``fair_store_hits`` run 1, with a
       cache that refuses every read on a bank of a write it may refuse (1.000
       of the solo rate in all three).
   * - L-2
     - The two-busy rule counts per thread and word, so a crossing head load
       whose two words are busy in turn, or a younger load of the same word
       between the head's retries, resets the count. The head then never
       reads, its hold restarts on every busy answer and ``inval_ready_o`` stays
       low for a notice of its line. The interface's Cache read and
       Invalidation sections also state the rule differently.
     - medium
     - Not fixed. The proposed rule marks a read after two busy passes of its
       load (both halves of a crossing load) and obliges the cache to answer a
       marked read hit or miss. It needs a field of ``cache_rd_req_t`` and the
       load pipes, which were being changed at the same time. Listed as a known
       issue.
     - None. The testbench's cache keeps the per-word rule and checks it.
   * - L-3
     - A fill that never makes a read busy in shared mode can be kept by a
       cache with one port per bank only by putting the fill off, without a
       bound, beside a stream of hits on the fill's bank.
     - medium
     - Fixed in the interface. The Cache read section states that the rules
       assume a write port per bank apart from the two read ports.
     - None beyond the testbench's cache, which writes fills and line writes
       beside its reads and never delays a fill for a read.
   * - L-4
     - Once the debt of the thread on misses saturates at 3, the picks of
       further head retries are not paid back. The interface bounded the
       partner only while the debt stays below 3, and the design notes said its
       loss stays one pick in 16 cycles. Crossing misses that each take three
       retries cost the partner 8 of 120 slots rather than 4.
     - medium
     - Fixed in the texts, which now give the same guarantee. The partner loses
       one pick in 16 cycles on average and also every pick of a head retry
       that finds the debt at 3 (two for a crossing load). The debt is not
       widened, because the retries per fill are bounded only when L-2 is
       fixed. Listed as a known issue together with L-2.
     - ``fair_split`` and ``fairness`` runs, whose partner ratios stay at least
       0.9. No run saturates the debt on purpose.
   * - L-5
     - A flush kills a held head in entry E before its retry is picked. The
       LQ's mask is still set in the next cycle, E is allocated again in that
       cycle, and the issue unit's registered copy makes the new load go ahead
       of older loads of its thread in the cycle after.
     - low
     - Not fixed. Clearing the registered bit in a cycle that allocates its
       entry passed the issue unit testbench with a directed case for it, but
       ``random_speculation`` runs 1 and 4 failed on a build with that change,
       and whether the change caused the failures was not settled. Listed as a
       known issue.
     - None.
   * - M-1
     - A crossing head load's retry is answered no free MSHR on its first half and
       busy on its second, which restarts the hold. Its next retry misses on the same
       first line with an MSHR, and ``a_head_retry_bound`` counted both answers as
       two misses.
     - medium
     - Fixed in the check. A retry answered with no free MSHR is checked but not
       counted, because it makes the same miss again. The looser count is listed under
       the known issue check-head-retry-first-miss.
     - None. No run reaches the case.
   * - M-2
     - In strict mode the first half waits on a store (partial CSB cover) or on a
       free MSHR while the second half is answered busy. The restarted hold reaches 6
       cycles with no result, and ``a_head_retry_in_time`` fails on a legal case.
     - medium
     - Fixed in the check, which leaves out a hold restarted by a busy answer to the
       second half while the first half waits on anything.
     - None. No run reaches the case.
   * - M-3
     - The interface gave the strict-mode writeback 6 cycles after a busy answer and
       the shared-mode pick by f+2 after it, which cannot hold when the other half
       waits, and said the next pick waits for a fill also when the first half was
       the busy one.
     - low
     - Fixed in the interface. Both bounds apply to a busy answer that leaves no
       half waiting on anything else, and the restart text names the waits of the
       first half.
     - Text only.
   * - M-4
     - ``a_head_retry_in_time`` skipped every hold whose head waited on a miss at
       the count of 6, so a hold started by a fill of another MSHR would pass.
     - medium
     - Fixed in the check, which now uses a flag set by the busy answer and cleared
       by the next start or result.
     - ``head_strict_busy_half``, whose busy answers set the flag (cover point ``c_head_busy_half_wait``).
   * - M-5
     - ``a_head_retry_bound`` allowed one more miss after every hold that reached
       its limit, whether or not a notice then took a line of the load.
     - low
     - Fixed in the check. Only a notice of an unkept line of the load taken after
       the lapse allows one more miss (cover point ``c_head_lapse_notice``).
     - The past-limit rounds of ``head_busy_half`` and ``head_strict_busy_half``.
   * - M-6
     - A busy answer registered in the cycle in which the hold's count reaches 32
       ended the hold, where the interface restarts the hold and its limit after
       every busy answer.
     - medium
     - Fixed in the LQ. The busy restart is tested ahead of the limit. The LQ was
       laid out again.
     - None. No run times a busy answer to that cycle.
   * - M-7
     - In shared mode the head's mask stays set through a restarted hold, so the
       head goes ahead from its first ready cycle after the fill rather than from the
       second cycle after it.
     - low
     - Fixed in the interface, which states it. It only orders a ready head ahead
       of the other loads.
     - Text only.
   * - M-8
     - The busy bit of the second half is set for every split load, also one that
       crosses a word but not a line.
     - low
     - Left as is. Both halves then lie on one line, which the hold covers
       either way.
     - None.
   * - M-9
     - The issue unit's quiet count and the event counters look only at the
       result's reason, so a busy second half beside a waiting first half counts as
       a wait of the first half.
     - low
     - Stated in the design notes.
     - None.
