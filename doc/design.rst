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

Every size is a parameter of ``blsu_pkg``. The reduced build
(``BLSU_REDUCED``), used for layout, changes parameters only. It has LQ 8 and
SQ 5 with reserves of 2 and 1 entries per thread, 2 CSB lines per thread and 4
MSHRs, and a thread on misses borrows an LQ pool entry only while more than 2
are free. In strict mode each thread has 4 LQ entries, 2 SQ entries and 2
MSHRs.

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
``blsu_lq``         load entries, operand capture, wait states and wake-ups, store-set
                    wait, flush, commit and free, violation search, snoop marks,
                    replay requests
``blsu_sq``         store entries and data, forwarding search, completion, fences,
                    in-order transfer of committed stores to the CSB
``blsu_load_pipe``  P0 to P3 of one load pipe (two instances)
``blsu_sta_pipe``   S0 to S3 of the store-address pipe
``blsu_storeset``   SSIT and LFST of the store-set predictor, training
``blsu_csb``        per-thread line buffers, coalescing, forwarding, write-port arbiter,
                    write misses
``blsu_ownership``  ownership sequence of a writer per thread (request, fill wait, hold
                    after the fill), one instance in the CSB and one in the atomics unit
``blsu_miss``       MSHR table, same-line merging, quotas, miss requests, fills, line
                    claims
``blsu_atomic``     AMO, LR and SC at the ROB head, ALU, reservations, read-write window,
                    line claim, ownership retry, atomic-busy
``blsu_csr``        register map, counters, mode switch, strict-mode slot, status
==================  ===================================================================

Every queue is built from flops, because each needs several CAM searches and
wide reads per cycle. No array is a RAM macro.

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

While exactly one thread is on misses in shared mode (the issue unit's
registered yield bit), the thread on misses borrows LQ pool entries only while
more than 16 are free. Its credit is its unheld reserve plus its usual pool
share, where the share is limited to the free pool entries above 16. The
held-back loads stay in the LQ, and a partner streaming two loads per cycle
needs about twice its cycles from dispatch to commit in entries, which is more
than 32 once the ROB takes about 9 cycles from writeback to commit. The partner
can reach 48 entries while the thread on misses holds its reserve. Beside an
idle partner, whose reserve of 16 is kept, the thread on misses stops at 32.
The cap acts on the credits two cycles after the thread goes on misses, and
entries already held above the reserve are kept until they are freed. The SQ
pool is not capped.

The cap keys on the free count, not on whether the partner holds an LQ entry.
With that key a partner with an idle gap of 16 cycles would let the thread on
misses take the whole pool, which it frees one fill latency at a time, and a
partner holding one or two entries would hold the thread on misses to its
reserve for no gain.

The SQ's release vector is registered twice. The SQ's own register feeds the
LQ entries, the load pipes and the store-set predictor, about 250 loads in all,
while the allocation unit keeps its own register of the SQ's next-cycle release
vector for the SQ queue's free vector and held counts. Both registers hold the
same value in every cycle, so the credits are unchanged.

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

A load is ready once its address is known, unless the store-set predictor named
an older store of its thread whose address is still unresolved. It does not
wait for the other older stores. Readiness is one flop per entry, and the
pickers read the ready vector straight from those flops. The flop is formed in
the cycle before from the entry's next state, so an operand captured in cycle t
still makes the load ready in t+1.

A pick does not move the entry's state in the pick cycle. It clears the entry's
ready flop and sets a registered pick mark, and in the next cycle the mark
moves the entry to in flight. The entry is out of the ready vector from the
cycle after the pick, so it is never picked twice, and the mark counts as in
flight for the replay cap. The pick path therefore ends in two flops per entry
and the LQ read mux, and no path runs from the SQ's address-ready vector to the
pickers.

Pipe 0 takes the oldest ready load. Pipe 1 takes the oldest ready load on a bank
(VA[5:3]) other than pipe 0's pick. To keep the second pick short, the oldest
ready load of each bank is found in parallel and pipe 1 chooses among the seven
bank winners not on pipe 0's bank. A load that crosses its 8-byte word is
picked on pipe 0 only, and it takes pipe 1 for its second half in the same pick
(see Split accesses). The store-address picker takes the oldest ready store.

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
with six loads in flight under the default cap. The thread of a P3 op comes from
a pick history, which is three cycles deep in shared mode and four in strict
mode. A cycle in which the cap register changes counts as at the cap.

