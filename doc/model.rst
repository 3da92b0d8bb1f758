Protocol and pipeline models
============================

The ordering rules of the LSU are checked in two small Murphi models before the ordering RTL is
written. The protocol model follows the messages between the two threads of the LSU, the L1, the
L2 and another core. The pipeline model follows the load pipes, the store-address pipe, the ROB
commit, the SQ to CSB transfer and the CSB drain cycle by cycle. Both are checked by Rumur and run
by ``make model``, which builds each verifier with ``cc -O2 -mcx16`` and fails on any error, on an
uncovered cover point and on a run longer than five minutes.

Both models run at the smallest size at which requests collide: two threads of one core, two or
three ops per thread, two lines, and another core that writes. Each line holds one word, so every
overlap is a full overlap. Values are unique per write (0 initial, 1 to 3 for thread 0, 4 to 6
for thread 1, 7 and 8 for the other core), so a value names the write that produced it.

Protocol model
--------------

``model/blsu_protocol.m`` has one rule per message or local step. A rule that receives a message
its receiver does not expect raises an error.

Each thread runs a fixed program of up to three ops from this list:

- ``ld Y; ld X`` and ``ld X; ld Y`` (observers)
- ``ld X; ld X`` (same-address loads)
- ``st X; ld X; ld Y`` (forwarding from the own SQ and CSB)
- ``amo X; ld X``
- ``lr X; sc X; ld X``
- ``st X; st Y`` (writer)
- ``ld Z; st X`` (a miss on a third line, for the MSHR quota)

Fourteen pairs of these programs are checked, each with the other core writing X alone or X then
Y. Stores complete at dispatch, since store addresses and data are the pipeline model's concern.

The model contains:

- loads that execute in any order, forward from the youngest older store of their own thread, and
  wait behind an older AMO or SC on the same line until it completes;
- the ROB, which commits in order, acts on replay requests by a flush, never commits an op named
  by a pending request, and may take one interrupt per thread at an atomic at its head while
  atomic-busy is low;
- a CSB per thread that drains in order through the write port and takes an ownership miss when
  its line is not writable (coalescing is left to the pipeline model);
- AMO, LR and SC at the ROB head after the thread's stores have drained, with the read, the data
  return and the write as separate steps, the hold window, the reservation per thread and
  atomic-busy from the first access until the commit is received;
- the L1 line states (invalid, shared, writable), two MSHRs with a shared-mode quota of one per
  thread, fill done with its wake-ups, and the hold of the invalidation port after an ownership
  fill;
- the invalidation port, which carries the L2 invalidations for the other core's ownership
  requests and one L1 eviction per run, with snoop replay of executed loads and clearing of the
  reservations;
- the L2, which recalls the line from the other core before it fills the L1, and the other core,
  which writes only while it owns the line.

Pipeline model
--------------

``model/blsu_pipeline.m`` has a single rule, one clock cycle, computed from the state at the start
of the cycle. The rule's parameters are the inputs of that cycle: a write by the other core to a
line (two per run), the arrival of one late operand, and a stall of each thread's ROB.

The cycle follows the pipelines of the specification:

- loads P0 (pick), P1 (TLB, store-set check), P2 (cache read, SQ and CSB search), P3 (writeback,
  or a wait for store data); pipe 0 picks the oldest ready load, pipe 1 the oldest ready load of
  the other line;
- stores S0 (pick), S1 (TLB), S2 (address into the SQ, seen from the next cycle), S3 (violation
  search over younger loads that have executed or are in P2 or P3);
- a store completes once it has its data and its S3 cycle has passed;
- the ROB commits up to two ops per thread per cycle and acts on completions and replay requests
  from the cycle after they are presented;
- one committed store per thread moves from the SQ to the CSB per cycle, merging into the
  thread's youngest entry when it is on the same line and that entry has not started its write;
- one CSB write per cycle, alternating between the threads, answered done or not writable in
  the next cycle; a thread issues its next write only after that answer;
- an invalidation notice in cycle c (or a write by the other thread) cancels loads on that line
  in P2 and P3, and loads that have written back and are not committed in cycle c are named by a
  replay request presented in cycle c+1; the oldest uncommitted op is exempt;
- the store-set LFST read at dispatch for loads marked as members of a set.

Each thread runs one of these programs (a late operand arrives in any later cycle):

- ``st X`` with a late address, then ``ld X; ld Y``
- ``ld Y`` with a late address, then ``ld X``
- ``ld X`` with a late address, then ``ld X``
- ``st X`` with late data, then ``st X; ld X``
- ``st X; st Y`` and ``st X; st Y; st X``
- ``st X; ld X; st X`` in one store set, with the loop's data dependence: the second store's
  address arrives only after the load has written back

