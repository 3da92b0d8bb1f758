bubup-LSU microarchitecture
===========================

The block is the load-store unit of a two-thread RV64 core. It holds the load
queue (LQ), the store queue (SQ), the committed-store buffer (CSB) and the miss
table for both threads. Loads execute out of order on two load pipes, store
addresses resolve on one store-address pipe, and committed stores drain in order
per thread through one line-wide cache write port. The TLB, the L1 data cache
with its L2, dispatch and the ROB sit outside the block. What the block shows at
its ports is specified in the interface specification; these notes describe how
it is built.

Figures
-------

=========================  ==================================================
Item                       Value
=========================  ==================================================
Threads                    2
LQ                         64 entries, 16 reserved per thread, 32 pooled
SQ                         48 entries, 12 reserved per thread, 24 pooled
CSB                        8 line entries per thread (16 in all)
MSHRs                      16, quota 12 per thread in shared mode, 8 in strict
Pipes                      2 load pipes of 8 bytes, 1 store-address pipe
Replay cap                 8 waiting plus in-flight loads per thread (register)
Addresses                  64-bit virtual, 48-bit physical, 64-byte lines
ROB ID                     8 bits per thread (wrap bit and 7-bit index)
Clock                      400 MHz, one clock, one asynchronous reset
=========================  ==================================================

Every size is a parameter of ``blsu_pkg``. Reduced builds for layout change
parameters only.

Units
-----

==================  ===================================================================
Module              Job
==================  ===================================================================
``blsu_pkg``        sizes, shared types, ROB-ID age compare, byte-mask helpers
``blsu_top``        instances and wiring only
``blsu_alloc``      LQ and SQ free lists, reserve and pool accounting, strict halves,
                    registered dispatch credits, allocation tags
``blsu_issue``      LQ and SQ age matrices, load pickers for both pipes, store-address
                    picker, replay cap, fair share, strict-mode slots
``blsu_lq``         load entries, operand capture, wait states and wake-ups, flush,
                    commit and free, replay requests
``blsu_sq``         store entries and data, forwarding search, completion, fences,
                    in-order transfer of committed stores to the CSB
``blsu_load_pipe``  P0 to P3 of one load pipe (two instances)
``blsu_sta_pipe``   S0 to S3 of the store-address pipe
``blsu_csb``        per-thread line buffers, coalescing, forwarding, write-port arbiter,
                    write misses, ownership hold
``blsu_miss``       MSHR table, same-line merging, quotas, miss requests, fills
``blsu_csr``        register map, counters, mode switch, strict-mode slot, status
==================  ===================================================================

Every queue is built from flops, because each needs several CAM searches and
wide reads per cycle. No array is a RAM macro.

The store-set predictor (``blsu_storeset``) and the atomics unit
(``blsu_atomic``) are planned beside these units. Their places are kept: the SQ
entry kinds include LR, SC, AMO and the fences, the wait reasons include the
store-set and atomic waits, and the LQ keeps the physical address and the
forwarding source of every executed load for the violation search.

Allocation
----------

Each queue has a free vector and, per entry, an owner thread and a generation
bit that toggles on every allocation of the entry. Accounting is by count. A
thread's reserve use is the smaller of the entries it holds and its reserve, and
the rest is pool use. A freed entry therefore returns to the pool while its
thread holds more than its reserve, so a thread that borrowed the whole pool
while the other thread was idle gives it back as it commits.

Credits are registered and are computed from the next-cycle allocation state
only. For each thread and queue the unit works out how many entries the thread
may take next cycle:

* the entries still owed to its reserve, ``max(0, reserve - held)``, and
* its share of the free pool, the free entries beyond both threads' owed
  reserves. With four or more pool entries free both threads may borrow two.
  With three, two and one, the share is split so that the two shares never add
  up to more than the pool, and the thread that got the larger share last time
  gets the smaller one next.

"Can take one" and "can take two" follow from that number. They never depend on
the dispatch lanes' valid bits, so a thread one entry below its reserve can
always dispatch one op. The candidate indices are picked from the registered
free vector: thread 0 takes the lowest free indices and thread 1 the highest,
which never collide because the granted counts never exceed the free count.