Fair share in shared mode. A thread goes on misses by its rate of new misses.
Each thread has a miss score from 0 to 256. Every P3 outcome of a first-time
load of the thread takes 1 away, whatever the outcome. A P3 outcome that waits
on an MSHR adds 128 if the thread has not yet counted that MSHR. The issue unit
keeps one counted bit per thread and MSHR, set by the first wait and cleared by
the MSHR's fill, so the loads that join a line's miss count only as loads. A
load told that no MSHR is free counts its miss on the replay that gets one. Both
the outcomes and the fill are registered before they reach the bits, so a load
that joins in the fill cycle still finds its MSHR counted. A load of the line
that read the cache in the fill cycle answers miss and takes a new MSHR after
the fill, so the unit also keeps the line of each thread's last counted miss
(from the result's physical address) and a wait on that line adds nothing. The
thread is on
misses while its score is above 128. A thread with at most one new miss in
every 128 first-time loads never goes on misses, and one in 127 goes on within
a few lines, because its score gains 1 per line. A thread on misses also
stays on misses while it has a load waiting on a fill or on a free MSHR, or has
had a miss outcome in the last 16 cycles (``miss_waiting`` from the LQ).
Without misses it leaves after 128 first-time loads.

The score counts MSHRs, not cycles with a miss outcome. Counted by cycle, a
sequential doubleword stream with one absent line in 16 would add 256 per line,
because the loads that join the line's miss a cycle later would score a second
miss cycle, and such a partner would stay on misses for good.

Were any miss to put a thread on misses for 128 cycles, a partner that misses
once in 128 cycles would be on misses too, so both threads would be, and plain age order
would hand the pipes to the held-back thread's backlog. Byte and halfword
streams, which miss once in 64 and 32 loads, keep a score near 256 from line to
line, so they are never released into age order in the middle of a line with a
backlog of old loads. A load counts at its outcome rather than at its pick, so
the first load of each new line shows its miss before the loads behind it count.
The P3 outcomes are registered before they reach the score, and the yield bit
follows the score one cycle later.

While exactly one thread is on misses, its loads go behind every load of the
other thread in the pick order, and age order holds within each thread. The
thread on misses then fills only the pipe slots that the other thread leaves
free. Once it has gone 15 cycles without a pick it is owed one, and it goes
ahead of the other thread on pipe 0 until it picks, while pipe 1 keeps it
behind. It therefore gets at least one pick in every 16 cycles in which it has
an eligible load, and the other thread loses at most one pick in 16 cycles. A
partner that fills both pipes keeps 1.875 of 2 picks per cycle. A partner whose
loads are all on one bank uses pipe 0 only, and keeps 15 of every 16 cycles
(0.9375 of its solo rate). An 8-cycle window would leave that partner 0.875,
because a thread on misses on the same bank can never use pipe 1 either. When both
threads are on misses, or in strict mode, age order applies unchanged.

An owed pick of a crossing load takes pipe 1 for its second half as well, so it
counts as two owed picks. A registered debt per thread, a count of owed picks
already taken, gains 1 with such a pick, and the next time the count reaches 15
it takes 1 from the debt and starts the count again instead of owing a pick. The next owed pick then comes 32 cycles
after the crossing one, and the partner still loses one pick in 16 cycles. The
atomics unit's held pick cycle (see Atomics) counts as a pick of the atomic's
thread, so an atomic of the thread on misses stands for its owed pick. A held
cycle of the other thread puts an owed pick off by one cycle. A plain pick
while the debt is above 0 restarts the count but keeps the debt, because clearing
it there would let the partner lose two picks in about 19 cycles. The thread on
misses can then go 31 cycles without a pick after a plain pick, which the
interface states as its guarantee. Neither the count nor the debt is cleared
when the thread goes on or off misses.

With every owed pick crossing, the thread on misses picks in pairs 32 cycles
apart, and no spacing serves both bounds in every window. A window of 3,000
cycles holds 187 whole periods of 16 cycles but 93 or 94 pairs, so in about a
quarter of the window's phases it sees 186 picks, one short, while pairs closer
than 32 cycles would cost the partner more than one pick in 16. The interface
therefore counts the second pick of an owed crossing pick for the period after
it, the period in which the debt is above 0. A window that opens with a debt
counts that pick, and then holds at least one pick per whole period in
every phase.

In shared mode a fill never makes a read busy, and a line write makes busy
only reads of its own thread (see the interface, Cache read). The testbench's
cache follows both rules and checks them on its own answers. The partner
therefore loses no read to the fills or writes of the thread on misses, also
beside a strided stream whose owed picks each miss or a store miss stream.

A busy answer to the partner for another reason, its own line write or a random
busy answer of the testbench's cache, still costs it a pick, and the unit keeps
a quiet count per thread for it. A registered P3 outcome of the other thread
that waits on a busy read loads the count with 127, and while it is above 0 the
thread on misses is kept off pipe 1 and off pipe 0 except for owed picks. This
costs the thread on misses only its free slots. The count is not loaded on the
thread's own fills, because that would also take the free slots of a thread on
misses beside a cache that never answers busy. The masks come from flops and
join the ready vector in the AND that already held the atomic's held cycle, so
the pick path should keep its depth. The unit alone has not been timed with
them (see Timing in the README).

The quiet masks follow the yield bit, so they never apply while both threads are
on misses, when the owed pick is not defined. They also need a registered bit per
thread that is set when the other thread had a ready load in the cycle before. A
partner with no read to lose then leaves both pipes to the thread on misses, also
within the 127 cycles after a busy answer. Without that bit a busy answer to a
partner that then went idle held a miss stream to one pick in 16 cycles for the
rest of the count.

An atomic's held cycle costs a partner whose loads are all on the atomic's bank
its only pick of the cycle, and an AMO that misses for ownership holds twice,
which left such a partner about 0.88 of its solo rate beside a stream of them.
The unit keeps a hold budget per thread that gains 1 per cycle up to 32 and
loses 16 for each held cycle of that thread's atomics. For each thread it sends
the atomics unit an arm signal that is high in strict mode, when no ready load
of the other thread is on the bank of the thread's atomic request, or when the
thread's own budget is full. The atomics unit starts an access only with that
signal high, except the start with the fill the atomic waits on, a start during
its fill hold and an SC during its thread's LR/SC hold, so the fill hold is not
lengthened and an SC is never kept waiting past its LR's hold. An
ownership-miss AMO then holds twice in about 32 cycles. The contest check reads
the ready flops and the bank of the SQ's atomic request, and its result only
reaches the atomics unit's start, never a picker.

The budget is per thread. With one budget for both threads, a thread whose
atomics meet no ready load of the other thread would start them freely and keep
the shared budget below full, so the other thread's contested atomic would never
arm. With a budget per thread a gated atomic waits at most 32 cycles after its
own thread's last held cycle, plus the access in progress. Of the starts during
the LR/SC hold only the SC is exempt. An LR spin loop sets a new hold with every
LR hit, so an exempt LR would hold about once in 8 cycles. Each LR of such a
loop waits for a full budget. An SC whose
LR armed without a contest is not paid for, so an LR/SC pair can hold twice in
one budget period.

A head load in its hold goes ahead of both orders in shared mode. The LQ sends
a mask of the held head loads whose retry is not yet picked (``head_retry_o``,
at most one entry per thread, from its hold and picked flops). The issue unit
registers the mask and applies it to both reordered matrices as a second class,
ahead of the thread order, so the head retry is picked in the cycle after the
LQ starts the hold, or in the cycle before when age order already picks it.
Registering the mask costs that cycle but keeps the LQ's flops and their fanout
over 128 matrix rows off the pick path, the same path that the mode bit failed
on. A mask bit stays one cycle after the pick, when the entry is no longer
ready. Within a thread the head is the oldest load, so only the thread's
head can pass. When both threads have a head in the mask, the one first in the
thread order takes pipe 0 and the other takes pipe 1 if it can, or pipe 0 in
the next cycle. The quiet masks never hold a head back. A head retry of the
thread on misses that takes pipe 0 from an eligible load of the other thread
while no pick is owed adds 1 to the debt (2 when it crosses its word), as an
owed crossing pick adds 1, and leaves the count running. The owed picks that
the count reaches next are then skipped, and the partner's loss stays one pick
in 16 cycles while the debt stays below 3. The debt is a 2-bit count per thread,
so it saturates at 3, and a pick of a head retry that finds it at 3 (two for a
crossing load) is not paid back and adds to the partner's loss, as the
interface's guarantee table states. A single debt bit,
enough for crossing picks alone, would lose the second of two head retries in
one period. The retry leaves the count running because a restart, as with any
fair pick, would move the next owed pick to 32 cycles after the retry and cost
the thread on misses part of its guaranteed picks. The assertions ``HeadRetryOnPipeZero`` and
``HeadRetryWaitsOneCycle`` check that pipe 0 takes a head that it can take and
that a head waits at most one cycle for the other thread's.

The reordering is applied to two copies of the age matrix, one for pipe 0 and
one for the bank winners of pipe 1, which differ only in a cycle with an owed
pick. A row of the thread that goes first is ORed with the other thread's column
mask, and a row of the other thread is ANDed with its inverse. The thread that
goes first comes from a registered yield bit (the miss state of the cycle
before) and a registered count of cycles since the thread's last pick, so the
copies are formed from flops while the ready vector settles. This cycle's picks
and P3 outcomes only update the counts. Nothing in front of the pickers reduces
the ready vector, and a thread on misses whose partner had no ready load in the
cycle before takes both pipes at once. The yield bit also goes to the allocation
unit, which caps the LQ pool borrowing of the thread on misses (see
Allocation).

One pick every other cycle for the thread on misses would leave it up to half
of pipe 0, so a thread that fills both pipes on its own (2 loads per cycle)
would keep at most 1.5 loads per cycle, 0.75 of its solo rate. The fairness
target (at least 0.9 of the solo rate) needs the thread on misses held below
0.2 picks per cycle while the other thread can use every slot.

Strict mode: all three pipes pick only the thread that owns the next cycle, so
that the TLB request lands in that thread's slot (see Strict-mode slots).

Load pipeline
-------------

Cycle numbers are for a base operand presented in cycle t.

=====  =======  =====================================================================
Cycle  Stage    Work
=====  =======  =====================================================================
t      capture  operand written to the LQ entry, VA = base + immediate, entry ready
t+1    P0       pick, LQ read
t+2    P1       TLB request
t+3    P2       TLB answer, cache read with the physical address, fault capture, SQ
                address compare
t+4    P3       SQ select, CSB search, byte merge, align, sign-extend, writeback or wait
=====  =======  =====================================================================

The value is on the writeback port in t+4 on a hit and on a full forward.

The SQ search is split over P2 and P3. In P2 the SQ compares the load's read
address and byte mask with the address of every entry as it will stand in P3.
The compare reads the entries' address registers only. The address that the
store-address pipe writes at the end of P2 (its S2 TLB answer) has one compare
of its own per load pipe, and for the entry being written that result replaces
the registered one of the half being written. That is the first half, unless the
entry's first pass is already done. The word match, the second-half match
and the covers bit of each entry are registered in the SQ. In P3 the SQ ANDs the
registered matches with the entry's live, translated and thread bits and the
load's older-store mask, and makes the youngest-older select and the data
select. P3 therefore sees one consistent snapshot of the SQ, including a store
that resolved or moved to the CSB at the end of P2, and no address compare is
left on the P3 path. In strict mode the compare is made in the hold stage, from
the held address. The CSB search reads the CSB in P3 with the physical address
registered at the end of P2. The path in P3 is the youngest-older select, the
data select and the merge with the cache data, which arrive after the input
delay.

The selects of the written entry come from the S2 valid bit, the S2 index, the
entry's live bit and its first-pass bit, and do not wait for the S2 outcome.
The covers bit is formed after the S2 result has replaced the registered one,
and the second-half match of an entry counts only when its split bit is set,
so a store that does not cross a word never matches on the previous store's
second half. An entry whose write is a TLB
miss, a fault or a first half is no forwarding source in P3, so its match bits
are never used.

Made whole in P3, the search would put the 48-entry address compare and the
select between P3's physical address and the LQ entries' ready flops. A compare
of each entry's next-cycle address would instead take the store-address pipe's
TLB answer through one gate of the pipe into all 48 entries' compares.

The miss-table lookup is also made in P3, against the table as it stands in that
cycle, so an entry allocated by the other pipe one cycle earlier is found.

P3 decides the outcome:

1. An exception (page fault or access fault) is written back with its cause and
   value. It makes no cache access.
2. A TLB miss waits on its walk tag.
3. If an older SQ store of the same thread overlaps the load, the youngest of
   them is the source. It forwards when it holds every byte of the load and its
   data. It makes the load wait for the data when it holds every byte but has no
   data, and for the thread's next cache write when it holds only some bytes.
4. Otherwise, if a CSB entry of the thread overlaps, the youngest one is the
   source, with the same full or partial rule.
5. Otherwise the cache answer decides: a hit writes back, a miss joins or
   allocates an MSHR and waits for its fill, no MSHR within quota waits for an
   MSHR to be freed (one of its own thread in strict mode), and busy waits until
   the next cycle.

A flush that names the load's thread kills the load in whatever stage it is, so a
killed load never writes back.

Wake-ups are not lost in flight. A walk-tag wake-up seen in P2, in the strict-mode
hold stage or in P3, a fill done for the joined MSHR in P3, store data arriving in P3 and a thread's cache write
done in P3 all make the wait end at once.
The SQ reports whether its forwarding source's data is written, or the source
is freed, in the P3 cycle. It takes both from its one-hot select, and the pipe
passes them on as a wake already seen, so the LQ decodes no SQ index on its
result path.

Each LQ entry holds the set of SQ entries that were older than it at dispatch,
as a 48-bit mask, and a bit is cleared when that SQ entry is freed. The
forwarding search uses the mask, and the load pipes clear the same bits in
their in-flight copies. A load does not wait for the addresses of these
stores. A store that resolves later is checked against the executed loads
instead (see Violation search).

Each result records in the LQ entry what the violation search needs: the
physical address, whether the load was written back without an exception,
whether its data came from an SQ store, and that store's ROB ID.

Of the P3 work only the SQ address compare can move earlier without adding a
cycle, and it is made in P2 as above. The CSB search needs the registered
physical address, and the miss-table lookup and the merge need the cache
answer, so they stay in P3. The miss request already ignores the forwarding
result and the flush. The wait state written back into the LQ feeds the entry's
state and ready flops and is not on the pick path.

Store-set wait
--------------

The predictor reads its SSIT in the dispatch cycle t. A load whose PC hits is
ready and picked like any other load. In t+1 the predictor presents the
prediction for its lane (LQ index, and the SQ index when the load's set names a
store still in the SQ), and the LQ registers it. In t+2 the entry takes the
registered prediction. It waits when the named store is in its older-store mask
and the SQ's registered address-ready bit for that index is clear. The entry
keeps the SQ index, drops out of the ready vector, and becomes ready again once
the address-ready bit is set or the SQ entry is freed.

A load picked before its wait starts is caught in the pipe. P2 reads the wait
flop of the load's entry (in t+3 for a load picked in t+1), and a load that
finds it set does not write back in P3. Its P3 outcome becomes a wait with the
reason store-set, which moves the entry back to ready, and the wait flop keeps
it from the pickers until the store resolves. A fault is still written back,
and every other wait keeps its own reason. A store that resolves between the
take and P2 clears the flop first, so the load writes back as usual.

A load whose PC hits the SSIT therefore has the four-cycle load-to-use when its
set names no store, or names a store whose S3 comes before the load's P2. When
the named store resolves later, the load is picked again from the cycle after
its S3 and writes back no earlier than four cycles after it.

A store released in t+1 has left the load's older-store mask by t+2, so the
load does not wait on it. A flush that kills the entry in t+1 or t+2 makes the
prediction void, and so does a prediction for an entry that is not live.

The LFST read and the entry's store check are kept in different cycles because
together they do not fit in one cycle at 400 MHz. Holding every load
that hits the SSIT out of the ready vector in t+1 and t+2 for the prediction
would cost two cycles of load-to-use whether or not a store is named. The P2 read is a 64-to-1 select from flops on a registered index, and
in P3 the wait bit only gates the writeback and the outcome. The bit that ends
the wait passes through the entry's ready flop, so it is never the SQ's address
write of the same cycle.

Each load that starts a wait sets a flag in its entry for one cycle. The LQ
keeps the predictions taken in the cycle before and counts the flags of their
entries into the thread's store-set wait count, which leaves the LQ's event
register two cycles after the wait starts.

Strict-mode slots
-----------------

In strict mode even slots belong to thread 0 and odd slots to thread 1.
``blsu_csr`` holds the slot counter, which toggles every cycle and restarts at
thread 0 in the first cycle of a new mode. A mode only takes effect with both
threads quiet, so no op is in a pipe across the restart. Every TLB request and
cache access of a cycle belongs to its owner:

* The pickers of the two load pipes and the store-address pipe get the owner of
  the next cycle on ``slot_thread_i``. P1 and S1, with their TLB requests, then
  fall in the picked thread's slot.
* A load holds its TLB answer for one cycle in a hold stage that is used in
  strict mode only, and reads the cache from there, two cycles after its TLB
  request and again in its own slot.
* The CSB write port, the CSB's ownership requests and the miss table's
  requests follow the owner of the present cycle, as the cache sees it on
  ``slot_o``.

=====  =======  ==================================================================
Cycle  Stage    Work in strict mode
=====  =======  ==================================================================
t+1    P0       pick, in the cycle before a slot of the load's thread
t+2    P1       TLB request in the thread's slot
t+3    P2       TLB answer and fault capture into the hold stage
t+4    hold     cache read with the held physical address, in the thread's slot
t+5    P3       as in shared mode
=====  =======  ==================================================================

The load-to-use is therefore five cycles in strict mode and stays four in
shared mode. The hold stage carries the cause, the TLB outcome, the walk tag,
the physical address and the older-store mask, whose released bits it clears
like the other stages. A walk-tag wake-up in the hold cycle is merged with one
seen in P2 and goes on to P3, so it is not lost. A fill done needs no capture
there, because the hold cycle holds the load's cache read and the miss table is
searched in P3 as in shared mode. A flush of the load's thread in the hold cycle
kills the op and its cache read. The LQ sees the result one cycle later, which
its in-flight state already allows, and the replay cap reads its pick history
one cycle deeper.

The issue unit keeps its own copy of the mode bit, registered from the CSR's,
and its pickers, pick history and fair share follow that copy. The copy lags the
CSR by one cycle. A mode change needs an empty block, and the allocation
credits return only in the second cycle after the change, so no load or store
is ready and no pick is in flight while the two differ (assertion
``ModeCopyEmpty``). The copy takes the CSR's mode register and its fanout off
the pick path, which the unit alone failed by 342.5 ps with the input taken
straight from the CSR.

The read address is an input-to-output path from the TLB answer. We select it
between the TLB answer and the held address with the registered mode bit, one
AND-OR level, and the hold registers load only in strict mode. P3 takes its
registers from the hold stage in strict mode and from P2 otherwise.

The picks of a slot cannot simply go to its owner. A load's TLB request (P1)
and its cache read (P2) are in adjacent cycles, so under that rule the TLB
request would fall in the other thread's slot, and no choice of pick slot could
put both in the owner's. We pick one cycle ahead and add the hold stage so that the
two are two cycles apart. Strict mode pays one cycle of load-to-use and shared
mode pays nothing. The store-address pipe makes no cache access and needs no
extra stage.

Assertions at the top level check that every TLB request, cache read, cache
write and miss request in strict mode carries the owner's thread. The load
pipe checks that the hold stage is empty in shared mode, that no op of a P2
or hold stage killed by a flush goes on, and that no op is in the pipe when
the mode changes.

Violation search
----------------

The store-address pipe presents the resolving store in its S3 cycle, when the
store was translated without a fault and is live: thread, SQ index, ROB ID,
8-byte word, byte mask and PC fold. In that cycle the LQ looks for loads of the same
thread that are younger than the store, overlap it in bytes on the same word,
and are done with data and no exception.

The load's own SQ search in P3 sees the SQ as it stands in that cycle, because
its P2 compare uses the address each entry will hold in P3. The
store's address is written at the end of S2, so a load whose P3 is in S3 or
later sees it and forwards or waits, and a load whose P3 is in S2 or earlier
does not. The loads of the second group are exactly the entries that are done
in S3, because a result moves its entry to done at the next edge. Loads in P0
to P3 during S3 are left out.

A load whose data came from an SQ store younger than the resolving store read
the right bytes and is not a violation. A load that forwarded from an older
store, or from the CSB, or read the cache is one.

The oldest violating load, by the LQ age matrix, is registered and presented
on the thread's replay port in s+1 with reason violation. The same cycle
carries the predictor training (thread and the PC folds of the load and the
store) and the
count of the thread's violations. One store resolves per cycle, so each
resolving store gets its own request and none is lost. A flush that kills the
named load in s or s+1 drops the request. The store completes in s+1 at the
earliest, so the ROB cannot commit the load before the request.

Snoop replay
------------

A load that has executed keeps its value only as long as no other hart can
have changed its line. Three events name a line X in cycle c:

* an invalidation or eviction notice accepted in c, for the loads of both
  threads,
* a CSB write of one thread answered done in c, for the loads of the other
  thread.

Both kinds of notice are handled alike, because in both the line is gone from
the cache from c+1.

For the other thread's write we take c as the cycle of the done answer, one
cycle after the write. A read in the write cycle returns the data from before
the write, so a load that reads in the write cycle is in P3 in the done cycle
and is cancelled there. A load that reads in the done cycle already sees the
new data and is cancelled without need, which costs one re-issue. Taking the
write cycle instead would also act on writes that are then refused. The CSB
gives the line of the answered write (``write_line_o``) from its head entry,
which moves only at the end of the done cycle.

The ROB head of each thread keeps its value wherever it is, so a thread always
makes progress, however many notices arrive. The specification names the
oldest uncommitted memory op of the thread. We use the ROB head, which is that
op whenever no older op of another kind is uncommitted. Those older ops commit
without the block, so the oldest memory op becomes the head and is exempt from
then on. The exact rule needs the commit state of the SQ ops and an age search
over both queues in the notice cycle, and the pipes could not apply it from
their own ROB IDs. Every stage that cancels (P2, the strict hold stage and P3)
and the LQ's mark compare with ``rob_head_i`` of the notice cycle c, before the
commits of c.

Head-load hold
~~~~~~~~~~~~~~

The exemption keeps a value that the head has read, but a head load that
misses has none yet. A notice that lands between its fill and its retry
removes the line again, and the retry misses. The LQ therefore holds notices of
the head load's line over that gap.

* In every cycle the LQ registers, per thread, the MSHR, lines and LQ index of
  the head load when it waits on a fill, or when its P3 result of the cycle is
  a wait on one. The head is the entry whose ROB ID equals ``rob_head_i``.
* A fill done of the registered MSHR starts the hold in its own cycle. A P3
  miss answered together with its fill done starts it from the registered
  copy, one cycle later.
* The hold keeps ``inval_ready_o`` low for a notice of the registered lines
  (the second line only for a load that crosses a line). The compare uses the
  registered lines and ``inval_i``, as the CSB's hold does. The compare of a
  kept half is left out, from pipe 0's ``head_kept_low_o`` and
  ``head_kept_high_o``.
* In strict mode the hold applies only in a slot of the head's thread
  (``slot_o.owner``). The cache presents a notice only in the slots of the
  thread whose ways hold the line, so the hold never delays a line in the other
  thread's ways.
* A pick of the held entry after the start sets a picked bit. The P3 result of
  that pass is registered, and the hold ends in the cycle after it, unless
  either half was answered busy. A busy answer clears the bit and restarts the
  count. The result carries one reason, the first half's when that half waits,
  so the load pipe reports a busy second half in the result's high-half record
  (``load_result_high_t``), and the LQ restarts the hold on either. When the
  first half waits on a miss, that fill starts the hold again. A busy answer
  in the cycle in which the count reaches 32 restarts the hold as well. A result
  of a pass picked before the start never ends the hold, and a start wins over
  an end in one cycle. A kill of the entry ends the hold in the next cycle, or
  one cycle later when it falls in the cycle of the fill done, and the count at
  32 ends it as well.
* The miss table gives the line of the entry filled in the cycle, and the top
  level holds a notice of that line in the fill cycle. This covers the one
  cycle that the registered start misses.

The registered record keeps the rob-head compare and the 64-entry select off
the path from ``fill_valid_i`` and ``inval_i`` to ``inval_ready_o``.

In strict mode the fill done comes in the thread's own slot f, the load is
picked in f+1, reads in f+4 and reaches P3 in f+5, so the hold covers f to f+6.
The count is 6 in f+6, and the assertion ``a_head_retry_in_time`` checks that
the retry's result is seen then, except after a busy answer to the second half
while the first half waits on a miss, a free MSHR or a store. The issue unit's
quiet count and the event counters follow the result's one reason, so such a
pass counts as a wait of the first half. A fill of the other thread for the same line
in f+1 or f+3 moves the line out of the head's ways, and the retry misses and
waits for another fill. The hold does not reach the other thread's miss
requests, because in strict mode one thread's loads must not delay the other
thread. Such a head load has no cycle bound in strict mode, and the known
issues list it. In shared mode the issue unit lets the held
head go ahead of every other load (see Issue), so the pick comes in f+1 or
f+2, in f+3 when both threads' heads are retried in one cycle, and later only
by the atomics unit's held pick cycles. The 32-cycle limit then ends the hold
only when those hold more than 27 pick cycles after f.

Kept half of a crossing head load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A head load that crosses from line A to line B waits on one fill at a time. If
its retry after the fill of A hits on A and waits on B, the hold ends with that
retry, and a notice of A before the fill of B would make the next retry miss
on A. The L2 could repeat this with the lines swapped and the load would never
finish. Pipe 0 therefore keeps the word of the half that has its value, per
thread:

=================  ==========================================================
Register           Content
=================  ==========================================================
``keep_valid_q``   a half of the thread's head load is kept
``keep_high_q``    the kept half is the second half
``keep_index_q``   LQ index of the load
``keep_rob_id_q``  ROB ID of the load
``keep_data_q``    the half's source word in byte-lane position
=================  ==========================================================

* The word is written in P3 when the load is its thread's ROB head, both halves
  translated, one half is done from the SQ, the CSB or the cache and the other
  waits, and neither half carries a snoop cancel (the P2 or hold-stage cancel
  flop or the P3 compare). A load that was not the head in its read cycle can
  carry one, and its word is from before the notice.
* A later pass of the same LQ index and ROB ID takes the kept half as done with
  the kept word, ahead of its SQ, CSB and cache answers. The half is still
  translated and reads the cache, and its fault or TLB miss goes ahead as in the
  merge order below. Pipe 0 replaces its own source word or pipe 1's, and tells
  pipe 1 over ``kept_high_o`` that its half is kept. Neither pipe makes a miss
  request for a kept half.
* The word goes when the load is written back or killed. The write is
  qualified by the P3 kill, so a kill in the cycle of the write wins. The kill
  compares the stored ROB ID, which may be an earlier head's, so it is applied
  ahead of the write, and a flush of younger ops in the write cycle leaves the
  new word.

The key has no allocation generation bit. Every kill of the load clears the
word, the kill wins over a write in one cycle, and the load commits only after
its writeback clears it, so no later op with the same LQ index and ROB ID can
find it. The assertion ``a_keep_is_head`` checks that a valid word always
belongs to the thread's ROB head.

The word cannot go stale. Every older store of the head is committed and was
resolved when the word was read, so the search of that pass saw every store of
the thread that the half overlaps. Notices and the other thread's writes leave
a head's value alone in any case, and the two halves of a load that crosses a
word may be performed apart.

The compare uses the P3 flops and the kept registers only, so it is ready early
and adds one select level on each source word ahead of the 16-byte shift. The
LQ assertion ``a_head_retry_bound`` checks the bound. A retry that reads within
the hold misses at most once for a head load whose halves lie on two lines,
never while the half on the line it does not wait on is kept, and never for
another head load. In strict mode a miss is also allowed after a fill of the
other thread for the line it waits on, from that fill to the retry, or for the
other line of a crossing load whose half on that line is not kept, from its last
pass to the retry. A notice of an unkept line of the load taken after its hold
reached its limit allows one more miss. A retry answered with no free MSHR is
checked but not counted, because it makes the same miss again once an MSHR
frees.

Load pipes
~~~~~~~~~~

Each pipe compares the line of its P2 and P3 loads with the sources of c:

* P2 compares the line of the TLB answer and registers a cancel bit, because
  its cache read in c returns the data from before the notice.
* P3 compares its registered physical address.
* In strict mode the cache read is made from the hold stage, so the hold stage
  takes the place of P2. A load still in P2 reads the cache after the line is
  gone and misses, so it needs no cancel.

A load in P3 that would write back and carries a cancel is turned into a wait
with reason snoop (``WaitSnoop``). It is not written back, and the LQ makes it
ready at once, as for a busy bank. A load that waits anyway is left alone,
since it reads the cache again. Loads in P0 and P1 read in c+1 or later and
need nothing. A load whose ROB ID equals its thread's ``rob_head_i`` is not
cancelled. The compare uses the registered address and the port inputs, so it
runs beside the SQ search and adds one AND term at the writeback valid and the
result outcome.

Marks and requests
~~~~~~~~~~~~~~~~~~

Each LQ entry shows its line and whether its writeback was clean. In c the LQ
marks every entry that is done without an exception, is on X, is not committed
or killed in c and is not its thread's ROB head. The marks are registered. A
load committed in c-1 is no longer valid in c, because only its release to the
allocation unit is registered, so it is never marked in place of a younger
load.

In c+1 one age-matrix pick per thread finds the oldest mark that is not
committed in c+1, and its ROB ID is presented on the replay port with reason
snoop. The commits of c+1 are taken out before the pick because the ROB ignores
a request for an op it commits in the request cycle. Naming a load that
commits in c+1 would let the younger marks of the thread escape. A flush in
c+1 that kills the picked load drops the request. It kills every younger mark
of the thread as well, so the kill is applied after the pick, as in the
violation search.

The violation request and the snoop request of a thread share its replay port.
When both are present the one naming the older load is sent, and the other is
dropped, because the flush that answers the sent request kills its load too.
This is safe only because the ROB never ignores the sent request. A violation
load cannot commit before its store completes, and a snoop request never names
a load committing in the request cycle. Store-set training and the violation
count go with a violation request only when it is sent. The snoop replay
counter (offset 0x50) counts the snoop requests sent.

The path from the commit inputs through the pick, the ROB-ID read and the age
compare of the two requests ends at ``replay_o``, so it runs from input to
output. It holds about the same logic depth as the violation search of S3.

Same-address loads
~~~~~~~~~~~~~~~~~~

Load-load order within a thread for one address needs no extra logic. Take
two loads of one thread to one address, A older than B, where B reads first
and a notice for the line arrives in c between the two reads. B is executed
and not committed in c, because it cannot commit before A. B is not the ROB
head either, because A is older and uncommitted. B is therefore cancelled in
P2 or P3, or named by a request in c+1, and the ROB commits nothing it names
from c+2 on. A reads in c+1 or later and sees the new value, or misses. If A
is the head and reads in c, it keeps the value from before the notice, like B,
and the pair is consistent. The pair therefore never reads new, then old.

Verification
~~~~~~~~~~~~

The LQ unit testbench models the marks and requests and checks the replay
port, the training output and the event counts in every cycle. Directed cases
cover:

* a notice against loads in every state (operand, ready, in flight, waiting,
  written back), with the in-flight load cancelled by its pipe,
* commits in the notice cycle and in the request cycle, with the oldest mark
  committing in the request cycle,
* the ROB head kept, both notice kinds, the other thread's write, an own
  write and a write to another line, and requests of both threads in one
  cycle,
* a snoop and a violation request meeting, each way,
* flushes in the notice cycle and in the request cycle,
* two same-address loads executed out of order across a notice,
* a storm of notices in every cycle against the ROB head, which still commits.

The random phase adds notices on the line of its addresses in 10 % of the
cycles, the other thread's writes, ROB heads and snoop cancels from the pipes.
The load-pipe cancel and the CSB line output have no unit testbench and are
covered by assertions and the top-level tests.

==============================================  ==================================
Run                                             Result
==============================================  ==================================
LQ unit testbench, seeds 1 to 4, 60,000 random  about 1,196,000 checks each, all
cycles each                                     passed
LQ unit testbench against 3 faults put into a   each fails, twice through its own
copy of the RTL (commit mask of the request     checks and once (the exemption)
cycle, ROB-head exemption, oldest-first         through the design's assertion
merge)
top-level ``random`` 1 to 12, ``latency``,      all passed, with snoop requests in
``throughput``, ``fwd_partial``,                the random runs (3 in ``random`` 2)
``write_miss``, ``r5_ownership_hold``
``make lint elab``                              clean
==============================================  ==================================

Store-address pipeline
----------------------

S0 picks the oldest ready store and reads it. S1 sends the TLB request. S2
receives the physical address and writes it, a fault or a TLB wait into the SQ
entry. The SQ gives each entry its own copy of the S2 write, gated by the
entry's index decode, so the TLB answer fans out through the SQ's own buffers
and the pipe's outputs drive only a few gates. S3 registers the word, byte
mask, ROB ID and PC fold and presents them to the LQ's violation search, and
the store may complete from the cycle after S3. A store that crosses its 8-byte
word takes two passes (see Split accesses). Store data is written into the SQ
whenever it arrives.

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

An entry is counted in its thread's SQ count from allocation through its release
cycle. The counts are registered from the entries held in the next cycle, which
are the valid and the newly allocated ones. The release vector drives the LQ,
the load pipes and the store-set predictor, so it stays off the path from the
counts to the CSR's mode switch.

Committed-store buffer
----------------------

Each thread's CSB is a ring of 8 line entries, each with a line address, 64
bytes of data and a 64-bit byte mask. A store merges into the thread's youngest
entry when it is on the same line and that entry has not been granted the write
port. Otherwise it takes a new entry. An entry that holds the first half of a
split store is kept from the write port until the second half has been
transferred (see Split accesses). The keep ends with the register update of the
second half's transfer, so the entry is not granted in the cycle the second
half merges into it, and the store is written in one line write.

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
thread's quota, waits for the fill and tries again. The request, the wait and
the hold below are kept in ``blsu_ownership``, the same module that serves the
atomics unit, with a bound of ``OwnershipHoldCycles`` on the hold and the
atomic window as its restart. The other thread keeps
draining meanwhile. From the cycle of the fill done that the head waits on, the
invalidation port's ready is held low for a notice of the head's line until the
head has tried its write once, so the line cannot be taken away between the
fill and the retry. The hold lasts at most 4 cycles after the fill, or after
the other thread's atomic window on the line closes when the window holds the
retry, so in strict mode at most 11 cycles after the fill. The hold covers the fill
cycle itself because an invalidation accepted with the fill would remove the
line before the retry. Notices of other lines pass, so in strict mode one
thread's hold delays no notice of the other thread's ways. The compare of
the notice's line with both heads' lines puts a path from ``inval_i`` to
``inval_ready_o`` in one cycle, which the cache must allow for.

Split accesses
--------------

A plain load or store whose bytes run past the end of its 8-byte word is split
in two aligned halves. The first half holds the bytes from the access's own
address to the end of its word, and the second half holds the rest, from byte 0
of the next word. The two halves may lie on different pages, so each is
translated on its own. A load or store that stays inside its word is not split,
misaligned or not. Atomics are never split.

Loads
~~~~~

A split load takes both load pipes in one pick. The LQ shows a crossing flag per
entry, formed from the entry's size and address bits 2:0, both flops. Pipe 1
never picks a crossing load, and when pipe 0 picks one, pipe 1 picks nothing of
its own. Pipe 1 then carries the second half, which it takes in P1 from pipe 0's
P1 registers, so the pick and the LQ read are the same as for any pick. The two
halves move through the pipes in step:

=====  ==========================================================================
Stage  Split load
=====  ==========================================================================
P0     one pick on pipe 0, pipe 1 held for the second half
P1     two TLB requests, the load's address on port 0 and the next word on port 1
P2     a half reads the cache only when both halves hit in the TLB
P3     each pipe searches the SQ and the CSB and looks up the miss table for its
       own half, pipe 0 merges the halves and writes back once
=====  ==========================================================================

Each pipe decides its half as for a whole load. Pipe 1 hands its outcome,
wake tag and wake-seen bit, source word, physical address, snoop cancel and
forwarding source to pipe 0 (``load_half_t``) and writes back nothing. The
wake-seen bit carries a store's data written in the P3 cycle, so the load that
waits on pipe 1's half does not miss that wake. Pipe 0 merges in this order:

1. A fault of the first half, with the load's address in ``tval``.
2. A TLB miss of the first half.
3. A fault of the second half, with the first byte of the next word in ``tval``.
4. A TLB miss of the second half.
5. A wait of the first half, then a wait of the second half.
6. Otherwise the load writes back, and a snoop cancel of either half cancels it.

The first half's TLB miss goes ahead of the second half's fault because the
first half may fault once it is walked, and that fault must be the one
reported. The load then waits for the walk, and its next pass reports the
first half's fault or, if the first half translates, the second half's.

The load waits as a whole on the one event that was chosen, and both halves run
again when it is picked. A half that could go on is not kept, so a load whose
halves wait on two different events waits twice. We chose this over per-half
wait states because the LQ entry keeps one reason and one tag and every wake-up
path stays as it is. The thread's head load is the exception (see Kept half of
a crossing head load).