Seven pairs are checked. Caches always hit in this model, so misses, fills, quotas and atomics
are left to the protocol model.

Properties
----------

Both models check the following. A load's value is checked at commit against the sequence of
cache writes: the load must be explainable by a perform point no earlier than that of the
thread's previous load and no later than its commit, where it sees its own youngest older store
while that store is not yet written and the cache otherwise. This gives load-load order, one
coherence order per line and no forwarding across threads.

.. list-table::
   :header-rows: 1

   * - Property
     - Protocol model
     - Pipeline model
   * - Ownership
     - the L1 writes a line only while it holds it writable, and never while the other core owns
       it; no write by the other thread inside an atomic window
     - at most one writer of a line per cycle
   * - Data
     - load and LR values as above; every valid copy of a line holds the latest value; an AMO
       reads and writes with no write between; an SC succeeds only if no other party wrote its
       line since the LR
     - load values as above
   * - Order
     - per-thread store order at each cache write
     - per-thread store order at each cache write
   * - No lost or duplicated store
     - every store and AMO written exactly once
     - every committed store written exactly once, coalesced stores included
   * - Progress
     - no stuck state; every state can reach the end of all programs; an ownership fill is used
       before the line is taken away
     - no state in which no cycle changes anything; every state can reach the end of all
       programs; the write port grants a thread with a ready CSB head within two cycles

Cover points make sure that snoop replays, SC success and failure, held invalidations, quota
waits, coalescing, violation replays, store-set waits, dual picks and commits in the cycle after
a notice all occur. Rumur treats a cover point that is never hit as an error.

Results
-------

Both models pass with Rumur 2025.02.02, the version of the Debian package ``rumur``. The figures
below are from one run of ``make model``, which checks the two models in turn. Each can also be
run alone through its target in ``model/Makefile``. Times are wall-clock on 8 hardware threads
shared with other jobs, at a load average of 9 to 26, and they include the liveness check. The
whole of ``make model``, with the generation and compilation of both verifiers, took 255 seconds.

.. list-table::
   :header-rows: 1

   * - Model
     - Target
     - Result
     - States
     - Rules fired
     - Seconds
   * - Protocol
     - ``make -C model blsu_protocol``
     - no error found
     - 599,936
     - 1,790,056
     - 39
   * - Pipeline
     - ``make -C model blsu_pipeline``
     - no error found
     - 231,895
     - 1,382,291
     - 159

Note that the pipeline run took about half of the five-minute limit at this load, so a more
heavily loaded machine can fail ``make model`` by time alone.

Every property was also run against a copy of the model with one rule broken, to show that it
can fail. The directed tests below list these runs with the counterexample Rumur reported. The
lost-store check failed when a committed store left the buffer without a write, and the
ownership check when the CSB wrote a line held shared. The two models also forced the decisions
in the next section on the specification.

Decisions taken into the specification
--------------------------------------

- The atomic accesses of the two threads are serialized, so an atomic access does not start
  while the other thread's atomic is between its read and its write. With overlapping windows the
  second thread's write lands inside the first window and overwrites it, and holding each
  thread's write for the other window would block both.
- A committed store does not merge into a CSB entry that is granted the write port in the same
  cycle. The naive rule looks only at whether the entry had started its write at the start of the
  cycle. It loses the store, because the entry's data has left with the write and the merged
  store is retired with the entry.
- A CSB write in the cycle in which an invalidation of its line is accepted must not overlap the
  other core's write. The model refuses it (not writable) and retries it. The specification
  leaves the cache free to refuse it or to order it before the invalidation, which has the same
  effect, because in both cases the line has one writer in that cycle.
- A thread issues its next CSB write only after the answer to the previous one. The not-writable
  answer comes a cycle after the issue, so a younger entry issued in that cycle reached the cache
  before the older entry that had to be retried. A thread therefore writes at most one line every
  two cycles, and the write port alternates between the threads whenever both have a write.
- A CSB entry whose write was answered not writable stays visible to forwarding until its write
  is done. Hiding it from the issue onward let a younger load of the same thread read the line
  from the cache after the other core's write, past its own older store.
- When both threads wait on one ownership fill, the invalidation port stays held until each
  waiting atomic or CSB head has tried its access once, within the limit of four cycles.