In strict mode the queues split by index halves (LQ 0 to 31 and 32 to 63, SQ 0 to
23 and 24 to 47) and each thread's credits depend on its own half only. While a
mode write is pending every credit is low.

An entry killed by a flush while it still waits for an operand (base, or store
data) is not freed at once. It stays held by its thread for 32 cycles, the
specification's operand drain limit, because the core can still deliver that
operand with the old tag. Without the hold a one-bit generation is not enough:
the entry can be allocated twice within the operand's latency and the stale
operand would match the second allocation.

Issue
-----

Two age matrices record allocation order over both threads, 64 by 64 for the LQ
and 48 by 48 for the SQ. Allocation order within one cycle is thread 0 lane 0,
thread 0 lane 1, thread 1 lane 0, thread 1 lane 1. Within a thread allocation
order is program order.

Pipe 0 takes the oldest ready load. Pipe 1 takes the oldest ready load on a bank
(VA[5:3]) other than pipe 0's pick. To keep the second pick short, the oldest
ready load of each bank is found in parallel and pipe 1 chooses among the seven
bank winners not on pipe 0's bank. The store-address picker takes the oldest
ready store.

The replay cap counts a thread's waiting plus in-flight loads. A thread at its
cap gets no first-time picks, while its woken replays still issue. The oldest
pending load of each thread is exempt from the cap, though not from the strict
slot or the fair share. A thread one below its cap gets a first-time pick on
pipe 0 only. That keeps pipe 1's choice independent of pipe 0's thread, so the
bank winners can be formed in parallel, at the cost of an idle pipe 1 when the
only other candidate is such a load. To keep the count off the pick path, the cap
state is formed from the count plus the thread's picks of any kind in one cycle
and registered for the next. An entry only becomes capped by a pick, so this
bounds the next count from above and costs at most one cycle of first-time picks
after loads leave. Loads of the thread written back in P3 in the same cycle are
subtracted, which lets a single thread streaming hits keep both load pipes busy
with six loads in flight under the default cap. A cycle in which the cap register
changes counts as at the cap.

Fair share in shared mode. A thread is on misses while it has a load waiting on
a miss or has had a miss outcome in the last 16 cycles (``miss_waiting`` from
the LQ), and for 128 cycles after that. The hold is needed because a sequential
stream that is held back misses only once per line, about every 72 cycles, and
would otherwise be released between lines and take both pipes in age order.
While exactly one thread is on misses, its loads go behind every load of the
other thread in the pick order, and age order holds within each thread. The
thread on misses then fills only the pipe slots that the other thread leaves
free. Once it has gone 7 cycles without a pick it is owed one, and it goes ahead
of the other thread on pipe 0 until it picks, while pipe 1 keeps it behind. It
therefore gets at least one pick in every 8 cycles in which it has an eligible
load, and the other thread loses at most one pick in 8 cycles, which leaves it
1.875 of 2 picks per cycle. When both threads are on misses, or in strict mode,
age order applies unchanged.

The reordering is applied to two copies of the age matrix, one for pipe 0 and
one for the bank winners of pipe 1, which differ only in a cycle with an owed
pick. A row of the thread that goes first is ORed with the other thread's column
mask, and a row of the other thread is ANDed with its inverse. The thread that
goes first comes from a registered yield bit (the miss state of the cycle
before) and a registered count of cycles since the thread's last pick, so the
copies are formed from flops while the ready vector settles. This cycle's picks
only update the count. Nothing in front of the pickers reduces the ready vector,
and a thread on misses whose partner has nothing eligible takes both pipes at
once.

We changed the rule from one pick every other cycle for the thread on misses.
That rule leaves it up to half of pipe 0, so a thread that fills both pipes on
its own (2 loads per cycle) keeps at most 1.5 loads per cycle, 0.75 of its solo
rate. The fairness target (at least 0.9 of the solo rate) needs the thread on
misses held below 0.2 picks per cycle while the other thread can use every
slot. With the old rule the loads-only ratios measured 0.84 (sequential misses)
and 0.94 (strided).

Strict mode: an even slot picks only thread 0 on all three pipes and an odd slot
only thread 1. The slot counter restarts when a mode takes effect.