Both halves read the cache in the same cycles, so a split load is written back
no later than a single load with the slower of the two outcomes. A split load
that hits on both halves is written back in t+4, like any hit.

A fault on either half stops both halves before the cache. The TLB status of the
other pipe's half enters the read enable in P2, so neither half reads the cache,
searches the SQ or CSB or requests an MSHR when the other faults or misses in the
TLB. In strict mode this pair bit is registered into the hold stage with the TLB
answer. The miss table can get two requests from one split load, one from each
pipe, and merges them when the halves share a line.

The merge does not lengthen P3. Pipe 0 shifts its own source word and pipe 1's
source word as one 16-byte value by the load's byte offset, which is as deep as
the 8-byte shift it replaces. For a load that does not cross, the bytes from
pipe 1 fall outside the load's size and are dropped by the extension. Pipe 1's
source word comes from its own SQ, CSB and cache select, which runs in parallel
with pipe 0's. The writeback valid gains one AND with pipe 1's outcome.

For the violation search and the snoop marks the LQ entry records the second
half's word, whether that half forwarded from an uncommitted store, and that
store's ROB ID. A resolving store violates when either half of the load overlaps
either half of the store, and each load half is excused on its own when its
bytes came from a store younger than the resolving one. A notice or the other
thread's write on the line of either half marks the load.