- A load that finds no MSHR within its quota wakes on any MSHR freed, and each shared-mode quota
  is at most one less than the table. Either rule alone avoids the hang at this size. Both are
  kept, because the limit also bounds the wait.

Directed tests from the counterexamples
---------------------------------------

Each case gives the stimulus, the expected outcome and the broken rule with the counterexample
that the model produced. X and Y are lines, and a write by the other core arrives through the L2
as an invalidation.

#. **Lock released in the AMO's read cycle.** Thread 0 runs ``amoswap`` of 1 to X = 1 after an
   ownership fill. Thread 1's CSB head writes X = 0, presented to the write port in the cycle of
   the AMO's cache read, of its data return and of its write (three runs). Expected: thread 1's
   write is held until the AMO's write is done, the AMO returns 1 in every run, and X ends 0.
   With the window started at the data return, thread 1's write went between the read and the
   write and was overwritten.
#. **Interrupt between an atomic's completion and its commit.** Thread 0 runs ``amoadd`` of 1 to
   X = 5 at the ROB head, and the testbench requests an interrupt in every cycle from the
   completion to the commit. Expected: atomic-busy stays asserted until the commit is received,
   the interrupt is taken after the commit, and X ends 6. With atomic-busy dropped at completion,
   the interrupt flushed the completed AMO and its re-execution wrote X a second time.
#. **Ownership fill taken before use.** Thread 0's AMO (and, in a second run, a CSB head) misses
   on X. Fill done arrives in cycle f, and the other core's invalidation of X (or an L1 eviction
   of X) is presented from f+1. Expected: invalidation ready is low from f until the access has
   tried once, for at most four cycles, the AMO completes, and the invalidation is accepted
   afterwards. Without the hold, the invalidation was accepted before the AMO retried and the
   AMO missed again.
#. **MSHRs all held by the other thread.** Shared mode. Thread 0 misses on as many lines as its
   quota allows, then thread 1 misses on another line. Expected: a shared-mode quota holds at
   most 15, so thread 1 allocates at once. In a second run thread 1 is at its own quota, and its
   load wakes on the first MSHR freed by either thread. With the quota at the table size and
   wake-ups only from the own thread, thread 1's load waited forever.
#. **Same-address loads across an invalidation.** Thread 0 runs ``ld X; ld X``, where the first
   load misses and the second hits and writes back first. The other core writes X before the
   first load's fill. Expected: the second load is replayed through the ROB and both loads
   return the new value. Without snoop replay, the older load returned the new value and the
   younger the old one.
#. **No forwarding from the other thread.** Thread 0 has ``st X`` = 1 committed in its CSB.
   Thread 1 runs ``ld X``. Expected: thread 1 reads X from the cache until thread 0's write is
   done. Forwarding from the other thread's CSB returned 1 before the other core could see it.
#. **In-order drain past an ownership miss.** Thread 1 runs ``st X; st Y`` with X not writable.
   Expected: Y is written only after X's ownership fill and write. Draining the youngest first
   wrote Y before X.
#. **Write to a shared line.** Thread 1's CSB head writes X while the L1 holds X shared after a
   load's fill. Expected: the write is answered not writable, takes an ownership MSHR, and is
   retried after the fill. Writing the shared line broke single ownership against the other core.
#. **SC after an invalidation.** Thread 1 runs ``lr X; sc X``, and the other core writes X
   between them. Expected: the SC fails and writes nothing. With the reservation kept across the
   invalidation, the SC succeeded after the other core's write.
#. **Load named by a pending replay request.** Thread 0 runs ``ld X; ld X``. The younger load
   executes first, then thread 1 writes X, then the older load executes. Expected: the ROB
   commits the older load only, the younger is flushed and returns thread 1's value. A ROB that
   kept committing past the request committed the younger load with the old value.
#. **Atomics of both threads at once.** Thread 0 runs ``amoadd`` and thread 1 ``amoadd`` (and, in
   a second run, ``lr; sc``) to X, reaching the ROB head in the same cycle. Expected: one
   atomic's read waits until the other's write is done, and X ends with both increments.
#. **Store completion before its violation search.** Thread 0 runs ``st X`` (address late) and
   then ``ld X; ld Y``, and the loads hit before the store address resolves. The ROB commits at
   the earliest cycle. Expected: the store's completion is presented in its S3 cycle at the
   earliest, together with the replay request, and ``ld X`` returns the store's value after the
   replay. A completion presented at S2 let the ROB commit the store and the stale load in the
   S3 cycle.