Load pipeline
-------------

Cycle numbers are for a base operand presented in cycle t.

=====  =======  =====================================================================
Cycle  Stage    Work
=====  =======  =====================================================================
t      capture  operand written to the LQ entry, VA = base + immediate, entry ready
t+1    P0       pick, LQ read
t+2    P1       TLB request, word-crossing check
t+3    P2       TLB answer, cache read with the physical address, fault capture
t+4    P3       SQ and CSB search, byte merge, align, sign-extend, writeback or wait
=====  =======  =====================================================================

The value is on the writeback port in t+4 on a hit and on a full forward.

The SQ and CSB searches read the queues in P3 with the physical address
registered at the end of P2, rather than in P2 as first planned. The search then
sees one consistent snapshot of the SQ and CSB in the same cycle as the cache
data, including a store that moved from the SQ to the CSB at the end of P2, and
it does not start from the TLB input. The path in P3 is the SQ CAM, the
youngest-older select, the data select and the merge with the cache data, which
arrive after the input delay.

The miss-table lookup is also made in P3, against the table as it stands in that
cycle, so an entry allocated by the other pipe one cycle earlier is found.

P3 decides the outcome:

1. An exception (page fault, access fault, or an access crossing its 8-byte word)
   is written back with its cause and value. It makes no cache access.
2. A TLB miss waits on its walk tag.
3. If an older SQ store of the same thread overlaps the load, the youngest of
   them is the source. It forwards when it holds every byte of the load and its
   data. It makes the load wait for the data when it holds every byte but has no
   data, and for the thread's next cache write when it holds only some bytes.
4. Otherwise, if a CSB entry of the thread overlaps, the youngest one is the
   source, with the same full or partial rule.
5. Otherwise the cache answer decides: a hit writes back, a miss joins or
   allocates an MSHR and waits for its fill, no MSHR within quota waits for any
   MSHR to be freed, and busy waits until the next cycle.

A flush that names the load's thread kills the load in whatever stage it is, so a
killed load never writes back.

Wake-ups are not lost in flight. A walk-tag wake-up seen in P2 or P3, a fill done
for the joined MSHR in P3, store data arriving in P3 and a thread's cache write
done in P3 all make the wait end at once.

Until violation detection and the store-set predictor arrive, a load is not
picked while any older store of its thread has an unresolved address. Each LQ
entry holds the set of SQ entries that were older than it at dispatch, as a
48-bit mask, and a bit is cleared when that SQ entry is freed. The load pipes
clear the same bits in their in-flight copies.

Store-address pipeline
----------------------

S0 picks the oldest ready store and reads it. S1 sends the TLB request and checks
for a word-crossing access. S2 receives the physical address and writes it, a
fault or a TLB wait into the SQ entry. S3 is the cycle of the violation search,
and the store may complete from the cycle after S3. Store data is written into
the SQ whenever it arrives.

Store queue and completion
--------------------------

A store completes once it holds a fault-free address and its data and its S3
cycle has passed. A faulting store completes with its exception after S3. The
completion port carries one op per thread per cycle, the oldest ready one.

A FENCE completes when the ROB head names it. A FENCE with W in its predecessor
set and R in its successor set also waits until the thread has no older store in
the SQ and an empty CSB. Other fences and FENCE.TSO complete at the head at once,
because in-order CSB drain, loads completing before commit and snoop replay
already give those orders.

A committed store stays in the SQ until it moves to its thread's CSB. Each
thread moves its oldest committed store, one per cycle, when the CSB takes it.

Committed-store buffer
----------------------

Each thread's CSB is a ring of 8 line entries, each with a line address, 64
bytes of data and a 64-bit byte mask. A store merges into the thread's youngest
entry when it is on the same line and that entry has not been granted the write
port. Otherwise it takes a new entry.

Only a thread's oldest entry writes, and a thread issues its next write only
after the answer to the previous one, so its stores reach the cache in order.
A thread therefore writes at most one line every two cycles, and two threads
together fill the port. An entry answered not writable stays visible to
forwarding until its write is done, so a younger load of the thread never reads
the line past its own older store. In shared mode the port
alternates when both threads request, so a thread with a ready request is
granted within two cycles. In strict mode a thread writes only in its own slot.