In strict mode both halves and their TLB requests, cache reads and miss
requests fall in the thread's slots, because both pipes pick the slot's thread
and run in step through the hold stage.

Stores
~~~~~~

A split store takes two store-address passes. The first translates the store's
own address and writes the physical address of the first half into the SQ
entry, with the outcome ``StaFirstHalf``. The entry then stays ready for the
store-address pipe and is picked again. The second pass translates the first
byte of the next word and writes the second half's address. A TLB miss on
either pass waits on its walk tag and repeats that pass. A fault on the first
pass ends the store with the store's address in ``tval``, and a fault on the
second pass with the next word's.

The store becomes a forwarding source, and its address counts as resolved for
the store-set wait, only when the second pass is written. The S3 of that pass
presents both halves to the violation search (``resolve_high_o``), so a store
that faults on either half never searches and never trains the predictor. The
first pass has no S3.

=======================  ==============================================================
SQ entry field           Use
=======================  ==============================================================
``pa``, ``mask``         first half, written by the first pass
``pa_high``,             second half, written by the second pass
``mask_high``
``first_done``           the first pass is written, the next pick is the second pass
``fault_high``           the fault came from the second pass, ``tval`` is the next word
``first_moved``          the first half has moved to the CSB
=======================  ==============================================================

The forwarding search compares both halves of each entry with the load's word.
A load word can overlap only one of them, and the store data is shifted as one
16-byte value whose upper word is the second half.