#. **Notice against a load in P2 or P3.** Thread 0 runs ``ld X`` (base late) and then ``ld X``.
   The younger load is in P2 when the other core's notice for X arrives. Expected: the load is
   cancelled, re-issued and returns the new value. Without the cancel, the younger load returned
   the old value and the older one the new value.
#. **Notice against a written-back load, and the commit window.** As in the previous case with
   the younger load written back before the notice in cycle c. Expected: a replay request naming
   it is presented in c+1, and a load that the ROB commits in c or c+1 keeps its value. Without
   the request, the younger load committed the old value after the older had read the new one.
#. **Store merging into an entry granted the port.** Thread 0 runs ``st X; ld X; st X`` and the
   second store commits in the cycle in which the entry holding the first is granted the write
   port. Expected: the second store opens a new entry, and X ends with the second store's value.
   Merging into the granted entry retired the second store without writing it.
#. **Fair write port.** Thread 0 has three CSB entries on X, Y and X, and thread 1 has one ready
   entry. Expected: thread 1 is granted within two cycles. A port that always preferred thread 0
   made thread 1 wait three cycles when a thread could issue writes back to back. With one write
   in flight per thread the port alternates anyway, so the check cannot fail through the
   arbiter alone.
#. **Not-writable answer with a younger entry ready.** Thread 0 has CSB entries for X and then Y,
   and the write of X is issued in the cycle in which the other core's invalidation of X is
   accepted. Expected: the write of Y is not issued before the answer for X, X is retried and
   written before Y. Issuing Y in the cycle of the answer wrote Y first.
#. **Forwarding from an entry answered not writable.** Thread 0 runs ``st X; ld X``, where the
   store's CSB write is answered not writable because of an invalidation of X, and the load
   searches the CSB in the next cycle. Expected: the load forwards the store's value.
#. **Pointer chase in one store set.** Thread 0 runs ``st [p]; ld p, [p]; st [p]`` with all three
   in one store set. The load's base is late, and the second store's address comes from the
   load. Expected: the load waits only on the first store's address and the loop completes.
   With the LFST read at P0, the load waited on the second store, which waited on the load.
#. **Loads in flight during the violation search.** Thread 0 runs ``st X; st X; ld X``. The load
   is in P2 in the cycle in which the second store writes its address (S2), so it forwards from
   the first store, and it is in P3 during the second store's S3 search. Expected: the load is
   replayed and returns the second store's value. A search over written-back loads only let the
   load commit the first store's value.
#. **SQ to CSB order.** Thread 1 commits ``st X; st Y`` in one cycle. Expected: X enters the CSB
   first, and the cache sees X before Y. Moving the youngest committed store first wrote Y
   before X.
#. **Write in the cycle of an invalidation.** Thread 0's CSB head for X is granted in the cycle in
   which the other core's invalidation of X is accepted. Expected: the write is answered not
   writable and retried after the fill. Doing both broke the single writer per line.

Margins
-------

Runs with a rule relaxed showed where the specification is stricter than these models need:

- A snoop replay request presented in c+2 still passes. In c+3 it fails: in the same-address
  case the older load read the new value in c+1 and both loads committed in c+3.
- A CSB entry hidden from forwarding in the cycle in which its done answer is presented still
  passes, because a read in the write cycle returns the data from before the write and the entry
  is still visible then.
- A load in P2 in the store's S3 cycle already sees the address, so leaving it out of the
  violation search still passes.
- Removing the oldest-op exemption from snoop replay still passes. The exemption guarantees
  progress against an unbounded stream of invalidations, which a model with two writes cannot
  show.

The specification keeps the stricter rules. The first margin is one cycle of timing slack for
the replay request.

What the models leave out
-------------------------

- Byte masks, partial overlaps, misaligned accesses, faults, fences and TLB misses.
- Strict mode with its cycle slots, the replay cap and the fair share of the load pipes.
- The allocation tags and late operands of flushed ops.
- Reads by the other core, which would downgrade a writable line without an invalidation.
- The four-cycle limit on the fill hold, because the protocol model has no cycles. It holds the
  port until the access is tried, which a retried read reaches in three cycles at the earliest.
- The MSHR quota at the chip's size. The model has two MSHRs and a quota of one, the same rule
  of at most one less than the table.
- More than one interrupt and more than one eviction per run, and interrupts at ops other than
  an atomic at the ROB head (replay flushes cover the flush of loads and stores).
- Coalescing in the protocol model and misses in the pipeline model. Each is in the other model.

Every run is bounded, so the progress properties show that no state is stuck and that every
state can still finish. A livelock that needs unbounded writes by the other core is outside what
they can show.