The cache answers a write in the next cycle. On done the entry is freed at the
end of that cycle, so it is visible to forwarding until the cycle after its
write. On not writable the entry requests an MSHR for ownership under its
thread's quota, waits for the fill and tries again. The other thread keeps
draining meanwhile. From the cycle of the fill done that the head waits on, the
invalidation port's ready is held low until the head has tried its write once,
at most 4 cycles after the fill, so the line cannot be taken away between the
fill and the retry. The hold covers the fill cycle itself because an
invalidation accepted with the fill would remove the line before the retry.

Miss tracking
-------------

The miss table holds 16 entries of line address, owner thread, kind and a
request-pending bit. The misses of both load pipes and the CSB in one cycle are
compared with each other and with the table, so a line takes one entry. A miss
on a line in the table joins that entry. In strict mode a miss matches only its
own thread's entries. A new entry needs a free entry and its thread below its
quota. One miss request leaves per cycle from the pending entries, oldest first,
and in strict mode only in the owner's slot. Fill done frees the entry and wakes
its waiters. Loads that found no MSHR within quota wake on any fill done.

Rules for the units still to come
---------------------------------

The violation search, snoop replay, the store-set predictor and the atomics
unit are not built yet. These rules are fixed now because the units above
already leave room for them.

* Violation search. At S3 the LQ finds the same-thread loads that are younger
  than the store, overlap it, and have executed or are in P2 or P3, except
  those whose data came from a younger store. The oldest is named in a replay
  request in the next cycle, together with the store's completion at the
  earliest. Loads then no longer wait for older store addresses.
* Store-set prediction. The SSIT is read at dispatch and its result
  registered. The LFST is also read at dispatch, in program order, with the
  older stores of the same dispatch group applied first, and the load keeps
  the tag of the store it names. P0 then only checks whether that store has
  resolved its address. Reading the LFST in P0 instead can name a younger store
  that waits for the load's own value, and the thread deadlocks.
* Snoop replay. An invalidation, an eviction or a write by the other thread on
  line X marks the executed uncommitted loads on X. Loads in P2 or P3 are
  cancelled and picked again. Written-back loads are replayed through the ROB,
  except the oldest uncommitted memory op of the thread. A load committed in
  the notice cycle or the next keeps its value.
* Atomics. AMO, LR and SC run at the ROB head once the thread's older stores
  have drained. The hold window starts in the cycle of the atomic's cache read
  and lasts through its write, so the other thread's writes to the line and
  the invalidation port are held over the whole read-modify-write. Atomic-busy
  stays asserted until the block receives the atomic's commit, so an interrupt
  can never flush an atomic whose write is already visible. The atomic
  accesses of the two threads are serialized: one does not start while the
  other thread's atomic is between its read and its write. After the fill of
  an ownership miss the invalidation port is held as for the CSB head, and
  when both threads wait on one fill it stays held until each has tried once.

Flush, commit and reset
-----------------------

A flush kills the thread's uncommitted LQ and SQ entries with ROB ID at or after
the named ID, and its ops in the pipes. Committed stores, CSB entries and MSHRs
are never flushed. A committed load frees its LQ entry in the cycle after its
commit. Every entry is freed exactly once, either by commit (loads), by transfer
to the CSB (stores), by commit (fences) or by a flush.

Control state is reset. Data arrays are not. Credits and ready outputs are gated
with the reset input, so they are low in reset and valid from the first cycle
after it.

Timing budget
-------------

At 400 MHz a cycle is 2500 ps and the ports are constrained at 500 ps in and 500
ps out. The paths we expect to be longest are:

* P0: ready vector, per-bank oldest select, second pick among bank winners and
  the LQ read mux.
* P3: SQ CAM on a registered address, youngest-older select, data select, merge
  with the cache data arriving after the input delay, align and sign-extend to
  the writeback port, within about 1500 ps between the input and output delays.
* Capture: the late-operand tag decode, the immediate read and a 64-bit add.
* Allocation: the flush kill vector, the next free vector and the find-first of
  the next credits.

Each fits in one cycle on paper; the first full-size synthesis checks it.