A committed split store moves to its thread's CSB in two transfers, the first
half and then the second, each an ordinary aligned store to the CSB. The SQ
entry is freed with the second, so a younger load finds the whole store in the
SQ until then. The first transfer carries a first-half flag.

The CSB entry that takes a first half does not ask for the write port until the
thread's next transfer is accepted. That transfer is always the second half,
because the SQ offers the same entry again in the next cycle. When both halves
fall in one line the second half merges into the entry, so the store reaches
the cache in one line write. Without the wait the entry could be granted in
the cycle between the transfers, which seals it, and the second half would
take a new entry and a second write. Older entries of the thread keep writing
meanwhile. A store whose halves lie on two lines takes two entries and two
writes, and its first entry also waits the one cycle.

Verification
~~~~~~~~~~~~

The top-level testbench and the reference model run in split mode, so the
crossing loads and stores of the random mix are checked against the model's
split values and faults. The LQ unit testbench gives every crossing load a
second half, a third of them on another page, drives split stores in a quarter
of the random resolves and models each pair of halves in the violation search
and the snoop marks. Its directed case covers a store on either half, a split
store on either half and on both, the other thread, a second half forwarded
from a younger and from an older store, and a notice on the second half's line.
The SQ unit testbench models the two passes, the second-half fault value,
forwarding from either half and the two transfers, in a directed case and in
the random phase.

==============================================  ==================================
Run                                             Result
==============================================  ==================================
``make lint elab``                              clean
LQ unit testbench, seeds 1 and 2                1,200,154 and 1,201,084 checks
                                                passed
SQ unit testbench, seeds 1 and 2                5,613,091 and 5,637,595 checks
                                                passed
issue unit testbench, seed 1                    731,966 checks passed
LQ unit testbench, seed 1, against a copy of    fails, 1,784 checks (12 of them
the entry without the second-half compare       in the directed case)
``latency``, ``throughput``                     passed, 4 cycles, 2.00 loads and
                                                1.00 stores per cycle
``violation_*`` (6 runs), ``snoop_corr``,       passed
``snoop_evict``, ``snoop_csb_write``,
``snoop_storm``, ``snoop_ownership_hold``,
``dr2_snoop_commit``
==============================================  ==================================

Miss tracking
-------------

The miss table holds 16 entries of line address, owner thread, kind and a
request-pending bit. The misses of both load pipes and the CSB in one cycle are
compared with each other and with the table, so a line takes one entry. A miss
on a line in the table joins that entry. In strict mode a miss matches only its
own thread's entries. A new entry needs a free entry and its thread below its
quota. One miss request leaves per cycle, from the oldest pending entry. In
strict mode only the entries of the cycle's owner take part in the pick, and
``miss_ready_i`` is read as the answer to that owner's request. A request that
is not accepted is withdrawn at the end of the slot and presented again in a
later slot of the owner, so one thread's backpressure never holds back the
other thread's requests. An entry whose line the other thread's atomic
claims takes no part in the pick until the claim ends (see Atomics, Strict
mode), and younger entries of its thread go out past it. The held entry keeps
its MSHR, so it counts against its thread's quota while it waits.

Fill done frees the entry and wakes its waiters. A load that found no MSHR
within quota waits for an entry to be freed. In shared mode any fill done ends
the wait, because the thread may hold no entry of its own. In strict mode each
thread has its own 8 entries, and the wait ends only on a fill of an entry of
the load's thread. A wake-up on the other thread's fill would let the load take
a pipe slot from a younger load of its thread, so the thread's timing would
follow the other thread's fills. The miss table gives the threads whose wait a
fill ends (``mshr_freed``) from the owner of the filled entry.

A request of the CSB or the atomics unit can join an entry that is filled in
the same cycle, and the requester then starts its ownership hold at once. The
miss table flags this per requester (``fill_join``) by comparing the request
with the line of the filled entry, and in strict mode also with its owner
(in shared mode a request joins an entry of either thread), and gates the
compare with the entry's valid bit, rather than leaving the requester
to compare the answer's index with the fill. The flag is the same as a grant of
the filled entry, because an allocated entry is never the one being filled,
and an assertion checks that. It keeps the same-cycle merge and the
allocation order off the path from the requester's port pick through the
invalidation port's ready into the load pipes' snoop cancel. A fill of a free
entry, left over from before a reset, does not count as the fill of an entry
allocated in the same cycle.

Store-set predictor
-------------------

The predictor (``blsu_storeset``) tells the LQ which older store a new load
should wait for. It holds two tables, both built from flops:

* The store-set ID table (SSIT) has 256 entries, each with a valid bit, the
  owning thread and a 6-bit store-set ID. PCs are 2-byte aligned, so the index
  is PC bits 63:1 folded into 8 bits with XOR. In strict mode the top index bit
  is replaced by the thread, which gives each thread half of the table.
  Every LQ and SQ entry keeps the 8-bit fold of its op's PC, made at dispatch,
  instead of the 64-bit PC. With the violation request registers and the
  store-address pipe's stages, which keep the fold too, this saves about 6,700
  flops at full size.
* The last-fetched-store table (LFST) has one entry per thread and set (2 by
  64), with a valid bit, the SQ index and the ROB ID of the last dispatched
  store of that set.

Every lookup and every training write is tagged with the thread. An entry of
the other thread is a miss and the LFST is per thread, which keeps predictions
within a thread. In shared mode an entry can still be evicted by the other
thread's training.

=====================  =====  ==================================================
Port                   Dir    Use
=====================  =====  ==================================================
``config_i``           in     ``strict``, ``predictor_enable``,
                              ``predictor_clear``, ``predictor_interval``
``dispatch_valid_i``   in     [thread][lane] dispatch lanes
``dispatch_op_i``      in     [thread][lane] op class, PC and ROB ID
``lane_alloc_i``       in     [thread][lane] accepted lane and its LQ or SQ index
``flush_valid_i``      in     [thread] flush
``flush_rob_id_i``     in     [thread] first killed ROB ID
``sq_thread_i``        in     owner of each SQ entry (assertions only)
``sq_release_i``       in     SQ entries freed in this cycle
``train_i``            in     one violation per cycle, ``ss_train_t``
``ssit_hit_o``         out    [thread][lane] load hit in the dispatch cycle
``pred_o``             out    [thread][lane] ``ss_pred_t`` one cycle later
=====================  =====  ==================================================

Lookup
~~~~~~

A dispatch group is predicted over two cycles:

=====  =======================================================================
Cycle  Work
=====  =======================================================================
t      SSIT read for every accepted lane, ``ssit_hit_o`` for loads, result
       registered with the lane's queue index and ROB ID
t+1    LFST read for loads in program order, ``pred_o``, LFST write for stores
=====  =======================================================================

A load lane hits when it is accepted, its op is ``OpLoad``, the predictor is
enabled and its entry is valid and tagged with the lane's thread. Only
``OpStore`` lanes are store-set members. AMO, SC, LR and fences do not read or
write the LFST. Store lanes look up the SSIT even while the predictor is
disabled to keep the LFST current for the moment the enable is set.

In t+1 a load names a store in this order:

1. the youngest store in an earlier lane of the same thread and group whose
   entry holds the same set,
2. otherwise the thread's LFST entry of the set, when it is valid and its SQ
   entry is not released in this cycle.

``pred_o`` is valid for exactly the loads that hit in t. ``wait_store`` and
``sq_index`` are set when a store is named. Note that the LFST write of a store
lands at the end of its own t+1. A load that reads in its t+1 therefore sees the
stores of all earlier groups and no younger store. A read any later could name a
younger store that waits for the load's own value, and the thread would
deadlock.

A store is written into the LFST in t+1 unless a flush of its thread in that
cycle kills it. Of two stores of one set in a group, the younger lane writes.
An LFST entry is cleared when its SQ entry is released and when a flush of its
thread kills its ROB ID. A write in the same cycle takes priority over both.

We hide a store released in the read cycle because the load would otherwise
wait on a free SQ entry, which a younger store of the thread can take. A
committed store far behind a flush ID can compare as killed once the IDs are
more than half the ID space apart. Its entry is then dropped, which costs a
prediction and nothing else.

Training
~~~~~~~~

``train_i`` is registered, and the SSIT is read and written in the next cycle.
The PC folds of the load and the store join one set. Each fold becomes an SSIT
index in the training cycle, with the top bit replaced by the thread in strict
mode. An entry counts as a member only
when it is valid and tagged with the training thread.

=========================  ==================================================
Members before             Set written to both entries
=========================  ==================================================
neither                    a new ID
only the load              the load's ID
only the store             the store's ID
both                       the smaller of the two IDs
=========================  ==================================================

Both entries are written valid with the training thread. In shared mode new
IDs come from one counter over all 64 IDs. In strict mode each thread counts
through its own half (thread 0 takes 0 to 31, thread 1 takes 32 to 63), and one
thread's training does not move the other thread's IDs. The counters wrap,
after which unrelated sets can share an ID until the next clear.

Training goes on while the predictor is disabled. The enable decides only
whether loads use the table. A table trained by the violations of a disabled
period gives predictions as soon as the enable is set, and software can switch
prediction off to measure its effect without losing what was learned.

Clearing
~~~~~~~~

Three events clear every SSIT and LFST valid bit and restart the ID counters:

* a ``predictor_clear`` pulse,
* the interval, every ``predictor_interval`` cycles (0 never), and
* a mode change, in the first cycle in which ``strict`` has its new value.

A free-running counter restarts after each clear and after reset. The interval
clear comes when the counter reaches the interval. With an interval of N the
clears are N cycles apart, and an interval written below the present count
clears in the next cycle. A clear takes priority over a training write and an LFST write
in the same cycle. A lookup already registered completes, and the load then
reads the empty LFST.

The mode change clears because entries trained in shared mode can lie in the
other thread's half or carry set IDs from the other half. Starting strict mode
empty also keeps a thread's predictions free of anything the other thread
trained before the switch.

Timing
~~~~~~

The dispatch cycle holds four SSIT reads after the 500 ps input delay, each a
three-level XOR fold, a 256-to-1 select, a tag compare and the register. The
LFST side starts from that register in t+1. Each load lane selects its set's
LFST entry (64 to 1), reads the SQ's release bit of that entry's index (48 to
1) and compares its set with each earlier lane, and the LQ registers the
result. The SQ's release vector is therefore one select away from the LQ's
prediction register. The 48-to-1 release select of every LFST entry feeds only
the LFST valid bits. Training starts from its own register to keep its two
table reads independent of the path that finds the violation.

Verification
~~~~~~~~~~~~

The unit testbench compares the outputs and both tables with its own model in
every cycle. Directed cases cover each training rule, in-group order, release
and flush clearing, a store killed in its write cycle, strict halves and
per-thread IDs, the clear pulse, the interval and its restart with the mode, the
enable, AMO and fences at a trained PC, and a reset with traffic followed by an
access in the first cycle. The random phase then runs 40,000 cycles in
segments of both modes, with random intervals, flushes, releases and training,
and a reset in the middle. The testbench also fails on each of 14 faults we
put into a copy of the RTL, in 13 cases through its own checks and in one
(the double LFST write of two stores of a set) through the design's
assertion.

============================================  ==============================
Run                                           Result
============================================  ==============================
unit testbench, seeds 1 to 8                  each 362,942 checks passed
lint of the module alone                      clean (Verilator ``-Wall``,
                                              slang ``-Wextra``)
Yosys ``synth``, module alone                 57,156 generic cells, of them
                                              4,233 flops
============================================  ==============================

Most of the logic is in the table reads. A 256-entry SSIT read maps to about
3,700 generic cells, and there are six of them (four lanes and two for
training). The 128 release selects of the LFST take about 12,000.

In the top-level testbench the predictor runs in ``r1_pointer_chase``,
``predictor_counters``, ``dr9_strict_alias`` and ``random_speculation``, with
the predictor on in at least one run of each.

Atomics
-------

AMO, LR and SC take an SQ entry. Their addresses resolve on the store-address
pipe like store addresses, and S3 runs the same violation search for AMO and
SC, so a load that read memory before the atomic's address was known is
replayed. LR makes no violation search because it writes nothing. The pipe
checks that an atomic is aligned to its size. A misaligned LR raises load
address-misaligned (4) and a misaligned SC or AMO raises store/AMO
address-misaligned (6), in both cases with no TLB request and no cache access.
LR is translated as a load and its TLB faults take the load causes (5, 13).
A faulting atomic completes after S3 like a faulting store.

The SQ offers ``blsu_atomic`` one op per thread, the entry that is the thread's
ROB head, has passed S3 without a fault, holds its operand and has no older
live SQ entry of its thread, with the thread's CSB empty. In shared mode the
unit runs one access at a time for both threads, and in strict mode one per
thread (see Strict mode). An access takes these steps:

=============  ====================================================================
Step           Work
=============  ====================================================================
start          shared mode picks an armed thread, alternating when both are armed,
               and strict mode starts each thread in its own slot of the frame
arm            hold the pipe 0 pick for one cycle, then wait for the read cycle
read (R)       cache read on port 0 with need-writable, atomic-busy rises
answer (R+1)   register the word, check the reservation of an SC, miss or busy ends
ALU (R+2)      compute the new value and the result from registers, LR and a failed
               SC are done here (strict mode a cycle later)
write (R+3)    request the write port through the CSB arbiter, wait for the grant
done           AMO and SC are done on a done answer
=============  ====================================================================

The unit gives a finished op to the SQ on ``done_o``, and the SQ registers it
before ``complete_o``, so the op completes in the cycle after it is done. An
AMO or SC therefore completes two cycles after its write grant, and an LR or a
failed SC in R+3 (R+4 in strict mode).

The read uses load pipe 0's read port. The held pick is two cycles before R in
shared mode and three in strict mode. In that cycle pipe 0 picks nothing, and
pipe 1 picks no load on the atomic's bank (PA[5:3], which equals VA[5:3]) and no
crossing load, so no load reads on port 0 in R and the two reads of R never
share a bank. The issue unit takes the held bit, the atomic's thread and its
bank from the atomics unit's registered op, so the masks come from flops like
the ready vector. This costs one pipe 0 pick per atomic access, which the fair
share counts as a pick of the atomic's thread. Holding both pipes would cost two,
and beside an ownership-miss AMO stream with 1-cycle fills, which holds two
cycles in 17, a loads-only partner would keep about 0.88 of its solo rate. The cache answer goes into a register and the ALU works
from it in the next cycle, which keeps the 500 ps input delay of the answer off
the ALU and the write request.

Results follow the specification. An AMO returns the old memory value, a word
result sign-extended, and writes the ALU value into its 4 or 8 bytes. LR
returns the loaded value and writes nothing. SC returns 0 and writes its operand
when the thread's reservation names the line, and otherwise returns 1 and
writes nothing. A failed SC needs no line, so it completes even when its read
missed.

Window and holds
~~~~~~~~~~~~~~~~

The window of an AMO or SC is open from R through the cycle in which the write
is granted, and that of an LR or a failed SC from R through R+1, which ends with
the answer that sets or fails the reservation. While it is open the unit holds
``inval_ready_o`` low when the line on ``inval_i`` is the window's line, and the
CSB arbiter holds the other thread's head when it is on that line. Notices on
other lines pass, so an atomic does not delay them. The write goes out in
place of the atomic thread's own ring, which is empty while the atomic runs. The
atomic's done answer is given to the load pipes, the LQ and the reservations as
a write of that thread (``write_done_o`` and ``write_line_o`` of the CSB), so
the other thread's loads of the line are replayed as for a ring write. A ring
head whose ownership hold is open while a window holds its line starts the hold
again when the window closes.

A miss (need-writable on a line that is absent or not writable) sends the op to
an ownership request on the unit's own miss-table port. The unit's own instance
of ``blsu_ownership`` chooses the request as the CSB's does, alternating in
shared mode and in the owner's slot in strict mode, and holds with no bound of
its own, because the retried read ends the hold. From the cycle of the fill done it waits on, a thread holds back notices
of its line until its next read, and notices of other lines pass. In shared
mode the thread may start again in the fill cycle, so with the unit free its
read comes 3 cycles after the fill, within the 4 cycles of the CSB head's
hold. When the other thread's atomic holds the unit, the start and so the hold
wait until it has finished. In strict mode the read comes in the thread's next
read slot at least 4 cycles after the fill, so 4 to 11 cycles after it,
whatever the other thread does. Both threads can wait on one fill, and each
keeps its hold until it has read, so a notice of the line waits until both
have tried once. A busy answer or
a write answered not writable starts the op again from the pick, the latter
through a new ownership request.

Reservations
~~~~~~~~~~~~

Each thread has one reservation, a valid bit and a line. LR sets it with its
hit answer. It is cleared by an SC of the thread (either outcome), a notice
accepted on the line, a write of the other thread to the line answered done,
and a mode switch. An SC reads the reservation in R+1, which holds every clear
up to R, and the window keeps every later clear away until the write. A clear
wins over a set in the same cycle, and it is matched against the line being
set, not the one held before.

Flushes do not touch the reservation. A clear on a flush after which the next
cycle's ROB head is missing or not older than the flushed ID would catch traps
and interrupts, but a replay or a mispredict of the op right behind a committed
LR looks the same, because the LR has left the ROB, and an LR/SC loop could
then fail on every pass. The unit does not use the ROB head inputs.

An LR hit also starts the thread's LR/SC hold, a flag and a 5-bit count
(``LrScHoldCycles`` is 32). While the flag is set and the reservation holds,
the unit holds ``inval_ready_o`` low when the line on ``inval_i`` is the
reserved line. The compare does not look at ``inval_valid_i``, because the unit
sees only the accepted notice, so ready can be low with no notice presented. The flag falls on the thread's next read, on a clear of the
reservation, or after 32 cycles. Without the hold, two harts running LR/SC
loops on one line could each take the line from the other between its LR and
its SC. The compare of the notice's line puts a path from ``inval_i`` to
``inval_ready_o`` through one 42-bit compare per thread. Assertions
``a_lrsc_hold_counts`` and ``a_lrsc_hold_bound`` check that the hold counts
every cycle and ends at the bound.

Atomic-busy and ordering
~~~~~~~~~~~~~~~~~~~~~~~~

``atomic_busy_o`` of a thread rises in R of its first access and falls in the
cycle after the atomic's commit, and stays high over misses and retries. The op
can be flushed until R, and an armed op that a flush kills is dropped before
its read. The SQ frees an atomic's entry at commit, like a fence.

A load whose youngest older overlapping SQ op is an AMO or SC waits with
reason atomic and wakes when that entry is freed, which is the cycle after
the atomic's commit, then reads memory. An LR is
never a forwarding source and never makes a load wait. The aq and rl bits need
no action. Older stores have drained before the access, younger stores commit
after the atomic, and younger loads keep their order through snoop replay up to
commit.

Strict mode
~~~~~~~~~~~

In strict mode each thread has its own sequencer with the steps above, so one
thread's atomic never waits for the other's. The two sequencers share the
read port, the write port, the completion port and the ownership request port,
and their steps are placed so that they never meet there. Slots are counted
from the first strict cycle as in the specification's Partition modes, and
eight slots make a frame. An access runs through the frame as below, where
slot 0 follows slot 7 of the frame before.

==========================================  ==========  ==========
Step                                        Thread 0    Thread 1
==========================================  ==========  ==========
start, if the op is offered and the         4           5
sequencer is free
held pick                                   5           6
read (R)                                    0           1
answer                                      1           2
ALU                                         2           3
LR and failed SC done                       3           4
LR and failed SC complete                   4           5
write offered and granted                   4           7
write answer, AMO and SC done               5           0
AMO and SC complete                         6           1
==========================================  ==========  ==========

The held pick falls three cycles before the read, in a slot of the other
thread, and the issue unit takes its thread and bank from the read request
port. With the reads in slots 0 and 1 the held picks fall in slots 5 and 6, so
a held pick and a read never share a cycle. A read in every owned slot would
put one thread's held pick on the other thread's read. The write port offers
the write of the cycle's owner, which is the only write the CSB arbiter can
grant in strict mode, and only in the thread's write slot. The CSB takes no
atomic write in the cycle of an atomic write answer, and writes in slots 4 and
5 would meet that rule on every frame, so thread 1 writes in slot 7 and its
window lasts two cycles longer. The window output shows the window of the
thread that does not own the cycle, because the CSB checks the owner's ring
head against the other thread's window. A thread completes only in its own
slots. The SQ's completion register adds a cycle after ``done_o``, so an op is
done in a slot of the other thread. The write answer already falls there, and
an AMO or SC completes two cycles after its grant as in shared mode. The ALU
step falls in a slot of the op's own thread, so an LR or a failed SC takes one
more step (``StepDone``) and is done in the cycle after its ALU step. The ALU
steps of the two threads fall in different slots, so one ALU serves both, and
their done cycles (slots 3 and 5 against 4 and 0) never meet.

Two windows must never overlap on one line, or one thread's write could land
between the other thread's read and write. A read whose line lies in the other
thread's open window is therefore answered as if the bank were busy, and the
thread reads again in its next frame. Such a read opens no window of its own.
If it did, thread 0's read made again in slot 0 would hold its window through
slot 1 and refuse thread 1's read of the line in the same frame, so a thread
whose claim stands (below) could not make its retried read.

A line that both threads use also couples them through fills, which move the
line between the threads' ways with no notice. Without more, one thread's fill
can take the line out of the other thread's ways between that thread's
ownership fill and its retried read, or inside its window, so two AMO streams
on one line, or an AMO beside the other thread's loads of its line, keep taking
the line from each other and no write is ever answered done. Each thread
therefore claims the line of its op:

* The claim starts with the op's first read that is not made again for the
  other thread's window or claim, hit or miss, and is registered, so it stands
  from the next cycle (``claim_valid_o``, ``claim_line_o``). A first read
  answered busy withdraws it in the answer cycle (``claim_new_q``), and the
  next read starts it again.
* It ends with the write answered done, or with the cycle in which an LR or a
  failed SC completes on ``complete_o`` (``completing_q``, one cycle after
  ``done_o``), or when its count reaches ``LineClaimCycles`` (32). A refused
  write keeps it. The op claims only once (``claimed_q``).
* The count stops (``claim_paused_o``) while the ownership sequence waits for
  the fill of a granted MSHR (``wait_fill_o``), during the fill hold up to and
  including the retried read, and from an own busy answer through the next
  read (``busy_retry_q``).
* The miss table keeps back every pending entry of the other thread whose
  line is the claimed line, and picks the owner's oldest entry among the rest.
  The entries stay allocated, so loads, CSB heads and atomics of the other
  thread join them as usual and wake on their fill.
* A read whose line lies in the other thread's claim is answered as busy like
  one in its window, so two claims never stand on one line.

The paused cycles are the L2's ownership latency and refusals, the wait for
the read slot after the fill and the bank's busy answers, none of which the op
can shorten. With them left out, a miss costs thread 0 seven counted cycles
(answer, request, and read answer through write answer) and thread 1 nine, and
each write answered not writable adds six and eight. An op that misses and is
refused twice, once for a fill of a request that the other thread made before
the claim and once for a notice, counts 19 or 25 cycles. A count of every
cycle from the first read would let an L2 that takes 20 cycles for the
ownership request run the claim out before the write, and the lock-release
livelock of review finding H-1 would return. The claim depends only on the
claiming thread's own op, fills and busy answers, and it delays only requests
for its own line, so it couples the threads only through a line that both use.
The other thread's requests for the line wait per op for 32 counted cycles
plus the paused ones, so that wait has no bound of its own when the L2 has
none.

The count does not stop while the ownership request waits for an MSHR under
the thread's quota. Stopping it there would let two claims on two lines each
keep back the entry that the other thread's op needs to free quota, and the
two ops would wait on each other. A wait for quota therefore uses up the
claim, which is listed among the known issues.

The claim compare in the miss table (16 entries against two claimed lines, 42
bits each) lies between the registered pending bits and the oldest pick, in
front of the miss request port. The claims come from flops of the atomics unit.
``make synth-unit UNIT=blsu_miss UNIT_PARAMS="Requesters 4"``, with the block's
500 ps budgets on both ports, gives 500.5 ps of slack from the claim inputs to
the miss port and a worst slack of -50.0 ps (TNS -81.6 ps) on a path from
``req_i`` to ``resp_o`` that the claim does not touch. The pause input, which
the miss table uses only in its assertions, causes that loss through a
different mapping of the same logic, because a copy of the miss table without
it gives 4.5 ps on the path. Moving the assertion's pause out of the miss table
would remove the port. ``make synth-unit UNIT=blsu_atomic`` gives 1,071.7 ps of
worst slack.

The cost is the wait for the start slot, up to seven cycles, and the fill hold
of a thread waiting on ownership, which lasts 4 to 11 cycles after the fill.
On a line that both threads use, the other thread's misses for the line wait
for the claim, 32 counted cycles at most plus the paused ones, and its atomic
reads of the line are made again until the claim ends.
The write, the ownership request and every cache access of an atomic belong
to the cycle's owner. The held pick only stops the owner's own loads on pipe 0
and on the atomic's bank, because in strict mode the pickers pick for the next
cycle's owner only. A ring write or a notice on a window's line waits for the
window, and the LR/SC hold delays notices of the reserved line for both
threads, because the port is shared.

Verification
~~~~~~~~~~~~

The unit testbench models the cache read port, the write port, the miss table
with joins and fills (also in the grant cycle), notices and the other thread's
ring writes around ``blsu_atomic``. Directed cases run every AMO function in
both sizes and both word halves with negative operands, LR and SC of both sizes,
and an LR then SC with no clear, a notice, the other thread's write, a trap, a
replay with an older op left and an interrupt in the LR's commit cycle between
them, an SC right behind its LR under a notice on the line in every cycle, an LR
with no SC whose notice must get in exactly 32 cycles after the hold starts, and
both threads adding to one word from unwritable lines. The random phase then
runs 3,000 ops per thread in shared mode and again in strict mode, with busy
answers, refused writes, refused MSHRs, flushes before the read, flushes with
and without an older op left, and notices. It checks in every cycle the read
address and need-writable, the held pick two (strict three) cycles before the
read, the read and write slots, serialization in shared mode, the window and
the invalidation hold (both exactly), the fill hold, atomic-busy against its
own model, every write byte against its own ALU and every result, and the
completion cycle on ``complete_o``, which it takes as the cycle after
``done_o`` (R+3 for an LR or failed SC, R+4 in strict mode, and two cycles
after the write grant in both modes). It keeps the ROB's commit after that
cycle. In strict mode it numbers the slots
from the switch and checks that each thread's held pick comes exactly in the
cycle after its start slot whenever its op is offered, its sequencer is free
and it waits on no ownership, whatever the other thread does, that reads fall
in slot t, writes in slot 4 or 7 and completions in slots 4 and 6 (thread 0)
or 5 and 1 (thread 1) of the frame, that the window output shows
the window of the thread that does not own the cycle, and that a read of a
line in the other thread's window or claim is made again. It keeps the claim
in its own model and checks ``claim_valid_o`` and ``claim_line_o`` of both
threads in every cycle, exactly, including claims that stand through an LR's
completion cycle, claims that end at the bound,
claims that last over a refused write, counts that stop for the ownership
wait, the fill hold and busy retries, and claims withdrawn by a busy answer. No atomic write may be
offered in the cycle of an atomic write answer. The reservation is kept in a
model and each SC outcome is checked against it.

==================================================  ==================================
Run                                                 Result
==================================================  ==================================
``make lint elab``                                  clean
atomics unit testbench, seeds 1 to 16, with one     about 1,080,000 checks each, all
sequencer per thread in strict mode                 passed
atomics unit testbench against 3 faults put into a  each fails through the
copy of the RTL (every flush clears the             testbench's own checks
reservation, LR window through the ALU step,
LR/SC hold one cycle short)
atomics unit testbench with the line claim and      1,409,000 to 1,436,000 checks
the ownership sequence in ``blsu_ownership``,       each, all passed
seeds 1, 3, 4, 6, 9, 10, 11 and 14
lockstep simulation of ``blsu_csb`` and             no cycle with a differing output
``blsu_atomic`` against their versions before       (21,033 atomic and 56,800 CSB
``blsu_ownership``, 400,000 cycles of random        ownership requests), and 323
inputs, half in strict mode                         cycles on a copy whose hold ends
                                                    one cycle early
top-level ``atomic_*`` (4 runs),                    passed
``r2_atomic_interrupt``, ``r3_atomic_read_cycle``,
``r5_atomic_ownership``, ``dr1_atomic_forward``,
``random`` 14 and 15, ``strict_trace`` 2
two-LSU ``mp_litmus`` 134 to 137 (``mp_amo``,       passed, lrsc_counter with 85
``sb_amo``, ``corr_amo``, ``lrsc_counter``)         outcomes in 200 iterations
atomics unit testbench with completions counted     1,448,194 to 1,480,484 checks
on ``complete_o``, seeds 1 to 16                    each, all passed
the same testbench on a copy of the RTL whose       seeds 1 and 3 fail (completion
strict-mode ops are done in the ALU step and a      cycle and slot, and the LR's
cycle after the write answer                        claim one cycle short)
top-level ``atomic`` and ``claim_`` runs, the       49 runs, all passed
``strict`` and ``review_`` runs, ``random`` 11 to
15 and 18, ``fair_lr_spin``, ``a6_amo_late_base``
==================================================  ==================================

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

* P0: ready flops, per-bank oldest select, second pick among bank winners, the
  LQ read mux and the pick mark.
* S3: the violation search over 64 entries (word compare, byte overlap, two
  ROB-ID compares), the oldest select and the read of the named load's ROB ID
  and PC fold into the request flops.
* P2 read address: the TLB answer through the strict-mode select to the cache
  read port, an input-to-output path.
* P2 SQ compare: the load's TLB answer through the 45-bit word compare and
  byte overlap of 48 registered entry addresses into the SQ's match flops.
  Beside it, the load's address and the store-address pipe's S2 address meet
  in one compare per load pipe, whose result is selected into the match flops
  of the entry being written.
* P3: registered SQ matches, youngest-older select, data select, merge with the
  cache data arriving after the input delay, align and sign-extend to the
  writeback port, within about 1500 ps between the input and output delays.
* P3 into the LQ: the same select and the outcome, through the LQ's result
  decode and the same-cycle wake into the entry's state and ready flops.
* Capture: the late-operand tag decode, the immediate read and a 64-bit add.
* Allocation: the flush kill vector, the next free vector and the find-first of
  the next credits.
* Store-set prediction, t+1: the set's LFST entry, the release bit of its SQ
  index and the in-group set compares into the LQ's prediction register.
* Store-set prediction, t+2: the LQ index decode of the registered prediction,
  the older-store and address-ready bits of the named SQ entry into the entry's
  wait, index and ready flops.

Each fits in one cycle on paper. The full-size synthesis and its worst paths
are reported in the timing notes.
